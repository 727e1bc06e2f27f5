"""Top-level tests of the scheduling and isolation rules revised after the closure review,
run through test_closure_top.py."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import MIN, fairness  # noqa: E402

import hum_regs as R  # noqa: E402
from hum_closure import (ALPHA_MAX, LOSSLESS, XOFF_BIT, KnownIssue, cycles,  # noqa: E402
                         expect, flr_finish, link_sequence, pair_check, report_pairs,
                         spread_text)
from hum_env import Tb  # noqa: E402
from hum_flr import FlrTb  # noqa: E402
from hum_rate import start_mac  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")


def weigh(tb, weights):
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = ALPHA_MAX


# SEARCH WINDOW ON FINISH TAGS
TURN_2048 = [64, 1984]  # one turn of exactly 2,048 bytes
TURN_LONG = [2047, 9216]  # a turn that can send 11,263 bytes
PRE_TURNS = range(1, 13)  # turns of j's first burst
REJOIN_DELAY = (0, 40)  # cycles from j's last frame on the link to its second burst


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def closure_search_window(dut):
    """Weights 1 and 8 with a weight-3 function k of jumbo frames beside them, whose turns
    put j's tags off the grid of i's. Function i is backlogged with turns of 64 and 1,984
    bytes and of 2,047 and 9,216 bytes. First j, idle since reset, joins while
    i's turns of one 2,048-byte frame each are decided ahead, and its eight turns (16 frames
    of 1,024 bytes) must reach the link before i's next frame. Then, in each episode, j
    receives a burst of one to twelve turns, so its tag runs past i's next start tag, and a
    second burst arrives as the first leaves the link, while i's next turn is searched or
    decided. Each episode loads i, k and j's first burst while the host is held and then
    lets the host take half of its cycles. Over every window in which a pair was
    backlogged, the bound holds."""
    tb = Tb(dut, BUILD, seed=701)
    b = tb.b
    host = 0
    i, j, k = b.funcs_of(host)[1], b.funcs_of(host)[3], b.funcs_of(host)[5]
    weights = {i: 1, j: 8, k: 3}
    weigh(tb, weights)
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 8192)
    mac = start_mac(tb, probe=False)

    # eight turns of a joiner first
    since = len(tb.sb.delivered)
    tb.set_host_ready(host, 0.5)
    for _ in range(12):
        mac.arrive(tb.make_frame([i], 0, 2048))
    await cycles(tb, 300)
    for _ in range(20):
        mac.arrive(tb.make_frame([j], 0, 1024))
    await tb.drain(100000)
    seq = link_sequence(tb, host, since)
    first_j = next(n for n, d in enumerate(seq) if d[1] == j)
    run = 0
    for d in seq[first_j:]:
        if d[1] != j:
            break
        run += 1
    tb.log.info("joiner from idle: %d frames of j before i's next frame", run)
    eight = run >= 16

    # episodes of a recent joiner
    results = []
    pattern = (TURN_2048 + TURN_LONG) * 6
    for turns in PRE_TURNS:
        for delay in REJOIN_DELAY:
            since = len(tb.sb.delivered)
            tb.set_host_ready(host, 0)
            for n in pattern:
                mac.arrive(tb.make_frame([i], 0, n))
            for _ in range(4):
                mac.arrive(tb.make_frame([k], 0, 9216))
            first = [tb.make_frame([j], 0, 1024) for _ in range(2 * turns)]
            for fr in first:
                mac.arrive(fr)
            await tb.wait_for(mac.idle, 40000, "the backlog to enter")
            await cycles(tb, 100)
            tb.set_host_ready(host, 0.5)
            await tb.wait_for(lambda: first[-1].fid in {d[5] for d in tb.sb.delivered[since:]},
                              40000, "j's first burst")
            await cycles(tb, delay)
            for _ in range(24):
                mac.arrive(tb.make_frame([j], 0, 1024))
            await tb.drain(100000)
            seq = link_sequence(tb, host, since)
            bad, worst, checked = pair_check(tb, mac, seq, weights)
            results.append((turns, delay, bad, worst, checked[(i, j)]))
            tb.log.info("burst of %d turns, rejoin %d cycles after it: worst pair at %s, %d "
                        "deliveries of i and j checked", turns, delay, spread_text(worst),
                        checked[(i, j)])
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await tb.drain(100000)
    tb.check()
    tb.check_model_idle()
    await tb.check_counters(stats=False)
    apart = [(t, d) for t, d, _, _, count in results if not count]
    expect(len(apart) <= len(results) // 4, f"setup: i and j were never backlogged together "
           f"after bursts and delays {apart}")
    bad = [(t, d, x) for t, d, found, _, _ in results for x in found]
    expect(not bad, "fairness bound broken: " + "; ".join(
        f"burst of {t} turns, rejoin after {d} cycles: {report_pairs([x])}" for t, d, x in bad[:4]),
        KnownIssue)
    expect(eight, f"j, joining from idle, sent {run} frames of 1,024 bytes before i's next "
           "frame, eight turns are 16", KnownIssue)


# REFUND AFTER AN FLR
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def closure_flr_refund(dut):
    """Function f (weight 1) has a turn of 16 one-cell frames in service at a slow host. The
    jumbo frame of g (weight 255) arrives next and waits for PCIe credit, which covers only
    f's first turn, and f's jumbo frames arrive after it. Peer p (weight 255) joins, so that
    a turn of f decided behind g's grant is named and its withdrawn done waits there. f is
    reset, its FLR completes, and its next tenant (weight 255) is backlogged beside p. Then
    the credit returns. Over the window from then in which both were backlogged, f and p keep
    the bound, which a tag given back to f by the refund would break."""
    tb = FlrTb(dut, BUILD, seed=702)
    b = tb.b
    host = 0
    f, p, g = b.funcs_of(host)[1], b.funcs_of(host)[2], b.funcs_of(host)[4]
    weights = {f: 1, p: 255, g: 255}
    weigh(tb, weights)
    await tb.tx_start()
    await tb.flr_check_built()
    for x in weights:
        tb.dma.grant_desc(x, 400)
    tb.dma.grant_pcie(host, 24)
    await tb.wait_for(tb.dma.idle, 400, "credit pulses to go out")
    tb.dma.pcie_hold[host] = True
    mac = start_mac(tb, probe=False)

    # f's turn in service, held by the slow host
    tb.set_host_ready(host, 0.05)
    for _ in range(16):
        mac.arrive(tb.make_frame([f], 0, 128))
    await tb.wait_for(lambda: tb.sb.per_func_frames[f] >= 1, 20000, "f's first frame")
    jumbo = tb.make_frame([g], 0, 9216)
    mac.arrive(jumbo)
    await cycles(tb, 200)
    # f's next turn behind g's grant
    for _ in range(8):
        mac.arrive(tb.make_frame([f], 0, 9216))
    await cycles(tb, 200)
    old = [tb.make_frame([p], 0, 1024) for _ in range(64)]
    for fr in old:
        mac.arrive(fr)
    await tb.wait_for(mac.idle, 20000, "p's frames")
    await cycles(tb, 200)

    # reset f while g's grant waits for credit
    await tb.flr_start(f)
    await tb.flr_wait(f, 40000, "with g's grant waiting for PCIe credit")
    busy = tb.dma.pcie_hold[host]
    waited = tb.sb.per_func_frames[g] == 0 and tb.sb.per_func_frames[p] == 0
    tb.cfg.weight[f] = 255
    await tb.regs.apply(tb.cfg, funcs=[f])
    tb.dma.desc_auto[f] = True
    tb.dma.grant_desc(f, 400)
    new = [tb.make_frame([f], 0, 1024) for _ in range(64)]
    for fr in new:
        mac.arrive(fr)
    await tb.wait_for(mac.idle, 20000, "the new tenant's frames")
    await cycles(tb, 200)
    since = len(tb.sb.delivered)
    tb.set_host_ready(host, 1)
    tb.dma.pcie_hold[host] = False
    tb.dma.grant_pcie(host, 8192)
    await flr_finish(tb)
    expect(busy, "setup: PCIe credit was returned before the FLR completed")
    expect(waited, "setup: g's jumbo frame or a frame of p left before the credit returned, "
           "so nothing waited behind g's grant")
    seq = link_sequence(tb, host, since)
    pair = {f: 255, p: 255}
    bad, worst, checked = pair_check(tb, mac, seq, pair)
    first_f = next((n for n, d in enumerate(seq) if d[1] == f), len(seq))
    ahead = sum(d[2] for d in seq[:first_f] if d[1] == p)
    tb.log.info("after the FLR: p sent %d bytes before the new tenant's first frame, worst "
                "pair at %s over %d deliveries", ahead, spread_text(worst), checked[(f, p)])
    expect(checked[(f, p)] >= 20, f"setup: f and p were backlogged together for only "
           f"{checked[(f, p)]} deliveries")
    expect(not bad, "the new tenant of f and p break the bound: " + report_pairs(bad)
           + f", with {ahead} bytes of p before f's first frame", KnownIssue)
    if tb.known:
        raise KnownIssue("; ".join(tb.known[:3]))


# A HEAVY FUNCTION JOINING AGAIN AND AGAIN
JOINS = 24
SMALL_GAP = 150  # cycles from one 64-byte frame of i's class 0 to the next


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def closure_heavy_joins(dut):
    """Function i (weight 1) stays backlogged with jumbo frames in class 1 and gets one 64-byte
    frame at a time in class 0, beside m (weight 1, 1,024-byte frames), on a host whose PCIe
    credit returns slowly. A turn of i then sends the 64-byte frame, and its class 1 grant
    waits for credit. Function k (weight 255) joins 24 times with two 64-byte frames and
    leaves again. Over every window in which a pair was backlogged, the
    bound holds, which i's turns named by k's joins and cut short would break."""
    tb = Tb(dut, BUILD, seed=703)
    b = tb.b
    host = 1
    i, m, k = b.funcs_of(host)[0], b.funcs_of(host)[2], b.funcs_of(host)[7]
    weights = {i: 1, m: 1, k: 255}
    weigh(tb, weights)
    tb.dma.pcie_delay = 300
    await tb.start()
    for f in weights:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 96)
    mac = start_mac(tb, probe=False)
    since = len(tb.sb.delivered)
    sent = {f: 0 for f in weights}
    queued = {i: [0, 0], m: [0, 0]}

    seen = {i: [0, 0], m: [0, 0]}
    counted = [since]
    next_small = [tb.cycle]

    def top_up():
        for d in tb.sb.delivered[counted[0]:]:
            if d[2] in seen:
                seen[d[2]][d[3]] += 1
        counted[0] = len(tb.sb.delivered)
        for f, c, n, depth in ((i, 1, 9216, 6), (m, 0, 1024, 48)):
            if queued[f][c] - seen[f][c] < depth:
                mac.arrive(tb.make_frame([f], c, n))
                queued[f][c] += 1
                sent[f] += n
        if tb.cycle >= next_small[0] and queued[i][0] == seen[i][0]:
            mac.arrive(tb.make_frame([i], 0, 64))
            queued[i][0] += 1
            next_small[0] = tb.cycle + SMALL_GAP

    joins = 0
    next_join = tb.cycle + 2000
    while joins < JOINS:
        if mac.queued() < 2:
            top_up()
        if tb.cycle >= next_join:
            for _ in range(2):
                mac.arrive(tb.make_frame([k], 0, 64))
            joins += 1
            next_join = tb.cycle + 700
        await RisingEdge(dut.clk)
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await tb.drain(200000)
    tb.check()
    tb.check_model_idle()
    await tb.check_counters(stats=False)
    seq = link_sequence(tb, host, since)
    bad, worst, checked = pair_check(tb, mac, seq, weights)
    got = {f: sum(d[2] for d in seq if d[1] == f) for f in weights}
    tb.log.info("heavy joins: %d joins of k, bytes %s, worst pair at %s, deliveries checked %s",
                joins, got, spread_text(worst), checked)
    expect(checked[(min(i, m), max(i, m))] >= 100, "setup: i and m were backlogged together "
           f"for only {checked[(min(i, m), max(i, m))]} deliveries")
    expect(not bad, "fairness bound broken: " + report_pairs(bad), KnownIssue)


# FLUSH PORT TURNS
FLUSH_TICK = 1024
FLUSH_LIMIT = 2
FLUSH_RECOVERY = 2
FLR_QUEUES = 3  # queues of the reset function, each with eight jumbo frames


async def xon_after_drop(tb, mac, poll, tick, what):
    """Cycles from the first INT_STATUS read showing WDOG to xoff_req of port 0 class 3
    falling."""
    await tb.wait_for(lambda: poll.seen(R.INT_WDOG) is not None, 6 * tick, f"WDOG {what}")
    entered = poll.seen(R.INT_WDOG)
    await tb.wait_for(lambda: not int(tb.dut.xoff_req.value) & XOFF_BIT, 4 * tick,
                      f"XON of port 0 class 3 {what}")
    fall = next(when for when, p, c, up in reversed(mac.xoff_edges)
                if (p, c) == (0, LOSSLESS) and not up)
    return fall - entered


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def closure_flush_turns(dut):
    """Queue (W, 3) holds four lossless frames in headroom and W has no descriptors, so the
    watchdog puts it in drop mode and its flush returns the headroom. The delay from WDOG to
    XON is measured alone, and then again while the FLR of F flushes three queues of eight
    jumbo frames each. With the flush port taking turns, the second delay exceeds the first
    by at most the specification's wait of a watchdog flush behind an FLR flush,
    2 (hosts + 2) - 1 cycles plus 312."""
    from tests_lossless import IntPoll, Ticks
    tb = FlrTb(dut, BUILD, seed=707)
    b = tb.b
    w, f = b.funcs_of(1)[3], b.funcs_of(0)[4]
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.shared_size = 0
    tb.cfg.min[f] = FLR_QUEUES * 8 * 72
    await tb.tx_start()
    await tb.flr_check_built()
    await tb.regs.write(R.WDOG_TICK, FLUSH_TICK)
    await tb.regs.write(R.WDOG_LIMIT, FLUSH_LIMIT)
    await tb.regs.write(R.WDOG_RECOVERY, FLUSH_RECOVERY)
    await tb.regs.commit()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    tb.dma.desc_auto[w] = False
    tb.dma.desc_auto[f] = False
    tb.dma.grant_pcie(0, 8192)
    tb.dma.grant_pcie(1, 8192)
    q = b.queue(w, LOSSLESS)
    tb.sb.make_optional([q])
    mac = start_mac(tb, probe=False)
    tick = max(FLUSH_TICK, b.queues)

    async def episode(flr):
        await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
        tb.cfg.wdog_drop.discard(q)
        poll = IntPoll(tb)
        task = cocotb.start_soon(poll.run())
        for _ in range(4):
            mac.arrive(tb.make_frame([w], LOSSLESS, 1024))
        await tb.wait_for(lambda: int(tb.dut.xoff_req.value) & XOFF_BIT, 4000,
                          "XOFF of port 0 class 3 from W's headroom")
        if flr:
            entered = Ticks(tb, q, FLUSH_TICK).after(tb.cycle) + FLUSH_LIMIT * tick
            await tb.wait_for(lambda: tb.cycle >= entered - tick // 2, 4 * tick, "the FLR start")
            await tb.flr_start(f)
        delay = await xon_after_drop(tb, mac, poll, tick, "with the FLR" if flr else "alone")
        tb.cfg.wdog_drop.add(q)
        poll.stop = True
        await task
        return delay

    alone = await episode(False)
    await cycles(tb, (FLUSH_RECOVERY + 2) * tick)
    frames = []
    for c in range(FLR_QUEUES):
        frames += [tb.make_frame([f], c, 9216) for _ in range(8)]
    for fr in frames:
        mac.arrive(fr)
    await tb.wait_for(mac.idle, 40000, "F's frames")
    beside = await episode(True)
    await tb.flr_wait(f, 40000)
    await cycles(tb, (FLUSH_RECOVERY + 2) * tick)
    tb.cfg.wdog_drop.discard(q)
    await tb.drain(100000)
    tb.sb.forget_optional()
    await flr_finish(tb)
    wait = 2 * (b.hosts + 2) - 1 + 312
    tb.log.info("flush turns: WDOG to XON %d cycles alone and %d beside the FLR of %d "
                "queues of %d cells", alone, beside, FLR_QUEUES, 8 * 72)
    expect(beside <= alone + wait, f"WDOG to XON took {beside} cycles while the FLR of F "
           f"flushed, {alone} alone, so the watchdog's flush waited more than the {wait} "
           "cycles the flush port allows behind an FLR flush", KnownIssue)
    if tb.known:
        raise KnownIssue("; ".join(tb.known[:3]))


# REPLICATED MIN DISCARD AND A STALLED HOST
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def closure_replicated_min_flr(dut):
    """A 72-cell frame is copied to f (host 0, no descriptors, in its MIN pool) and g
    (host 1). Host 1 stops inside g's copy, and f is reset. The FLR must complete within the
    specification's duration for one frame of 72 cells while host 1 stays stopped, and g's
    copy arrives whole once host 1 reads again."""
    from tests_flr import flr_done, stall_mid_frame
    from tests_stall import flr_bound
    tb = FlrTb(dut, BUILD, seed=706)
    b = tb.b
    f, g = b.funcs_of(0)[2], b.funcs_of(1)[2]
    tb.cfg.min[f] = 72
    tb.cfg.min[g] = 72
    tb.cfg.shared_size = 0
    await tb.tx_start()
    await tb.flr_check_built()
    await tb.irq_on_flr()
    tb.dma.desc_auto[f] = False
    tb.open_credits([g], desc=16, pcie=8192)
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0)
    frame = tb.make_frame([f, g], 0, 9216)
    copies = await tb.send(frame)
    expect(all(cp.admitted and cp.pool == MIN for cp in copies),
           f"setup: the model places the copies as {[cp.pool for cp in copies]}")
    await tb.ingress_idle(20000)
    await tb.settle_copies(frame)
    await stall_mid_frame(tb, 1)
    bound = flr_bound(b, 1, 72)
    run = await tb.flr_start(f)
    done = None
    while tb.cycle - run.start <= bound + 64:
        word = await tb.flr_status(f)
        if word & 2:
            done = tb.cycle
            break
    tb.set_host_ready(1, 1)
    await flr_done(tb, f, bound=None)
    await flr_finish(tb)
    expect(frame.fid in {d[5] for d in tb.sb.delivered if d[2] == g}, "g's copy never arrived")
    if tb.known:
        raise KnownIssue("; ".join(tb.known[:3]))
    expect(done is not None and done - run.start <= bound, f"the FLR of f was not done "
           f"{bound} cycles after its start with host 1 stopped inside g's copy of the frame "
           "it shared with f", KnownIssue)


# ONE XOFF EPISODE PER STALL
EPISODE_TICK = 1024
EPISODE_LIMIT = 2
EPISODE_RECOVERY = 4
EPISODE_MIN = 40  # cells of MIN for each tenant of the stalled host
EPISODE_LENGTH = 256


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def closure_stall_episodes(dut):
    """Class 3 is lossless on port 0 with the default headroom, and three functions of host 0,
    each with a MIN pool of 40 cells, take class 3 frames from a
    partner that honors XOFF. It sends to one of them at a time and moves to the next each
    time XOFF falls. Host 0 stops inside a frame of G, and later, after it has read again and
    its queues have recovered, stops a second time. Each stop makes exactly one XOFF episode
    of the pair within the window P = (R + L + 1) T that begins at the stop, no longer than
    (L + 2) T + F, and no lossless copy is dropped."""
    from hum_env import LinkPartner
    from hum_closure import XoffLog
    from tests_req import settle_optional
    tb = Tb(dut, BUILD, seed=704)
    b = tb.b
    cfg = tb.cfg
    port = 0
    g = b.funcs_of(0)[5]
    tenants = [b.funcs_of(0)[k] for k in (1, 2, 3)]
    cfg.lossless[port][LOSSLESS] = True
    cfg.shared_size = 0
    cfg.min[g] = 16
    for f in tenants:
        cfg.min[f] = EPISODE_MIN
    await tb.start()
    await tb.regs.write(R.WDOG_TICK, EPISODE_TICK)
    await tb.regs.write(R.WDOG_LIMIT, EPISODE_LIMIT)
    await tb.regs.write(R.WDOG_RECOVERY, EPISODE_RECOVERY)
    await tb.regs.commit()
    for f in tenants + [g]:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(0, 8192)
    mac = start_mac(tb, probe=False)
    queues = [b.queue(f, LOSSLESS) for f in tenants]
    # drop mode of the link and of the queues decides these copies, and G's frame behind
    # the stop can be discarded with the link's
    mac.optional = lambda fr: fr.funcs()[0] in tenants + [g]
    tb.sb.make_undecided(queues + [b.queue(g, 0)])
    tick = max(EPISODE_TICK, b.queues)
    window = (max(EPISODE_RECOVERY, 1) + EPISODE_LIMIT + 1) * tick
    flush = (cfg.headroom[port][LOSSLESS] + len(tenants) * EPISODE_MIN + b.cells(1024)
             + (b.egress_frames - 1) * b.cells(EPISODE_LENGTH) + len(tenants) * b.queues)
    bound = (EPISODE_LIMIT + 2) * tick + flush
    xoff = XoffLog(mac, port, LOSSLESS)

    def source():
        while True:
            falls = sum(1 for _, p, c, up in mac.xoff_edges
                        if (p, c) == (port, LOSSLESS) and not up)
            yield tb.make_frame([tenants[falls % len(tenants)]], LOSSLESS, EPISODE_LENGTH,
                                port=port)

    async def stop():
        tb.set_host_ready(0, 1)
        frame = tb.make_frame([g], 0, 1024, port=port)
        mac.arrive(frame)
        await tb.wait_for(lambda: tb.sinks[0].active, 20000, "G's frame on host 0")
        tb.set_host_ready(0, 0)
        await cycles(tb, 4)
        return tb.cycle

    tb.set_host_ready(0, 1)
    mac.partners = [LinkPartner(port, b.classes, start=mac.now + 2, source=source(), depth=16)]
    await cycles(tb, 2000)
    first = await stop()
    await cycles(tb, window)
    tb.set_host_ready(0, 1)
    await cycles(tb, (EPISODE_RECOVERY + 2) * tick)
    second = await stop()
    await cycles(tb, window)
    mac.partners = []
    tb.set_host_ready(0, 1)
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await tb.drain(200000)
    await settle_optional(tb)
    tb.sb.forget_optional()
    tb.check()
    got = await tb.regs.counters()
    report = []
    for name, since in (("first", first), ("second", second)):
        episodes = xoff.episodes(since, since + window)
        lengths = [(fall if fall is not None else since + window) - rise for rise, fall in episodes]
        report.append((name, episodes, lengths))
        tb.log.info("%s stop at cycle %d: XOFF episodes %s, lengths %s, bound %d", name, since,
                    episodes, lengths, bound)
    expect(got["drop_lossless"] == 0, f"CNT_DROP_LOSSLESS {got['drop_lossless']} with a partner "
           "that honors XOFF")
    expect(all(episodes for _, episodes, _ in report), "setup: a stop raised no XOFF: "
           f"{report}")
    wrong = [f"{name} stop: {len(episodes)} episodes of lengths {lengths}"
             for name, episodes, lengths in report
             if len(episodes) != 1 or max(lengths) > bound]
    expect(not wrong, "; ".join(wrong) + f", one episode of at most {bound} cycles expected in "
           f"each window of {window}", KnownIssue)


# MIN MOVED BETWEEN FUNCTIONS WITH EVERY POOL FULL
MOVED = 160  # cells of guarantee moved from f to g


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def closure_min_commit(dut):
    """Classes 2 and 3 are lossless on port 0 with their default headroom, REP_CELLS is 0 and
    the pools and the stall reserve add up to the buffer. With the hosts held every MIN pool
    is filled, f (MIN 200) holds 200 cells, and SHARED is filled. A commit moves 160 cells of
    guarantee from f to g, and g is then offered 160 cells. Each lossless pair then receives exactly its
    headroom, raising XOFF once, and no lossless copy may be dropped."""
    from tests_flr import fill_frames
    from tests_req import settle_optional
    tb = Tb(dut, BUILD, seed=705)
    b = tb.b
    cfg = tb.cfg
    pairs = [(0, 2), (0, 3)]
    for p, c in pairs:
        cfg.lossless[p][c] = True
    cfg.rep_cells = 0
    f, g = b.funcs_of(0)[1], b.funcs_of(1)[1]
    lossless = {2: b.funcs_of(0)[6], 3: b.funcs_of(1)[6]}
    fillers = [b.funcs_of(h)[k] for h in range(b.hosts) for k in (8, 9)]
    others = [x for x in range(b.functions) if x not in (f, g)]
    headroom = sum(cfg.headroom[p][c] for p, c in pairs)
    stall = b.hosts * b.cells(b.max_frame)  # stall reserve
    rest = b.rx_cells - headroom - stall - 400
    per = rest // len(others)
    cfg.min[f] = cfg.min[g] = 200
    for x in others:
        cfg.min[x] = per
    cfg.shared_size = rest - per * len(others)
    for x in fillers:
        cfg.alpha[x] = ALPHA_MAX
    await tb.start(configure=False)
    await tb.regs.write(R.REP_CELLS, 0)
    await tb.regs.apply(cfg)
    tb.open_credits(range(b.functions), desc=255, pcie=8192)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0)

    # every pool full
    frames = []
    for x in range(b.functions):
        frames += fill_frames(tb, x, cfg.min[x], tclass=x % 2)
    await tb.feed(frames, depth=8)
    await tb.feed([tb.make_frame([fillers[n % len(fillers)]], 0, 100)
                   for n in range(cfg.shared_size + 8)])
    await tb.ingress_idle(100000)
    held = b.rx_cells - headroom - stall
    total = sum(cp.ncells for fr, copies in tb.frames.values() for cp in copies if cp.admitted)
    expect(total == held, f"setup: the model holds {total} cells, {held} expected")

    # the commit, then g's new guarantee, then every headroom
    cfg.min[f] -= MOVED
    cfg.min[g] += MOVED
    await tb.regs.apply(cfg, funcs=[f, g])
    later = [tb.make_frame([g], 0, 1024) for _ in range(MOVED // 8)]
    edges = {pair: 0 for pair in pairs}

    async def count_rises():
        level = 0
        while True:
            await RisingEdge(dut.clk)
            now = int(dut.xoff_req.value)
            for p, c in pairs:
                bit = 1 << (p * 8 + c)
                if now & bit and not level & bit:
                    edges[(p, c)] += 1
            level = now

    watch = cocotb.start_soon(count_rises())
    for fr in later:
        await tb.send(fr, optional=True)
    burst = []
    for c in (2, 3):
        for _ in range(5):
            burst.append(tb.make_frame([lossless[c]], c, 9216))
        for _ in range((cfg.headroom[0][c] - 5 * 72) // 2):
            burst.append(tb.make_frame([lossless[c]], c, 129))
    for fr in burst:
        await tb.send(fr, optional=True)
    await tb.ingress_idle(100000)
    await cycles(tb, 200)
    got = await tb.regs.counters()
    watch.cancel()
    for h in range(b.hosts):
        tb.set_host_ready(h, 1)
    await tb.drain(400000)
    await settle_optional(tb)
    lost = [fr.fid for fr in burst if (fr.fid, fr.funcs()[0]) not in tb.sb.seen]
    tb.sb.forget_optional()
    tb.check()
    tb.check_model_idle()
    tb.log.info("MIN commit: XOFF rises %s, lossless drops %d, %d of %d lossless frames lost, "
                "%d of g's %d frames delivered", edges, got["drop_lossless"], len(lost),
                len(burst), sum(1 for fr in later if (fr.fid, g) in tb.sb.seen), len(later))
    expect(all(n == 1 for n in edges.values()), f"XOFF rose {edges} times while the headroom "
           "filled with the hosts held")
    expect(got["drop_lossless"] == 0 and not lost, f"CNT_DROP_LOSSLESS {got['drop_lossless']} "
           f"and {len(lost)} lossless frames lost after {MOVED} cells of MIN moved from f to g "
           "with every pool full", KnownIssue)
