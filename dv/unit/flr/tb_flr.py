"""Function-level reset sequencer against models of the queue managers, the
replication sweep and the watchdog, with the accounts driven by the testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from feedthrough import probe

FUNCTIONS = 34
HOSTS = 2
CLASSES = 4
QUEUES = FUNCTIONS * CLASSES
CNT_W = 16
REP_ENTRIES = 512
SWEEP_CYCLES = 2 * REP_ENTRIES + 16  # bound given for one admission sweep
RETRY = 256  # cycles between flush passes of a function whose accounts are not zero
PASS_BOUND = 128  # one flush pass and the check, with the watchdog taking turns
OFFER_WINDOW = HOSTS + 2  # the RX queue manager takes a steady offer within this many cycles
MAX_FRAME_CELLS = 72
# A pass flush asked to yield ends within one PD read: the release path's room after four
# maximum chains at one cell per cycle, and 16 cycles of the PD read port
YIELD_MAX = 4 * MAX_FRAME_CELLS + 24
# tx_grant_unsent: a TX port scheduler decision of the function not yet taken by the queue
# manager. It holds completion like an account.
ACCOUNTS = ("func_min_used", "func_shared_used", "func_headroom_used", "tx_func_used",
            "tx_db_pending", "wd_drop", "tx_grant_unsent")
WIDTHS = (CNT_W, CNT_W, CNT_W, CNT_W, 1, CLASSES, 1)  # wd_drop: the function's queues
UNSENT = ACCOUNTS.index("tx_grant_unsent")
INPUTS = ("start_valid", "start_func", "sweep_done", "wd_flush_valid", "wd_flush_qid",
          "rx_flush_ready", "rx_flush_done_valid", "rx_flush_done_more", "rx_flush_done_qid",
          "tx_flush_ready", "tx_flush_done_valid", "tx_flush_done_qid", "inflight_hit") + ACCOUNTS
OUTPUTS = ("flr_active", "done_valid", "done_func", "sweep_valid", "sweep_func",
           "wd_flush_ready", "wd_flush_done_valid", "wd_flush_done_qid", "rx_flush_valid",
           "rx_flush_qid", "rx_flush_yield", "tx_flush_valid", "tx_flush_qid", "inflight_func")


class QueueManager:
    """Flush port of a queue manager: one flush at a time, done one or more cycles
    after it was taken, and a new flush can be taken in the cycle of the done. An offer
    counts only while no flush runs, as one made while a flush runs can still change.

    Queues listed in pds hold that many PDs, each committed pd_cycles after the one
    before (the release path's pace), the first one after the head read. Such a flush
    asked to yield ends after its first commit, with PDs left, and the next flush of
    the queue goes on from there. Other queues take a random delay and never yield."""

    def __init__(self, rng, ready_p, max_delay):
        self.rng = rng
        self.ready_p = ready_p
        self.max_delay = max_delay
        self.busy = False
        self.qid = 0
        self.done_at = 0
        self.done_now = False
        self.pds = {}
        self.pd_cycles = MAX_FRAME_CELLS
        self.next_commit = None
        self.committed = False
        self.more = False
        self.more_now = False
        self.yield_seen = False  # the yield sampled in the cycle before
        self.owner_wd = False
        self.take_limit = None  # offers of one queue refused at most this often in a row
        self.refused = 0
        self.refused_qid = None
        self.refuse = None  # (first, last) cycle in which every offer is refused

    def drive(self, cycle):
        if self.busy and self.next_commit is not None and self.done_at is None:
            if cycle == self.next_commit:
                self.pds[self.qid] -= 1
                self.committed = True
                self.next_commit = cycle + self.pd_cycles
                if self.pds[self.qid] == 0:
                    self.done_at, self.more = cycle + 1, False
                elif self.yield_seen:
                    self.done_at, self.more = cycle + 1, True
            elif self.committed and self.yield_seen:
                self.done_at, self.more = cycle + 1, True
        self.done_now = self.busy and cycle == self.done_at
        self.more_now = self.done_now and self.more
        free = not self.busy or self.done_now
        ready = free and (self.rng.random() < self.ready_p
                          or (self.take_limit is not None and self.refused >= self.take_limit))
        if self.refuse is not None and self.refuse[0] <= cycle <= self.refuse[1]:
            ready = False
        return ready, self.done_now, self.qid

    def offered(self, valid, ready, qid, free):
        """Count the offers of one queue refused in a row, for the take limit."""
        if not free:
            return
        if valid and not ready:
            self.refused = self.refused + 1 if qid == self.refused_qid else 1
            self.refused_qid = qid
        else:
            self.refused = 0
            self.refused_qid = None

    def taken(self, cycle, qid):
        self.busy = True
        self.qid = qid
        self.more = False
        self.next_commit = None
        if self.pds.get(qid, 0) > 0:
            self.done_at = None
            self.committed = False
            self.next_commit = cycle + 2 + self.pd_cycles
        elif qid in self.pds:
            self.done_at = cycle + 2
        else:
            self.done_at = cycle + self.rng.randint(1, self.max_delay)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rx = QueueManager(self.rng, 0.7, 6)
        self.rx.take_limit = OFFER_WINDOW - 1
        self.tx = QueueManager(self.rng, 0.7, 6)
        self.sweep_cycles = SWEEP_CYCLES
        self.wd_p = 0.0
        self.reset_state()

    def reset_state(self):
        self.accounts = [[0] * FUNCTIONS for _ in ACCOUNTS]
        self.zero_since = [0] * FUNCTIONS  # first cycle of the current run of zero accounts
        self.inflight = [[] for _ in range(HOSTS)]  # functions of started frames per host
        self.inflight_hit = [0] * HOSTS  # answer of each read context, one cycle late
        self.clear_since = [0] * FUNCTIONS  # first cycle with no started frame in flight
        self.active = set()
        self.starts = {}  # function -> start cycle of the FLR that runs
        self.sweep_end = {}  # function -> cycle of its sweep done
        self.rx_flushed = {}  # function -> set of its RX queues flushed and done
        self.tx_flushed = {}
        self.rx_passes = {}
        self.requests = []  # functions to start, one per cycle
        self.completed = []  # (function, start, done cycle)
        self.sweep_busy = False
        self.sweep_func = 0
        self.sweep_done_at = 0
        self.sweeps = []
        self.wd_valid = False
        self.wd_qid = 0
        self.wd_outstanding = False
        self.wd_taken = 0
        self.wd_dones = 0
        self.rx.busy = False
        self.tx.busy = False
        self.rx.refused = 0
        self.rx.refused_qid = None
        self.wd_free_wait = 0  # free-port cycles since the watchdog's first offer
        self.wd_busy_wait = 0  # cycles behind a flush since then
        self.wd_other_takes = 0  # FLR flushes running at the first offer or taken since then
        self.wd_waiting = False
        self.takes = []  # (cycle, queue, watchdog's) of every RX flush taken
        self.wd_worst = (0, 0)
        self.wd_waits = []  # (free, busy) cycles of each watchdog flush taken
        self.rx.pds = {}
        self.rx.yield_seen = False
        self.yields = []  # (queue, cycle) of each pass flush that yielded
        self.resume = None  # queue of a yielded pass flush and the watchdog takes then
        self.rx_take = None  # (cycle, queue) of an RX take whose owner shows next cycle
        self.wd_done_due = None  # (cycle, queue) of the watchdog's done passed on
        self.rx_free = True
        self.probe = False  # check every cycle that no output follows an input
        self.feedthroughs = set()
        self.errors = []

    async def reset(self, first=False):
        dut = self.dut
        if first:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in ("start_valid", "start_func", "sweep_done", "wd_flush_valid", "wd_flush_qid",
                     "rx_flush_ready", "rx_flush_done_valid", "rx_flush_done_more",
                     "rx_flush_done_qid",
                     "tx_flush_ready", "tx_flush_done_valid", "tx_flush_done_qid",
                     "inflight_hit") + ACCOUNTS:
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.flr_active.value) == 0, "flr_active during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_state()

    def set_account(self, kind, func, value):
        self.accounts[kind][func] = value

    def accounts_zero(self, func):
        return all(self.accounts[k][func] == 0 for k in range(len(ACCOUNTS)))

    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        # Inputs of this cycle
        start = None
        if self.requests and self.requests[0] not in self.active:
            start = self.requests.pop(0)
        dut.start_valid.value = int(start is not None)
        dut.start_func.value = start if start is not None else 0
        sweep_done = self.sweep_busy and cycle == self.sweep_done_at
        dut.sweep_done.value = int(sweep_done)
        rx_ready, rx_done, rx_done_qid = self.rx.drive(cycle)
        tx_ready, tx_done, tx_done_qid = self.tx.drive(cycle)
        dut.rx_flush_ready.value = int(rx_ready)
        dut.rx_flush_done_valid.value = int(rx_done)
        dut.rx_flush_done_more.value = int(self.rx.more_now)
        dut.rx_flush_done_qid.value = rx_done_qid
        dut.tx_flush_ready.value = int(tx_ready)
        dut.tx_flush_done_valid.value = int(tx_done)
        dut.tx_flush_done_qid.value = tx_done_qid
        if not self.wd_valid and not self.wd_outstanding and rng.random() < self.wd_p:
            self.wd_valid = True
            self.wd_qid = rng.randrange(QUEUES)
        dut.wd_flush_valid.value = int(self.wd_valid)
        dut.wd_flush_qid.value = self.wd_qid
        for k, name in enumerate(ACCOUNTS):
            word = 0
            for f in range(FUNCTIONS):
                word |= self.accounts[k][f] << (WIDTHS[k] * f)
            getattr(dut, name).value = word
        for f in range(FUNCTIONS):
            if not self.accounts_zero(f):
                self.zero_since[f] = cycle + 1
        dut.inflight_hit.value = sum(bit << h for h, bit in enumerate(self.inflight_hit))
        for frames in self.inflight:
            for f in frames:
                self.clear_since[f] = cycle + 1
        rx_free = not self.rx.busy or rx_done
        self.rx_free = rx_free
        if self.probe:
            self.feedthroughs.update(await probe(dut, INPUTS, OUTPUTS, rng))

        await ReadOnly()
        query = int(dut.inflight_func.value)
        self.inflight_hit = [int(query in frames) for frames in self.inflight]
        active = int(dut.flr_active.value)
        active_set = {f for f in range(FUNCTIONS) if active >> f & 1}

        # Completion, in the cycle before its active bit falls
        closing = None
        if int(dut.done_valid.value):
            closing = int(dut.done_func.value)
            self.check_done(closing, cycle, active_set)
        if active_set != self.active:
            self.errors.append(f"cycle {cycle}: flr_active {sorted(active_set)}, "
                               f"expected {sorted(self.active)}")

        # Sweeps, one at a time, of functions in FLR
        if sweep_done:
            self.sweep_busy = False
            self.sweep_end[self.sweep_func] = cycle
        if int(dut.sweep_valid.value):
            func = int(dut.sweep_func.value)
            if self.sweep_busy:
                self.errors.append(f"cycle {cycle}: sweep of {func} while {self.sweep_func} runs")
            if func not in self.active:
                self.errors.append(f"cycle {cycle}: sweep of {func}, which is not in FLR")
            self.sweep_busy = True
            self.sweep_func = func
            self.sweep_done_at = cycle + self.sweep_cycles
            self.sweeps.append(func)

        # RX flush port shared with the watchdog. The watchdog sees its take and its
        # done a cycle after the queue manager, and the take tells whose offer it was.
        wd_ready = int(dut.wd_flush_ready.value)
        rx_valid = int(dut.rx_flush_valid.value)
        rx_qid = int(dut.rx_flush_qid.value)
        self.rx.offered(rx_valid, rx_ready, rx_qid, rx_free)
        self.rx.yield_seen = bool(int(dut.rx_flush_yield.value))
        if self.rx_take is not None:
            self.take_owner(cycle, bool(wd_ready))
        elif wd_ready:
            self.errors.append(f"cycle {cycle}: watchdog ready without its flush taken")

        # Watchdog wait from its first offer to its take: two offer windows of free port
        # and at most one FLR flush taken in between
        # and at most YIELD_MAX cycles behind it
        if self.wd_valid:
            if not self.wd_waiting:
                # an FLR flush running when the watchdog asks counts as one it waits for
                self.wd_waiting = True
                self.wd_other_takes = int(self.rx.busy and not self.rx.owner_wd and not rx_done)
            self.wd_free_wait += int(rx_free)
            self.wd_busy_wait += int(not rx_free)
            self.wd_worst = max(self.wd_worst, (self.wd_free_wait, self.wd_other_takes))
            if (self.wd_free_wait > 2 * OFFER_WINDOW or self.wd_other_takes > 1
                    or self.wd_busy_wait > YIELD_MAX):
                self.errors.append(f"cycle {cycle}: watchdog flush of {self.wd_qid} waited "
                                   f"{self.wd_free_wait} free cycles, {self.wd_busy_wait} "
                                   f"behind a flush and {self.wd_other_takes} FLR flushes")
        else:
            self.wd_free_wait = 0
            self.wd_busy_wait = 0
            self.wd_other_takes = 0
            self.wd_waiting = False
        wd_done = int(dut.wd_flush_done_valid.value)
        if self.wd_done_due is not None and self.wd_done_due[0] == cycle:
            if not (wd_done and int(dut.wd_flush_done_qid.value) == self.wd_done_due[1]):
                self.errors.append(f"cycle {cycle}: watchdog done {self.wd_done_due[1]} "
                                   "not passed on")
            self.wd_done_due = None
        elif wd_done:
            self.errors.append(f"cycle {cycle}: watchdog done with no watchdog flush done")
        if wd_done:
            if not self.wd_outstanding or int(dut.wd_flush_done_qid.value) != self.wd_qid:
                self.errors.append(f"cycle {cycle}: unexpected watchdog done")
            self.wd_outstanding = False
            self.wd_dones += 1
        if rx_done:
            if self.rx.owner_wd:
                self.wd_done_due = (cycle + 1, rx_done_qid)
            elif self.rx.more_now:
                self.yields.append((rx_done_qid, cycle))
                self.resume = (rx_done_qid, self.wd_taken)
            else:
                self.flush_done(self.rx_flushed, rx_done_qid, self.rx_passes)
            self.rx.busy = False
        if rx_valid and rx_ready:
            self.rx.taken(cycle, rx_qid)
            self.rx_take = (cycle, rx_qid, self.wd_free_wait, self.wd_busy_wait)

        # TX flush port
        if tx_done:
            self.flush_done(self.tx_flushed, tx_done_qid, None)
            self.tx.busy = False
        if int(dut.tx_flush_valid.value) and tx_ready:
            qid = int(dut.tx_flush_qid.value)
            if qid // CLASSES not in self.active:
                self.errors.append(f"cycle {cycle}: TX flush of queue {qid} outside FLR")
            self.tx.taken(cycle, qid)

        # The start and the end of a completed FLR take effect at this edge
        if closing is not None:
            self.active.discard(closing)
        if start is not None:
            self.active.add(start)
            self.starts[start] = cycle
            self.sweep_end.pop(start, None)
            self.rx_flushed[start] = set()
            self.tx_flushed[start] = set()
            self.rx_passes[start] = 0

    def take_owner(self, cycle, by_wd):
        """The RX take of the cycle before was the watchdog's if its ready is up now."""
        taken_at, qid, free, busy = self.rx_take
        self.rx_take = None
        self.rx.owner_wd = by_wd
        self.takes.append((taken_at, qid, by_wd))
        if by_wd:
            if not self.wd_valid or qid != self.wd_qid:
                self.errors.append(f"cycle {cycle}: watchdog ready, but queue {qid} "
                                   f"was taken for it")
            self.wd_waits.append((free, busy))
            self.wd_valid = False
            self.wd_outstanding = True
            self.wd_taken += 1
        else:
            if self.wd_valid:
                self.wd_other_takes += 1
            if qid // CLASSES not in self.active:
                self.errors.append(f"cycle {taken_at}: RX flush of queue {qid} outside FLR")
            elif self.resume is not None:
                # A yielded queue comes back first, after the watchdog's flush was taken
                if qid != self.resume[0] or self.wd_taken <= self.resume[1]:
                    self.errors.append(f"cycle {taken_at}: FLR flush of {qid} taken after "
                                       f"queue {self.resume[0]} yielded")
                self.resume = None

    def flush_done(self, flushed, qid, passes):
        func = qid // CLASSES
        if func in flushed:
            flushed[func].add(qid)
            if passes is not None and qid % CLASSES == CLASSES - 1:
                passes[func] += 1

    def check_done(self, func, cycle, active_set):
        if func not in self.active:
            self.errors.append(f"cycle {cycle}: done of {func}, which is not in FLR")
            return
        if func not in active_set:
            self.errors.append(f"cycle {cycle}: done of {func} with its active bit low")
        if self.sweep_end.get(func) is None:
            self.errors.append(f"cycle {cycle}: {func} done before its sweep ended")
        # The accounts are read two cycles before the done
        if self.zero_since[func] > cycle - 2:
            self.errors.append(f"cycle {cycle}: {func} done with accounts not zero")
        want = set(range(func * CLASSES, (func + 1) * CLASSES))
        if self.rx_flushed[func] != want or self.tx_flushed[func] != want:
            self.errors.append(f"cycle {cycle}: {func} done before every queue was flushed")
        # A context answers a cycle after it sees the frame, and the answer is read
        # with the accounts
        if self.clear_since[func] > cycle - 3:
            self.errors.append(f"cycle {cycle}: {func} done with a started frame in flight")
        ready_at = max(self.sweep_end.get(func, cycle), self.zero_since[func],
                       self.clear_since[func])
        self.completed.append((func, self.starts[func], cycle, ready_at))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()
        assert not self.errors, "\n".join(self.errors[:10])

    async def run_until_idle(self, limit):
        for _ in range(limit):
            await self.step()
            if not self.active and not self.requests:
                break
        assert not self.errors, "\n".join(self.errors[:10])
        assert not self.active, f"FLRs of {sorted(self.active)} never completed"

    def check_latency(self, bound):
        """Every FLR completed within bound cycles of the later of its sweep end and
        the first cycle from which its accounts stayed zero."""
        for func, start, done, ready_at in self.completed:
            assert done - ready_at <= bound, (
                f"FLR of {func} done {done - ready_at} cycles after it could complete")


@cocotb.test()
async def test_idle_flr(dut):
    """One FLR with no traffic: sweep, one flush pass, completion."""
    bench = Bench(dut, 1)
    await bench.reset(first=True)
    bench.requests = [3]
    await bench.run_until_idle(3 * SWEEP_CYCLES)
    func, start, done, _ = bench.completed[0]
    assert func == 3 and bench.sweeps == [3]
    # One pass at the start and one after the sweep
    assert bench.rx_passes[3] == 2, f"{bench.rx_passes[3]} flush passes with nothing held"
    dut._log.info("idle FLR took %d cycles with a sweep of %d", done - start, SWEEP_CYCLES)
    assert done - start <= SWEEP_CYCLES + PASS_BOUND
    bench.check_latency(PASS_BOUND)


@cocotb.test()
async def test_two_flrs(dut):
    """Three FLRs at once, sweeps serialized and each function flushed and completed."""
    bench = Bench(dut, 2)
    await bench.reset(first=True)
    bench.sweep_cycles = 300
    bench.requests = [1, FUNCTIONS - 1]
    await bench.run(40)
    bench.requests = [20]
    await bench.run_until_idle(10 * SWEEP_CYCLES)
    assert sorted(bench.sweeps) == [1, 20, FUNCTIONS - 1]
    assert sorted(f for f, *_ in bench.completed) == [1, 20, FUNCTIONS - 1]
    bench.check_latency(PASS_BOUND)


@cocotb.test()
async def test_watchdog_turns(dut):
    """The watchdog asks for a flush whenever it can while FLRs run, and both get
    their flushes and only their own dones."""
    bench = Bench(dut, 3)
    await bench.reset(first=True)
    bench.sweep_cycles = 200
    bench.wd_p = 1.0
    bench.requests = [0, 7, 15, 33]
    await bench.run_until_idle(20 * SWEEP_CYCLES)
    taken_before = bench.wd_taken
    assert taken_before > 50, f"the watchdog got only {taken_before} flushes"
    bench.check_latency(PASS_BOUND)
    await bench.run(200)
    assert bench.wd_dones >= taken_before
    dut._log.info("watchdog flushes %d, FLRs %d", bench.wd_taken, len(bench.completed))


@cocotb.test()
async def test_accounts_gate(dut):
    """Completion waits for every RX and TX account of the function, and its queues
    are flushed again at intervals until then."""
    bench = Bench(dut, 4)
    await bench.reset(first=True)
    bench.sweep_cycles = 100
    func = 9
    bench.set_account(0, func, 2)
    bench.set_account(3, func, 5)
    bench.set_account(2, func + 1, 7)  # another function's account is not looked at
    bench.requests = [func]
    await bench.run(3000)
    assert not bench.completed, "FLR completed with accounts not zero"
    passes = bench.rx_passes[func]
    assert passes >= 3000 // (RETRY + PASS_BOUND), f"only {passes} flush passes in 3,000 cycles"
    for kind in range(len(ACCOUNTS)):
        bench.set_account(kind, func, 0)
        bench.set_account(kind, func, 1)
        await bench.run(RETRY + PASS_BOUND)
        assert bench.zero_since[func] > bench.cycle, "the account was not driven"
        assert not bench.completed, f"FLR completed with {ACCOUNTS[kind]} not zero"
        bench.set_account(kind, func, 0)
    await bench.run_until_idle(RETRY + 2 * PASS_BOUND)
    bench.check_latency(RETRY + PASS_BOUND)


@cocotb.test()
async def test_unsent_grant_gate(dut):
    """A TX grant of the function decided before its FLR and still waiting at a port
    scheduler for a grant slot holds completion until the queue manager takes it, and
    such a grant of another function holds nothing."""
    bench = Bench(dut, 10)
    await bench.reset(first=True)
    bench.sweep_cycles = 100
    func = 17
    other = 18
    bench.set_account(UNSENT, func, 1)
    bench.set_account(UNSENT, other, 1)
    bench.requests = [func]
    await bench.run(3000)
    assert not bench.completed, "FLR completed with a TX grant of the function unsent"
    bench.set_account(UNSENT, func, 0)
    await bench.run_until_idle(RETRY + 2 * PASS_BOUND)
    assert [f for f, *_ in bench.completed] == [func]
    bench.check_latency(RETRY + PASS_BOUND)


@cocotb.test()
async def test_inflight_gate(dut):
    """A started frame of the function in flight on either host holds completion, also
    when one frame ends in the cycle another starts, and frames of other functions
    hold nothing."""
    bench = Bench(dut, 8)
    await bench.reset(first=True)
    bench.sweep_cycles = 100
    func = 9
    other = 10
    bench.inflight[1].append(func)
    bench.inflight[0].append(other)
    bench.requests = [func]
    await bench.run(3000)
    assert not bench.completed, "FLR completed with a started frame in flight"
    passes = bench.rx_passes[func]
    assert passes >= 3000 // (RETRY + PASS_BOUND), f"only {passes} flush passes in 3,000 cycles"

    # A frame ends on host 1 as another starts on host 0, and then a second one
    # starts on host 0 behind it before the first ends
    bench.inflight[1].remove(func)
    bench.inflight[0].append(func)
    await bench.run(RETRY + PASS_BOUND)
    bench.inflight[0].append(func)
    await bench.run(7)
    bench.inflight[0].remove(func)
    await bench.run(RETRY + PASS_BOUND)
    assert not bench.completed, "FLR completed with a started frame in flight"

    # The function's last frame ends while the other function's frame stays
    bench.inflight[0].remove(func)
    await bench.run_until_idle(RETRY + 2 * PASS_BOUND)
    assert [f for f, *_ in bench.completed] == [func]
    bench.check_latency(RETRY + PASS_BOUND)

    # The other function's own FLR waits for its frame
    bench.requests = [other]
    await bench.run(1000)
    assert len(bench.completed) == 1, "FLR completed with a started frame in flight"
    bench.inflight[0].remove(other)
    await bench.run_until_idle(RETRY + 2 * PASS_BOUND)
    assert [f for f, *_ in bench.completed] == [func, other]
    bench.check_latency(RETRY + PASS_BOUND)


@cocotb.test()
async def test_flush_windows(dut):
    """The watchdog asks for a flush in every cycle it can while three FLRs run, the queue
    manager refuses each offer as often in a row as it may and holds each flush up to 40
    cycles. Each watchdog flush is taken within two offer windows of free port and one FLR
    flush after its first offer, a refused offer keeps its window, and the FLRs complete."""
    bench = Bench(dut, 9)
    await bench.reset(first=True)
    bench.sweep_cycles = 200
    bench.rx.ready_p = 0.0
    bench.rx.max_delay = 40
    bench.wd_p = 1.0
    bench.requests = [9, 10, 11]
    windows = []
    offered = None
    for _ in range(20 * SWEEP_CYCLES):
        await bench.step()
        valid = int(dut.rx_flush_valid.value)
        qid = int(dut.rx_flush_qid.value)
        # An offer counts from the first cycle with no flush running
        if not valid:
            offered = None
        elif offered is not None and offered[0] == qid:
            offered[1] += int(bench.rx_free)
        else:
            offered = [qid, int(bench.rx_free)]
        if valid and int(dut.rx_flush_ready.value):
            windows.append(offered)
            offered = None
        if not bench.active and not bench.requests:
            break
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert not bench.active, f"FLRs of {sorted(bench.active)} never completed"
    assert bench.wd_taken > 20, f"the watchdog got only {bench.wd_taken} flushes"
    # Each offer is taken after the refusals the queue manager may make, so no offer
    # is broken off before its take
    short = [w for w in windows if w[1] != OFFER_WINDOW]
    assert len(windows) > 40, f"only {len(windows)} RX flushes taken"
    assert not short, f"offers broken off before the queue manager took them: {short[:5]}"
    dut._log.info("watchdog flushes %d, worst wait %d free cycles and %d FLR flushes",
                  bench.wd_taken, *bench.wd_worst)


@cocotb.test()
async def test_flush_turns(dut):
    """An FLR flush F1 runs when the watchdog asks for a flush. F1 ends without yielding, the
    queue manager refuses every offer for a whole take bound (OFFER_WINDOW cycles) from the
    cycle of F1's done, and the FLR's next queue F2 is ready behind. The watchdog owned no
    flush since F1, so it is taken next, and it waits for F1 only."""
    func = 8
    bench = Bench(dut, 13)
    await bench.reset(first=True)
    bench.sweep_cycles = 200
    bench.rx.ready_p = 1.0
    bench.rx.max_delay = 30
    bench.requests = [func]
    for _ in range(2):
        # an FLR flush with another queue of the pass behind it and some cycles left
        for _ in range(2 * SWEEP_CYCLES):
            rx = bench.rx
            if (rx.busy and not rx.owner_wd and rx.done_at is not None
                    and rx.done_at > bench.cycle + 4 and rx.qid % CLASSES < CLASSES - 1):
                break
            await bench.run(1)
        else:
            raise AssertionError("setup: no FLR flush with a queue behind it")
        # F1 runs: the watchdog asks, and every offer from F1's done is refused for a window
        f1 = bench.rx.qid
        done_at = bench.rx.done_at
        bench.rx.refuse = (done_at, done_at + OFFER_WINDOW - 1)
        taken = bench.wd_taken
        bench.wd_valid = True
        bench.wd_qid = (func + 1) * CLASSES
        mark = bench.cycle  # F1 was taken in this cycle or before
        while bench.wd_taken == taken:
            await bench.run(1)
        between = [q for c, q, wd in bench.takes if c > mark and not wd]
        assert not between, (f"FLR flush of queue {between[0]} taken after F1 of queue {f1} "
                             "while the watchdog waited")
        dut._log.info("watchdog taken %d cycles after F1's done, behind F1 only",
                      bench.cycle - done_at)
        bench.rx.refuse = None
        await bench.run(60)
    await bench.run_until_idle(4 * SWEEP_CYCLES)
    assert [f for f, *_ in bench.completed] == [func]


async def _first_pass_offers(dut, seed, wd_first, wd_at, first):
    """Start an FLR of function 3 on an idle port, after a watchdog flush when wd_first
    is set, and raise a watchdog flush of queue 101 in cycle wd_at. The queue manager
    takes each offer only at its take bound. Returns the cycle in which the pass asks
    for its second pass when wd_first is clear, or its first one otherwise."""
    bench = Bench(dut, seed)
    await bench.reset(first=first)
    bench.rx.ready_p = 0.0
    bench.rx.max_delay = 1
    if wd_first:
        bench.wd_valid = True
        bench.wd_qid = 100
        while bench.wd_dones == 0:
            await bench.step()
        await bench.run(10)
    else:
        bench.sweep_cycles = 200
    bench.requests = [3]
    mark = bench.cycle + (0 if wd_first else 60)
    asked = None
    idle = True
    offers = []  # (cycle, queue) of every offer on the free port
    for _ in range(3000):
        if bench.cycle + 1 == wd_at:
            bench.wd_valid = True
            bench.wd_qid = 101
        await bench.step()
        valid = int(dut.rx_flush_valid.value)
        if valid and idle and asked is None and bench.cycle > mark:
            asked = bench.cycle
        idle = not valid and bench.rx_free
        if valid and bench.rx_free:
            offers.append((bench.cycle, int(dut.rx_flush_qid.value)))
        if bench.cycle > 60 and not bench.active and not bench.requests:
            break
    return bench, asked, offers


@cocotb.test()
async def test_watchdog_before_later_pass(dut):
    """The watchdog owned the last flush and asks on a free port with nothing on offer.
    An FLR pass asks in the next cycle, and the queue manager takes each offer only at
    its take bound. The watchdog asked first, so it is taken first, within its bound
    of free-port cycles, and the pass is taken after it."""
    _, asked, _ = await _first_pass_offers(dut, 77, True, None, True)
    bench, _, _ = await _first_pass_offers(dut, 77, True, asked - 1, False)
    assert not bench.errors, "\n".join(bench.errors[:10])
    after = [(c, q, wd) for c, q, wd in bench.takes if c >= asked - 1]
    dut._log.info("watchdog asks in %d and the pass in %d, takes %s", asked - 1, asked,
                  after[:3])
    assert [q for _, q, _ in after[:2]] == [101, 3 * CLASSES], (
        f"the pass went ahead of the watchdog: {after[:2]}")
    wait = bench.wd_waits[-1][0] - 1  # free-port cycles before the take
    assert wait <= 2 * OFFER_WINDOW - 1, f"the watchdog waited {wait} free cycles"
    assert [f for f, *_ in bench.completed] == [3]


@cocotb.test()
async def test_same_cycle_requests(dut):
    """An FLR pass owned the last flush, and its next pass and the watchdog ask in the
    same cycle on a free port with nothing on offer. The watchdog takes part in the turn
    only from the cycle after it asks, so the pass is offered alone in that cycle, its
    offer stays with its queue unchanged until it is taken, and the watchdog is taken
    next, within its bound."""
    _, asked, _ = await _first_pass_offers(dut, 78, False, None, True)
    bench, _, offers = await _first_pass_offers(dut, 78, False, asked, False)
    assert not bench.errors, "\n".join(bench.errors[:10])
    after = [(c, q, wd) for c, q, wd in bench.takes if c >= asked]
    dut._log.info("both ask in %d, takes %s", asked, after[:3])
    pass_qid = 3 * CLASSES
    assert [q for _, q, _ in after[:2]] == [pass_qid, 101], f"takes {after[:2]}"
    held = [q for c, q in offers if asked <= c <= after[0][0]]
    assert held == [pass_qid] * (after[0][0] - asked + 1), f"offers {held}"
    wait = bench.wd_waits[-1][0] - 1  # free-port cycles before the take
    assert wait <= 2 * OFFER_WINDOW - 1, f"the watchdog waited {wait} free cycles"
    assert [f for f, *_ in bench.completed] == [3]


@cocotb.test()
async def test_watchdog_behind_jumbo_flush(dut):
    """An FLR pass flushes a queue of 40 jumbo frames, one PD every 72 cycles, when the
    watchdog asks for a flush of another function's queue. The watchdog is taken within
    two offer windows of free port and YIELD_MAX cycles behind the FLR flush, the FLR
    queue is offered again after the watchdog's take and goes on from where it stopped,
    and the FLR completes with every PD of the queue flushed."""
    func = 6
    jumbo_qid = func * CLASSES + 1
    frames = 40
    bench = Bench(dut, 12)
    await bench.reset(first=True)
    bench.sweep_cycles = 200
    bench.rx.ready_p = 1.0
    bench.rx.pds = {q: 0 for q in range(QUEUES)}
    bench.rx.pds[jumbo_qid] = frames
    bench.requests = [func]
    while not (bench.rx.busy and bench.rx.qid == jumbo_qid):
        await bench.run(1)
    await bench.run(500)
    assert bench.rx.pds[jumbo_qid] < frames, "the FLR flush committed no PD"
    waits = []
    for wd_qid in (3, 50, 77):
        taken = bench.wd_taken
        bench.wd_valid = True
        bench.wd_qid = wd_qid
        while bench.wd_taken == taken:
            await bench.run(1)
        waits.append(bench.wd_waits[-1])
        await bench.run(300)
    await bench.run_until_idle(frames * MAX_FRAME_CELLS + 4 * SWEEP_CYCLES)
    dut._log.info("watchdog waits behind a 40-frame jumbo flush (free, busy cycles): %s, "
                  "yields %d", waits, len(bench.yields))
    for free, busy in waits:
        assert free <= 2 * OFFER_WINDOW - 1 and busy <= YIELD_MAX, (
            f"watchdog waited {free} free cycles and {busy} behind the FLR flush")
    assert len(bench.yields) == 3 and all(q == jumbo_qid for q, _ in bench.yields)
    assert bench.rx.pds[jumbo_qid] == 0, f"{bench.rx.pds[jumbo_qid]} PDs left unflushed"
    assert [f for f, *_ in bench.completed] == [func]


@cocotb.test()
async def test_copy_dequeue_window(dut):
    """A replicated HEADROOM copy of the function holds no account, so between the queue
    manager's dequeue and its push into a read context nothing shows it. The copy is
    dequeued in the cycle of the FLR start, the latest a grant of the function can still
    take one, and reaches its context W cycles later, with every account zero and the
    replication sweep as short as it can be (rep_entries cycles). For every W up to
    rep_entries the FLR completes only after the copy has reached its context and been
    discarded, so the window would have to outlast the sweep to open a hole."""
    func = 5
    host = 1
    bench = Bench(dut, 11)
    await bench.reset(first=True)
    bench.sweep_cycles = REP_ENTRIES
    bench.requests = [func]
    await bench.run_until_idle(4 * SWEEP_CYCLES)
    _, start, done, _ = bench.completed[0]
    earliest = done - start
    dut._log.info("with no copy the FLR completes %d cycles after its start", earliest)
    assert earliest > REP_ENTRIES, f"FLR done {earliest} cycles after its start"
    for window in (1, 3, 40, REP_ENTRIES // 2, REP_ENTRIES - 1, REP_ENTRIES):
        await bench.reset()
        bench.sweep_cycles = REP_ENTRIES
        bench.requests = [func]
        while func not in bench.starts:
            await bench.run(1)
        start = bench.starts[func]
        await bench.run(window)
        bench.inflight[host].append(func)
        handed = bench.cycle
        await bench.run(20)
        bench.inflight[host].remove(func)
        await bench.run_until_idle(4 * SWEEP_CYCLES)
        done = bench.completed[0][2]
        assert handed - start == window
        assert done > handed + 20, (
            f"FLR done at {done}, {done - start} cycles after its start, and the copy dequeued "
            f"at the start reached its context at {handed} and was discarded 20 cycles later")


@cocotb.test()
async def test_sweep_gate(dut):
    """With its accounts zero, an FLR still waits for its replication sweep."""
    bench = Bench(dut, 5)
    await bench.reset(first=True)
    bench.sweep_cycles = 4000
    bench.requests = [12]
    await bench.run(3900)
    assert not bench.completed, "FLR completed before its sweep"
    await bench.run_until_idle(1000)
    bench.check_latency(PASS_BOUND)


@cocotb.test()
async def test_random(dut):
    """Random FLRs, accounts, watchdog flushes and flush port timing."""
    bench = Bench(dut, 6)
    await bench.reset(first=True)
    rng = bench.rng
    bench.sweep_cycles = 150
    bench.wd_p = 0.3
    for block in range(60):
        if rng.random() < 0.6:
            bench.requests.append(rng.randrange(FUNCTIONS))
        for _ in range(rng.randint(0, 3)):
            kind = rng.randrange(len(ACCOUNTS))
            value = rng.choice([0, 0, 1, 100, 0xFFFF]) & ((1 << WIDTHS[kind]) - 1)
            bench.set_account(kind, rng.randrange(FUNCTIONS), value)
        await bench.run(rng.randint(20, 400))
    for kind in range(len(ACCOUNTS)):
        for f in range(FUNCTIONS):
            bench.set_account(kind, f, 0)
    await bench.run_until_idle(40 * SWEEP_CYCLES)
    assert len(bench.completed) > 20, f"only {len(bench.completed)} FLRs completed"
    bench.check_latency(RETRY + FUNCTIONS * PASS_BOUND)
    dut._log.info("%d FLRs, %d watchdog flushes", len(bench.completed), bench.wd_taken)


@cocotb.test()
async def test_reset_mid_flr(dut):
    """A reset with FLRs, a sweep and flushes in progress clears every function,
    and an FLR started in the first cycle after the reset completes."""
    bench = Bench(dut, 7)
    await bench.reset(first=True)
    bench.sweep_cycles = 300
    bench.wd_p = 0.5
    bench.requests = [2, 4, 6]
    bench.set_account(3, 4, 10)
    await bench.run(150)
    assert len(bench.active) == 3
    await bench.reset()
    bench.sweep_cycles = 300
    bench.requests = [4]
    await bench.run_until_idle(2000)
    assert [f for f, *_ in bench.completed] == [4]
    bench.check_latency(PASS_BOUND)


@cocotb.test()
async def test_no_feedthrough(dut):
    """Every output is driven from flops: in each cycle of FLRs with watchdog flushes,
    yields and random port timing, driving every input to random values before the
    clock edge changes no output."""
    bench = Bench(dut, 14)
    await bench.reset(first=True)
    bench.sweep_cycles = 150
    bench.wd_p = 0.3
    bench.rx.pds = {q: bench.rng.choice([0, 0, 2]) for q in range(QUEUES)}
    bench.rx.pd_cycles = 5
    bench.probe = True
    bench.requests = [2, 9, 20, 33]
    for cycle in range(20 * SWEEP_CYCLES):
        if cycle == 600:
            bench.set_account(0, 9, 3)
            bench.inflight[1].append(20)
        if cycle == 1200:
            bench.set_account(0, 9, 0)
            bench.inflight[1].remove(20)
        await bench.step()
        assert not bench.feedthroughs, (
            f"cycle {bench.cycle}: outputs that follow an input: {sorted(bench.feedthroughs)}")
        if cycle > 1200 and not bench.active and not bench.requests:
            break
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert not bench.active, f"FLRs of {sorted(bench.active)} never completed"
    assert bench.wd_taken > 5 and bench.yields, "setup: no watchdog flush or yield"
