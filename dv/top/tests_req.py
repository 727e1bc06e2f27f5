"""Top-level tests of requirement clauses that the other suites leave open, run through
test_req_top.py."""

import os
import sys
import time
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import fairness  # noqa: E402
from model import tx as txm  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import (XOFF_STRIDE, LinkPartner, Tb, TestFailure, line_rate,  # noqa: E402
                     wire_cycles)
from hum_rate import INGRESS_LAG, RATE_64, start_mac  # noqa: E402
from hum_tx_env import TxTb, export_coverage  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")
COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif_req" / "coverage"

SHARE = Fraction(98, 100)  # isolation target, share of the weighted share
ALPHA_MAX = 9
LOSSLESS = 3
LENGTH = 1024  # bytes of the isolation tests' frames
ENQUEUE_MARGIN = 64  # cycles from a frame's last beat until it is surely queued
EDGE = 4  # cycles of doubt where a tick starts
APB_POLL = 64 + 8  # cycles from an INT_STATUS bit rising to a poll showing it
QUIET = 4000  # cycles with no delivery after which a missing optional copy was dropped


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


def expect(cond, text, kind=TestFailure):
    if not cond:
        raise kind(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


def copies_of(tb, func):
    return sum(func in frame.funcs() for frame, _ in tb.frames.values())


async def check_counters_apart(tb, apart):
    """Counters against the model, except that each copy of a function in APART is decided
    by the design: it counts as admitted when it was delivered and as a lossy drop
    otherwise. These functions receive a lossy class with ECN off."""
    got = await tb.regs.counters()
    want = tb.model.totals()
    want["error"] = tb.expected_errors
    stats = tb.model.stats
    for f in apart:
        offered = copies_of(tb, f)
        delivered = tb.sb.per_func_frames[f]
        want["admit"] += delivered - stats["admit"][f]
        want["drop_lossy"] += offered - delivered - stats["drop_lossy"][f]
        want["drop_lossless"] -= stats["drop_lossless"][f]
        want["mark"] -= stats["mark"][f]
    bad = [f"{k} {got[k]} (expected {want[k]})" for k in want if got[k] != want[k]]
    expect(not bad, "counters differ: " + ", ".join(bad))
    await tb.check_stats()


async def settle_optional(tb, quiet=QUIET, limit=200000):
    """Wait until every optional copy has arrived, or until no copy has arrived for QUIET
    cycles, after which the missing ones were dropped by the design."""
    seen = len(tb.sb.delivered)
    last = tb.cycle
    start = tb.cycle
    while any(e.optional for d in tb.sb.expect.values() for e in d):
        await RisingEdge(tb.dut.clk)
        if len(tb.sb.delivered) != seen:
            seen = len(tb.sb.delivered)
            last = tb.cycle
        if tb.cycle - last >= quiet:
            return
        expect(tb.cycle - start < limit, f"optional copies still arriving after {limit} cycles")


async def finish(tb, limit, name, apart=()):
    await tb.drain(limit)
    await settle_optional(tb)
    await tb.drain(limit)
    tb.sb.forget_optional()
    cover.export(COVERAGE / f"{name}.yml")
    tb.check()
    tb.check_model_idle()
    await check_counters_apart(tb, apart)
    tb.log.info("%s: %d cycles in %.0f s", name, tb.cycle, time.monotonic() - tb.wall_start)


async def stall_inside(tb, host, func, send, limit=20000):
    """Send a jumbo frame to FUNC of HOST with SEND, and stop the host's tready once the
    frame's first beat has been taken, so that the host stalls inside a frame."""
    tb.set_host_ready(host, 1)
    frame = tb.make_frame([func], 0, tb.b.max_frame)
    await send(frame)
    sink = tb.sinks[host]
    await tb.wait_for(lambda: sink.active, limit, f"host {host} to start a jumbo frame")
    tb.set_host_ready(host, 0)
    await cycles(tb, 64)
    expect(sink.active, f"host {host} finished its jumbo frame after tready fell")
    return frame


def weighted_pick(tb, weights):
    r = tb.rng.random() * sum(weights.values())
    for f, w in weights.items():
        r -= w
        if r < 0:
            return f
    return f


# ISOLATION FROM A FLOODING TENANT AND A STALLED HOST
async def flood_run(dut, seed, name, ready, window, victim_factor, backlogged):
    """Host 0 stops taking beats in the middle of a jumbo frame and keeps receiving a tenth
    of the traffic. On host 1, victims of weights 2, 3 and 4 are offered VICTIM_FACTOR
    times their share, and tenant F (weight 1) the rest of the ingress. Each victim gets at
    least 98% of its weighted share of the beats host 1 accepts. With BACKLOGGED the
    victims also reach their buffer limits, so the design decides every copy. Otherwise
    the victims stay in their MIN pools, and the model decides them and host 0's copies."""
    tb = Tb(dut, BUILD, seed=seed)
    tb.wall_start = time.monotonic()
    b = tb.b
    cfg = tb.cfg
    stalled = b.funcs_of(0)[:4]
    victims = b.funcs_of(1)[:3]
    flooder = b.funcs_of(1)[3]
    weights = {victims[0]: 2, victims[1]: 3, victims[2]: 4, flooder: 1}
    for f, w in weights.items():
        cfg.weight[f] = w
    for f in victims:
        cfg.min[f] = 250 * weights[f]
    for f in stalled:
        cfg.alpha[f] = ALPHA_MAX
    cfg.host_quota[0] = 600
    cfg.shared_size = b.rx_cells - sum(cfg.min) - b.rx_cells // 8  # register rule, REP_CELLS
    await tb.start()
    for f in victims + stalled + [flooder]:
        tb.dma.grant_desc(f, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 4096)

    def flood(frame):
        return backlogged or frame.funcs() == [flooder]

    tb.set_host_ready(1, 0)
    jumbo = await stall_inside(tb, 0, stalled[0], tb.send)
    beats = b.cells(LENGTH)

    def frame_for(f):
        return tb.make_frame([f], tb.rng.randrange(b.classes), LENGTH)

    # backlog on held host 1
    pre = [frame_for(f) for f in victims for _ in range(16 * weights[f])]
    pre += [frame_for(flooder) for _ in range(40)]
    tb.rng.shuffle(pre)
    await tb.feed(pre, depth=16, optional=flood)
    await tb.ingress_idle(20000)

    total_w = sum(weights.values())
    victim_w = {f: weights[f] for f in victims}
    victim_part = victim_factor * ready * sum(victim_w.values()) / total_w
    stream = []
    for _ in range(int(window * 1.1 / beats)):
        pick = tb.rng.random()
        if pick < 0.1:
            stream.append(frame_for(tb.rng.choice(stalled)))
        elif pick < 0.1 + victim_part:
            stream.append(frame_for(weighted_pick(tb, victim_w)))
        else:
            stream.append(frame_for(flooder))
    tb.set_host_ready(1, ready)
    sink = tb.sinks[1]
    before = list(sink.func_beats)
    ready_before = tb.ready_cycles[1]
    host0_before = list(tb.sinks[0].func_beats)
    t0 = tb.cycle
    feeder = cocotb.start_soon(tb.feed(stream, depth=8, optional=flood))
    await tb.wait_for(lambda: tb.cycle - t0 >= window, window + 10, "the window")
    after = list(sink.func_beats)
    capacity = tb.ready_cycles[1] - ready_before
    host0_after = list(tb.sinks[0].func_beats)
    still_fed = not feeder.done()
    await feeder

    report = []
    short = []
    for f in list(victims) + [flooder]:
        got = after[f] - before[f]
        share = Fraction(weights[f], total_w) * capacity
        report.append(f"function {f} (w {weights[f]}): {got} beats, share {float(share):.0f}")
        if f in victims and got < SHARE * share:
            short.append(f"function {f} (weight {weights[f]}) got {got} beats, 98% of its "
                         f"share is {float(SHARE * share):.0f}")
    tb.log.info("flood isolation over %d cycles, %d ready cycles: %s", window, capacity,
                "; ".join(report))
    expect(still_fed, "setup: the stream ended inside the window")
    if not backlogged:
        lost = [cp for _, copies in tb.frames.values() for cp in copies
                if cp.func in victims and not cp.admitted]
        expect(not lost, f"setup: the model refused {len(lost)} victim copies, so MIN is too "
               "small")
        outside = [cp for _, copies in tb.frames.values() for cp in copies
                   if cp.func in victims and cp.pool != "min"]
        expect(not outside, f"setup: {len(outside)} victim copies left the MIN pool")
    sent0 = sum(host0_after) - sum(host0_before)
    expect(sent0 == 0, f"stalled host 0 took {sent0} beats in the window")
    expect(not short, "; ".join(short) + f". Window: {'; '.join(report)}")

    tb.set_host_ready(0, 1)
    tb.set_host_ready(1, 0.9)
    apart = victims + stalled + [flooder] if backlogged else [flooder]
    await finish(tb, 400000, name, apart=apart)
    expect(jumbo.fid in {fid for *_, fid, _ in tb.sb.delivered}, "the stalled jumbo frame "
           "never arrived")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def req_isolation_flood(dut):
    """Victims offered 4% above their share at 50% tready, F about eight times its share."""
    await flood_run(dut, 301, "req_isolation_flood", 0.5, 24000, 1.04, False)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def req_isolation_flood_backlogged(dut):
    """Victims offered 1.5 times their share at 40% tready, F about nine times its share,
    so that the victims reach their buffer limits too and the scheduler alone sets their
    service."""
    await flood_run(dut, 307, "req_isolation_flood_backlogged", 0.4, 36000, 1.5, True)


# LINE RATE BESIDE A STALLED HOST
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def req_isolation_line_rate(dut):
    """Host 0 stops taking beats in the middle of a jumbo frame. Both ports then send
    64-byte frames at line rate, 30% of them to host 0, which holds its 400-cell host quota
    and drops the rest, and 70% over every queue of the other hosts. The ingress keeps up
    with the wire, the other hosts' held buffers level off, and every copy of theirs is
    delivered while host 0 is still stalled."""
    tb = Tb(dut, BUILD, seed=302)
    tb.wall_start = time.monotonic()
    b = tb.b
    tb.cfg.host_quota[0] = 400
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb)

    async def send(frame):
        mac.arrive(frame)

    jumbo = await stall_inside(tb, 0, b.funcs_of(0)[1], send)
    others = list(range(1, b.hosts))
    near = b.funcs_of(0)
    far = [(f, c) for h in others for f in b.funcs_of(h) for c in range(b.classes)]
    count = 4000
    per_port = [count // b.ports + (p < count % b.ports) for p in range(b.ports)]
    fids = []

    def source(port):
        for _ in range(per_port[port]):
            if tb.rng.random() < 0.3:
                func, tclass = tb.rng.choice(near), tb.rng.randrange(b.classes)
            else:
                func, tclass = tb.rng.choice(far)
            frame = tb.make_frame([func], tclass, 64, port=port)
            fids.append(frame.fid)
            yield frame

    period = wire_cycles(64)
    start = mac.now + 2
    mac.partners = [LinkPartner(p, b.classes, start=start + period * p / b.ports,
                                source=source(p), honor=False) for p in range(b.ports)]
    mac.worst_lag = 0
    await tb.wait_for(mac.idle, int(count * period) + 40000,
                      lambda: "the MAC to offer every frame" + tb._progress())
    arrivals = sorted(mac.accepted[fid][0] for fid in fids)
    t_3q = arrivals[(3 * count) // 4]
    t_end = arrivals[-1]

    def far_outstanding():
        return [(q, fid) for q, fid in tb.sb.outstanding() if b.host_of(q // b.classes) != 0]

    await tb.wait_for(lambda: not far_outstanding(), 40000,
                      lambda: f"hosts {others} to receive every copy while host 0 is stalled"
                      f" ({len(far_outstanding())} outstanding)" + tb._progress())
    sent0 = sum(tb.sinks[0].func_beats)
    lag = mac.worst_lag
    problems = []
    for h in others:
        held_3q = tb.held.at(t_3q)[h]
        held_end = tb.held.at(t_end)[h]
        tb.log.info("host %d held %.1f copies at 3/4 of the run and %.1f at its end", h,
                    float(held_3q), float(held_end))
        if held_end - held_3q > b.funcs_per_host:
            problems.append(f"host {h}: held copies grew from {float(held_3q):.1f} at 3/4 of the "
                            f"run to {float(held_end):.1f} at its end")
    drops = tb.model.totals()["drop_lossy"]
    tb.log.info("stalled host: %d copies refused at its quota, worst lag %d cycles, %d frames",
                drops, lag, count)
    expect(line_rate(64, b.ports) >= RATE_64, "setup: the ports do not reach the line rate")
    expect(drops > 0, "setup: host 0 never reached its quota")
    expect(lag <= INGRESS_LAG, f"the ingress fell {lag} cycles behind the wire beside a "
           "stalled host")
    expect(not problems, "; ".join(problems))
    expect(sent0 <= b.cells(b.max_frame), f"stalled host 0 took {sent0} beats")

    tb.set_host_ready(0, 1)
    await finish(tb, 100000, "req_isolation_line_rate")
    expect(jumbo.fid in {fid for *_, fid, _ in tb.sb.delivered}, "the stalled jumbo frame "
           "never arrived")


# LOSSLESS PAUSE OF ONE PRIORITY
@cocotb.test(timeout_time=600, timeout_unit="ms")
async def req_isolation_lossless(dut):
    """Classes 2 and 3 are lossless on port 0. Tenant A on host 0 receives class 3 and
    host 0 stops in the middle of a frame, so A fills its host quota and then headroom,
    and XOFF of class 3 rises. Tenant B on host 1 receives class 2 and lossy class 0 from
    the same partner within its MIN pool. XOFF of classes 0, 1 and 2 never rises, no
    lossless copy is dropped and B loses nothing while A's host is stalled."""
    tb = Tb(dut, BUILD, seed=304)
    tb.wall_start = time.monotonic()
    b = tb.b
    cfg = tb.cfg
    port = 0
    other = 2
    a = b.funcs_of(0)[2]
    bee = b.funcs_of(1)[4]
    for c in (other, LOSSLESS):
        cfg.lossless[port][c] = True
    cfg.min[bee] = 600
    cfg.alpha[a] = ALPHA_MAX
    cfg.host_quota[0] = 300
    share = (b.rx_cells // 8) // (b.ports * b.classes)
    headroom = sum(cfg.headroom[p][c] + share for p in range(b.ports) for c in range(b.classes)
                   if cfg.lossless[p][c])
    cfg.shared_size = b.rx_cells - sum(cfg.min) - headroom - b.rx_cells // 8
    await tb.start()
    tb.dma.grant_desc(a, 4000)
    tb.dma.grant_desc(bee, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 4096)
    mac = start_mac(tb, probe=False)

    async def send(frame):
        mac.arrive(frame)

    await stall_inside(tb, 0, a, send)
    count = 1500

    def source():
        for _ in range(count):
            pick = tb.rng.random()
            if pick < 0.4:
                yield tb.make_frame([a], LOSSLESS, LENGTH, port=port)
            elif pick < 0.7:
                yield tb.make_frame([bee], other, LENGTH, port=port)
            else:
                yield tb.make_frame([bee], 0, LENGTH, port=port)

    partner = LinkPartner(port, b.classes, start=mac.now + 2, source=source(), depth=count)
    mac.partners = [partner]

    def others_sent():
        partner.done()
        return partner.source is None and not any(
            partner.queues[c] for c in range(b.classes) if c != LOSSLESS)

    await tb.wait_for(others_sent, int(count * wire_cycles(LENGTH)) + 40000,
                      lambda: "the partner to send every frame of classes 0 and 2"
                      + tb._progress())
    await cycles(tb, 2000)
    raised = [(when, p, c) for when, p, c, level in mac.xoff_edges if level]
    wrong = [(when, p, c) for when, p, c in raised if (p, c) != (port, LOSSLESS)]
    tb.log.info("partner sent %s frames per class, B received %d, XOFF edges %s",
                partner.sent_class, tb.sb.per_func_frames[bee], mac.xoff_edges[:8])
    expect(any(c == LOSSLESS for _, _, c in raised), "setup: XOFF of class 3 never rose")
    expect(not wrong, f"XOFF rose for pairs other than the stalled tenant's: {wrong[:4]}")
    left = [(q, fid) for q, fid in tb.sb.outstanding() if q // b.classes == bee]
    expect(not left, f"{len(left)} copies of B still undelivered while A's host is stalled")
    totals = tb.model.totals()
    expect(totals["drop_lossless"] == 0, f"setup: the model dropped "
           f"{totals['drop_lossless']} lossless copies")

    tb.set_host_ready(0, 1)
    await tb.wait_for(partner.done, int(count * wire_cycles(LENGTH)) * 4 + 40000,
                      lambda: "the partner to send the rest" + tb._progress())
    await finish(tb, 100000, "req_isolation_lossless")


# TRANSMIT PORT STALLED BY ITS MAC
@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def req_tx_port_stall(dut):
    """Port 0's MAC holds tready low in the middle of a jumbo frame while eight port 0
    functions keep ringing doorbells. Sixteen port 1 functions ring 64-byte doorbells over
    every class, and port 1 keeps sending at least 31/75 frames per cycle over the second
    half of its frames. Everything is sent once port 0 is released."""
    tb = TxTb(dut, BUILD, seed=303)
    tb.wall_start = time.monotonic()
    b = tb.b
    if b.ports < 2:
        raise TestFailure("req_tx_port_stall needs two ports")
    near = [20 + k for k in range(8)]
    far = [100 + k for k in range(16)]
    for f in range(b.functions):
        tb.tx.port[f] = 1 if f in far else 0
    await tb.tx_start()
    first = tb.doorbell(near[0], 0, b.max_frame)
    tb.ring([first])
    await tb.until(lambda: tb.macs[0].busy, 20000, "port 0 to start the jumbo frame")
    tb.port_mode(0, "hold")
    await tb.edges(64)
    expect(first.t_start is None, "port 0 finished the jumbo frame after tready fell")
    rng = tb.trng
    dbs_near = [tb.doorbell(near[k % 8], rng.randrange(b.classes), 1500) for k in range(64)]
    dbs_far = [tb.doorbell(far[k % 16], rng.randrange(b.classes), 64) for k in range(3000)]
    mixed = []
    for k in range(len(dbs_far)):
        mixed.append(dbs_far[k])
        if k % 40 == 0 and k // 40 < len(dbs_near):
            mixed.append(dbs_near[k // 40])
    tb.ring(mixed)
    await tb.until(lambda: all(db.t_start is not None for db in dbs_far), 60000,
                   "port 1 to send every frame while port 0 is stalled")
    sent0 = tb.sent(0)
    expect(not sent0, f"stalled port 0 sent {len(sent0)} frames")
    begin = min(db.t_start for db in dbs_far)
    last = max(db.t_start for db in dbs_far)
    mid = (begin + last) // 2
    fpc = Fraction(len([db for db in dbs_far if db.t_start >= mid]), max(1, last - mid))
    tb.log.info("port 1 sent %.4f 64-byte frames per cycle beside the stalled port", float(fpc))
    expect(fpc >= txm.REQUIRED_64_PER_PORT, f"port 1 sent {float(fpc):.4f} frames per cycle "
           f"beside stalled port 0, required {float(txm.REQUIRED_64_PER_PORT):.4f}")
    tb.port_mode(0, "always")
    await tb.tx_drain(200000)
    await tb.tx_check()
    tb.check()
    export_coverage(COVERAGE / f"{BUILD}_tx.yml")
    tb.log.info("req_tx_port_stall: %d cycles in %.0f s", tb.now,
                time.monotonic() - tb.wall_start)


# FINISH-TAG WRAPAROUND
@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def req_tag_wrap_rejoin(dut):
    """Functions Y and Z of weight 1 stay backlogged on host 1, ready 60% of cycles, so
    each decision moves virtual time by 2,048 bytes and a 20-bit tag with 4 fraction bits
    wraps every 32 decisions (about 850 cycles). X, also of weight 1, goes idle for spans of
    300 to 2,100 cycles, which leave virtual time at many phases of the wrap, and rejoins
    after each. The pair bound holds over every window in which both functions were
    backlogged."""
    tb = Tb(dut, BUILD, seed=305)
    tb.wall_start = time.monotonic()
    b = tb.b
    host = 1
    x, y, z = b.funcs_of(host)[:3]
    funcs = [x, y, z]
    weights = {f: 1 for f in funcs}
    for f in funcs:
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 4096)
    tb.set_host_ready(host, 0.6)
    mac = start_mac(tb, probe=False)
    low = 16 * LENGTH  # bytes kept outstanding while a function is on
    spans = [300 + 120 * k for k in range(16)]
    tb.rng.shuffle(spans)
    sent = {f: 0 for f in funcs}
    since = len(tb.sb.delivered)
    on_time = 1200
    joins = 0
    x_on = True
    toggle = tb.cycle + on_time
    while True:
        if tb.cycle >= toggle:
            if x_on:
                if not spans:
                    break
                x_on = False
                toggle = tb.cycle + spans.pop()
            else:
                x_on = True
                joins += 1
                toggle = tb.cycle + on_time
        if mac.queued() < 2:
            for f in funcs:
                if (f != x or x_on) and sent[f] - tb.sb.per_func_bytes[f] < low:
                    mac.arrive(tb.make_frame([f], tb.rng.randrange(b.classes), LENGTH))
                    sent[f] += LENGTH
                    break
        await RisingEdge(dut.clk)
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await finish(tb, 200000, "req_tag_wrap_rejoin")
    seq = [(cyc, f, n, fid) for cyc, h, f, _, n, fid, _ in tb.sb.delivered[since:] if h == host]
    taken = {fid: times[2] for fid, times in mac.accepted.items()}
    flags = fairness.sure_backlog(seq, taken, funcs, b.egress_frames, ENQUEUE_MARGIN)
    bad, worst, checked = fairness.window_check(seq, flags, weights, funcs)
    tb.log.info("tag wrap: %d rejoins, %d frames, worst pair at %.3f of the bound, deliveries "
                "checked per pair %s", joins, len(seq), float(worst), checked)
    expect(joins == 16, f"setup: X rejoined {joins} times")
    expect(min(checked.values()) >= 200, f"setup: a pair was backlogged together for only "
           f"{min(checked.values())} deliveries")
    expect(not bad, "fairness bound broken around a tag wrap: " + "; ".join(
        f"functions {i},{j} spread {float(s):.0f} > {float(lim):.0f} from delivery {k}"
        for i, j, s, lim, k in bad[:4]))


# LOSSLESS CO-TENANT OF A STALLED HOST
async def int_watch(tb, found, stop, period=64):
    """Read INT_STATUS every PERIOD cycles and record the cycle each bit was first seen."""
    while not stop["now"]:
        word = await tb.regs.read(R.INT_STATUS)
        for bit in range(32):
            if word >> bit & 1 and bit not in found:
                found[bit] = tb.cycle
        await cycles(tb, period)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def req_isolation_lossless_cotenant(dut):
    """Class 3 is lossless on port 0, with WDOG_TICK 1,024, WDOG_LIMIT 2 and WDOG_RECOVERY
    16. Host 0 stops inside a jumbo frame of G. Tenant A on host 0 and tenant C on host 1
    receive class 3 from one partner that honors XOFF. A has alpha 1/64, so its frames soon
    take headroom and XOFF rises. The watchdog must fire within one tick of its limit and
    XON must follow within a tick, so that C, within its MIN pool, gets every frame while
    host 0 stays stalled, with no lossless drop."""
    tb = Tb(dut, BUILD, seed=306)
    tb.wall_start = time.monotonic()
    b = tb.b
    cfg = tb.cfg
    port = 0
    tick, limit, recovery = 1024, 2, 16
    a = b.funcs_of(0)[2]
    g = b.funcs_of(0)[5]
    c = b.funcs_of(1)[4]
    cfg.lossless[port][LOSSLESS] = True
    cfg.min[c] = 400
    cfg.alpha[a] = 0
    share = (b.rx_cells // 8) // (b.ports * b.classes)
    cfg.shared_size = (b.rx_cells - sum(cfg.min) - cfg.headroom[port][LOSSLESS] - share
                       - b.rx_cells // 8)
    await tb.start()
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.write(R.WDOG_LIMIT, limit)
    await tb.regs.write(R.WDOG_RECOVERY, recovery)
    await tb.regs.commit()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    for f in (a, g, c):
        tb.dma.grant_desc(f, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 4096)
    mac = start_mac(tb, probe=False)

    async def send(frame):
        mac.arrive(frame)

    await stall_inside(tb, 0, g, send)
    # the design decides A's copies, because the model cannot time drop mode
    mac.optional = lambda frame: a in frame.funcs()
    tb.sb.make_undecided([b.queue(a, LOSSLESS)])
    count = 600
    a_frames = []

    def source():
        for _ in range(count):
            if tb.rng.random() < 0.5:
                frame = tb.make_frame([a], LOSSLESS, LENGTH, port=port)
                a_frames.append(frame)
            else:
                frame = tb.make_frame([c], LOSSLESS, LENGTH, port=port)
            yield frame

    found = {}
    stop = {"now": False}
    watcher = cocotb.start_soon(int_watch(tb, found, stop))
    partner = LinkPartner(port, b.classes, start=mac.now + 2, source=source(), depth=count)
    mac.partners = [partner]
    length = max(tick, b.queues)
    wdog_bit = R.INT_WDOG.bit_length() - 1

    def xoff_up():
        return (mac.xoff_now >> (port * XOFF_STRIDE + LOSSLESS)) & 1

    def a_taken():
        return [fr for fr in a_frames if fr.fid in mac.accepted]

    await tb.wait_for(xoff_up, 40000, "XOFF of class 3 once A's frames take headroom")
    rose = tb.cycle

    # A's queue stalls no later than its last frame taken while XOFF is up, it enters drop
    # mode within limit + 1 ticks of that, and XON follows the flush within a tick
    known = []
    while xoff_up():
        taken = a_taken()
        last = mac.accepted[taken[-1].fid][2] if taken else rose
        if tb.cycle > last + (limit + 2) * length + EDGE + APB_POLL + ENQUEUE_MARGIN:
            break
        await RisingEdge(dut.clk)
    if xoff_up():
        taken = a_taken()
        known.append(
            f"XOFF of port {port} class {LOSSLESS} high from cycle {rose} to at least "
            f"{tb.cycle}, more than {limit} + 2 ticks after A's last frame, so C was paused. "
            f"A has {len(taken)} frames taken, no more than stalled host 0's output holds "
            f"({b.egress_frames}), WDOG {'seen at ' + str(found[wdog_bit]) if wdog_bit in found else 'never seen'}")
        tb.log.warning(known[-1])
        tb.set_host_ready(0, 1)
    elif wdog_bit in found:
        tb.log.info("XOFF of class 3 rose at %d, WDOG seen at %d, XON at %d", rose,
                    found[wdog_bit], tb.cycle)
    await tb.wait_for(lambda: partner.done(), int(count * wire_cycles(LENGTH)) * 4 + 40000,
                      lambda: "the partner to send every frame" + tb._progress())
    await cycles(tb, 2000)
    left = [(q, fid) for q, fid in tb.sb.outstanding() if q // b.classes == c]
    expect(not left, f"{len(left)} copies of C undelivered after the partner finished")
    stop["now"] = True
    await watcher
    tb.set_host_ready(0, 1)

    await tb.drain(200000)
    await settle_optional(tb)
    tb.sb.forget_optional()
    cover.export(COVERAGE / "req_isolation_lossless_cotenant.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    wdog = await tb.regs.counter(R.CNT_WDOG_DROP)
    want = tb.model.totals()
    want["error"] = tb.expected_errors
    admitted = got["admit"] - want["admit"]
    refused = got["drop_lossy"] - want["drop_lossy"]
    delivered = tb.sb.per_func_frames[a]
    tb.log.info("A: %d copies offered, %d admitted, %d delivered, %d refused, %d watchdog drops",
                len(a_frames), admitted, delivered, refused, wdog)
    expect(got["drop_lossless"] == want["drop_lossless"] == 0,
           f"CNT_DROP_LOSSLESS {got['drop_lossless']}, no lossless drop allowed")
    expect(got["mark"] == want["mark"] and got["error"] == want["error"],
           f"counters {got}, model {want} for the copies it decided")
    expect(admitted + refused == len(a_frames) and admitted >= delivered and refused == wdog,
           f"A: {len(a_frames)} copies offered, but CNT_ADMIT and CNT_DROP_LOSSY exceed the "
           f"model by {admitted} and {refused}, {delivered} delivered, CNT_WDOG_DROP {wdog}")
    expect(known or wdog > 0, "setup: no copy of A was refused in drop mode")
    await tb.check_stats()
    tb.log.info("req_isolation_lossless_cotenant: %d cycles in %.0f s", tb.cycle,
                time.monotonic() - tb.wall_start)
    if known:
        raise KnownIssue("; ".join(known))


# ISOLATION WITH LOSSLESS CLASSES
# Watchdog settings of the small build under the specification's rule for isolation on a
# lossless priority: T = max(WDOG_TICK, queues), a stopped host is caught within (L + 2) T
# and judged as one, its flushes take F cycles, so the stop holds XOFF for at most
# D = (L + 2) T + F cycles, and the 98% share holds over any window of at least 50 D from
# the stop. The tick is the shortest at which the co-tenants' lossless queues, strict and
# served at 20% tready, still dequeue within every two ticks. The window is the one of the
# earlier rule, (R + L + 1) T, which is longer than 50 D here.
ISO_TICK = 1024
ISO_LIMIT = 2
ISO_RECOVERY = 255
ISO_HEADROOM = 64  # cells, the stalled tenant's pair
ISO_SHORT = 256  # bytes of the stalled host's frames


def iso_window(b):
    return (max(ISO_RECOVERY, 1) + ISO_LIMIT + 1) * max(ISO_TICK, b.queues)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def req_isolation_lossless_mixed(dut):
    """Class 3 is lossless and strict on port 0 and classes 0 and 1 lossy, and the watchdog
    follows the specification's settings for isolation with a small-build tick. Host 0
    stops inside G's frame, and its tenants A (class 3, alpha 1/64) and D (lossy) keep
    receiving a tenth of the traffic, so A's frames take the pair's headroom and XOFF of
    class 3 rises. On host 1, victims of weights 3 and 4 are offered 4% above their share
    over classes 0, 1 and 3 within their MIN pools, and tenant F (weight 2, lossy) the rest
    of the wire. The partner honors XOFF. Over the window P from the stop, XOFF of class 3
    is high for at most D cycles, every function on host 1 receives 98% of its weighted
    share of the cycles the host was ready, and no lossless copy is dropped. Window: 264,192
    cycles from the stop, about 1.6 s of wall time."""
    tb = Tb(dut, BUILD, seed=308)
    tb.wall_start = time.monotonic()
    b = tb.b
    cfg = tb.cfg
    port = 0
    ready = 0.2
    g, a, d = b.funcs_of(0)[5], b.funcs_of(0)[2], b.funcs_of(0)[3]
    victims = b.funcs_of(1)[:2]
    flooder = b.funcs_of(1)[3]
    weights = {victims[0]: 3, victims[1]: 4, flooder: 2}
    cfg.lossless[port][LOSSLESS] = True
    cfg.class_strict[LOSSLESS] = True
    cfg.headroom[port][LOSSLESS] = ISO_HEADROOM
    for f, w in weights.items():
        cfg.weight[f] = w
    for f in victims:
        cfg.min[f] = 250 * weights[f]
    cfg.min[g] = 8
    cfg.alpha[a] = 0
    cfg.host_quota[0] = 0  # A's first frame takes headroom, before the watchdog can act
    cfg.wdog_tick = ISO_TICK
    share = (b.rx_cells // 8) // (b.ports * b.classes)
    headroom = sum(cfg.headroom[p][c] + share for p in range(b.ports) for c in range(b.classes)
                   if cfg.lossless[p][c])
    stall = b.hosts * b.cells(b.max_frame)  # the stall reserve
    cfg.shared_size = b.rx_cells - sum(cfg.min) - headroom - b.rx_cells // 8 - stall
    tick = max(ISO_TICK, b.queues)
    window = iso_window(b)
    # A's queue holds at most its headroom when it is flushed, and the link at most G's
    # frame and 15 short frames, with one scan for A's queue
    flush = (ISO_HEADROOM + b.cells(LENGTH) + (b.egress_frames - 1) * b.cells(ISO_SHORT)
             + b.queues)
    episode = (ISO_LIMIT + 2) * tick + flush
    expect(50 * episode <= window, f"setup: the window of {window} cycles is shorter than 50 "
           f"times the episode bound of {episode}")
    await tb.start()
    for f in victims + [flooder, g, a, d]:
        tb.dma.grant_desc(f, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 8192)
    mac = start_mac(tb, probe=False)
    apart = [a, d, g, flooder] + victims
    # The design decides every copy, because the model cannot time drop mode, F's drops or
    # a victim's queue that the watchdog catches. The victims' deliveries are checked below.
    mac.optional = lambda frame: frame.funcs()[0] in apart
    tb.sb.make_undecided([b.queue(f, c) for f in apart for c in range(b.classes)])
    beats = b.cells(LENGTH)

    def frame_for(f):
        if f == a:
            return tb.make_frame([f], LOSSLESS, ISO_SHORT, port=port)
        if f == d:
            return tb.make_frame([f], tb.rng.randrange(2), ISO_SHORT, port=port)
        if f == flooder:
            return tb.make_frame([f], tb.rng.randrange(2), LENGTH, port=port)
        return tb.make_frame([f], tb.rng.choice((0, 1, LOSSLESS)), LENGTH, port=port)

    # backlog on held host 1, with the watchdog off so that the held link is not judged
    tb.set_host_ready(1, 0)
    for f in victims:
        for _ in range(8 * weights[f]):
            mac.arrive(frame_for(f))
    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 40000, "the victims' backlog")
    tb.set_host_ready(1, ready)
    await tb.regs.write(R.WDOG_TICK, ISO_TICK)
    await tb.regs.write(R.WDOG_LIMIT, ISO_LIMIT)
    await tb.regs.write(R.WDOG_RECOVERY, ISO_RECOVERY)
    await tb.regs.commit()

    total_w = sum(weights.values())
    wire = Fraction(beats) / wire_cycles(LENGTH)  # beats per cycle of the port
    victim_w = {f: weights[f] for f in victims}
    # frames are picked by count, so the victims' part of the frames is set by the mean wire
    # time of a frame: a tenth are short frames of the stalled host's tenants
    victim_beats = (Fraction(104, 100) * Fraction(ready).limit_denominator(100)
                    * sum(victim_w.values()) / total_w)
    mean = Fraction(1, 10) * wire_cycles(ISO_SHORT) + Fraction(9, 10) * wire_cycles(LENGTH)
    victim_part = victim_beats * mean / beats
    expect(victim_part + Fraction(1, 10) < 1, "setup: the victims' load exceeds the wire")

    def source():
        while True:
            pick = tb.rng.random()
            if pick < 0.1:
                yield frame_for(a if pick < 0.06 else d)
            elif pick < 0.1 + victim_part:
                yield frame_for(weighted_pick(tb, victim_w))
            else:
                yield frame_for(flooder)

    # G's frame started, then host 0 stops and the window begins
    tb.set_host_ready(0, 1)
    mac.arrive(tb.make_frame([g], 0, LENGTH, port=port))
    await tb.wait_for(lambda: tb.sinks[0].active, 20000, "G's frame on host 0")
    tb.set_host_ready(0, 0)
    await cycles(tb, 4)  # tready falls a cycle or two after the pause is set
    partner = LinkPartner(port, b.classes, start=mac.now + 2, source=source(), depth=256)
    mac.partners = [partner]
    sink = tb.sinks[1]
    before = list(sink.func_beats)
    ready_before = tb.ready_cycles[1]
    host0_before = sum(tb.sinks[0].func_beats)
    t0 = tb.cycle
    edges_before = len(mac.xoff_edges)
    step = window // 8
    for k in range(8):
        await cycles(tb, step if k < 7 else window - 7 * step)
        tb.log.info("lossless isolation: %d cycles into the window, beats %s, ready cycles %d, "
                    "XOFF edges %d", tb.cycle - t0,
                    {f: sink.func_beats[f] - before[f] for f in weights},
                    tb.ready_cycles[1] - ready_before, len(mac.xoff_edges) - edges_before)
    after = list(sink.func_beats)
    capacity = tb.ready_cycles[1] - ready_before
    sent0 = sum(tb.sinks[0].func_beats) - host0_before
    status = await tb.regs.read(R.WDOG_STATUS)
    by_class = {}
    for when, host, func, tclass, length, fid, _ in tb.sb.delivered:
        if host == 1 and when >= t0:
            by_class[(func, tclass)] = by_class.get((func, tclass), 0) + b.cells(length)
    tb.log.info("lossless isolation: WDOG_STATUS %#x after the window, beats per queue %s",
                status, dict(sorted(by_class.items())))
    edges = mac.xoff_edges[edges_before:]
    level = next((up for _, p, c, up in reversed(mac.xoff_edges[:edges_before])
                  if (p, c) == (port, LOSSLESS)), 0)
    mac.partners = []

    # cycles of XOFF of the stalled tenant's pair in the window
    held = 0
    since = t0 if level else None
    for when, p, c, up in edges:
        if (p, c) != (port, LOSSLESS):
            continue
        if up and since is None:
            since = when
        elif not up and since is not None:
            held += when - since
            since = None
    if since is not None:
        held += t0 + window - since
    wrong = [(when, p, c) for when, p, c, up in edges if up and (p, c) != (port, LOSSLESS)]

    report = []
    short = []
    for f, w in weights.items():
        got = after[f] - before[f]
        fair = Fraction(w, total_w) * capacity
        report.append(f"function {f} (w {w}): {got} beats, share {float(fair):.0f}")
        if got < SHARE * fair:
            short.append(f"function {f} (weight {w}) got {got} beats, 98% of its share is "
                         f"{float(SHARE * fair):.0f}")
    tb.log.info("lossless isolation over %d cycles from the stop at %d, %d ready cycles, XOFF "
                "of class 3 high %d cycles (bound %d): %s", window, t0, capacity, held,
                episode, "; ".join(report))
    expect(any(up for _, p, c, up in edges if (p, c) == (port, LOSSLESS)),
           "setup: XOFF of class 3 never rose in the window")
    expect(sent0 == 0, f"stalled host 0 took {sent0} beats in the window")
    expect(not wrong, f"XOFF rose for pairs other than the stalled tenant's: {wrong[:4]}")
    # a victim's lossless queue caught by the watchdog loses its copies
    caught = []
    for f in victims:
        q = b.queue(f, LOSSLESS)
        if status & 0xFFF == q or by_class.get((f, LOSSLESS), 0) * 20 < by_class.get((f, 0), 1):
            caught.append(q)
    known = []
    expect(held <= episode, f"XOFF of port {port} class {LOSSLESS} was high for {held} cycles "
           f"of the window of {window} from the stop, more than the bound D = {episode}")
    if short and caught:
        known.append(f"Known issue: the watchdog put the victims' lossless queues {caught} in "
                     f"drop mode while XOFF of the stalled tenant's pair was held (WDOG_STATUS "
                     f"{status:#x}), so " + "; ".join(short))
    else:
        expect(not short, "; ".join(short) + f". Window: {'; '.join(report)}")

    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 40000, "the MAC to empty")
    tb.set_host_ready(0, 1)
    tb.set_host_ready(1, 1)
    await tb.drain(400000)
    await settle_optional(tb)
    await tb.drain(400000)
    tb.sb.forget_optional()
    cover.export(COVERAGE / "req_isolation_lossless_mixed.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    # the victims stayed within their pools: every copy of their lossy classes arrived
    lost_lossy = [fid for fid, (fr, _) in tb.frames.items() if fr.funcs()[0] in victims
                  and fr.tclass != LOSSLESS and (fid, fr.funcs()[0]) not in tb.sb.seen]
    expect(not lost_lossy, f"setup: {len(lost_lossy)} lossy copies of the victims were "
           "refused, so they left their MIN pools")
    offered = sum(copies_of(tb, f) for f in apart)
    delivered = sum(tb.sb.per_func_frames[f] for f in apart)
    admitted = got["admit"] - want["admit"]
    refused = got["drop_lossy"] - want["drop_lossy"]
    tb.log.info("apart: %d copies offered, %d admitted, %d refused, %d delivered", offered,
                admitted, refused, delivered)
    expect(got["drop_lossless"] == 0, f"CNT_DROP_LOSSLESS {got['drop_lossless']} with a "
           "partner that honors XOFF")
    expect(admitted + refused == offered and admitted >= delivered,
           f"{offered} copies of A, D, G and F offered, CNT_ADMIT and CNT_DROP_LOSSY exceed "
           f"the model by {admitted} and {refused}, {delivered} delivered")
    expect(got["mark"] == want["mark"], f"CNT_MARK {got['mark']}, model {want['mark']}")
    await tb.check_stats()
    tb.log.info("req_isolation_lossless_mixed: %d cycles in %.0f s", tb.cycle,
                time.monotonic() - tb.wall_start)
    if known:
        raise KnownIssue("; ".join(known))
