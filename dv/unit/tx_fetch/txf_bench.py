"""Cycle loop around the fetch scheduler and TX accounts, with the DMA engine, TX
ingress, read engine and cell buffer played by the testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from txf_model import DB_ENTRIES, Accounts, Doorbells, TxConfig, cells

FUNCTIONS = 34
CLASSES = 4
PORTS = 2
TX_CELLS = 2048
QUEUES = FUNCTIONS * CLASSES
CNT_W = 16
QUEUE_MASK = (1 << 12) - 1

FIELD_PORT, FIELD_QUOTA, FIELD_SHIFT, FIELD_PC_CAP, FIELD_RATE = 0, 1, 2, 3, 4


def unpack(word, count, width=CNT_W):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = TxConfig(FUNCTIONS, CLASSES, PORTS, TX_CELLS)
        self.doorbells = Doorbells(self.cfg)
        self.view = Accounts(self.cfg)  # what the scheduler must decide against
        self.lagged = Accounts(self.cfg)  # what the account outputs show
        self.t = 0
        self.credits = [DB_ENTRIES] * QUEUES
        self.expected_ret = [0] * 4096
        self.returned = [0] * 4096
        self.enable = (1 << FUNCTIONS) - 1
        self.stop = 0
        self.fetch_ok = (1 << FUNCTIONS) - 1
        self.fetch_ready_p = 1.0
        self.ofs_ready_p = 1.0
        self.release_delay = lambda: 20
        self.release_gap = 0  # cycles between releases on the read side
        self.release_budget = None  # read-side releases still allowed, None for no limit
        self.release_hold = set()  # (function, class) whose frames are not released
        self.drop_p = 0.0
        self.cb_total = TX_CELLS
        self.cb_free = TX_CELLS
        self.source = None  # callable giving (func, class, len, credit) or None
        self.presenting = None
        self.source_idle = 0  # cycles in which no queue held a credit
        self.handle = 0
        self.expect_fetch = deque()
        self.expect_ofs = deque()
        self.voided = set()  # handles of commands dropped before they were offered
        self.offered = None  # command offered and not taken in the last cycle
        self.void_seen = 0
        self.fetch_funcs = []
        self.releases = deque()  # (due, func, class, port, n)
        self.next_release = 0
        self.pending_apply = deque()  # (cycle, func, class, port, delta) for view and lagged
        self.issues = []  # (cycle, func, class, port, n)
        self.doorbells_taken = []  # cycles
        self.fetches = []
        self.bad_sent = deque()  # (func, class) of bad doorbells in order
        self.errors = 0
        self.overflows = 0
        self.expected_overflows = 0
        self.cfg_writes = deque()
        self.rate = [0] * FUNCTIONS
        self.last_issue = {}
        self.token_period = 0  # cycles between refills of the token model, zero for none
        self.granted = [0] * FUNCTIONS  # token bytes granted by the model
        self.pulsed = [0] * FUNCTIONS  # bytes of fetched pulses seen
        self.decided = [0] * FUNCTIONS  # bytes of issued fetches
        self.ok_driven = self.fetch_ok
        # A reservation leaves in the cycle after its decision, so it is checked
        # against the inputs and configuration of the cycle before.
        self.ok_before = self.fetch_ok
        self.stop_driven = 0
        self.stop_before = 0
        self.enable_driven = self.enable
        self.enable_before = self.enable
        self.cfg_before = None
        self.db_taken = None  # doorbell taken in the last cycle, checked in this one
        self.stop_clear = set()  # functions stopped in this cycle
        self.check_accounts_every = 1
        self.probe = None  # coroutine run after the inputs are driven, before the sample
        self.failures = []

    # CONFIGURATION
    def set_port(self, func, port):
        self.cfg_writes.append((FIELD_PORT, func, port))

    def set_quota(self, func, quota):
        self.cfg_writes.append((FIELD_QUOTA, func, quota))

    def set_shift(self, tclass, shift):
        self.cfg_writes.append((FIELD_SHIFT, tclass, shift))

    def set_pc_cap(self, port, tclass, cap):
        self.cfg_writes.append((FIELD_PC_CAP, port * 8 + tclass, cap))

    def set_rate(self, func, rate):
        self.cfg_writes.append((FIELD_RATE, func, rate))

    def _apply_cfg(self, field, index, value):
        if field == FIELD_RATE:
            self.rate[index] = value
        elif field == FIELD_PORT:
            self.cfg.port[index] = value
        elif field == FIELD_QUOTA:
            self.cfg.quota[index] = value
        elif field == FIELD_SHIFT:
            self.cfg.cap_shift[index] = value
        else:
            self.cfg.pc_cap[index >> 3][index & 7] = value

    def default_config(self, quota=1024, pc_cap=None):
        cap = pc_cap if pc_cap is not None else TX_CELLS // (PORTS * CLASSES)
        for f in range(FUNCTIONS):
            self.set_port(f, f % PORTS)
            self.set_quota(f, quota)
        for c in range(CLASSES):
            self.set_shift(c, 0)
            for p in range(PORTS):
                self.set_pc_cap(p, c, cap)

    # RESET
    async def start(self, clock=True):
        dut = self.dut
        if not clock:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        if clock:
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("init_done", "cfg_we", "cfg_field", "cfg_index", "cfg_value", "cfg_commit",
                     "commit_req", "s_db_valid", "s_db_func", "s_db_class", "s_db_len",
                     "s_db_handle", "m_fetch_ready", "ofs_ready", "rel_valid", "rel_func",
                     "rel_class", "rel_port", "rel_cells", "drop_valid", "drop_func",
                     "drop_class", "drop_port", "drop_cells", "cb_avail"):
            getattr(dut, name).value = 0
        dut.func_enable.value = self.enable
        dut.func_stop.value = 0
        dut.fetch_ok.value = self.fetch_ok
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name in ("s_db_ready", "m_dbc_valid", "m_fetch_valid", "ofs_valid", "rsv_valid",
                         "err_valid", "db_ovf"):
                assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
            assert int(dut.pool_used.value) == 0, "accounts not cleared by reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(2):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_db_ready.value) == 0, "s_db_ready before init_done"
        # Configuration is written before traffic, one field per cycle.
        while self.cfg_writes:
            await self.cycle()
        await FallingEdge(self.dut.clk)
        dut.init_done.value = 1
        self.t_init = self.t
        await ReadOnly()
        assert int(dut.s_db_ready.value) == 0, "s_db_ready followed init_done in its own cycle"

    # ONE CYCLE
    async def cycle(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.t += 1
        t = self.t

        # Account changes the scheduler and the outputs can see from this cycle
        while self.pending_apply and self.pending_apply[0][0] <= t:
            _, target, func, tclass, port, delta = self.pending_apply.popleft()
            (self.view if target == "view" else self.lagged).move(func, tclass, port, delta)

        self.ok_before = self.ok_driven
        self.stop_before = self.stop_driven
        self.enable_before = self.enable_driven

        # Configuration write, effective from the next cycle
        if self.cfg_writes:
            field, index, value = self.cfg_writes.popleft()
            dut.cfg_we.value = 1
            dut.cfg_field.value = field
            dut.cfg_index.value = index
            dut.cfg_value.value = value
            dut.cfg_commit.value = 1
            self.cfg_pending = (field, index, value)
        else:
            dut.cfg_we.value = 0
            dut.cfg_commit.value = 0
            self.cfg_pending = None

        # Doorbell source
        if self.presenting is None and self.source is not None:
            self.presenting = self.source(self)
            self.source_idle += self.presenting is None
        if self.presenting is not None:
            func, tclass, length, _ = self.presenting
            dut.s_db_valid.value = 1
            dut.s_db_func.value = func
            dut.s_db_class.value = tclass
            dut.s_db_len.value = length
            dut.s_db_handle.value = self.handle
        else:
            dut.s_db_valid.value = 0

        dut.m_fetch_ready.value = int(rng.random() < self.fetch_ready_p)
        dut.ofs_ready.value = int(rng.random() < self.ofs_ready_p)
        dut.func_enable.value = self.enable
        dut.func_stop.value = self.stop
        self.stop_driven = self.stop
        self.enable_driven = self.enable
        if self.token_period:
            # Token model: a limited function may fetch while its credited bytes
            # cover every fetch it has been told about.
            for f in range(FUNCTIONS):
                if self.rate[f]:
                    if t % self.token_period == 0:
                        self.granted[f] += self.rate[f]
                    ok = self.granted[f] - self.pulsed[f] >= 0
                    self.fetch_ok = (self.fetch_ok & ~(1 << f)) | (int(ok) << f)
        self.ok_driven = self.fetch_ok
        dut.fetch_ok.value = self.fetch_ok
        dut.cb_avail.value = self.cb_free
        self.cb_driven = self.cb_free

        # Read-side releases, one per port and cycle
        dut.rel_valid.value = 0
        dut.drop_valid.value = 0
        used_rel = used_drop = False
        while not (used_rel and used_drop):
            k = self._next_release(t)
            if k is None:
                break
            _, func, tclass, port, n, via_drop = self.releases[k]
            if via_drop and not used_drop:
                prefix = "drop"
                used_drop = True
            elif (not via_drop and not used_rel and t >= self.next_release
                  and self.release_budget != 0):
                prefix = "rel"
                used_rel = True
                self.next_release = t + self.release_gap
                if self.release_budget is not None:
                    self.release_budget -= 1
            else:
                break
            del self.releases[k]
            getattr(dut, prefix + "_valid").value = 1
            getattr(dut, prefix + "_func").value = func
            getattr(dut, prefix + "_class").value = tclass
            getattr(dut, prefix + "_port").value = port
            getattr(dut, prefix + "_cells").value = n
            self.pending_apply.append((t + 2, "view", func, tclass, port, -n))
            self.pending_apply.append((t + 2, "lagged", func, tclass, port, -n))
            self.cb_free += n

        if self.probe is not None:
            await self.probe(self)
        await ReadOnly()
        self._sample()

    def _next_release(self, t):
        """Index of the first release that is due and whose queue is not held."""
        for k, (due, func, tclass, *_) in enumerate(self.releases):
            if due > t:
                return None
            if (func, tclass) not in self.release_hold:
                return k
        return None

    def _sample(self):
        dut = self.dut
        t = self.t

        # DOORBELL TAKEN
        # It is checked and queued in the next cycle, after the pops decided in
        # this one, against the enables of that cycle.
        db_checked = self.db_taken
        self.db_taken = None
        if self.presenting is not None and int(dut.s_db_ready.value):
            func, tclass, length, credit = self.presenting
            q = (func * CLASSES + tclass) & QUEUE_MASK
            if credit:
                self.credits[q] -= 1
            self.db_taken = (func, tclass, length, self.handle)
            self.doorbells_taken.append(t)
            self.handle = (self.handle + 1) & 0xFFFF
            self.presenting = None

        # ISSUE
        if int(dut.rsv_valid.value):
            func = int(dut.rsv_func.value)
            tclass = int(dut.rsv_class.value)
            port = int(dut.rsv_port.value)
            n = int(dut.rsv_cells.value)
            self._check(int(dut.cb_rsv_valid.value) == 1 and int(dut.cb_rsv_cells.value) == n,
                        "cell buffer reservation differs from the account reservation")
            self._check((self.ok_before >> func) & 1, f"issue for function {func} with fetch_ok low")
            self._check((self.enable_before >> func) & 1 and not (self.stop_before >> func) & 1,
                        f"issue for function {func} that is disabled or stopped")
            self._check(port == self.cfg.port[func], f"issue on port {port}, function bound to "
                        f"{self.cfg.port[func]}")
            misfit = self.view.misfits(func, tclass, port, n)
            self._check(not misfit, f"cycle {t}: issue {func}/{tclass} of {n} crosses {misfit}")
            self._check(n <= self.cb_driven, f"issue of {n} cells with {self.cb_driven} free")
            fifo = self.doorbells.fifo[self.cfg.queue(func, tclass)]
            self.decided_before = self.decided[func]
            if not fifo:
                self._check(False, f"issue for empty queue {func}/{tclass}")
            else:
                length, handle = self.doorbells.pop(func, tclass)
                self._check(cells(length) == n, f"issue of {n} cells for a {length}-byte doorbell")
                self.decided_before = self.decided[func]
                self.decided[func] += length
                self.expect_fetch.append((func, tclass, port, length, handle))
                self.expect_ofs.append((handle, func, tclass, port, n))
            self.expected_ret[self.cfg.queue(func, tclass)] += 1
            self.pending_apply.append((t + 1, "view", func, tclass, port, n))
            self.pending_apply.append((t + 2, "lagged", func, tclass, port, n))
            self.cb_free -= n
            if self.rate[func] and self.token_period:
                balance = self.granted[func] - self.decided_before
                self._check(balance >= 0, f"cycle {t}: limited function {func} fetched with "
                            f"{balance} bytes of tokens")
            if self.rate[func]:
                last = self.last_issue.get(func)
                gap = t - last if last is not None else None
                self._check(gap is None or gap >= 3, f"cycle {t}: limited function {func} "
                            f"fetched {gap} cycles after its previous fetch")
                self.last_issue[func] = t
            self.issues.append((t, func, tclass, port, n))
        else:
            self._check(int(dut.cb_rsv_valid.value) == 0, "cell buffer reservation without issue")

        # STOPS AND DOORBELLS AFTER THE POPS
        for func in sorted(self.stop_clear):
            for k in range(CLASSES):
                q = self.cfg.queue(func, k)
                while self.doorbells.fifo[q]:
                    self.doorbells.fifo[q].popleft()
                    self.expected_ret[q] += 1
        self.stop_clear = set()
        if db_checked is not None:
            func, tclass, length, handle = db_checked
            live = bool((self.enable >> func) & 1 and not (self.stop >> func) & 1) \
                if func < FUNCTIONS else False
            outcome = self.doorbells.classify(func, tclass, length, live)
            q = (func * CLASSES + tclass) & QUEUE_MASK
            names_queue = func < FUNCTIONS and tclass < CLASSES
            # A doorbell that names no queue gets no credit back.
            if outcome in ("bad", "off") and names_queue:
                self.expected_ret[q] += 1
            if outcome == "bad":
                self.bad_sent.append((func, tclass))
            elif outcome == "full":
                self.expected_overflows += 1
            elif outcome == "queued":
                self.doorbells.push(func, tclass, length, handle)

        # FETCH COMMAND
        offer = None
        if int(dut.m_fetch_valid.value):
            offer = (int(dut.m_fetch_func.value), int(dut.m_fetch_class.value),
                     int(dut.m_fetch_port.value), int(dut.m_fetch_len.value),
                     int(dut.m_fetch_handle.value))
        offered_before = self.offered
        self.offered = offer if offer and not int(dut.m_fetch_ready.value) else None
        if int(dut.m_fetch_valid.value) and int(dut.m_fetch_ready.value):
            seen = (int(dut.m_fetch_func.value), int(dut.m_fetch_class.value),
                    int(dut.m_fetch_port.value), int(dut.m_fetch_len.value),
                    int(dut.m_fetch_handle.value))
            self._check(not (self.stop >> seen[0]) & 1 or offered_before == seen,
                        f"cycle {t}: fetch {seen} of a stopped function was not on offer")
            # Commands of stopped functions that were not on offer are void
            while (self.expect_fetch and self.expect_fetch[0] != seen
                   and (self.stop >> self.expect_fetch[0][0]) & 1):
                self.voided.add(self.expect_fetch.popleft()[4])
            want = self.expect_fetch.popleft() if self.expect_fetch else None
            self._check(seen == want, f"cycle {t}: fetch {seen}, expected {want}")
            self.fetches.append(t)
            self.fetch_funcs.append(seen[0])

        if int(dut.fetched_valid.value):
            self.pulsed[int(dut.fetched_func.value)] += int(dut.fetched_len.value)

        # OUTSTANDING FETCH TO INGRESS
        if int(dut.ofs_valid.value) and int(dut.ofs_ready.value):
            handle = int(dut.ofs_handle.value)
            want = self.expect_ofs.popleft() if self.expect_ofs else None
            self._check(want is not None and handle == want[0],
                        f"outstanding fetch {handle}, expected {want}")
            if int(dut.ofs_void.value):
                self.void_seen += 1
                if handle not in self.voided:
                    head = self.expect_fetch[0] if self.expect_fetch else None
                    self._check(head is not None and head[4] == handle
                                and (self.stop >> head[0]) & 1,
                                f"cycle {t}: outstanding fetch {handle} void but not stopped")
                    if head is not None and head[4] == handle:
                        self.expect_fetch.popleft()
                self.voided.discard(handle)
            else:
                self._check(handle not in self.voided,
                            f"cycle {t}: void outstanding fetch {handle} not marked")
            if want is not None:
                _, func, tclass, port, n = want
                due = t + self.release_delay()
                if self.releases:
                    due = max(due, self.releases[-1][0])
                self.releases.append((due, func, tclass, port, n, self.rng.random() < self.drop_p))

        # CREDIT RETURNS
        if int(dut.m_dbc_valid.value):
            q = int(dut.m_dbc_queue.value)
            self.returned[q] += 1
            self._check(self.returned[q] <= self.expected_ret[q],
                        f"cycle {t}: credit of queue {q} returned with no doorbell leaving")
            self._check(q < QUEUES, f"credit returned on queue {q}, which does not exist")
            if q < QUEUES:
                self.credits[q] += 1

        # ERRORS
        if int(dut.err_valid.value):
            self.errors += 1
            want = self.bad_sent.popleft() if self.bad_sent else None
            seen = (int(dut.err_func.value), int(dut.err_class.value))
            self._check(want is not None and seen == want, f"TX error for {seen}, expected {want}")
        if int(dut.db_ovf.value):
            self.overflows += 1

        # ACCOUNTS AS SHOWN
        if self.check_accounts_every and t % self.check_accounts_every == 0:
            pool = int(dut.pool_used.value)
            self._check(pool == self.lagged.pool, f"cycle {t}: pool {pool}, model {self.lagged.pool}")
            funcs = unpack(int(dut.func_used_flat.value), FUNCTIONS)
            self._check(funcs == self.lagged.func, f"cycle {t}: function accounts differ")
            queues = unpack(int(dut.queue_used_flat.value), QUEUES)
            self._check(queues == self.lagged.queue, f"cycle {t}: queue accounts differ")
            pcs = unpack(int(dut.pc_used_flat.value), PORTS * CLASSES)
            want = [self.lagged.pc[p][c] for p in range(PORTS) for c in range(CLASSES)]
            self._check(pcs == want, f"cycle {t}: (port, class) accounts differ")

        # CONFIGURATION
        # A write takes effect in the next cycle. The model takes it a cycle later,
        # when the reservations decided under it have left.
        if self.cfg_before is not None:
            self._apply_cfg(*self.cfg_before)
        self.cfg_before = self.cfg_pending

    def _check(self, cond, message):
        if not cond and len(self.failures) < 20:
            self.failures.append(message)
            self.dut._log.error(message)

    def stop_function(self, func):
        """Stop a function and expect each of its doorbells back as a credit, once the
        reservation decided in the cycle before the stop has left."""
        self.stop |= 1 << func
        self.stop_clear.add(func)

    # SOURCES
    def credited(self, func, tclass):
        return self.credits[self.cfg.queue(func, tclass)] > 0

    # DRAIN AND FINAL CHECKS
    async def drain(self, limit=20000):
        self.source = None
        for _ in range(limit):
            await self.cycle()
            busy = (self.presenting is not None or self.db_taken is not None or self.expect_fetch or self.expect_ofs
                    or self.releases or self.pending_apply
                    or any(self.doorbells.fifo[q] for q in range(QUEUES))
                    or self.returned != self.expected_ret)
            if not busy:
                break
        for _ in range(8):
            await self.cycle()
        left = sum(len(self.doorbells.fifo[q]) for q in range(QUEUES))
        self._check(left == 0, f"{left} doorbells never fetched")
        self._check(not self.expect_fetch, f"{len(self.expect_fetch)} fetches never sent")
        self._check(self.returned == self.expected_ret, "credit returns differ from doorbells left")
        self._check(all(c == DB_ENTRIES for c in self.credits), "doorbell credits not all back")
        self._check(not self.bad_sent, f"{len(self.bad_sent)} bad doorbells without a TX error")
        self._check(self.overflows == self.expected_overflows,
                    f"{self.overflows} overflows, expected {self.expected_overflows}")
        self._check(self.view.pool == 0 and int(self.dut.pool_used.value) == 0,
                    "pool not empty after every release")

    def finish(self):
        assert not self.failures, "; ".join(self.failures[:5])
