"""Transmit ingress checks, with the outstanding fetches, cell buffer and queue manager
played by the testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

FUNCTIONS = 34
CLASSES = 4
ALL_KEEP = (1 << 128) - 1


def cells(length):
    return (length + 127) // 128


def last_keep(length):
    return (1 << ((length - 1) % 128 + 1)) - 1


class Case:
    """One fetch and the frame sent for it, with the outcome the rules give."""

    def __init__(self, fid, func, tclass, port, length, beats, keeps, user):
        self.fid = fid
        self.func = func
        self.tclass = tclass
        self.port = port
        self.length = length
        self.beats = beats
        self.keeps = keeps
        self.user = user
        self.n = cells(length)
        fault = user or beats != self.n
        for i, k in enumerate(keeps):
            if i < beats - 1 and k != ALL_KEEP:
                fault = True
            if i == beats - 1 and k != last_keep(length):
                fault = True
        self.fault = fault
        self.written = min(beats, self.n)
        self.void = False  # never sent to the DMA engine, so no beats come


def make_case(rng, fid):
    length = rng.choice([60, 64, 128, 129, 300, 1500, 9216, rng.randint(60, 9216)])
    n = cells(length)
    kind = rng.choice(["good"] * 6 + ["long", "short", "keep", "user", "late_user"])
    beats = n
    if kind == "long":
        beats = n + rng.randint(1, 3)
    if kind == "short" and n > 1:
        beats = rng.randint(1, n - 1)
    keeps = [ALL_KEEP] * (beats - 1) + [last_keep(length)]
    if kind == "keep":
        keeps[rng.randrange(beats)] ^= 1 << rng.randrange(128)
    case = Case(fid, rng.randrange(FUNCTIONS), rng.randrange(CLASSES), 0, length, beats, keeps,
                kind == "user")
    # tuser on a beat other than the last is not sampled
    case.early_user = kind == "late_user" and beats > 1
    return case


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.next_cell = 0
        self.flr = set()
        self.reset_seen()

    def reset_seen(self):
        self.writes, self.enqs, self.rcls, self.rets = [], [], [], []
        self.drops, self.toks, self.errs = [], [], []

    async def reset(self, first=False):
        dut = self.dut
        dut.rst_n.value = 0
        if first:
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("init_done", "ofs_valid", "ofs_func", "ofs_class", "ofs_port", "ofs_len",
                     "s_txd_tdata", "s_txd_tkeep", "s_txd_tlast", "s_txd_tuser", "s_txd_tvalid",
                     "wr_ready", "wr_ptr", "rcl_in_ready", "enq_ready", "fc_beat_valid", "fc_sop",
                     "fc_last", "fc_keep", "fc_user", "fc_ncells", "fc_last_keep", "flr",
                     "ofs_void"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_txd_tready.value) == 0, "tready during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_txd_tready.value) == 0, "tready before init_done"
        await FallingEdge(dut.clk)
        dut.init_done.value = 1
        dut.flr.value = sum(1 << f for f in self.flr)

    async def run(self, cases, stop_after=None, ofs_p=0.9, beat_p=0.9, ready_p=0.8):
        """Send the cases, and stop early after stop_after cycles (for a reset)."""
        dut = self.dut
        rng = self.rng
        beats = deque((c, i) for c in cases if not c.void for i in range(c.beats))
        fetches = deque(cases)
        presenting = False
        offering = False
        idle = 0
        cycle = 0
        while idle < 100:
            await FallingEdge(dut.clk)
            cycle += 1
            if stop_after is not None and cycle >= stop_after:
                return
            beat = beats[0] if beats and (presenting or rng.random() < beat_p) else None
            presenting = beat is not None
            dut.s_txd_tvalid.value = int(presenting)
            if beat:
                c, i = beat
                dut.s_txd_tdata.value = (c.fid << 8) | i
                dut.s_txd_tkeep.value = c.keeps[i]
                dut.s_txd_tlast.value = int(i == c.beats - 1)
                dut.s_txd_tuser.value = int((c.user and i == c.beats - 1) or
                                            (c.early_user and i == 0))
            fetch = fetches[0] if fetches and (offering or rng.random() < ofs_p) else None
            offering = fetch is not None
            dut.ofs_valid.value = int(offering)
            if fetch:
                dut.ofs_func.value = fetch.func
                dut.ofs_class.value = fetch.tclass
                dut.ofs_port.value = fetch.port
                dut.ofs_len.value = fetch.length
            dut.ofs_void.value = int(fetch is not None and fetch.void)
            dut.wr_ready.value = int(rng.random() < ready_p)
            dut.wr_ptr.value = self.next_cell
            dut.rcl_in_ready.value = int(rng.random() < 0.5)
            dut.enq_ready.value = int(rng.random() < 0.6)
            await ReadOnly()
            busy = False
            if beat and int(dut.s_txd_tready.value):
                beats.popleft()
                presenting = False
                busy = True
            if fetch and int(dut.ofs_ready.value):
                fetches.popleft()
                offering = False
            if int(dut.wr_valid.value) and int(dut.wr_ready.value):
                self.writes.append((self.next_cell, int(dut.wr_sop.value), int(dut.wr_word.value)))
                self.next_cell = (self.next_cell + 1) % 2048
                busy = True
            if int(dut.enq_valid.value) and int(dut.enq_ready.value):
                self.enqs.append((int(dut.enq_qid.value), int(dut.enq_head.value),
                                  int(dut.enq_len.value), int(dut.enq_port.value),
                                  int(dut.enq_copies.value)))
            if int(dut.rcl_in_valid.value) and int(dut.rcl_in_ready.value):
                self.rcls.append((int(dut.rcl_head.value), int(dut.rcl_ncells.value)))
            if int(dut.rsv_ret_valid.value):
                self.rets.append(int(dut.rsv_ret_cells.value))
            if int(dut.drop_valid.value):
                self.drops.append((int(dut.drop_func.value), int(dut.drop_class.value),
                                   int(dut.drop_port.value), int(dut.drop_cells.value)))
            if int(dut.tok_drop_valid.value):
                self.toks.append((int(dut.tok_drop_func.value), int(dut.tok_drop_len.value)))
            if int(dut.err_valid.value):
                self.errs.append((int(dut.err_func.value), int(dut.err_class.value)))
            pending = int(dut.enq_valid.value) or int(dut.rcl_in_valid.value)
            idle = 0 if (busy or beats or pending) else idle + 1
        assert not fetches, f"{len(fetches)} fetches never taken"

    def check(self, cases, first_cell=0):
        want_writes, want_enqs, want_rcls, want_rets = [], [], [], []
        want_drops, want_toks, want_errs = [], [], []
        cell = first_cell
        for c in cases:
            if c.void:
                want_rets.append(c.n)
                want_drops.append((c.func, c.tclass, c.port, c.n))
                want_toks.append((c.func, c.length))
                continue
            head = cell
            for i in range(c.written):
                want_writes.append((cell, int(i == 0), (c.fid << 8) | i))
                cell = (cell + 1) % 2048
            if c.fault or c.func in self.flr:
                want_rcls.append((head, c.written))
                if c.n > c.written:
                    want_rets.append(c.n - c.written)
                want_drops.append((c.func, c.tclass, c.port, c.n))
                want_toks.append((c.func, c.length))
                if c.fault:
                    want_errs.append((c.func, c.tclass))
            else:
                want_enqs.append((c.func * CLASSES + c.tclass, head, c.length, c.port, 1))
        assert self.writes == want_writes, "cell writes differ"
        assert self.enqs == want_enqs, "enqueues differ"
        assert self.rcls == want_rcls, "reclaimed chains differ"
        assert self.rets == want_rets, "returned reservations differ"
        assert self.drops == want_drops, "account releases differ"
        assert self.toks == want_toks, "token drops differ"
        assert self.errs == want_errs, "TX errors differ"


@cocotb.test()
async def test_fetched_frames(dut):
    """Good, long, short, tkeep and tuser frames against their fetches."""
    rng = random.Random(31)
    cases = [make_case(rng, i) for i in range(400)]
    bench = Bench(dut, rng)
    await bench.reset(first=True)
    await bench.run(cases)
    bench.check(cases)
    dut._log.info("%d frames, %d enqueued, %d dropped", len(cases), len(bench.enqs),
                  len(bench.drops))


@cocotb.test()
async def test_back_to_back(dut):
    """Frames at one beat per cycle with every handshake ready."""
    rng = random.Random(32)
    cases = [make_case(rng, i) for i in range(200)]
    bench = Bench(dut, rng)
    await bench.reset(first=True)
    await bench.run(cases, ofs_p=1.0, beat_p=1.0, ready_p=1.0)
    bench.check(cases)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A reset in mid-frame leaves nothing behind, and a frame right after it goes through."""
    rng = random.Random(33)
    bench = Bench(dut, rng)
    await bench.reset(first=True)
    await bench.run([make_case(rng, i) for i in range(20)], stop_after=150)
    await bench.reset()
    bench.reset_seen()
    cases = [make_case(rng, 100 + i) for i in range(30)]
    first = bench.next_cell
    await bench.run(cases, ofs_p=1.0, beat_p=1.0)
    bench.check(cases, first_cell=first)


@cocotb.test()
async def test_frame_check_after_reset(dut):
    """The shared frame check starts clean after a reset, even when the reset cut a
    frame whose earlier beats failed."""
    rng = random.Random(34)
    bench = Bench(dut, rng)
    await bench.reset(first=True)

    async def beat(sop, last, keep, ncells, length):
        await FallingEdge(dut.clk)
        dut.fc_beat_valid.value = 1
        dut.fc_sop.value = sop
        dut.fc_last.value = last
        dut.fc_keep.value = keep
        dut.fc_user.value = 0
        dut.fc_ncells.value = ncells
        dut.fc_last_keep.value = last_keep(length)
        await ReadOnly()
        return int(dut.fc_write.value), int(dut.fc_drop.value)

    # A first beat with a tkeep fault, then a reset in mid-frame
    await beat(1, 0, ALL_KEEP >> 1, 2, 200)
    await FallingEdge(dut.clk)
    dut.fc_beat_valid.value = 0
    await bench.reset()
    # The next beat is taken as the frame's first and only beat
    write, drop = await beat(0, 1, last_keep(100), 1, 100)
    assert (write, drop) == (1, 0), f"first beat after reset gives write {write}, drop {drop}"
    # A good two-beat frame and one with a tkeep fault on its first beat
    assert await beat(1, 0, ALL_KEEP, 2, 200) == (1, 1)
    assert await beat(0, 1, last_keep(200), 2, 200) == (1, 0)
    assert await beat(1, 0, ALL_KEEP >> 3, 2, 200) == (1, 1)
    assert await beat(0, 1, last_keep(200), 2, 200) == (1, 1)


@cocotb.test()
async def test_flr_drop(dut):
    """Frames of functions in FLR are taken, written and dropped with their reservation
    released, and only faulty frames count as errors."""
    rng = random.Random(35)
    cases = [make_case(rng, i) for i in range(300)]
    bench = Bench(dut, rng)
    bench.flr = set(rng.sample(range(FUNCTIONS), FUNCTIONS // 3))
    await bench.reset(first=True)
    await bench.run(cases)
    bench.check(cases)
    hit = sum(1 for c in cases if c.func in bench.flr and not c.fault)
    assert hit > 0, "no good frame of a function in FLR was sent"
    dut._log.info("%d good frames of functions in FLR dropped", hit)


@cocotb.test()
async def test_void_fetches(dut):
    """Fetches marked void take no data and release their whole reservation, in order
    with the frames around them."""
    rng = random.Random(36)
    cases = [make_case(rng, i) for i in range(300)]
    for c in cases:
        c.void = rng.random() < 0.25
    bench = Bench(dut, rng)
    await bench.reset(first=True)
    await bench.run(cases)
    bench.check(cases)
    assert sum(c.void for c in cases) > 20
