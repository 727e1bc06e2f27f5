"""Top-level tests of the design review cases, run through test_review.py."""

import os
import sys
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import HostWfq, fairness  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import (LinkPartner, Tb, TestFailure, WireMac, held_quarters,  # noqa: E402
                     levelling_problems, wire_cycles)
from hum_rate import INGRESS_LAG, LINE_RATE_FRAMES, RATE_64, start_mac, wire_run  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")
COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif2" / "coverage"

SPEC_HEADROOM = 416  # PC_HEADROOM reset value, cells
ALPHA_MAX = 9
REP_LOSSY = 8  # replication queue frames past which lossy replicated frames are dropped
LINE_RATE_64 = Fraction(62, 75)  # 297.6 Mpps of 64-byte frames at 360 MHz, per cycle


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


def expect(cond, text):
    if not cond:
        raise TestFailure(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


def outstanding_by_queue(tb):
    left = {}
    for q, _ in tb.sb.outstanding():
        left[q] = left.get(q, 0) + 1
    return ", ".join(f"queue ({q // tb.b.classes},{q % tb.b.classes}) {n}"
                     for q, n in sorted(left.items())[:8])


async def drain(tb, limit):
    try:
        await tb.drain(limit)
    except TestFailure as err:
        raise TestFailure(f"{err}; still expected: {outstanding_by_queue(tb)}") from None


async def finish(tb, limit, name):
    await drain(tb, limit)
    cover.export(COVERAGE / f"{name}.yml")
    tb.check()
    tb.check_model_idle()
    return await tb.check_counters()


def hold_hosts(tb, fraction=0):
    for h in range(tb.b.hosts):
        tb.set_host_ready(h, fraction)


async def release_hosts(tb, limit=100000):
    hold_hosts(tb, 1)
    await drain(tb, limit)
    hold_hosts(tb, 0)


def length_of(rng, cells):
    """A frame length of exactly CELLS cells."""
    low = max(60, 128 * (cells - 1) + 1)
    return rng.randint(low, 128 * cells)


def admitted(tb, frame):
    return [cp.admitted for cp in tb.frames[frame.fid][1]]


async def send_now(tb, frame):
    """Send one frame and wait until ingress has taken it."""
    copies = await tb.send(frame)
    await tb.ingress_idle(20000)
    return copies


async def send_bad(tb, frame, wire):
    """Send FRAME with WIRE as its bytes. Ingress must drop it whole at its end."""
    copies = tb.model.admit(frame)
    tb._sample(frame, copies)
    tb.model.drop_frame(copies)
    tb.expected_errors += 1
    await tb._put(frame, wire, None, False, None)
    await tb.ingress_idle(20000)
    # the release latency of a dropped frame is not specified, so let it settle
    await cycles(tb, 32)
    return copies


def fill_frames(tb, func, cells, tclass=0):
    out = []
    while cells > 0:
        n = min(cells, tb.rng.randint(1, 72))
        out.append(tb.make_frame([func], tclass, length_of(tb.rng, n)))
        cells -= n
    return out


# HEADROOM IN CELLS
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def review_headroom_cells(dut):
    """Headroom is counted in cells at its default of 416 and filled by 64-, 129- and
    9,216-byte lossless unicast frames. Replicated frames charge the pair's replicated
    share once per frame and never the headroom."""
    tb = Tb(dut, BUILD, seed=101)
    b = tb.b
    port, lossless, lossy = 0, b.classes - 1, 0
    tb.cfg.shared_size = 0
    tb.cfg.min[1] = 10
    tb.cfg.lossless[port][lossless] = True
    await tb.start(configure=False)
    reset_word = await tb.regs.read(R.PC_HEADROOM(port, lossless))
    expect(reset_word == SPEC_HEADROOM, f"PC_HEADROOM reset value {reset_word}, specified 416")
    await tb.regs.apply(tb.cfg)
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    hold_hosts(tb)
    rng = tb.rng
    funcs = list(range(b.functions))

    def lossless_frame(targets, length):
        return tb.make_frame(targets, lossless, length, port=port)

    frames = [tb.make_frame([1], lossy, 128 * 5) for _ in range(2)]  # MIN of function 1
    frames += [tb.make_frame([rng.choice(funcs)], lossy, 64) for _ in range(3)]  # refused
    frames += [lossless_frame([2], 9216), lossless_frame([b.funcs_per_host + 2], 9216)]
    frames += [lossless_frame([rng.choice(funcs)], 129) for _ in range(126)]
    frames += [lossless_frame(rng.sample(funcs, 6), 64) for _ in range(10)]
    frames += [lossless_frame([rng.choice(funcs)], 64) for _ in range(20)]
    over = [lossless_frame([rng.choice(funcs)], 64) for _ in range(2)]
    over += [lossless_frame([rng.choice(funcs)], 129), lossless_frame(rng.sample(funcs, 4), 64)]
    await tb.feed(frames + over)
    await tb.ingress_idle(40000)
    full = tb.model.port_hr[port][lossless]
    expect(full == 144 + 252 + 20,
           f"setup: the model holds {full} headroom cells, 416 expected")
    # the three unicast copies are refused, and the four copies of the replicated frame
    # are admitted on the replicated share, which the eleven replicated frames charge once
    refused = sum(not a for fr in over[:3] for a in admitted(tb, fr))
    waiting = tb.frames[over[3].fid][1]
    expect(refused == 3 and tb.model.totals()["drop_lossless"] == 3,
           f"setup: {refused} unicast lossless copies refused at a full headroom, 3 expected")
    shared = tb.model.rep_hr_cells[port][lossless]
    expect(all(cp.admitted for cp in waiting) and shared == 11,
           f"setup: replicated copies with the headroom full admitted "
           f"{[cp.admitted for cp in waiting]}, share charged {shared} cells, 11 expected")
    replicated = [fr for fr in frames if len(fr.funcs()) > 1]
    expect(all(all(admitted(tb, fr)) for fr in replicated),
           "setup: a replicated lossless frame lost a copy with headroom left")
    await release_hosts(tb)
    expect(all(cp.admitted and cp.seen for cp in waiting),
           "the replicated copies admitted with the headroom full were not delivered")

    # the charge is returned when the cells are freed, so the headroom fills again;
    # function 1 is left out because its MIN pool is free again and is tried first
    others = [f for f in funcs if f != 1]
    again = [lossless_frame([rng.choice(others)], 9216) for _ in range(5)]
    again += [lossless_frame([rng.choice(others)], 256) for _ in range(28)]
    tail = lossless_frame([rng.choice(others)], 60)
    await tb.feed(again + [tail])
    await tb.ingress_idle(40000)
    expect(all(all(admitted(tb, fr)) for fr in again) and not any(admitted(tb, tail)),
           "setup: the model does not refill the headroom to exactly 416 cells")
    await release_hosts(tb)
    await finish(tb, 20000, "review_headroom_cells")


# ACCOUNTS RELEASED AT READ
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def review_release_at_read(dut):
    """A copy keeps its accounts while it waits in a held host's output and while it is
    streamed, and a replicated frame keeps its cells until its last copy is read."""
    tb = Tb(dut, BUILD, seed=102)
    b = tb.b
    a = b.funcs_of(0)[3]
    c = b.funcs_of(1)[4]
    tb.cfg.shared_size = 0
    tb.cfg.min[a] = 72
    tb.cfg.min[c] = 72
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 1)
    jumbo = tb.make_frame([a], 1, 9216)
    await send_now(tb, jumbo)
    await cycles(tb, 400)

    # held in the output of host 0
    probe = tb.make_frame([a], 1, 60)
    await send_now(tb, probe)
    expect(not any(admitted(tb, probe)), "setup: the model admits the probe while the jumbo is held")

    # part streamed
    sink = tb.sinks[0]
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: sink.func_beats[a] >= 40, 4000, "40 beats of the jumbo frame")
    tb.set_host_ready(0, 0)
    await cycles(tb, 16)
    streamed = sink.func_beats[a]
    expect(streamed < 72, f"setup: {streamed} beats left before the host was held")
    probe = tb.make_frame([a], 1, 60)
    await send_now(tb, probe)
    expect(not any(admitted(tb, probe)), "setup: the model admits the probe mid-stream")

    # read out
    tb.set_host_ready(0, 1)
    await drain(tb, 20000)
    await cycles(tb, 32)
    probe = tb.make_frame([a], 1, 60)
    await send_now(tb, probe)
    expect(all(admitted(tb, probe)), "setup: the model refuses the probe after the read")
    await drain(tb, 20000)

    # one copy read, the other held
    tb.set_host_ready(0, 0)
    shared = tb.make_frame([a, c], 2, 9216)
    await send_now(tb, shared)
    await tb.wait_for(lambda: tb.sinks[1].func_beats[c] >= 72, 4000, "the copy on host 1")
    await cycles(tb, 64)
    probe_a = tb.make_frame([a], 2, 60)
    probe_c = tb.make_frame([c], 2, 60)
    await send_now(tb, probe_a)
    await send_now(tb, probe_c)
    expect(not any(admitted(tb, probe_a)) and all(admitted(tb, probe_c)),
           "setup: the model does not release the copies one by one")

    # refill the buffer so that freed cells of the held copy would be reused
    other = [f for f in range(b.functions) if f not in (a, c)]
    tb.cfg.shared_size = b.rx_cells - 144
    for f in other:
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.regs.apply(tb.cfg)
    fill = [tb.make_frame([tb.rng.choice(other[: b.funcs_per_host - 2])], 0, 9216) for _ in range(40)]
    await tb.feed(fill)
    await tb.ingress_idle(40000)
    tb.set_host_ready(0, 1)
    await finish(tb, 40000, "review_release_at_read")


# MULTICAST HELD BY A STALLED HOST
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def review_replicated_stalled(dut):
    """Host 0 gets no PCIe credit while 1,200 frames replicated to host 0 and host 1 arrive,
    more than a small pool of replication entries would hold. Another tenant's multicast
    on host 1 is still delivered whole, and host 0 drains once its credit arrives."""
    tb = Tb(dut, BUILD, seed=111)
    b = tb.b
    for f in range(b.functions):
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in range(b.functions):
        tb.dma.grant_desc(f, 2000)
    tb.dma.grant_pcie(1, 4096)
    stalled = b.funcs_of(0)[4]
    first = [tb.make_frame([stalled, b.funcs_of(1)[tb.rng.randrange(4)]], 0, 64 + k % 64)
             for k in range(1200)]
    await tb.feed(first)
    second = [tb.make_frame(tb.rng.sample(b.funcs_of(1)[8:16], 2), 1, tb.rng.choice((64, 300)))
              for _ in range(300)]
    await tb.feed(second)
    await tb.ingress_idle(40000)
    admitted_copies = sum(a for fr in first + second for a in admitted(tb, fr))
    expect(admitted_copies == 2 * len(first) + 2 * len(second), "setup: the model refused copies")

    def host1_left():
        return [q for q, _ in tb.sb.outstanding() if b.host_of(q // b.classes) == 1]

    await tb.wait_for(lambda: not host1_left(), 40000,
                      lambda: f"host 1 copies while host 0 is stalled ({len(host1_left())} left)")
    expect(tb.sinks[0].func_beats[stalled] == 0, "the stalled host sent frames without credit")
    tb.dma.grant_pcie(0, 4096)
    await finish(tb, 100000, "review_replicated_stalled")


# LENGTH MISMATCH NEAR A FULL BUFFER
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def review_length_mismatch(dut):
    """Long, short and unterminated frames with 72 cells left in the buffer, then the same
    with none left. Every cell must still be claimable afterwards, and no more. The MIN
    pools take the whole buffer but the stall reserve, which MIN copies leave free."""
    tb = Tb(dut, BUILD, seed=103)
    b = tb.b
    victim = b.functions - 1
    spare = 72
    reserve = b.hosts * b.cells(b.max_frame)
    pools = b.rx_cells - reserve
    tb.cfg.shared_size = 0
    per_func = pools // b.functions
    for f in range(b.functions):
        tb.cfg.min[f] = per_func
    tb.cfg.min[0] += pools - per_func * b.functions
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    hold_hosts(tb)
    fill = []
    for f in range(b.functions):
        fill += fill_frames(tb, f, tb.cfg.min[f] - (spare if f == victim else 0))
    tb.rng.shuffle(fill)
    await tb.feed(fill)
    await tb.ingress_idle(60000)
    expect(tb.model.free_cells == spare + reserve,
           f"setup: {tb.model.free_cells} cells free, {spare + reserve} expected")

    def bad_frames():
        long = tb.make_frame([victim], 0, 60)
        short = tb.make_frame([victim], 0, 9216)
        open_ended = tb.make_frame([victim], 0, 128)
        return [(long, long.data + tb.rng.randbytes(128 * 71)),
                (short, short.data[:128 * 10]),
                (open_ended, open_ended.data + tb.rng.randbytes(128 * 199))]

    for frame, wire in bad_frames():
        await send_bad(tb, frame, wire)
    expect(tb.model.free_cells == spare + reserve, "setup: the model lost cells to the bad frames")

    # the last 72 cells, and nothing beyond
    last = tb.make_frame([victim], 0, 9216)
    probes = [tb.make_frame([victim], 0, 60), tb.make_frame([5], 0, 60)]
    await tb.feed([last] + probes)
    await tb.ingress_idle(20000)
    expect(all(admitted(tb, last)) and not any(admitted(tb, p)[0] for p in probes),
           "setup: the model does not fill the buffer exactly")
    expect(tb.model.free_cells == reserve, "setup: the model has free cells left")

    # a full buffer
    for frame, wire in bad_frames():
        copies = await send_bad(tb, frame, wire)
        expect(not any(cp.admitted for cp in copies), "setup: a copy admitted into a full buffer")
    await release_hosts(tb, 200000)
    got = await finish(tb, 20000, "review_length_mismatch")
    expect(got["error"] == 6, f"CNT_ERROR {got['error']}, 6 bad frames sent")


# FAIRNESS ON A CREDIT-LIMITED HOST
def backlogged_window(seq, totals):
    """SEQ of (func, bytes, fid) up to the frame that empties the first of the functions in
    TOTALS, which maps each to its number of frames. Frames of one function travel on
    several class queues, so its last frame sent need not be its last delivered."""
    left = dict(totals)
    out = []
    for entry in seq:
        out.append(entry)
        if entry[0] in left:
            left[entry[0]] -= 1
            if left[entry[0]] == 0:
                break
    return out


def check_fair(tb, seq, weights, totals, label):
    funcs = list(weights)
    window = backlogged_window(seq, totals)
    worst = fairness.worst_ratio(window, weights, funcs)
    tb.log.info("%s: %d frames in the backlogged window, worst pair at %.3f of the bound",
                label, len(window), float(worst))
    bad = fairness.violations(window, weights, funcs)
    expect(not bad, f"{label}: fairness bound broken: " + "; ".join(
        f"functions {i},{j} spread {float(s):.0f} > {float(lim):.0f}" for i, j, s, lim in bad[:4]))
    return window, worst


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def review_pcie_fairness(dut):
    """Jumbo, 64-byte, mixed and 1,500-byte functions on a host whose PCIe credit returns
    slowly. A function whose next frame waits for credit is still served its share."""
    tb = Tb(dut, BUILD, seed=104)
    b = tb.b
    host = 1
    base = b.funcs_of(host)
    funcs = [base[0], base[3], base[8], b.pf_of(host)]
    weights = dict(zip(funcs, (2, 3, 1, 5)))
    sizes = dict(zip(funcs, ((9216,), (64,), (64, 700, 1500, 4000, 9216), (1500,))))
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, 1200)
    tb.dma.pcie_delay = 300
    frames = []
    for f in funcs:
        budget = 250 * weights[f]
        while budget > 0:
            length = tb.rng.choice(sizes[f])
            frames.append(tb.make_frame([f], tb.rng.randrange(b.classes), length))
            budget -= b.cells(length)
    tb.rng.shuffle(frames)
    totals = {f: sum(fr.funcs()[0] == f for fr in frames) for f in funcs}
    await tb.feed(frames, depth=16)
    await tb.ingress_idle(40000)
    expect(not tb.sb.delivered, "a frame left before the host had PCIe credit")
    tb.dma.grant_pcie(host, 120)
    await finish(tb, 200000, "review_pcie_fairness")
    check_fair(tb, tb.sb.sequence(host), weights, totals, "credit-limited host")


# SAME-CYCLE ENQUEUE AND DEQUEUE
async def line_rate(tb, frames, rate):
    tb.offer_rate(rate)
    first = tb.ingress_frames
    start_beats = tb.ingress_beats
    tb.ingress_first = None
    await tb.feed(frames, depth=64)
    await tb.ingress_idle(20 * len(frames) + 20000)
    tb.offer_rate(1)
    span = tb.ingress_last - tb.ingress_first + 1
    return Fraction(tb.ingress_frames - first, span), tb.ingress_beats - start_beats


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def review_same_cycle_enqueue(dut):
    """64-byte frames at 297.6 Mpps over every queue, then one queue fed at a sweep of
    spacings so that an enqueue meets the dequeue that empties it."""
    tb = Tb(dut, BUILD, seed=105)
    b = tb.b
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    frames = [tb.make_frame([q // b.classes], q % b.classes, 64)
              for q in (tb.rng.randrange(b.queues) for _ in range(2000))]
    fpc, _ = await line_rate(tb, frames, float(LINE_RATE_64))
    tb.log.info("all queues: %.3f frames per cycle accepted", float(fpc))
    expect(fpc >= LINE_RATE_64,
           f"64-byte frames over every queue accepted at {float(fpc):.5f} per cycle, "
           f"offered {float(LINE_RATE_64):.5f}")
    await drain(tb, 40000)

    # one queue, spacing swept over the enqueue to dequeue distance
    func = b.funcs_of(1)[2]
    tclass = 2
    for gap in range(48):
        for _ in range(2):
            await send_now(tb, tb.make_frame([func], tclass, 64))
            await cycles(tb, gap)
    # two queues of one function, so one grant meets the other queue's enqueue
    for gap in range(24):
        await tb.send(tb.make_frame([func], tclass, 64))
        await tb.send(tb.make_frame([func], (tclass + 1) % b.classes, 64))
        await tb.ingress_idle(2000)
        await cycles(tb, gap)
    await finish(tb, 40000, "review_same_cycle_enqueue")


# EXACT FIXED CHARGE OVER A LONG RUN
def model_spread(b, host, weights, lengths, decisions):
    """Largest pair spread of the reference scheduler, both functions always backlogged."""
    wfq = HostWfq(b, host, [1] * b.functions)
    for f, w in weights.items():
        wfq.weight[f] = w
    for f in weights:
        for fid, length in enumerate(lengths[f]):
            wfq.push(f, 0, fid, length)
    order = wfq.run(limit=decisions)
    seq = [(f, n, fid) for f, _, fid, n in order]
    return fairness.worst_ratio(seq, weights, list(weights))


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def review_fixed_quantum(dut):
    """Two functions with weights 230 and 255 kept backlogged for 3,600 decisions. A
    reciprocal rounded to 4 fraction bits would cross the bound after about 3,100."""
    tb = Tb(dut, BUILD, seed=106)
    b = tb.b
    host = 0
    pair = [b.funcs_of(host)[1], b.funcs_of(host)[2]]
    weights = dict(zip(pair, (230, 255)))
    decisions = 3600
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in pair:
        tb.dma.grant_desc(f, 2000)
    tb.dma.grant_pcie(host, 4096)
    lengths = {f: [] for f in pair}
    sent = {f: 0 for f in pair}

    def frame_for(f):
        length = tb.rng.randint(1024, 2048)
        lengths[f].append(length)
        sent[f] += b.cells(length)
        return tb.make_frame([f], tb.rng.randrange(b.classes), length)

    # preload with the host held, then keep both backlogged
    mac = WireMac(tb, fifo_bytes=None)
    driver = cocotb.start_soon(mac.run())
    tb.set_host_ready(host, 0)
    for _ in range(60):
        for f in pair:
            mac.arrive(frame_for(f))
    await tb.wait_for(mac.idle, 40000, "the preload")
    tb.set_host_ready(host, 1)
    target = decisions * 2048
    backlog = 600  # cells per function
    beats = tb.sinks[host].func_beats
    moved = tb.cycle
    seen = 0
    while sum(tb.sb.per_func_bytes[f] for f in pair) < target:
        for f in pair:
            if sent[f] - beats[f] < backlog and mac.queued() < 4:
                mac.arrive(frame_for(f))
        await RisingEdge(dut.clk)
        if len(tb.sb.delivered) != seen:
            seen = len(tb.sb.delivered)
            moved = tb.cycle
        expect(tb.cycle - moved < 8000, "nothing delivered for 8000 cycles in the long run")
    await tb.wait_for(mac.idle, 40000, "the last frames")
    driver.cancel()
    await finish(tb, 400000, "review_fixed_quantum")
    totals = {f: len(lengths[f]) for f in pair}
    window, worst = check_fair(tb, tb.sb.sequence(host), weights, totals, "weights 230 and 255")
    reference = model_spread(b, host, weights, lengths, decisions)
    tb.log.info("reference model over %d decisions: worst pair at %.3f of the bound",
                decisions, float(reference))
    got = sum(n for f, n, _ in window)
    expect(got >= target * Fraction(9, 10),
           f"only {got} bytes in the backlogged window, the run needs {target}")


# EGRESS FIFO LINE RATE PER HOST
RATE_HOST = int(os.environ.get("HUM_RATE_HOST", "0"))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def review_egress_fifo(dut):
    """64-byte frames of both ports at line rate, 20,000 to the queues of one host (host 0,
    or the host HUM_RATE_HOST names). The ingress must keep up with the wire, and the host
    must take at least 0.8267 frames per cycle over the second half, with the mean of its
    held copies over the last quarter no higher than over the third."""
    tb = Tb(dut, BUILD, seed=107 + RATE_HOST)
    b = tb.b
    host = RATE_HOST
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb)
    before = set(mac.accepted)
    queues = [(f, c) for f in b.funcs_of(host) for c in range(b.classes)]
    run = await wire_run(tb, [host], LINE_RATE_FRAMES, 64, lambda: tb.rng.choice(queues))
    quarters = held_quarters(tb, [fid for fid in mac.accepted if fid not in before], [host])
    third, last = quarters[host]
    tb.log.info("host %d: %s, mean held %.2f over the third quarter and %.2f over the last",
                host, run.text(), float(third or 0), float(last or 0))
    await finish(tb, 20000, "review_egress_fifo")
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} per cycle")
    expect(run.worst_lag <= INGRESS_LAG,
           f"host {host}: the ingress fell {run.worst_lag} cycles behind the wire")
    short = []
    if run.delivered < RATE_64:
        short.append(f"host {host}: delivered at {float(run.delivered):.5f} frames per cycle "
                     f"over the second half, line rate {float(RATE_64):.5f}")
    short += levelling_problems(quarters)
    if short:
        raise KnownIssue("; ".join(short))


# BYTE CREDIT CLEARED WHEN A FUNCTION RUNS EMPTY
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def review_byte_credit(dut):
    """Function A is served single 64-byte frames, one decision each, then A and B are
    backlogged together. The bound holds from that moment, so A kept no credit."""
    tb = Tb(dut, BUILD, seed=108)
    b = tb.b
    host = 0
    a, c = b.funcs_of(host)[1], b.funcs_of(host)[2]
    await tb.start()
    for f in (a, c):
        tb.dma.grant_desc(f, 2000)
    tb.dma.grant_pcie(host, 4096)
    singles = 150
    for _ in range(singles):
        seen = len(tb.sb.delivered)
        await tb.send(tb.make_frame([a], 0, 64))
        await tb.wait_for(lambda: len(tb.sb.delivered) > seen, 4000, "a single frame of A")
        await cycles(tb, 8)
    start = len(tb.sb.delivered)

    tb.set_host_ready(host, 0)
    backlog = [tb.make_frame([f], tb.rng.randrange(b.classes), 1024)
               for _ in range(100) for f in (a, c)]
    await tb.feed(backlog, depth=16)
    await tb.ingress_idle(40000)
    tb.set_host_ready(host, 1)
    await finish(tb, 100000, "review_byte_credit")
    seq = [(f, n, fid) for _, h, f, _, n, fid, _ in tb.sb.delivered[start:] if h == host]
    check_fair(tb, seq, {a: 1, c: 1}, {a: 100, c: 100}, "after single frames")


# BROADCAST AND UNICAST AT LINE RATE
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def review_broadcast(dut):
    """Port 0 sends 64-byte lossy broadcast to every VF at line rate while port 1 sends
    unicast at line rate. Every unicast frame is taken as it arrives and delivered, refused
    broadcast copies are counted as lossy drops, and unicast tenants lose nothing."""
    tb = Tb(dut, BUILD, seed=109)
    b = tb.b
    await tb.start()
    await tb.regs.write(R.REP_LIMIT, (0xFFFF << 16) | REP_LOSSY)
    await tb.regs.commit()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb, probe=False)
    mac.fifo_bytes = 4096
    vfs = [f for h in range(b.hosts) for f in b.funcs_of(h)[:-1]]
    run = 8000
    ends = {"now": False}
    broadcasts = []

    def broadcast():
        while not ends["now"]:
            fr = tb.make_frame(vfs, 0, 64, port=0)
            broadcasts.append(fr)
            yield fr

    def unicast():
        while not ends["now"]:
            yield tb.make_frame([tb.rng.randrange(b.functions)], tb.rng.randrange(b.classes), 64,
                                port=1)

    # the replication queue decides which broadcast frames are dropped whole, so their copies
    # are optional and charge nothing in the model
    mac.optional = lambda fr: len(fr.funcs()) > 1
    mac.partners = [LinkPartner(0, b.classes, start=mac.now + 2, source=broadcast(), honor=False,
                                depth=1),
                    LinkPartner(1, b.classes, start=mac.now + 2, source=unicast(), honor=False,
                                depth=1)]
    await cycles(tb, run)
    ends["now"] = True
    await tb.wait_for(mac.idle, 20000, "the partners to stop")
    await tb.drain(200000)
    # broadcast copies are optional, so wait until they stop arriving before giving up on any
    seen = -1
    while seen != len(tb.sb.delivered):
        seen = len(tb.sb.delivered)
        await cycles(tb, 4000)
    tb.sb.forget_optional()
    dropped = len(tb.sb.dropped)
    cover.export(COVERAGE / "review_broadcast.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    copies = (len(broadcasts) - len(mac.lost[0])) * len(vfs)
    delivered = copies - dropped
    unicast_frames = [fr for fid, (fr, _) in tb.frames.items() if fr.port == 1]
    lag = max(mac.accepted[fr.fid][1] - mac.ideal_start[fr.fid] for fr in unicast_frames)
    tb.log.info("broadcast: %d broadcast frames (%d copies, %d delivered), %d unicast frames, "
                "worst unicast lag %d cycles, MAC lost %d broadcast and %d unicast frames, "
                "counters %s", len(broadcasts), copies, delivered, len(unicast_frames), lag,
                len(mac.lost[0]), len(mac.lost[1]), got)
    want = tb.model.totals()
    expect(got["admit"] == want["admit"] + delivered,
           f"CNT_ADMIT {got['admit']}, {want['admit']} unicast and {delivered} broadcast copies "
           "delivered")
    expect(got["drop_lossy"] == want["drop_lossy"] + dropped,
           f"CNT_DROP_LOSSY {got['drop_lossy']}, {dropped} broadcast copies not delivered")
    expect(got["drop_lossless"] == 0 and got["mark"] == want["mark"], f"counters {got}")
    await tb.check_stats()
    expect(mac.partners[1].sent * wire_cycles(64) >= run - 2 * wire_cycles(64),
           "setup: port 1 did not send at line rate")
    if mac.lost[1] or lag > INGRESS_LAG:
        raise KnownIssue(f"unicast held off behind broadcast: {len(mac.lost[1])} of "
                         f"{mac.partners[1].sent} unicast frames lost at the MAC, worst lag {lag} "
                         "cycles")


# LOSSLESS COPIES AGAINST THE PD SUPPLY
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def review_lossless_pds(dut):
    """MIN and SHARED full of one-cell frames, then 64-byte lossless frames replicated to
    every VF. Lossless copies must not be dropped while headroom is left."""
    tb = Tb(dut, BUILD, seed=110)
    b = tb.b
    port, lossless = 0, b.classes - 1
    vfs = [f for h in range(b.hosts) for f in b.funcs_of(h)[:-1]]
    pfs = [b.pf_of(h) for h in range(b.hosts)]
    shared = 64
    pools = b.rx_cells - SPEC_HEADROOM - shared - b.hosts * b.cells(b.max_frame)  # stall reserve
    per_vf = pools // len(vfs)
    for f in vfs:
        tb.cfg.min[f] = per_vf
    tb.cfg.min[vfs[0]] += pools - per_vf * len(vfs)
    tb.cfg.shared_size = shared
    for f in pfs:
        tb.cfg.alpha[f] = ALPHA_MAX
    tb.cfg.lossless[port][lossless] = True
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    hold_hosts(tb)
    fill = [tb.make_frame([f], 0, tb.rng.randint(60, 128)) for f in vfs
            for _ in range(tb.cfg.min[f])]
    fill += [tb.make_frame([pfs[k % len(pfs)]], 0, 64) for k in range(2 * shared)]
    await tb.feed(fill, depth=16)
    await tb.ingress_idle(60000)
    refused = sum(not a for fr in fill[-2 * shared:] for a in admitted(tb, fr))
    expect(refused > 0, "setup: the SHARED pool was not filled")
    fill_admitted = (await tb.check_counters())["admit"]

    # the number of PDs is not in the specification, so from here the model's decisions are
    # not exact, and delivered copies are checked as a subsequence of those offered
    tb.exact = False
    tb.sb.exact = False
    frames = 300  # under 416, so headroom is always left
    burst = [tb.make_frame(vfs, lossless, 64, port=port) for _ in range(frames)]
    await tb.feed(burst, depth=4)
    await tb.ingress_idle(60000)
    # every copy is optional here, so the drain cannot tell when the last one is out
    hold_hosts(tb, 1)
    seen = -1
    while seen != len(tb.sb.delivered):
        seen = len(tb.sb.delivered)
        await cycles(tb, 4000)
    await drain(tb, 20000)
    cover.export(COVERAGE / "review_lossless_pds.yml")
    tb.check()
    got = await tb.regs.counters()
    decided = sum(len(fr.funcs()) for fr in fill + burst)
    counted = got["admit"] + got["drop_lossy"] + got["drop_lossless"]
    expect(counted == decided, f"{counted} copy decisions counted, {decided} copies offered")
    expect(len(tb.sb.delivered) == got["admit"],
           f"{len(tb.sb.delivered)} copies delivered, CNT_ADMIT {got['admit']}")
    await tb.check_stats()
    # every burst frame is one cell, so at most one headroom cell per frame is in use
    tb.log.info("lossless PDs: %d of %d burst copies admitted, %d lossless copies dropped with "
                "at most %d of %d headroom cells in use", got["admit"] - fill_admitted,
                frames * len(vfs), got["drop_lossless"], frames, SPEC_HEADROOM)
    if got["drop_lossless"]:
        raise KnownIssue(f"{got['drop_lossless']} lossless copies dropped for lack of PDs with "
                         f"at least {SPEC_HEADROOM - frames} of {SPEC_HEADROOM} headroom cells left")
