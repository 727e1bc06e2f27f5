"""Top-level tests of an FLR whose TX grant is still waiting at the port scheduler, run through
test_txflr_top.py."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import hum_regs as R  # noqa: E402
from hum_env import TestFailure  # noqa: E402
from hum_tx_env import tx_func_word, tx_rate_word  # noqa: E402
from tests_flr import cycles, expect, finish, flr_done, start  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")

VICTIM_CLASS = 0
OTHERS = 6  # functions that keep the grant slots full
OTHER_FRAMES = 3  # doorbells per queue of the other functions
VICTIM_FRAMES = 4
SLOW = 0.02  # port ready share while the FLR runs
LATE_AFTER_WRITE = 12  # frames of F that may still begin on a link after the FLR_CTRL write

# New tenant. Its first two frames are fetched before the rate limit is committed, so that
# its queue holds more than the one frame that token debt lets through at the fetch. A grant
# with more than 400 bytes of credit sends both, which is more than the token bound allows in
# the window, while a grant decided under the limit sends the first alone.
NEW_WEIGHT = 3
NEW_QUOTA = 100
NEW_RATE = 64
NEW_BURST = 9216
NEW_LENGTHS = (400, 9216, 9216)
WINDOW_PERIODS = 4


def other_functions(b, victim):
    return [x for x in range(b.functions) if x != victim][:OTHERS]


async def commit_tx(tb, func):
    """Write FUNC's TX words and commit them, and return the TX edge after the commit. They are
    written even when they equal their reset values, which tx_apply would skip."""
    await tb.regs.write(R.TX_FUNC(func), tx_func_word(tb.tx, func))
    await tb.regs.write(R.TX_RATE(func), tx_rate_word(tb.tx, func))
    await tb.regs.commit()
    return tb.now


async def grant_queue_round(tb, victim, delay, fraction):
    """One FLR of VICTIM while the grant slots of port 0 are held full by a slow port."""
    b = tb.b
    port = 0
    others = other_functions(b, victim)
    classes = [c for c in range(b.classes) if c != VICTIM_CLASS]

    # FILL THE GRANT SLOTS
    tb.port_mode(port, "random", fraction)
    filler = [tb.doorbell(x, c, tb.trng.randint(60, 2000)) for x in others for c in classes
              for _ in range(OTHER_FRAMES)]
    tb.trng.shuffle(filler)
    tb.ring(filler)
    await tb.until(lambda: all(db.t_answer is not None for db in filler), 40000,
                   "the other functions' frames fetched and answered")
    old = [tb.doorbell(victim, VICTIM_CLASS, tb.trng.randint(60, 2000))
           for _ in range(VICTIM_FRAMES)]
    tb.ring(old)
    await tb.until(lambda: all(db.t_answer is not None for db in old), 20000,
                   "F's frames fetched and answered")

    # FLR WHILE THE GRANT WAITS
    await tb.edges(delay)
    sent_before = sum(1 for db in filler if db.t_start is not None)
    old_before = sum(1 for db in old if db.t_start is not None)
    tb.port_mode(port, "random", SLOW)
    run = await tb.flr_start(victim)
    await flr_done(tb, victim)
    tb.port_mode(port, "hold")
    tb.set_pause(port, VICTIM_CLASS, 1)
    await tb.edges(8)
    write_edge = run.edge
    late = [db for db in old if db.t_start is not None and db.t_start > write_edge]
    expect(len(late) <= LATE_AFTER_WRITE, f"{len(late)} frames of F began on port {port} after "
           f"the FLR_CTRL write, at most {LATE_AFTER_WRITE} may")

    # NEW TENANT
    tb.tx.weight[victim] = NEW_WEIGHT
    tb.tx.quota[victim] = NEW_QUOTA
    await commit_tx(tb, victim)
    new = [tb.doorbell(victim, VICTIM_CLASS, length) for length in NEW_LENGTHS]
    tb.ring(new)
    await tb.until(lambda: all(db.t_answer is not None for db in new[:2]), 20000,
                   "the new tenant's first two frames fetched and answered")
    tb.tx.rate[victim] = NEW_RATE
    tb.tx.burst[victim] = NEW_BURST
    limit_edge = await commit_tx(tb, victim)
    tb.set_pause(port, VICTIM_CLASS, 0)
    tb.port_mode(port, "always")
    period = tb.tx.period()
    window = WINDOW_PERIODS * period
    await tb.edges(window)

    # TOKEN BOUND OF THE NEW TENANT
    sent = [db for db in new if db.t_start is not None and db.t_start < limit_edge + window]
    early = [db.fid for db in new if db.t_start is not None and db.t_start < limit_edge]
    sent_bytes = sum(db.length for db in sent)
    allowed = NEW_RATE * (window // period + 1) + b.max_frame
    tb.log.info("round victim %d delay %d fraction %.2f: %d of %d other frames and %d of F's "
                "sent before the FLR, %d of F's after it, FLR took %d cycles, new tenant sent "
                "%d bytes in %d cycles after its limit (%d allowed)", victim, delay, fraction,
                sent_before, len(filler), old_before, len(late), run.done - run.start,
                sent_bytes, window, allowed)
    problems = []
    if early:
        problems.append(f"new tenant frames {early} began while the port was held")
    if sent_bytes > allowed:
        problems.append(f"new tenant of function {victim} sent {sent_bytes} bytes "
                        f"({[db.length for db in sent]}) in {window} cycles after its limit of "
                        f"{NEW_RATE} bytes per {period}-cycle refill took effect, at most "
                        f"{allowed} may go (FLR written {delay} cycles after F's frames were "
                        f"queued, port ready share {fraction} before it)")

    # RESTORE AND DRAIN
    tb.tx.rate[victim] = 0
    tb.tx.burst[victim] = 0xFFFF
    tb.tx.weight[victim] = 1
    tb.tx.quota[victim] = 144
    await commit_tx(tb, victim)
    await tb.tx_drain(200000)
    if problems:
        raise TestFailure("; ".join(problems))


async def grant_queue_sweep(dut, seed, delays, fractions):
    tb = await start(dut, seed)
    victim = 5 + seed % 7
    for round_index, delay in enumerate(delays):
        fraction = fractions[round_index % len(fractions)]
        await grant_queue_round(tb, victim, delay, fraction)
    await cycles(tb, 16)
    await finish(tb)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def txflr_grant_queue_a(dut):
    """F's grant waits behind eight full grant slots on a slow port when F is reset, and a new
    tenant of F with a rate limit rings frames before the port moves again. No frame of the
    old tenant leaves after the FLR, the new tenant keeps its token bound, and the other
    functions lose nothing. The FLR write is swept over 300 cycles."""
    await grant_queue_sweep(dut, 601, delays=(0, 60, 120, 180, 240, 300),
                            fractions=(0.05, 0.2))


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def txflr_grant_queue_b(dut):
    """The same with another seed and victim, slower and faster ports, and other delays."""
    await grant_queue_sweep(dut, 613, delays=(17, 97, 151, 233, 281),
                            fractions=(0.1, 0.02, 0.4))


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def txflr_grant_queue_c(dut):
    """The same with a third seed and victim, on a finer sweep of the early delays."""
    await grant_queue_sweep(dut, 617, delays=(5, 45, 85, 125, 165, 205),
                            fractions=(0.03, 0.3))


STALL_FILLER_FRAMES = 8  # doorbells per queue of the other functions
STALL_VICTIM_FRAMES = 12
STALL_MARGIN = 1000  # cycles past the duration bound before an FLR that has not completed fails


def victim_waiting(grant, victim, classes):
    """A grant of VICTIM is on offer at the port scheduler and the queue manager has no slot
    for it."""
    return (int(grant.grant_valid.value) and not int(grant.grant_ready.value)
            and int(grant.grant_take_qid.value) // classes == victim)


def other_frame_open(tb, port, victim):
    """The port is inside a frame of a function other than VICTIM."""
    mac = tb.macs[port]
    return mac.busy and (mac.user & ((1 << tb.b.widths["FUNC_W"]) - 1)) != victim


async def watch_grant(tb, port, victim, seen):
    """Note the cycles in which the queue manager takes a grant of VICTIM and the cycle of the
    FLR done pulse."""
    grant = getattr(tb.dut.dut.u_tx_path, f"g_port[{port}]").u_sched.u_grant
    flr = tb.dut.dut.u_flr
    classes = tb.b.classes
    while not seen.get("stop"):
        await FallingEdge(tb.dut.clk)
        await ReadOnly()
        if (int(grant.grant_valid.value) and int(grant.grant_ready.value)
                and int(grant.grant_take_qid.value) // classes == victim):
            seen.setdefault("taken", []).append(tb.cycle)
        if int(flr.done_valid.value) and int(flr.done_func.value) == victim:
            seen.setdefault("done", []).append(tb.cycle)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def txflr_grant_stall(dut):
    """The other functions keep every grant slot of port 0 busy on a slow port. Once a grant
    of F is on offer at the port scheduler with no slot free, the MAC holds the port inside
    another function's frame and F is reset. The port stays held until the FLR completes,
    which it must do within the specification's duration for F's queued frames, and no grant
    of F reaches the queue manager after that."""
    tb = await start(dut, 631)
    b = tb.b
    port = 0
    victim = 7
    others = other_functions(b, victim)
    classes = [c for c in range(b.classes) if c != VICTIM_CLASS]
    grant = getattr(dut.dut.u_tx_path, f"g_port[{port}]").u_sched.u_grant
    seen = {}
    cocotb.start_soon(watch_grant(tb, port, victim, seen))

    # FILL THE GRANT SLOTS
    tb.port_mode(port, "random", 0.05)
    filler = [tb.doorbell(x, c, tb.trng.randint(1000, 2000)) for x in others for c in classes
              for _ in range(STALL_FILLER_FRAMES)]
    tb.trng.shuffle(filler)
    tb.ring(filler)
    await tb.edges(3000)
    old = [tb.doorbell(victim, VICTIM_CLASS, tb.trng.randint(60, 2000))
           for _ in range(STALL_VICTIM_FRAMES)]
    tb.ring(old)

    # HOLD THE PORT INSIDE ANOTHER FRAME WHILE A GRANT OF F WAITS
    held = False
    for _ in range(40000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if victim_waiting(grant, victim, b.classes) and other_frame_open(tb, port, victim):
            await RisingEdge(dut.clk)
            tb.port_mode(port, "hold")
            await tb.edges(40)
            await ReadOnly()
            if victim_waiting(grant, victim, b.classes) and other_frame_open(tb, port, victim):
                held = True
                break
            await RisingEdge(dut.clk)
            tb.port_mode(port, "random", 0.05)
    expect(held, "no grant of F stayed on offer with the slots full and the port inside a frame")

    # FLR WITH THE PORT HELD
    await RisingEdge(dut.clk)
    queued = [db for db in old if db.t_answer is not None and db.t_start is None]
    cells = sum(-(-db.length // 128) for db in queued)
    bound = 2 * b.rep_entries + 16 * len(queued) + cells + 600 + 2
    run = await tb.flr_start(victim)
    run = await flr_done(tb, victim, limit=bound + STALL_MARGIN, bound=bound)
    still_held = other_frame_open(tb, port, victim)
    tb.port_mode(port, "always")
    await tb.edges(100)
    seen["stop"] = True
    taken = [c for c in seen.get("taken", []) if c > run.start]
    done = seen.get("done", [])
    tb.log.info("FLR of F with %d frames (%d cells) queued and the port held: done after %d "
                "cycles, bound %d, grants of F taken at %s", len(queued), cells,
                run.irq - run.start, bound, taken)
    expect(still_held, "the port left the held frame before the FLR completed")
    expect(len(done) == 1, f"FLR done pulses of F at {done}")
    late = [c for c in taken if c >= done[0]]
    expect(not late, f"a grant of F decided before its FLR reached the queue manager at "
           f"cycles {late}, after the FLR completed at {done[0]}")
    await tb.tx_drain(400000)
    await cycles(tb, 16)
    await finish(tb)
