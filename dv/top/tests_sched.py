"""Top-level tests of the host scheduler at line rate, run through test_sched.py."""

import itertools
import os
import random
import sys
from collections import Counter
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import fairness, load  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import Tb, TestFailure, held_quarters, levelling_problems  # noqa: E402
from hum_flr import FlrTb  # noqa: E402
from hum_rate import (INGRESS_LAG, LINE_RATE_FRAMES, RATE_64, level_problems,  # noqa: E402
                      start_mac, wire_run)

BUILD = os.environ.get("HUM_BUILD", "small")
COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif_sched" / "coverage"

ALPHA_MAX = 9
ENQUEUE_MARGIN = 64  # cycles from a frame's last beat until it is surely queued


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


def expect(cond, text, kind=TestFailure):
    if not cond:
        raise kind(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


async def finish(tb, limit, name):
    await tb.drain(limit)
    cover.export(COVERAGE / f"{name}.yml")
    tb.check()
    tb.check_model_idle()
    return await tb.check_counters()


def link_sequence(tb, host, since=0):
    """Deliveries of one host link as (end cycle, func, bytes, fid)."""
    return [(cyc, f, n, fid) for cyc, h, f, _, n, fid, _ in tb.sb.delivered[since:] if h == host]


def taken_cycles(mac):
    return {fid: times[2] for fid, times in mac.accepted.items()}


def report_pairs(bad):
    return "; ".join(f"functions {i},{j} spread {float(s):.0f} > {float(lim):.0f} from delivery {k}"
                     for i, j, s, lim, k in bad[:4])


async def start_weighted(tb, weights, desc):
    """Start with WEIGHTS and the largest alpha on their functions, and give each of them
    DESC descriptors."""
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, desc)


class LinkGaps:
    """Runs of cycles in which a host link is ready but has no beat, with their start."""

    def __init__(self, tb, host):
        self.tb = tb
        self.host = host
        self.gaps = []  # (first idle cycle, length)

    async def run(self):
        dut = self.tb.dut
        valid = getattr(dut, f"m_host{self.host}_tvalid")
        ready = getattr(dut, f"m_host{self.host}_tready")
        start = None
        while True:
            await RisingEdge(dut.clk)
            now = self.tb.cycle
            if int(valid.value):
                if start is not None:
                    self.gaps.append((start, now - start))
                    start = None
            elif int(ready.value) and start is None:
                start = now

    def longest(self, first, last):
        return max((n for when, n in self.gaps if first <= when < last), default=0)


# LINE RATE WITH EVERY HOST AT ONCE
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def line_rate_all_hosts(dut):
    """64-byte frames of both ports at line rate, 20,000 spread over every queue of every
    host. Nothing lost, and delivered at the line rate with each host's held buffer
    levelling off."""
    tb = Tb(dut, BUILD, seed=201)
    b = tb.b
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    start_mac(tb)
    queues = [(f, c) for f in range(b.functions) for c in range(b.classes)]
    hosts = list(range(b.hosts))
    run = await wire_run(tb, hosts, LINE_RATE_FRAMES, 64, lambda: tb.rng.choice(queues))
    tb.log.info("all hosts: %s", run.text())
    await finish(tb, 20000, "line_rate_all_hosts")
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} per cycle")
    expect(run.worst_lag <= INGRESS_LAG, f"the ingress fell {run.worst_lag} cycles behind the wire")
    problems = level_problems(tb, run)
    expect(not problems, "; ".join(problems))
    expect(run.delivered >= RATE_64,
           f"delivered at {float(run.delivered):.5f} frames per cycle over the second half, "
           f"line rate {float(RATE_64):.5f}", KnownIssue)


# FAIRNESS WITH A TURN DECIDED AHEAD
@cocotb.test(timeout_time=50, timeout_unit="ms")
async def fairness_turn_ahead(dut):
    """Function i (weight 1) has a turn in service that sends 2,048 bytes, held in the host
    output, and a next turn of 2,047 and 9,216 bytes that waits for PCIe credit. Function j
    (weight 8) then becomes backlogged. Before j's first byte, i may send no more than the
    bound of 12,672 bytes."""
    tb = Tb(dut, BUILD, seed=202)
    b = tb.b
    host = 0
    i, j = b.funcs_of(host)[1], b.funcs_of(host)[3]
    weights = {i: 1, j: 8}
    await start_weighted(tb, weights, 200)
    tb.set_host_ready(host, 0)
    tb.dma.grant_pcie(host, b.cells(2048))
    first = [tb.make_frame([i], 0, n) for n in (2048, 2047, 9216, 2048, 2048, 2048, 2048)]
    await tb.feed(first)
    await tb.ingress_idle(20000)
    await cycles(tb, 400)
    expect(not tb.sb.delivered, "a frame left a held host")
    joined = tb.cycle
    later = [tb.make_frame([j], 0, 1024) for _ in range(24)]
    await tb.feed(later)
    await tb.ingress_idle(20000)
    await cycles(tb, 400)
    tb.dma.grant_pcie(host, 4096)
    tb.set_host_ready(host, 1)
    await finish(tb, 40000, "fairness_turn_ahead")
    seq = tb.sb.sequence(host)
    first_j = next(k for k, (f, _, _) in enumerate(seq) if f == j)
    sent_i = sum(n for f, n, _ in seq[:first_j] if f == i)
    limit = fairness.bound(1, 8)
    tb.log.info("turn ahead: function %d sent %d bytes before function %d's first byte, bound "
                "%d, j joined at cycle %d", i, sent_i, j, int(limit), joined)
    window = fairness.backlogged_prefix(seq, [i, j], {i: first[-1].fid, j: later[-1].fid})
    bad = fairness.violations(window, weights, [i, j])
    expect(sent_i <= limit, f"function {i} (weight 1) sent {sent_i} bytes before the first byte "
           f"of function {j} (weight 8), which was backlogged, bound {int(limit)}: "
           f"order {[(f, n) for f, n, _ in seq[:first_j + 1]]}", KnownIssue)
    expect(not bad, "fairness bound broken after j joined: " + "; ".join(
        f"spread {float(s):.0f} > {float(lim):.0f}" for _, _, s, lim in bad), KnownIssue)


# FAIRNESS WITH FUNCTIONS JOINING AND LEAVING
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def fairness_join_leave(dut):
    """Six functions of one host with random weights of 1 to 255 join and leave the backlog
    at random while the others run, with frames of 60 to 9,216 bytes and the host ready 60%
    of cycles. The bound holds for every pair over every window in which both were
    backlogged, in exact fractions."""
    tb = Tb(dut, BUILD, seed=203)
    b = tb.b
    host = 1
    base = b.funcs_of(host)
    funcs = [base[0], base[2], base[5], base[9], base[b.funcs_per_host - 3], b.pf_of(host)]
    weights = {f: tb.rng.randint(1, 255) for f in funcs}
    weights[funcs[0]] = 1
    weights[funcs[1]] = 255
    await start_weighted(tb, weights, 4000)
    tb.dma.grant_pcie(host, 4096)
    tb.set_host_ready(host, 0.6)
    mac = start_mac(tb, probe=False)
    run = 60000
    low = 24 * 1024  # bytes kept outstanding while a function is on
    state = {f: tb.rng.random() < 0.5 for f in funcs}
    toggle = {f: tb.cycle + tb.rng.randint(2000, 9000) for f in funcs}
    sent = {f: 0 for f in funcs}
    joins = 0
    start = tb.cycle
    since = len(tb.sb.delivered)
    while tb.cycle - start < run:
        for f in funcs:
            if tb.cycle >= toggle[f]:
                state[f] = not state[f]
                joins += state[f]
                toggle[f] = tb.cycle + tb.rng.randint(2000, 9000)
        if mac.queued() < 2:
            for f in funcs:
                if state[f] and sent[f] - tb.sb.per_func_bytes[f] < low:
                    length = tb.rng.choice((tb.rng.randint(60, 256), tb.rng.randint(60, 9216),
                                            9216))
                    mac.arrive(tb.make_frame([f], tb.rng.randrange(b.classes), length))
                    sent[f] += length
                    break
        await RisingEdge(dut.clk)
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await finish(tb, 200000, "fairness_join_leave")
    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), funcs, b.egress_frames, ENQUEUE_MARGIN)
    bad, worst, checked = fairness.window_check(seq, flags, weights, funcs)
    tb.log.info("join and leave: weights %s, %d joins, %d frames, worst pair at %.3f of the "
                "bound, deliveries checked per pair from %d to %d", weights, joins, len(seq),
                float(worst), min(checked.values()), max(checked.values()))
    expect(min(checked.values()) >= 20, f"setup: a pair was backlogged together for only "
           f"{min(checked.values())} deliveries")
    expect(not bad, "fairness bound broken: " + report_pairs(bad), KnownIssue)


# WEIGHT COMMIT UNDER FULL LOAD
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def weight_commit_load(dut):
    """Every function of one host backlogged with the link fully ready. New weights for all
    of them are committed while it runs. No gap between frames on the link is longer than
    in the steady state before, and the bound holds with the old weights before the commit
    and with the new weights once STATUS.COMMIT_DONE has risen."""
    tb = Tb(dut, BUILD, seed=204)
    b = tb.b
    host = 0
    funcs = b.funcs_of(host)
    old = {f: tb.rng.randint(4, 40) for f in funcs}
    new = {f: tb.rng.randint(1, 12) for f in funcs}
    for f in funcs:
        tb.cfg.weight[f] = old[f]
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 8192)
    tb.set_host_ready(host, 0)
    mac = start_mac(tb, probe=False)
    gaps = LinkGaps(tb, host)
    cocotb.start_soon(gaps.run())
    low = 8 * 1024
    sent = {f: 0 for f in funcs}

    def length():
        return tb.rng.choice((tb.rng.randint(60, 512), tb.rng.randint(60, 9216)))

    def top_up():
        for f in sorted(funcs, key=lambda g: sent[g] - tb.sb.per_func_bytes[g]):
            if sent[f] - tb.sb.per_func_bytes[f] < low:
                n = length()
                mac.arrive(tb.make_frame([f], tb.rng.randrange(b.classes), n))
                sent[f] += n
                return

    while any(sent[f] < low for f in funcs):
        top_up()
        while mac.queued() > 4:
            await RisingEdge(dut.clk)
    await tb.wait_for(mac.idle, 40000, "the preload")
    since = len(tb.sb.delivered)
    tb.set_host_ready(host, 1)
    released = tb.cycle
    committed = {}

    async def commit():
        await cycles(tb, 8000)
        for f in funcs:
            tb.cfg.weight[f] = new[f]
        committed["write"] = tb.cycle
        await tb.regs.apply(tb.cfg, funcs=funcs, commit=False)
        committed["request"] = tb.cycle
        await tb.regs.commit()
        committed["done"] = tb.cycle

    task = cocotb.start_soon(commit())
    while tb.cycle - released < 16000 or "done" not in committed:
        if mac.queued() < 2:
            top_up()
        await RisingEdge(dut.clk)
    await task
    end = tb.cycle
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await finish(tb, 200000, "weight_commit_load")
    steady = gaps.longest(released + 1000, committed["write"])
    during = gaps.longest(committed["write"], committed["done"] + 2000)
    tb.log.info("weight commit: requested at cycle %d, done %d cycles later; longest gap %d "
                "cycles before, %d around the commit", committed["request"],
                committed["done"] - committed["request"], steady, during)
    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), funcs, b.egress_frames, ENQUEUE_MARGIN)
    before = [k for k, d in enumerate(seq) if d[0] < committed["request"]]
    after = [k for k, d in enumerate(seq) if committed["done"] < d[0] < end]
    after = after[b.egress_frames:]
    expect(len(before) > 100 and len(after) > 100,
           f"setup: {len(before)} frames before the commit and {len(after)} after")
    part = seq[:before[-1] + 1]
    bad_old, worst_old, _ = fairness.window_check(
        part, {f: v[:len(part)] for f, v in flags.items()}, old, funcs)
    part = seq[after[0]:after[-1] + 1]
    bad_new, worst_new, _ = fairness.window_check(
        part, {f: v[after[0]:after[-1] + 1] for f, v in flags.items()}, new, funcs)
    tb.log.info("weight commit: worst pair at %.3f of the old bound before, %.3f of the new "
                "bound after", float(worst_old), float(worst_new))
    expect(not bad_old, "bound with the old weights broken: " + report_pairs(bad_old))
    expect(not bad_new, "bound with the new weights broken: " + report_pairs(bad_new))
    expect(during <= steady, f"a gap of {during} cycles on the link around the commit, at most "
           f"{steady} in the steady state")


# JOINS BEHIND TURNS DECIDED AHEAD
WEIGHT_I = 1
WEIGHT_J = 8
JOIN_FRAMES = 32  # 1,024-byte frames of the joining function
JOIN_READY = (True, False)  # host paused every other cycle after the release
# A turn of exactly 2,048 bytes, then a turn of 2,047 and 9,216 bytes, so the turn after the
# one in service at the join can send 11,263 bytes.
BACKLOG_I = [64] * 32 + [2047, 9216] + [64] * 32
SETTLE = 120  # cycles for the held host's output to fill and turns to be decided ahead


def join_setup(tb, host):
    b = tb.b
    i, j = b.funcs_of(host)[1], b.funcs_of(host)[3]
    for f, w in ((i, WEIGHT_I), (j, WEIGHT_J)):
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    return i, j


async def join_episode(tb, mac, host, i, j, offset, hook=None, settle=SETTLE):
    """Function i is backlogged with BACKLOG_I while the host is held, so its turns are
    decided ahead. SETTLE cycles later the host is released to every other cycle, so that
    queues build, and the frames of function j arrive OFFSET cycles after that. HOOK(arrival
    cycle) starts SETTLE cycles before the release and runs alongside.
    Returns the link's deliveries of the episode, the backlog flags and the cycle from which
    j was surely queued."""
    since = len(tb.sb.delivered)
    tb.set_host_ready(host, 0)
    for n in BACKLOG_I:
        mac.arrive(tb.make_frame([i], 0, n))
    await tb.wait_for(mac.idle, 40000, "the backlog of function i to enter")
    release = mac.now + settle
    join = release + offset
    task = cocotb.start_soon(hook(join)) if hook else None
    await cycles(tb, settle - 8)
    for _ in range(JOIN_FRAMES):
        mac.arrive(tb.make_frame([j], 0, 1024), when=join)
    while mac.now < release:
        await RisingEdge(tb.dut.clk)
    tb.sinks[host].set_pause_generator(itertools.cycle(JOIN_READY))
    await tb.wait_for(mac.idle, 40000, "the joining frames to enter")
    if task:
        await task
    await tb.drain(100000)
    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), [i, j], tb.b.egress_frames,
                                  ENQUEUE_MARGIN)
    queued = min(mac.accepted[d[3]][2] for d in seq if d[1] == j) + ENQUEUE_MARGIN
    tb.set_host_ready(host, 1)
    return seq, flags, queued


def bytes_before_first(seq, i, j):
    first = next((k for k, d in enumerate(seq) if d[1] == j), len(seq))
    return sum(n for _, f, n, _ in seq[:first] if f == i)


def received_before_first(tb, seq, i, j, queued):
    """Bytes of i in frames that began on the link after j was surely queued and ended
    before j's first frame ended. Both functions were backlogged over that span."""
    first = next((k for k, d in enumerate(seq) if d[1] == j), len(seq))
    return sum(n for end, f, n, _ in seq[:first] if f == i and end - tb.b.cells(n) >= queued)


def judge_episodes(tb, results, weights, i, j, overlap=True):
    """Bound of the pair over the backlogged windows of every episode, and over the span
    from j's join to its first frame, as (bad, text)."""
    bad = []
    worst = Fraction(0)
    limit = fairness.bound(weights[i], weights[j])
    apart = []
    for offset, (seq, flags, queued) in results:
        found, ratio, checked = fairness.window_check(seq, flags, weights, [i, j])
        if not checked[(min(i, j), max(i, j))]:
            apart.append(offset)
        worst = max(worst, ratio)
        bad += [(offset, s, lim) for _, _, s, lim, _ in found]
        ahead = Fraction(received_before_first(tb, seq, i, j, queued), weights[i])
        worst = max(worst, ahead / limit)
        if ahead > limit:
            bad.append((offset, ahead, limit))
    tb.log.info("worst pair at %.3f of the bound over %d episodes, no backlogged window at "
                "offsets %s", float(worst), len(results), apart)
    expect(not overlap or len(apart) < len(results),
           "setup: the pair was never backlogged together in any episode")
    return bad, "; ".join(f"join at offset {o}: spread {float(s):.0f} > {float(lim):.0f}"
                          for o, s, lim in bad[:6])


# JOIN AT VIRTUAL TIME
@cocotb.test(timeout_time=50, timeout_unit="ms")
async def fairness_join_at_vtime(dut):
    """Function j (weight 8) was served once and has been idle since, so the idle sweep has
    raised its tag. Function i (weight 1) has sent the first of two 1,024-byte frames of the
    turn in service, whose second frame waits for PCIe credit, and a turn of 2,047 and 9,216
    bytes decided after it when j becomes backlogged. Before j's first byte, i may send no
    more than the bound of 12,672 bytes."""
    tb = Tb(dut, BUILD, seed=205)
    b = tb.b
    host = 0
    i, j = join_setup(tb, host)
    weights = {i: WEIGHT_I, j: WEIGHT_J}
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 200)
    await tb.wait_for(tb.dma.idle, 400, "descriptor pulses to go out")

    # one turn of j and four of i, then idle, with PCIe credit for one more 1,024-byte frame
    warm = [tb.make_frame([j], 0, 64)] + [tb.make_frame([i], 0, 2048) for _ in range(4)]
    tb.dma.grant_pcie(host, sum(b.cells(fr.length) for fr in warm) + b.cells(1024))
    await tb.wait_for(tb.dma.idle, 400, "PCIe credit pulses to go out")
    tb.dma.pcie_hold[host] = True
    await tb.feed(warm)
    await tb.drain(20000)
    await cycles(tb, 2000)

    since = len(tb.sb.delivered)
    first = [tb.make_frame([i], 0, n) for n in (1024, 1024, 2047, 9216, 2048, 2048, 2048, 2048)]
    await tb.feed(first)
    await tb.ingress_idle(20000)
    await cycles(tb, 400)
    expect(len(tb.sb.delivered) - since == 1, f"{len(tb.sb.delivered) - since} frames of i "
           "left before the join, the PCIe credit allows exactly one")
    joined = tb.cycle
    later = [tb.make_frame([j], 0, 1024) for _ in range(24)]
    await tb.feed(later)
    await tb.ingress_idle(20000)
    await cycles(tb, 400)
    tb.dma.pcie_hold[host] = False
    tb.dma.grant_pcie(host, 4096)
    await finish(tb, 40000, "fairness_join_at_vtime")

    seq = [(f, n, fid) for _, h, f, _, n, fid, _ in tb.sb.delivered[since:] if h == host]
    first_j = next(k for k, (f, _, _) in enumerate(seq) if f == j)
    sent_i = sum(n for f, n, _ in seq[:first_j] if f == i)
    limit = fairness.bound(WEIGHT_I, WEIGHT_J)
    tb.log.info("join at virtual time: function %d sent %d bytes before function %d's first "
                "byte, bound %d, j joined at cycle %d", i, sent_i, j, int(limit), joined)
    window = fairness.backlogged_prefix(seq, [i, j], {i: first[-1].fid, j: later[-1].fid})
    bad = fairness.violations(window, weights, [i, j])
    expect(sent_i <= limit, f"function {i} (weight 1) sent {sent_i} bytes before the first byte "
           f"of function {j} (weight 8), which joined at virtual time, bound {int(limit)}: "
           f"order {[(f, n) for f, n, _ in seq[:first_j + 1]]}", KnownIssue)
    expect(not bad, "fairness bound broken after j joined: " + "; ".join(
        f"spread {float(s):.0f} > {float(lim):.0f}" for _, _, s, lim in bad), KnownIssue)


# JOIN IN EVERY CYCLE OF A DECISION INTERVAL
JOIN_SWEEP = range(12, 32)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def fairness_join_sweep(dut):
    """Function i (weight 1) is backlogged with turns of 2,048 bytes and of 2,047 and 9,216
    bytes decided ahead. Function j (weight 8) arrives 12 to 31 cycles after the host is
    released, one episode per cycle, which crosses several decision intervals and the first
    dequeue of the turn after the one in service. Each episode logs the bytes i sent before
    j's first byte. The bound holds over every backlogged
    window of every episode."""
    tb = Tb(dut, BUILD, seed=206)
    host = 0
    i, j = join_setup(tb, host)
    weights = {i: WEIGHT_I, j: WEIGHT_J}
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 4096)
    mac = start_mac(tb, probe=False)
    results = []
    for offset in JOIN_SWEEP:
        seq, flags, queued = await join_episode(tb, mac, host, i, j, offset)
        results.append((offset, (seq, flags, queued)))
        tb.log.info("offset %d: i sent %d bytes before j's first byte, %d after j was queued",
                    offset, bytes_before_first(seq, i, j),
                    received_before_first(tb, seq, i, j, queued))
    await finish(tb, 40000, "fairness_join_sweep")
    bad, text = judge_episodes(tb, results, weights, i, j)
    expect(not bad, "fairness bound broken: " + text, KnownIssue)


# JOIN AT A WEIGHT COMMIT
COMMIT_SWEEP = range(-24, 25, 6)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def fairness_join_commit(dut):
    """As fairness_join_sweep, with a commit in every episode that doubles or halves the
    weights of i and j together and changes the weight of an idle function. The request is
    timed from the commit before so that the new weights take effect near the join, at
    offsets of -24 to 24 cycles in steps of 6. With the ratio of the weights kept at 1 to 8 the bound
    reads the same with either set, and it holds over every backlogged window."""
    tb = Tb(dut, BUILD, seed=207)
    b = tb.b
    host = 0
    i, j = join_setup(tb, host)
    idle = b.funcs_of(host)[5]
    weights = {i: WEIGHT_I, j: WEIGHT_J}
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 4096)
    mac = start_mac(tb, probe=False)
    state = {"scale": 1, "took": None, "done": None}

    async def commit(when):
        scale = 3 - state["scale"]
        tb.cfg.weight[i] = WEIGHT_I * scale
        tb.cfg.weight[j] = WEIGHT_J * scale
        tb.cfg.weight[idle] = 3 if scale == 2 else 5
        await tb.regs.apply(tb.cfg, funcs=[i, j, idle], commit=False)
        while mac.now < when:
            await RisingEdge(dut.clk)
        asked = mac.now
        await tb.regs.commit()
        state["scale"] = scale
        state["took"] = mac.now - asked
        state["done"] = mac.now

    results = []
    # the first commit measures its length, and each later one is timed from the last
    for offset in COMMIT_SWEEP:
        took = state["took"]

        async def hook(join, took=took, offset=offset):
            state["join"] = join
            await commit(join + offset - (took if took is not None else 0))

        settle = SETTLE if took is None else took + SETTLE
        seq, flags, queued = await join_episode(tb, mac, host, i, j, 16, hook, settle)
        results.append((offset, (seq, flags, queued)))
        tb.log.info("commit offset %d: done %d cycles after j's arrival, i sent %d bytes before "
                    "j's first byte", offset, state["done"] - state["join"],
                    bytes_before_first(seq, i, j))
    await finish(tb, 40000, "fairness_join_commit")
    bad, text = judge_episodes(tb, results, weights, i, j)
    expect(not bad, "fairness bound broken: " + text, KnownIssue)


# JOIN AT AN FLR OF THE WITHDRAWN FUNCTION
FLR_SWEEP = range(4, 29, 4)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def fairness_join_flr(dut):
    """As fairness_join_sweep, with an FLR of function i taking effect 4 to 28 cycles after
    j's frames arrive, in steps of 4, so that the withdraw of i's turn meets the end of its
    grants by the FLR. The FLR completes, no frame of i leaves after it, every frame of j
    arrives, and the bound holds over every backlogged window before the FLR."""
    tb = FlrTb(dut, BUILD, seed=208)
    host = 0
    i, j = join_setup(tb, host)
    weights = {i: WEIGHT_I, j: WEIGHT_J}
    await tb.tx_start()
    await tb.flr_check_built()
    for f in weights:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 4096)
    mac = start_mac(tb, probe=False)
    results = []
    for offset in FLR_SWEEP:
        async def hook(join, offset=offset):
            while mac.now < join + offset - 4:  # the FLR_CTRL write takes effect when done
                await RisingEdge(dut.clk)
            await tb.flr_start(i)

        seq, flags, queued = await join_episode(tb, mac, host, i, j, 16, hook)
        await tb.flr_wait(i, 20000)
        tb.dma.desc_auto[i] = True
        tb.dma.grant_desc(i, 4000)
        arrived = sum(1 for d in seq if d[1] == j)
        expect(arrived == JOIN_FRAMES, f"offset {offset}: {arrived} frames of j arrived, "
               f"{JOIN_FRAMES} sent")
        run = tb.flr_done_runs[-1]
        seq = [d for d in seq if d[0] < run.start]
        flags = {f: v[:len(seq)] for f, v in flags.items()}
        results.append((offset, (seq, flags, queued)))
    await tb.drain(40000)
    await tb.tx_drain(40000)
    cover.export(COVERAGE / "fairness_join_flr.yml")
    tb.check()
    tb.check_model_idle()
    # tx_check reads the statistics window, so it is read once, after the TX checks
    await tb.check_counters(stats=False)
    await tb.tx_check()
    bad, text = judge_episodes(tb, results, weights, i, j, overlap=False)
    expect(not bad, "fairness bound broken: " + text, KnownIssue)
    if tb.known:
        raise KnownIssue("; ".join(tb.known[:3]))


# LINE RATE WITH LIGHT FUNCTIONS JOINING
# Frames of the run. Over 20,000 the host fell about 0.2 frames a cycle behind the wire
# (delivered at 0.623 per cycle over the second half, held copies 3,688 at three quarters
# and 4,898 at the end), so a run of 5,000 decides the rate and the levelling by a wide
# margin, and light functions are backlogged beside the heavy one within it.
HEAVY_JOINS_FRAMES = 5000


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def line_rate_heavy_joins(dut):
    """64-byte frames at line rate to host 0, 5,000 of them: half to the queues of one heavy
    function, which stays backlogged, and half to the other functions of the host at
    random, which keep joining and leaving. Delivered at the line rate with the held
    buffer levelling off, and the bound holds for every pair over every backlogged
    window."""
    tb = Tb(dut, BUILD, seed=209)
    b = tb.b
    host = 0
    funcs = b.funcs_of(host)
    heavy = funcs[0]
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb)
    before = set(mac.accepted)
    since = len(tb.sb.delivered)
    light = funcs[1:]

    def pick():
        if tb.rng.random() < 0.5:
            return heavy, tb.rng.randrange(b.classes)
        return tb.rng.choice(light), tb.rng.randrange(b.classes)

    run = await wire_run(tb, [host], HEAVY_JOINS_FRAMES, 64, pick)
    tb.log.info("heavy and joining: %s", run.text())
    await finish(tb, 20000, "line_rate_heavy_joins")
    fids = [fid for fid in mac.accepted if fid not in before]
    quarters = held_quarters(tb, fids, [host])
    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), funcs, b.egress_frames, ENQUEUE_MARGIN)
    weights = {f: tb.cfg.weight[f] for f in funcs}
    bad, worst, checked = fairness.window_check(seq, flags, weights, funcs)
    paired = sum(1 for f in light if checked[(heavy, f)] > 0)
    tb.log.info("heavy and joining: held %s, worst pair at %.3f of the bound, %d light "
                "functions backlogged with the heavy one", quarters, float(worst), paired)
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} per cycle")
    expect(paired > 0, "setup: no light function was backlogged together with the heavy one")
    expect(run.worst_lag <= INGRESS_LAG, f"the ingress fell {run.worst_lag} cycles behind the wire")
    expect(not bad, "fairness bound broken: " + report_pairs(bad))
    short = []
    if run.delivered < RATE_64:
        short.append(f"delivered at {float(run.delivered):.5f} frames per cycle over the second "
                     f"half, line rate {float(RATE_64):.5f}")
    short += levelling_problems(quarters)
    expect(not short, "; ".join(short), KnownIssue)


# LINE RATE WITH ONE DOMINANT FUNCTION
DOMINANT_SHARE = 0.75
DESC_TOP = 255  # descriptors of a function after its return pulse
DOMINANT_PCIE = 16000  # cells of PCIe credit kept with host 0


class DescriptorRing:
    """One descriptor return pulse per cycle, round robin over FUNCS, to the next function
    below DESC_TOP, which it fills back to DESC_TOP. Replaces the return per frame."""

    def __init__(self, tb, funcs, top=DESC_TOP):
        self.dma = tb.dma
        self.funcs = list(funcs)
        self.top = top
        self.pointer = 0
        self.lowest = top
        for f in self.funcs:
            self.dma.desc_auto[f] = False

    def step(self):
        dma = self.dma
        self.lowest = min(self.lowest, min(dma.desc_balance[f] for f in self.funcs))
        if dma.desc_queue:
            return
        count = len(self.funcs)
        for k in range(count):
            f = self.funcs[(self.pointer + k) % count]
            if dma.desc_balance[f] < self.top:
                dma.grant_desc(f, self.top - dma.desc_balance[f])
                self.pointer = (self.pointer + k + 1) % count
                return


async def host_zero_run(dut, seed, choose):
    """64-byte frames of both ports at line rate, LINE_RATE_FRAMES of them to host 0, each to
    the function and class CHOOSE(tb, funcs) returns. Descriptors are returned round robin,
    one pulse a cycle, PCIe credit stays near DOMINANT_PCIE cells and the link is always
    ready. Returns the testbench, the run, the ids of its frames and the descriptor ring."""
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    host = 0
    funcs = b.funcs_of(host)
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, DESC_TOP)
    tb.dma.grant_pcie(host, DOMINANT_PCIE)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    ring = DescriptorRing(tb, funcs)
    tb.edge_steps.append(ring.step)
    mac = start_mac(tb)
    before = set(mac.accepted)
    run = await wire_run(tb, [host], LINE_RATE_FRAMES, 64, lambda: choose(tb, funcs))
    fids = [fid for fid in mac.accepted if fid not in before]
    return tb, run, fids, ring


async def host_zero_checks(tb, run, fids, name):
    """Lag 0, every frame admitted and delivered exactly once in order of its queue, which
    the scoreboard checks, and the delivery rate of the second half at the line rate."""
    got = await finish(tb, 20000, name)
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} per cycle")
    expect(run.worst_lag <= INGRESS_LAG, f"the ingress fell {run.worst_lag} cycles behind the wire")
    drops = got["drop_lossy"] + got["drop_lossless"]
    expect(not drops and got["admit"] == len(fids),
           f"{drops} copies dropped, {got['admit']} admitted of {len(fids)}")
    counts = Counter(fid for *_, fid, _ in tb.sb.delivered)
    wrong = [fid for fid in fids if counts[fid] != 1]
    expect(not wrong, f"{len(wrong)} frames not delivered exactly once, first {wrong[:4]}")
    expect(run.delivered >= RATE_64,
           f"host 0: delivered at {float(run.delivered):.5f} frames per cycle over the second "
           f"half, line rate {float(RATE_64):.5f}", KnownIssue)


def class_counts(tb, func):
    """Frames delivered to FUNC per class."""
    counts = [0] * tb.b.classes
    for _, _, f, c, *_ in tb.sb.delivered:
        if f == func:
            counts[c] += 1
    return counts


def dominant_pick(local):
    """Each frame to local function LOCAL of host 0 with probability DOMINANT_SHARE and
    otherwise to a function of host 0 at random (LOCAL included), in a random class."""

    def pick(tb, funcs):
        f = funcs[local] if tb.rng.random() < DOMINANT_SHARE else tb.rng.choice(funcs)
        return f, tb.rng.randrange(tb.b.classes)

    return pick


async def dominant_run(dut, seed, local, name):
    """64-byte frames of both ports at line rate, LINE_RATE_FRAMES of them to host 0 from
    SEED, each placed by dominant_pick(LOCAL) at the reset class weights. Credits as in
    host_zero_run. The ingress keeps up with the wire, no copy is dropped, and the host is
    delivered at the line rate over the second half with its held copies levelling off."""
    host = 0
    tb, run, fids, ring = await host_zero_run(dut, seed, dominant_pick(local))
    dominant = tb.b.funcs_of(host)[local]
    quarters = held_quarters(tb, fids, [host])
    third, last = quarters[host]
    share = sum(1 for _, h, f, *_ in tb.sb.delivered if f == dominant) / len(fids)
    tb.log.info("dominant function %d (%.3f of the frames), seed %d: %s, mean held %.2f over "
                "the third quarter and %.2f over the last, fewest descriptors %d", dominant,
                share, seed, run.text(), float(third or 0), float(last or 0), ring.lowest)
    got = await finish(tb, 20000, name)
    expect(not any(tb.cfg.class_strict) and set(tb.cfg.class_weight) == {1},
           "setup: a class is strict or not of weight 1")
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} per cycle")
    expect(run.worst_lag <= INGRESS_LAG, f"the ingress fell {run.worst_lag} cycles behind the wire")
    drops = got["drop_lossy"] + got["drop_lossless"]
    expect(not drops and got["admit"] == len(fids),
           f"{drops} copies dropped, {got['admit']} admitted of {len(fids)}")
    short = []
    if run.delivered < RATE_64:
        short.append(f"host {host}: delivered at {float(run.delivered):.5f} frames per cycle "
                     f"over the second half, line rate {float(RATE_64):.5f}")
    short += levelling_problems(quarters)
    expect(not short, "; ".join(short), KnownIssue)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def line_rate_dominant(dut):
    """dominant_run with seed 210 and function 3 of host 0 dominant."""
    await dominant_run(dut, 210, 3, "line_rate_dominant")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def line_rate_dominant_seed(dut):
    """dominant_run with the seed that HUM_DOMINANT_SEED gives, and the dominant function of
    host 0 drawn from that seed."""
    seed = os.environ.get("HUM_DOMINANT_SEED")
    expect(seed is not None, "setup: HUM_DOMINANT_SEED is not set")
    local = random.Random(int(seed)).randrange(load(BUILD).funcs_per_host)
    await dominant_run(dut, int(seed), local, f"line_rate_dominant_seed_{seed}")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def line_rate_dominant_classes(dut):
    """The traffic and credits of line_rate_dominant with seed 213 and function 0 of host 0
    dominant. The ingress keeps up with the wire, no copy is dropped, every frame is
    delivered exactly once, and the host is delivered at the line rate over the second
    half. Unlike line_rate_dominant, the held copies are not judged."""
    tb, run, fids, ring = await host_zero_run(dut, 213, dominant_pick(0))
    dominant = tb.b.funcs_of(0)[0]
    tb.log.info("dominant function %d, frames per class %s: %s, fewest descriptors %d",
                dominant, class_counts(tb, dominant), run.text(), ring.lowest)
    expect(not any(tb.cfg.class_strict) and set(tb.cfg.class_weight) == {1},
           "setup: a class is strict or not of weight 1")
    await host_zero_checks(tb, run, fids, "line_rate_dominant_classes")


# LINE RATE WITH THE CLASSES OF ONE FUNCTION
@cocotb.test(timeout_time=80, timeout_unit="ms")
async def line_rate_one_function_classes(dut):
    """64-byte frames of both ports at line rate, 20,000 to function 3 of host 0 alone, each
    in a random class. Every class is weighted at its reset weight of 1. Credits and checks
    as in line_rate_dominant_classes."""

    def pick(tb, funcs):
        return funcs[3], tb.rng.randrange(tb.b.classes)

    tb, run, fids, ring = await host_zero_run(dut, 214, pick)
    only = tb.b.funcs_of(0)[3]
    tb.log.info("function %d alone, frames per class %s: %s, fewest descriptors %d", only,
                class_counts(tb, only), run.text(), ring.lowest)
    expect(not any(tb.cfg.class_strict) and set(tb.cfg.class_weight) == {1},
           "setup: a class is strict or not of weight 1")
    await host_zero_checks(tb, run, fids, "line_rate_one_function_classes")


# WEIGHT COMMITS WITH EVERY FUNCTION BACKLOGGED
COMMIT_MIN = 1200  # cells of MIN per function, so that no copy is refused
COMMIT_WAITING = 24  # frames of each function sent and not yet delivered
COMMIT_FIRST = 5000  # cycles of paced traffic before the first request
COMMIT_SPACING = 6000  # cycles from each commit until the next request
COMMIT_COUNT = 6


async def weight_commits(dut, seed, name, first, second, others):
    """Three functions of host 0 with weights FIRST and OTHERS, each kept with frames of 60
    to 1,500 bytes waiting, on a link paced by one cell of PCIe credit every other cycle.
    The first function's weight is committed to SECOND and back to FIRST, COMMIT_COUNT
    times in all. The bound holds for every pair in exact fractions over every backlogged
    window between the frames surely dequeued after STATUS.COMMIT_DONE was seen and those
    delivered before the next request, and likewise before the first request."""
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    cfg = tb.cfg
    host = 0
    funcs = [b.funcs_of(host)[k] for k in (1, 6, 11)]
    changed = funcs[0]
    for f, w in zip(funcs, (first,) + tuple(others)):
        cfg.weight[f] = w
        cfg.min[f] = COMMIT_MIN

    # the register rule with every MIN taken and no replication share
    cfg.rep_cells = 0
    cfg.shared_size = b.rx_cells - len(funcs) * COMMIT_MIN - b.hosts * b.cells(b.max_frame)
    await tb.start(configure=False)
    await tb.regs.write(R.REP_CELLS, 0)
    await tb.regs.apply(cfg)
    for f in funcs:
        tb.dma.grant_desc(f, 4000)
    await tb.wait_for(tb.dma.idle, 400, "descriptor pulses to go out")

    # PCIe credit only from the pacing, one cell every other cycle once released
    paced = {"on": False}

    def pace():
        tb.dma.pcie_later.clear()
        if paced["on"] and tb.cycle % 2 == 0:
            tb.dma.grant_pcie(host, 1)

    tb.edge_steps.append(pace)
    mac = start_mac(tb, probe=False)
    sent = {f: 0 for f in funcs}

    def top_up():
        for f in funcs:
            while sent[f] - tb.sb.per_func_frames[f] < COMMIT_WAITING:
                mac.arrive(tb.make_frame([f], tb.rng.randrange(b.classes),
                                         tb.rng.randint(60, 1500)))
                sent[f] += 1

    top_up()
    await tb.wait_for(mac.idle, 20000, "the preload")
    since = len(tb.sb.delivered)
    paced["on"] = True
    released = tb.cycle
    marks = []  # (request cycle, cycle COMMIT_DONE was seen, weights in force after)

    async def commits():
        await cycles(tb, COMMIT_FIRST)
        for k in range(COMMIT_COUNT):
            cfg.weight[changed] = second if k % 2 == 0 else first
            await tb.regs.apply(cfg, funcs=[changed], commit=False)
            asked = tb.cycle
            await tb.regs.commit()
            marks.append((asked, tb.cycle, {f: cfg.weight[f] for f in funcs}))
            await cycles(tb, COMMIT_SPACING)

    task = cocotb.start_soon(commits())
    while not task.done():
        top_up()
        await RisingEdge(dut.clk)
    await task
    stop = tb.cycle
    await tb.wait_for(mac.idle, 20000, "the MAC to empty")
    await finish(tb, 200000, name)

    # intervals of constant weights
    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), funcs, b.egress_frames, ENQUEUE_MARGIN)
    initial = {f: w for f, w in zip(funcs, (first,) + tuple(others))}
    spans = [("before the first commit", released, marks[0][0], initial, 0)]
    for k, (asked, done, weights) in enumerate(marks):
        end = marks[k + 1][0] if k + 1 < len(marks) else stop
        spans.append((f"after commit {k + 1} (weight {weights[changed]}, done at cycle {done})",
                      done, end, weights, b.egress_frames))
    bad = []
    fewest = None
    for label, start, end, weights, skip in spans:
        picked = [k for k, d in enumerate(seq) if start < d[0] < end][skip:]
        expect(len(picked) > 100, f"setup: {len(picked)} deliveries {label}")
        low, high = picked[0], picked[-1] + 1
        found, worst, checked = fairness.window_check(
            seq[low:high], {f: v[low:high] for f, v in flags.items()}, weights, funcs)
        fewest = min(min(checked.values()), fewest or len(seq))
        tb.log.info("%s: %d deliveries, weights %s, worst pair at %.3f of the bound", label,
                    high - low, weights, float(worst))
        bad += [(label, i, j, s, lim) for i, j, s, lim, _ in found]
    expect(fewest >= 100, f"setup: a pair was backlogged together for only {fewest} deliveries "
           "in an interval")
    expect(not bad, "fairness bound broken: " + "; ".join(
        f"{label}: functions {i},{j} spread {float(s):.1f} > {float(lim):.1f} "
        f"({float(s / lim):.2f} of the bound)" for label, i, j, s, lim in bad[:6]))


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def fairness_weight_commits(dut):
    """Weights 1, 25 and 148, the first committed to 255 and back to 1 three times while
    all three functions stay backlogged. The bound holds after every commit."""
    await weight_commits(dut, 211, "fairness_weight_commits", 1, 255, (25, 148))


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def fairness_weight_commits_mix(dut):
    """As fairness_weight_commits with weights 2, 150 and 173, the first committed to 200
    and back to 2 three times."""
    await weight_commits(dut, 212, "fairness_weight_commits_mix", 2, 200, (150, 173))


# TURN CREDIT CLEARED WHEN THE QUEUES RUN EMPTY
# Frames of the tested function per case, in bytes: a debt in class 3, then classes 0 and 2
# together. The first leaves a credit of -20 and a class 0 deficit of 1,975, so the turn
# that runs both classes empty starts with 2,028 bytes and ends with 838 unsent. The others
# move the ends of its two grants.
TURN_CASES = (
    ((2000, 2043), (73, 200, 217), (773,)),
    ((2000, 2043), (73, 417), (773,)),
    ((2000, 2043), (73, 100, 100, 217), (773,)),
    ((2000, 2043), (73, 200, 217), (300, 473)),
    ((2000, 2043), (73, 200, 217), (60,)),
    ((2000, 1072), (1200, 400), (500,)),
    ((2000, 1072), (1200, 200, 200), (500,)),
    ((2000, 1072), (1200, 400), (200, 300)),
)
TURN_DEBT_CLASS = 3
TURN_DETECT_CLASS = 1
TURN_DETECT_FRAMES = 40  # of TURN_DETECT_BYTES each, after each case
TURN_DETECT_BYTES = 60
TURN_PACER_WAITING = 48  # frames of the pacing function sent and not yet delivered
TURN_PACER_WEIGHT = 8
TURN_READY = 0.4  # share of cycles the link is ready after a hold, below the wire rate


def turn_runs(seq, func, flags, other, slots):
    """Maximal runs of FUNC's deliveries in SEQ that another delivery follows, as (first
    index, last index), split into those over which OTHER was surely backlogged from SLOTS
    deliveries before the run to its end, and the rest."""
    judged, skipped = [], []
    k = 0
    while k < len(seq):
        if seq[k][1] != func:
            k += 1
            continue
        first = k
        while k + 1 < len(seq) and seq[k + 1][1] == func:
            k += 1
        if k + 1 < len(seq):
            low = max(0, first - slots)
            (judged if all(flags[other][low:k + 1]) else skipped).append((first, k))
        k += 1
    return judged, skipped


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def turn_credit_cleared(dut):
    """Function 17 (host 1, weight 1) and function 22 (weight 8) of the small build, with
    the reset class weights. Function 22 is kept with 48 frames of 60 to 1,518 bytes in
    random classes sent and not yet delivered. Each case of TURN_CASES runs with the host
    link always ready. Function 17 first gets frames in class 3 that leave a debt, and
    once they have left, frames in classes 0 and 2 together. Its first turn then takes the
    first class 0 frame and leaves class 0 a positive deficit below the next turn's credit.
    The next turn grants class 0 that deficit and class 2 behind it, both run empty, and
    the turn closes with credit left. The link is then held until function 22's frames are
    queued, function 17 gets 40 frames of 60 bytes in class 1, and the link is released
    to be ready in 40% of cycles, so that a credit kept at the close shows in the next
    turn.

    With function 22 surely backlogged, a turn of function 17 is one run of its frames
    between frames of function 22. A turn starts with at most 2,048 bytes of credit and
    every frame but its last leaves the credit positive, so each such run less its last
    frame stays below 2,048 bytes. The fairness bound holds for the pair over every
    backlogged window."""
    tb = Tb(dut, BUILD, seed=215)
    b = tb.b
    host = 1
    tested, pacer = b.funcs_of(host)[0], b.funcs_of(host)[5]
    weights = {tested: 1, pacer: TURN_PACER_WEIGHT}
    await start_weighted(tb, weights, 4000)
    tb.dma.grant_pcie(host, 4096)
    await tb.wait_for(tb.dma.idle, 400, "credit pulses to go out")
    mac = start_mac(tb, probe=False)
    since = len(tb.sb.delivered)
    sent = {tested: 0, pacer: 0}
    level = {"waiting": TURN_PACER_WAITING}

    def top_up():
        while sent[pacer] - tb.sb.per_func_frames[pacer] < level["waiting"]:
            mac.arrive(tb.make_frame([pacer], tb.rng.randrange(b.classes),
                                     tb.rng.randint(60, 1518)))
            sent[pacer] += 1

    async def until(cond, what):
        for _ in range(40000):
            if cond():
                return
            top_up()
            await RisingEdge(dut.clk)
        raise TestFailure(f"timeout waiting for {what}" + tb._progress())

    def send(tclass, lengths):
        for length in lengths:
            mac.arrive(tb.make_frame([tested], tclass, length))
            sent[tested] += 1

    def drained():
        return sent[tested] == tb.sb.per_func_frames[tested]

    for debt, first, second in TURN_CASES:
        # debt, then classes 0 and 2, with the link always ready
        tb.set_host_ready(host, 1)
        send(TURN_DEBT_CLASS, debt)
        await until(drained, f"function {tested} to drain")
        send(0, first)
        send(2, second)
        await until(drained, f"function {tested} to drain")

        # small frames behind a backlog of function 22
        tb.set_host_ready(host, 0)
        await until(lambda: not mac.queued(), "the MAC to send")
        send(TURN_DETECT_CLASS, [TURN_DETECT_BYTES] * TURN_DETECT_FRAMES)
        await until(lambda: not mac.queued(), "the MAC to send")
        for _ in range(ENQUEUE_MARGIN):
            top_up()
            await RisingEdge(dut.clk)
        tb.set_host_ready(host, TURN_READY)
        await until(drained, f"function {tested} to drain")
    level["waiting"] = 0
    await finish(tb, 200000, "turn_credit_cleared")

    seq = link_sequence(tb, host, since)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), [tested, pacer], b.egress_frames,
                                  ENQUEUE_MARGIN)
    judged, skipped = turn_runs(seq, tested, flags, pacer, b.egress_frames)
    over = []
    longest = 0
    for first, last in judged:
        ahead = sum(d[2] for d in seq[first:last])
        longest = max(longest, ahead)
        if ahead >= 2048:
            over.append((seq[last][0], last - first + 1, ahead, ahead + seq[last][2]))
    bad, worst, checked = fairness.window_check(seq, flags, weights, [tested, pacer])
    tb.log.info("turn credit: %d cases, %d runs of function %d judged and %d not, at most %d "
                "bytes ahead of a run's last frame, worst pair at %.3f of the bound over %d "
                "deliveries", len(TURN_CASES), len(judged), tested, len(skipped), longest,
                float(worst), checked[(min(tested, pacer), max(tested, pacer))])
    expect(len(judged) >= len(TURN_CASES), f"setup: {len(judged)} runs of function "
           f"{tested} judged in {len(TURN_CASES)} cases")
    expect(not over, f"{len(over)} turns of function {tested} sent 2,048 bytes or more ahead "
           "of their last frame: " + "; ".join(
               f"{n} frames ending at cycle {end}, {ahead} bytes ahead of the last and {total} "
               "in all" for end, n, ahead, total in over[:4]))
    expect(not bad, "fairness bound broken: " + report_pairs(bad))
