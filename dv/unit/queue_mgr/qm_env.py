"""Drivers, scheduler and read-engine stand-ins, and the queue model that checks every
grant, dequeue and credit of the queue manager."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

QUEUE_W = 12
PD_FIELDS = [("head", 15), ("len", 14), ("port", 1), ("pool", 2), ("hr", 1),
             ("lossless", 1), ("ecn", 1), ("copies", 9)]
PD_BITS = sum(w for _, w in PD_FIELDS)
TURN_W = 4
TURNS = 1 << TURN_W
GRANT_BITS = TURN_W + QUEUE_W + 16 + 16 + 16 + 1
DONE_BITS = TURN_W + QUEUE_W + 16 + 16 + 3
PCIE_W = 16
NCELL_W = 7
REASON = {0: "CREDIT", 1: "EMPTY", 2: "DESC", 3: "ABORT", 4: "WITHDRAWN", 5: "PAUSED"}


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack(fields, word):
    out = {}
    shift = sum(w for _, w in fields)
    for name, width in fields:
        shift -= width
        out[name] = (word >> shift) & ((1 << width) - 1)
    return out


def cells_of_len(length):
    return (length + 127) // 128


def config_from_env():
    return {
        "queues": int(os.environ["HUM_QM_QUEUES"]),
        "free_pds": int(os.environ["HUM_QM_FREE_PDS"]),
        "outputs": int(os.environ["HUM_QM_OUTPUTS"]),
        "egress": int(os.environ["HUM_QM_EGRESS"]),
        "classes": int(os.environ.get("HUM_QM_CLASSES", "4")),
        "tx": os.environ.get("HUM_QM_TX", "0") == "1",
        "grants": int(os.environ.get("HUM_QM_GRANTS", "8")),
    }


class Entry:
    """One enqueued PD as the model sees it."""

    def __init__(self, pd, accepted):
        self.pd = pd
        self.fields = unpack(PD_FIELDS, pd)
        self.length = self.fields["len"]
        self.accepted = accepted
        self.expect = None  # (out, discard) once its grant or flush has ended
        self.seen = None  # (out, discard) once dequeued


class Grant:
    def __init__(self, out, qid, credit, desc, cycle, cont=0, turn=0, cap=0):
        self.out = out
        self.turn = turn
        self.qid = qid
        self.credit = credit
        self.cap = cap  # bytes of its own, no limit when zero
        self.desc = desc
        self.cont = cont
        self.cycle = cycle
        self.frames = None  # from its done record
        self.deqs = 0
        self.turn_id = None  # serial of its turn on the output
        self.reason = None
        self.take_cycles = []  # commit cycle of each frame dequeued for it


class QmEnv:
    def __init__(self, dut, cfg, seed=1):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.queues = cfg["queues"]
        self.outputs = cfg["outputs"]
        self.egress = cfg["egress"]
        self.free_pds = cfg["free_pds"]
        self.classes = cfg["classes"]
        self.grants = cfg["grants"]  # grants an output may have taken and not reported
        self.funcs = self.queues // self.classes
        self.cycle = 0

        # Grant stops: withdraw pulses by cycle, pause and function stop levels
        self.withdraw_at = {}  # cycle: {output: turn mask}
        self.withdraw_log = [[] for _ in range(self.outputs)]  # (cycle, turn mask)
        self.turn_last = [0] * self.outputs  # turn of the last grant offered
        self.turn_closed = [False] * self.outputs  # the last turn offered was named
        # Turns as the queue manager sees them: a grant whose number differs from the
        # previous grant's starts a new turn.
        self.turn_taken = [None] * self.outputs  # (number, serial) of the last grant taken
        self.turn_serial = 0
        self.turn_by_id = {}  # serial: (output, number, grants, commit cycles)
        self.pause = [0] * self.outputs  # class bitmap per output
        self.func_stop = 0

        # Model of every queue
        self.entries = [[] for _ in range(self.queues)]
        self.deq_idx = [0] * self.queues
        self.commit_idx = [0] * self.queues

        # Drivers
        self.enq_src = None  # callable returning (qid, pd) or None
        self.enq_cur = None
        self.grant_cur = [None] * self.outputs
        self.grant_active = [deque() for _ in range(self.outputs)]
        self.left = [(0, 0)] * self.outputs  # credit and desc the last ended grant left
        self.grant_hist = [deque() for _ in range(self.outputs)]
        self.scheduler = None  # callable(out) returning (qid, credit, desc) or None
        self.flush_cur = None
        self.flush_active = None
        self.flush_queue = deque()
        self.flush_exclude = None  # queue the scheduler leaves alone
        self.flush_yield = False
        self.flush_yield_seen = False  # the yield was driven while the flush ran
        self.flush_commits = 0  # PDs the active flush has committed
        self.flush_more_log = []
        self.deq_ready_prob = 1.0

        # Read-engine stand-in: a frame holds its slot for a few cycles
        self.slot_delay = (1, 4)
        self.slot_hold = [False] * self.outputs
        self.slot_returns = [deque() for _ in range(self.outputs)]
        self.outstanding = [0] * self.outputs

        # Scheduler's PCIe credit register, which subtracts a take one cycle late. The
        # transmit side ties it to its maximum.
        self.tx = cfg["tx"]
        self.pcie = [0xFFFF if self.tx else 4096] * self.outputs
        self.pcie_pending = [0] * self.outputs
        self.pcie_return = None  # callable(out) returning cells returned this cycle
        self.takes = [deque() for _ in range(self.outputs)]

        # Statistics
        self.stats = {"enq": 0, "deq": 0, "discard": 0, "grants": 0, "flushes": 0,
                      "CREDIT": 0, "EMPTY": 0, "DESC": 0, "ABORT": 0, "WITHDRAWN": 0,
                      "PAUSED": 0, "start_empty": 0}
        self.enq_cycles = []
        self.deq_cycles = []
        self.done_log = []
        self.done_turn_log = []
        self.stop_log = []
        self.flush_done_log = []
        self.probe = None  # called once per cycle with the outputs settled

    # ------------------------------------------------------------------
    # SETUP
    async def start(self):
        dut = self.dut
        # Reset is asserted before the first clock edge, so no RAM sees a random address.
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.drive_idle()
        await Timer(5, unit="ns")
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        limit = self.queues + 20
        waited = 0
        while not int(dut.init_done.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < limit, "init_done did not rise"
        self.init_cycles = waited
        assert int(dut.pd_avail.value) == self.free_pds, "pd_avail after init"
        assert int(dut.q_nonempty.value) == 0, "q_nonempty after init"

    def drive_idle(self):
        dut = self.dut
        dut.enq_valid.value = 0
        dut.enq.value = 0
        dut.grant_valid.value = 0
        dut.grant.value = 0
        dut.flush_valid.value = 0
        dut.flush_qid.value = 0
        dut.flush_yield.value = 0
        dut.deq_ready.value = 0
        dut.slot_free.value = 0
        dut.pcie_credit.value = 0
        dut.withdraw_turns.value = 0
        dut.pause.value = 0
        dut.func_stop.value = 0

    def random_pd(self, length=None):
        # The new flag copies a head bit instead of taking a draw, so the traffic of
        # each seed stays as it was.
        values = {name: self.rng.getrandbits(width) for name, width in PD_FIELDS
                  if name != "lossless"}
        values["lossless"] = (values["head"] >> 1) & 1
        if length is None:
            roll = self.rng.random()
            if roll < 0.5:
                length = 64
            elif roll < 0.9:
                length = self.rng.randint(60, 1600)
            else:
                length = self.rng.randint(1601, 9216)
        values["len"] = length
        return pack(PD_FIELDS, values)

    def owner(self, qid):
        return qid * self.outputs // self.queues

    def queued(self, qid):
        """PDs of a queue not yet taken by an ended grant or flush."""
        return len(self.entries[qid]) - self.commit_idx[qid]

    # ------------------------------------------------------------------
    # ONE CYCLE
    async def step(self):
        dut = self.dut
        self.drive()
        await ReadOnly()
        self.sample()
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def drive(self):
        dut = self.dut
        rng = self.rng

        if self.enq_cur is None and self.enq_src is not None:
            self.enq_cur = self.enq_src()
        if self.enq_cur is not None:
            qid, pd = self.enq_cur
            dut.enq_valid.value = 1
            dut.enq.value = (qid << PD_BITS) | pd
        else:
            dut.enq_valid.value = 0

        valid = 0
        word = 0
        for o in range(self.outputs):
            # A grant is offered at any time, and the queue manager takes it when a
            # slot is free.
            if self.grant_cur[o] is None and self.scheduler:
                pick = self.scheduler(o)
                if pick is not None:
                    self.grant_cur[o] = self.number_turn(o, pick)
            if self.grant_cur[o] is not None:
                qid, credit, desc, cont, turn, cap = self.grant_cur[o]
                valid |= 1 << o
                word |= (((turn << (QUEUE_W + 49)) | (qid << 49) | ((credit & 0xFFFF) << 33)
                          | (cap << 17) | (desc << 1) | cont) << (o * GRANT_BITS))
        dut.grant_valid.value = valid
        dut.grant.value = word

        if self.flush_cur is None and self.flush_queue:
            self.flush_cur = self.flush_queue.popleft()
        dut.flush_valid.value = int(self.flush_cur is not None)
        dut.flush_qid.value = self.flush_cur if self.flush_cur is not None else 0
        dut.flush_yield.value = int(self.flush_yield)
        if self.flush_yield and self.flush_active is not None:
            self.flush_yield_seen = True

        dut.deq_ready.value = int(rng.random() < self.deq_ready_prob)

        slot = 0
        for o in range(self.outputs):
            ret = self.slot_returns[o]
            if not self.slot_hold[o] and ret and ret[0] <= self.cycle:
                ret.popleft()
                slot |= 1 << o
                self.outstanding[o] -= 1
        dut.slot_free.value = slot

        word = 0
        for o in range(self.outputs):
            word |= self.pcie[o] << (o * PCIE_W)
        dut.pcie_credit.value = word

        named = self.withdraw_at.pop(self.cycle, {})
        word = 0
        for o, mask in named.items():
            if self.grant_cur[o] is not None:
                assert not mask >> self.grant_cur[o][4] & 1, "withdraw names the offered turn"
            word |= mask << (o * TURNS)
            if mask:
                self.withdraw_log[o].append((self.cycle, mask))
        dut.withdraw_turns.value = word
        word = 0
        for o in range(self.outputs):
            word |= self.pause[o] << (o * self.classes)
        dut.pause.value = word
        dut.func_stop.value = self.func_stop

    def sample(self):
        dut = self.dut
        cyc = self.cycle
        if self.probe is not None:
            self.probe()

        # Grant results first: a done and a new grant can share a cycle.
        done_valid = int(dut.done_valid.value)
        if done_valid:
            done_word = int(dut.done.value)
            for o in range(self.outputs):
                if done_valid >> o & 1:
                    rec = unpack([("turn", TURN_W), ("qid", QUEUE_W), ("bytes", 16), ("frames", 16),
                                  ("reason", 3)], done_word >> (o * DONE_BITS))
                    self.grant_done(o, rec, cyc)

        if int(dut.flush_done_valid.value):
            self.flush_done(int(dut.flush_done_qid.value), cyc, int(dut.flush_done_more.value))
        else:
            assert not int(dut.flush_done_more.value), "flush_done_more without a done"
        if self.flush_active is not None and int(dut.u_dut.flush_commit.value):
            self.flush_commits += 1

        if int(dut.enq_valid.value) and int(dut.enq_ready.value):
            qid, pd = self.enq_cur
            self.entries[qid].append(Entry(pd, cyc))
            self.enq_cur = None
            self.stats["enq"] += 1
            self.enq_cycles.append(cyc)

        grant_ready = int(dut.grant_ready.value)
        grant_valid = int(dut.grant_valid.value)
        for o in range(self.outputs):
            if (grant_ready & grant_valid) >> o & 1:
                assert len(self.grant_active[o]) < self.grants, f"too many grants on output {o}"
                qid, credit, desc, cont, turn, cap = self.grant_cur[o]
                g = Grant(o, qid, credit, desc, cyc, cont, turn, cap)
                if self.turn_taken[o] is None or self.turn_taken[o][0] != turn:
                    self.turn_serial += 1
                    self.turn_taken[o] = (turn, self.turn_serial)
                    self.turn_by_id[self.turn_serial] = (o, turn, [])
                g.turn_id = self.turn_taken[o][1]
                self.turn_by_id[g.turn_id][2].append(g)
                self.grant_active[o].append(g)
                self.grant_hist[o].append(g)
                self.grant_cur[o] = None
                self.stats["grants"] += 1

        if int(dut.flush_valid.value) and int(dut.flush_ready.value):
            assert self.flush_active is None, "second flush active"
            self.flush_active = (self.flush_cur, cyc)
            self.flush_cur = None
            self.flush_commits = 0
            self.flush_yield_seen = bool(self.flush_yield)
            self.stats["flushes"] += 1

        if int(dut.deq_valid.value) and dut.deq_ready.value == 1:
            self.dequeue(int(dut.deq.value), cyc)

        take_valid = int(dut.pcie_take_valid.value)
        take_cells = int(dut.pcie_take_cells.value)
        for o in range(self.outputs):
            taken = 0
            if take_valid >> o & 1:
                taken = (take_cells >> (o * NCELL_W)) & ((1 << NCELL_W) - 1)
                self.takes[o].append((taken, cyc))
            if self.pcie_return is None:
                returned = self.pcie_pending[o]  # credit comes straight back
            else:
                returned = self.pcie_return(o)
            self.pcie[o] = self.pcie[o] - self.pcie_pending[o] + returned
            assert self.pcie[o] >= 0, f"output {o} PCIe credit went negative"
            assert self.pcie[o] < (1 << PCIE_W)
            self.pcie_pending[o] = taken

    # ------------------------------------------------------------------
    # CHECKS
    def dequeue(self, word, cyc):
        rec = unpack([("out", 2), ("qid", QUEUE_W), ("pd", PD_BITS), ("discard", 1)], word)
        qid = rec["qid"]
        assert qid < self.queues, f"dequeue of queue {qid}"
        idx = self.deq_idx[qid]
        assert idx < len(self.entries[qid]), f"dequeue from empty queue {qid}"
        entry = self.entries[qid][idx]
        assert rec["pd"] == entry.pd, (
            f"queue {qid} entry {idx}: PD {rec['pd']:#x} expected {entry.pd:#x}")
        self.deq_idx[qid] += 1
        seen = (rec["out"], rec["discard"])
        entry.seen = seen
        if entry.expect is not None:
            self.check_route(qid, idx, entry)
        self.deq_cycles.append(cyc)
        if rec["discard"]:
            self.stats["discard"] += 1
            return
        self.stats["deq"] += 1
        o = rec["out"]
        assert o < self.outputs
        self.outstanding[o] += 1
        assert self.outstanding[o] <= self.egress, f"output {o} beyond its slots"
        lo, hi = self.slot_delay
        self.slot_returns[o].append(cyc + self.rng.randint(lo, hi))
        assert self.takes[o], f"output {o} dequeue without a PCIe take"
        taken, take_cycle = self.takes[o].popleft()
        assert taken == cells_of_len(entry.length), (
            f"output {o} took {taken} cells for a {entry.length}-byte frame")
        hist = self.grant_hist[o]
        assert hist, f"output {o} dequeue outside a grant"
        # Grants stream in order, and a later grant may stream before the dones of
        # the ones ahead are seen, but only once those have taken their last frame.
        # A later grant of the same queue can follow before the earlier one's done, so
        # such frames count for the earlier grant until its done moves the excess on.
        g = None
        for h in hist:
            if h.frames is not None and h.deqs == h.frames:
                continue
            if h.qid == qid:
                g = h
                break
            assert h.frames is None, (
                f"output {o} dequeued queue {qid} while grant of {h.qid} owes frames")
        assert g is not None, f"output {o} dequeued queue {qid} outside its grants"
        g.deqs += 1
        g.take_cycles.append(take_cycle)
        if g.frames is not None:
            assert g.deqs <= g.frames, f"output {o} queue {qid} beyond its grant"
        while hist and hist[0].frames is not None and hist[0].deqs == hist[0].frames:
            hist.popleft()

    def pass_excess(self, o, g):
        """Frames of a queue seen before the done of the grant they were counted for, and
        beyond its frame count, belong to the next grant of that queue."""
        excess = g.deqs - g.frames
        if excess <= 0:
            return
        later = [h for h in self.grant_hist[o] if h.cycle > g.cycle and h.qid == g.qid
                 and h is not g]
        assert later, f"output {o} queue {g.qid}: {excess} frames beyond its grant"
        nxt = later[0]
        moved = g.take_cycles[-excess:]
        g.take_cycles = g.take_cycles[:-excess]
        g.deqs = g.frames
        nxt.take_cycles = moved + nxt.take_cycles
        nxt.deqs += excess
        if nxt.frames is not None:
            assert nxt.deqs <= nxt.frames or nxt.frames is None
            self.pass_excess(o, nxt)

    def check_route(self, qid, idx, entry):
        out, discard = entry.expect
        s_out, s_discard = entry.seen
        assert s_discard == discard, f"queue {qid} entry {idx}: discard {s_discard}"
        if not discard:
            assert s_out == out, f"queue {qid} entry {idx}: output {s_out}, expected {out}"

    def grant_done(self, o, rec, cyc):
        assert self.grant_active[o], f"done on output {o} without a grant"
        g = self.grant_active[o][0]
        assert rec["qid"] == g.qid, f"done qid {rec['qid']} for a grant of {g.qid}"
        assert rec["turn"] == g.turn, f"done turn {rec['turn']} for a grant of turn {g.turn}"
        if g.cont:
            g.credit, g.desc = self.left[o]
        qid = g.qid
        frames = rec["frames"]
        start = self.commit_idx[qid]
        taken = self.entries[qid][start:start + frames]
        assert len(taken) == frames, f"grant on {qid} took {frames}, only {len(taken)} queued"
        # An enqueue is seen by the end decision when it was accepted two cycles before
        # it. The decision comes after the grant was accepted and before its done, so
        # enqueues up to two cycles before the grant must be seen, and none after the
        # done may be.
        horizon = cyc - 2
        lower = g.cycle - 2
        total = 0
        got = REASON[rec["reason"]]
        for i, entry in enumerate(taken):
            assert entry.accepted <= horizon, "grant took a PD enqueued too late"
            if i > 0:
                assert g.credit - total > 0, "grant went on after its credit was spent"
                assert not g.cap or g.cap - total > 0, "grant went on after its cap was spent"
                assert i < g.desc, "grant went on past its descriptors"
            total += entry.length
            entry.expect = (o, 0)
            if entry.seen is not None:
                self.check_route(qid, start + i, entry)
        assert rec["bytes"] == total & 0xFFFF, f"grant bytes {rec['bytes']}, model {total}"
        if frames:
            assert g.credit > 0 and g.desc > 0, "grant sent a frame with nothing to spend"
        rest = self.entries[qid][start + frames:]
        must_see = bool(rest) and rest[0].accepted <= lower
        may_see = bool(rest) and rest[0].accepted <= horizon
        spent_desc = frames == g.desc
        spent_credit = g.credit - total <= 0 or (g.cap and g.cap - total <= 0)
        if got == "WITHDRAWN":
            assert frames == 0, f"withdrawn grant on {qid} took {frames} frames"
            assert any(g.cycle < c <= cyc and mask >> g.turn & 1
                       for c, mask in self.withdraw_log[o]), (
                f"grant on {qid} withdrawn with its turn {g.turn} never named")
        elif got in ("ABORT", "PAUSED"):
            self.stop_log.append((cyc, o, qid, frames, got))
        elif got == "EMPTY":
            assert not must_see, f"grant on {qid} ended EMPTY with a frame queued"
        elif got == "DESC":
            assert spent_desc and may_see, f"grant on {qid} ended DESC after {frames} frames"
        elif got == "CREDIT":
            assert spent_credit and not spent_desc and may_see, (
                f"grant on {qid} ended CREDIT after {frames} frames, {total} bytes")
        else:
            raise AssertionError(f"grant on {qid} ended with reason {rec['reason']}")
        self.stats[got] += 1
        if frames == 0:
            self.stats["start_empty"] += 1
        self.commit_idx[qid] += frames
        g.frames = frames
        g.reason = got
        self.pass_excess(o, g)
        hist = self.grant_hist[o]
        # A grant whose frames all left already is retired at once.
        while hist and hist[0].frames is not None and hist[0].deqs == hist[0].frames:
            hist.popleft()
        self.grant_active[o].popleft()
        if got != "WITHDRAWN":
            self.left[o] = (g.credit - total, g.desc - frames)
        self.done_log.append((cyc, o, qid, frames, total, got))
        self.done_turn_log.append(g.turn)

    def done_turns(self, o):
        """Grant results of output O with the turn of each."""
        return [d + (t,) for d, t in zip(self.done_log, self.done_turn_log) if d[1] == o]

    def number_turn(self, o, pick):
        """Completes a scheduler pick (qid, credit, desc[, cont[, turn[, cap]]]) to (qid,
        credit, desc, cont, turn, cap). A pick with no turn, or turn None, takes a new
        number when it starts a turn and the last one when it continues. A pick with no
        cap has none."""
        qid, credit, desc = pick[:3]
        cont = pick[3] if len(pick) > 3 else 0
        turn = pick[4] if len(pick) > 4 else None
        cap = pick[5] if len(pick) > 5 else 0
        if turn is not None:
            self.turn_last[o] = turn
            return (qid, credit, desc, cont, turn, cap)
        if self.turn_closed[o]:
            # The last turn was named, so no grant of it follows.
            cont = 0
            self.turn_closed[o] = False
        if not cont:
            self.turn_last[o] = (self.turn_last[o] + 1) % TURNS
        return (qid, credit, desc, cont, self.turn_last[o], cap)

    def withdraw(self, cycle, o, mask):
        """Names the turns of MASK on output O in a withdraw at CYCLE."""
        named = self.withdraw_at.setdefault(cycle, {})
        named[o] = named.get(o, 0) | mask
        if mask >> self.turn_last[o] & 1:
            self.turn_closed[o] = True

    def flush_done(self, qid, cyc, more=0):
        assert self.flush_active is not None, "flush done without a flush"
        fq, _ = self.flush_active
        assert qid == fq, f"flush done for {qid}, active flush {fq}"
        idx = self.commit_idx[qid]
        entries = self.entries[qid]
        if more:
            # A yielded flush took the PDs it committed and left at least one
            assert self.flush_yield_seen, f"flush of {qid} yielded with no yield asked"
            assert self.flush_commits >= 1, f"flush of {qid} yielded before its first PD"
            end = idx + self.flush_commits
            assert end < len(entries), f"flush of {qid} yielded with no PD left"
            self.flush_more_log.append((cyc, qid, self.flush_commits))
        else:
            horizon = cyc - 2
            end = idx
            while end < len(entries) and entries[end].accepted <= horizon:
                end += 1
        while idx < end:
            entries[idx].expect = (0, 1)
            if entries[idx].seen is not None:
                self.check_route(qid, idx, entries[idx])
            idx += 1
        self.commit_idx[qid] = idx
        self.flush_active = None
        self.flush_done_log.append((cyc, qid))

    def idle(self):
        return (all(not g for g in self.grant_active)
                and all(g is None for g in self.grant_cur)
                and self.flush_active is None and self.flush_cur is None
                and not self.flush_queue and self.enq_cur is None)

    async def drain(self, limit=200000):
        """Stop enqueues and grant until every PD has left, then check the idle state."""
        self.enq_src = None
        spent = 0
        while True:
            done = self.idle() and all(self.deq_idx[q] == len(self.entries[q])
                                       for q in range(self.queues))
            if done:
                break
            await self.step()
            spent += 1
            assert spent < limit, "queues did not drain"
        self.slot_hold = [False] * self.outputs
        await self.run(12)
        await self.check_idle()
        self.check_withdraws()

    def withdraw_decisions(self):
        """(output, cycle, serial, kept) for every turn named by a withdraw. A named turn
        is kept when a frame of it committed in or before the withdraw cycle."""
        out = []
        for o in range(self.outputs):
            for c, mask in self.withdraw_log[o]:
                for t in range(TURNS):
                    if not mask >> t & 1:
                        continue
                    serials = [i for i, (to, tn, grants) in self.turn_by_id.items()
                               if to == o and tn == t and grants[0].cycle < c]
                    if not serials:
                        continue
                    serial = max(serials)
                    commits = [x for g in self.turn_by_id[serial][2] for x in g.take_cycles]
                    out.append((o, c, serial, any(x <= c for x in commits)))
        return out

    def check_withdraws(self):
        """A withdraw takes back whole turns: a named turn with a frame committed by the
        withdraw cycle keeps every grant, and one with none sends no frame afterwards."""
        for o, c, serial, kept in self.withdraw_decisions():
            _, t, grants = self.turn_by_id[serial]
            commits = [x for g in grants for x in g.take_cycles]
            if kept:
                cut = [g.qid for g in grants if g.reason == "WITHDRAWN"]
                assert not cut, f"output {o} turn {t} named at {c} after a frame, withdrew {cut}"
            else:
                assert not commits, (
                    f"output {o} turn {t} named at {c} with no frame sent, frames at {commits}")

    async def check_idle(self):
        """At rest, the flags, pd_avail and every credit agree with the model."""
        dut = self.dut
        await ReadOnly()
        nonempty = int(dut.q_nonempty.value)
        for q in range(self.queues):
            model = self.deq_idx[q] < len(self.entries[q])
            assert (nonempty >> q & 1) == int(model), f"q_nonempty[{q}] disagrees"
        held = sum(len(e) - self.deq_idx[q] for q, e in enumerate(self.entries))
        assert int(dut.pd_avail.value) == self.free_pds - held, "pd_avail disagrees"
        assert int(dut.deq_valid.value) == 0
        for o in range(self.outputs):
            assert not self.takes[o], f"output {o} has takes without dequeues"
        await FallingEdge(dut.clk)
        self.cycle += 1

    def rate(self, cycles, lo, hi):
        enq = sum(1 for c in cycles if lo <= c < hi)
        return enq / max(1, hi - lo)


def standard_scheduler(env, credit=(1, 4096), desc=(1, 40), cont_share=0.3, again=0.0,
                       cap_share=0.0):
    """Grants a random non-empty queue of the output, the way a host scheduler would. A
    queue that a grant of the same output holds is granted again with probability
    AGAIN, and a grant carries a cap in the credit's range with probability CAP_SHARE."""

    def pick(o):
        busy = {g.qid for a in env.grant_active for g in a}
        busy |= {g[0] for g in env.grant_cur if g is not None}
        if again and env.rng.random() < again:
            busy -= {g.qid for g in env.grant_active[o]}
        busy.add(env.flush_exclude)
        cands = [q for q in range(env.queues)
                 if env.owner(q) == o and env.queued(q) > 0 and q not in busy]
        if not cands:
            return None
        q = env.rng.choice(cands)
        cont = int(env.rng.random() < cont_share)
        pick = (q, env.rng.randint(*credit), env.rng.randint(*desc), cont)
        if cap_share and env.rng.random() < cap_share:
            pick += (None, env.rng.randint(*credit))
        return pick

    return pick


__all__ = ["TURNS", "QmEnv", "config_from_env", "standard_scheduler", "cells_of_len", "cocotb",
           "PD_FIELDS", "pack", "unpack"]
