"""Receive ingress checks, with admission and the cell buffer played by the testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

FUNCTIONS = 34
CLASSES = 4
PORTS = 1
ALL_KEEP = (1 << 128) - 1


def cells(length):
    return (length + 127) // 128


def last_keep(length):
    return (1 << ((length - 1) % 128 + 1)) - 1


class Case:
    """One frame as sent, with the outcome the rules give for it."""

    def __init__(self, fid, length, beats, keeps, user, bitmap, tclass, keep_decision, port):
        self.fid = fid
        self.length = length
        self.beats = beats
        self.keeps = keeps
        self.user = user
        self.bitmap = bitmap
        self.tclass = tclass
        self.keep_decision = keep_decision
        self.port = port
        n = cells(length)
        self.n = n
        self.bad = (length < 60 or length > 9216 or bitmap == 0 or tclass >= CLASSES
                    or port >= PORTS)
        fault = user or beats != n
        for i, k in enumerate(keeps):
            if i < beats - 1 and k != ALL_KEEP:
                fault = True
            if i == beats - 1 and k != last_keep(length):
                fault = True
        self.fault = fault
        self.written = min(beats, n)


def make_case(rng, fid, port=0):
    length = rng.choice([60, 64, 128, 129, 300, 1500, rng.randint(60, 9216)])
    n = cells(length)
    kind = rng.choice(["good"] * 6 + ["long", "short", "keep", "user", "bad", "refused"])
    beats = n
    if kind == "long":
        beats = n + rng.randint(1, 3)
    if kind == "short" and n > 1:
        beats = rng.randint(1, n - 1)
    keeps = [ALL_KEEP] * (beats - 1) + [last_keep(length)]
    if kind == "keep":
        keeps[rng.randrange(beats)] ^= 1 << rng.randrange(128)
    bitmap = rng.randrange(1, 1 << FUNCTIONS)
    tclass = rng.randrange(CLASSES)
    if kind == "bad":
        choice = rng.randrange(3)
        if choice == 0:
            length = rng.choice([0, 59, 9217])
        elif choice == 1:
            bitmap = 0
        else:
            tclass = CLASSES + rng.randrange(4)
    return Case(fid, length, beats, keeps, kind == "user", bitmap, tclass,
                kind != "refused", port)


@cocotb.test()
async def test_ingress_checks(dut):
    rng = random.Random(21)
    # Every twentieth frame names the first port past the build's own, which is a
    # descriptor error whatever else the frame carries.
    cases = [make_case(rng, i, PORTS if i % 20 == 7 else 0) for i in range(300)]
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("init_done", "s_rx_tvalid", "frm_ready", "dec_valid", "dec_keep", "wr_ready",
                 "wr_ptr", "rcl_in_ready", "s_rx_tdata", "s_rx_tkeep", "s_rx_tlast",
                 "s_rx_tuser", "s_rx_port", "s_rx_bitmap", "s_rx_class", "s_rx_len"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_rx_tready.value) == 0, "tready before init_done"
    await FallingEdge(dut.clk)
    dut.init_done.value = 1

    beats = deque()
    for c in cases:
        for i in range(c.beats):
            beats.append((c, i))
    to_admission = deque(c for c in cases if not c.bad)
    dec_pending = deque()  # (cycle due, keep)
    frm_seen, writes, eops, rcls, rets, errors = [], [], [], [], [], 0
    next_cell = 0
    cycle = 0
    idle = 0
    presenting = False
    while idle < 200:
        await FallingEdge(dut.clk)
        cycle += 1
        # A presented beat holds until it is taken
        if beats and (presenting or rng.random() < 0.9):
            beat = beats[0]
        else:
            beat = None
        presenting = beat is not None
        dut.s_rx_tvalid.value = 1 if beat else 0
        if beat:
            c, i = beat
            dut.s_rx_tdata.value = (c.fid << 8) | i
            dut.s_rx_tkeep.value = c.keeps[i]
            dut.s_rx_tlast.value = int(i == c.beats - 1)
            dut.s_rx_tuser.value = int(c.user and i == c.beats - 1)
            dut.s_rx_port.value = c.port
            dut.s_rx_bitmap.value = c.bitmap
            dut.s_rx_class.value = c.tclass % 8
            dut.s_rx_len.value = c.length
        dut.frm_ready.value = int(rng.random() < 0.7)
        due = dec_pending and dec_pending[0][0] <= cycle
        dut.dec_valid.value = int(bool(due))
        dut.dec_keep.value = dec_pending[0][1] if due else 0
        if due:
            dec_pending.popleft()
        dut.wr_ready.value = int(rng.random() < 0.8)
        dut.wr_ptr.value = next_cell
        dut.rcl_in_ready.value = int(rng.random() < 0.5)
        await ReadOnly()
        busy = False
        if beat and int(dut.s_rx_tready.value):
            beats.popleft()
            presenting = False
            busy = True
        if int(dut.frm_valid.value) and int(dut.frm_ready.value):
            c = to_admission.popleft()
            frm_seen.append((int(dut.frm_len.value), int(dut.frm_ncells.value), c))
            last_due = dec_pending[-1][0] if dec_pending else cycle
            dec_pending.append((max(last_due, cycle) + rng.randint(1, 6), int(c.keep_decision)))
            busy = True
        if int(dut.wr_valid.value) and int(dut.wr_ready.value):
            writes.append((next_cell, int(dut.wr_sop.value), int(dut.wr_word.value)))
            next_cell += 1
            busy = True
        if int(dut.eop_valid.value):
            eops.append((int(dut.eop_head.value), int(dut.eop_written.value),
                         int(dut.eop_drop.value)))
        if int(dut.rcl_in_valid.value) and int(dut.rcl_in_ready.value):
            rcls.append((int(dut.rcl_head.value), int(dut.rcl_ncells.value)))
        if int(dut.rsv_ret_valid.value):
            rets.append(int(dut.rsv_ret_cells.value))
        if int(dut.err_valid.value):
            errors += 1
        idle = 0 if (busy or beats or dec_pending) else idle + 1

    # EXPECTED FROM THE RULES
    want_frm = [(c.length, c.n) for c in cases if not c.bad]
    assert [(ln, n) for ln, n, _ in frm_seen] == want_frm, "descriptors to admission differ"
    want_writes, want_eops, want_rcls, want_rets = [], [], [], []
    cell = 0
    for c in cases:
        if c.bad or not c.keep_decision:
            continue
        head = cell
        for i in range(c.written):
            want_writes.append((cell, int(i == 0), (c.fid << 8) | i))
            cell += 1
        want_eops.append((head, c.written, int(c.fault)))
        if c.fault:
            want_rcls.append((head, c.written))
            if c.n > c.written:
                want_rets.append(c.n - c.written)
    assert writes == want_writes, "cell writes differ"
    assert eops == want_eops, "ends of frame differ"
    assert rcls == want_rcls, "reclaimed chains differ"
    assert rets == want_rets, "returned reservations differ"
    want_errors = sum(1 for c in cases if c.bad or c.fault)
    assert errors == want_errors, f"{errors} error events, rules give {want_errors}"
    port_errors = sum(1 for c in cases if c.port >= PORTS)
    assert port_errors > 0, "no frame named a port past the build's own"
    dut._log.info("%d frames: %d kept, %d dropped at end, %d descriptor errors (%d by port), "
                  "%d refused", len(cases), len(want_eops), len(want_rcls),
                  sum(c.bad for c in cases), port_errors,
                  sum(1 for c in cases if not c.bad and not c.keep_decision))
