"""Top-level tests of the host scheduler at line rate, run through test_sched.py."""

import os
import sys
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import fairness  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import Tb, TestFailure  # noqa: E402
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
    expect(run.delivered >= RATE_64,
           f"delivered at {float(run.delivered):.5f} frames per cycle over the second half, "
           f"line rate {float(RATE_64):.5f}")
    problems = level_problems(tb, run)
    expect(not problems, "; ".join(problems))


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
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 200)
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
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, 4000)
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
