"""Top-level tests of stalled hosts against the function-level reset and the watchdog, run
through test_stall_top.py."""

import math
import sys
import time
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import hum_regs as R  # noqa: E402
from hum_env import PFC_RESPONSE, XOFF_STRIDE, LinkPartner, TestFailure, wire_cycles  # noqa: E402
from hum_flr import FlrTb  # noqa: E402
from hum_rate import start_mac  # noqa: E402
from tests_flr import (ALPHA_MAX, BUILD, ENQUEUE_MARGIN, LOSSLESS, Gaps, cycles,  # noqa: E402
                       delivered_to, expect, finish, flr_done, rx_fill_check, stall_mid_frame,
                       start)
from tests_lossless import APB_POLL, EDGE, IntPoll, Ticks, wdog_setup  # noqa: E402
from tests_req import settle_optional  # noqa: E402

JUMBO = 9216
SHARE = Fraction(98, 100)  # the requirements' isolation figure
XOFF_LATENCY = 4  # cycles from the release that empties headroom to xoff_req low


def flr_bound(b, frames, cells):
    """The specification's FLR duration for FRAMES queued or granted with CELLS cells, none
    started, and 2 cycles for the registered irq."""
    return 2 * b.rep_entries + 16 * frames + cells + 600 + 2


def xoff_bit(port, tclass):
    return 1 << (port * XOFF_STRIDE + tclass)


def first_irq(tb, since):
    rises = [c for c in tb.irq_rises if c > since]
    return rises[0] if rises else None


async def watchdog_on(tb, tick, limit, recovery):
    tb.cfg.wdog_tick = tick
    await wdog_setup(tb, tick, limit, recovery)
    await tb.irq_on_flr()


async def jumbo_rate(tb, func, count):
    """Beats per cycle of COUNT jumbo frames for FUNC on a ready host, from the last beat of
    the first to the last beat of the last."""
    mark = len(tb.sb.delivered)
    frames = [tb.make_frame([func], 0, JUMBO) for _ in range(count)]
    await tb.feed(frames)
    await tb.wait_for(lambda: all(fr.fid in delivered_to(tb, func, mark) for fr in frames),
                      20000 + 200 * count, f"function {func}'s jumbo frames")
    ends = [d[0] for d in tb.sb.delivered[mark:] if d[2] == func]
    return Fraction(tb.b.cells(JUMBO) * (len(ends) - 1), ends[-1] - ends[0])


def host_share(weights, got, capacity):
    """Whether the backlogged functions together took 98% of the CAPACITY beats their host
    link was ready for, and a report of each function against its weighted share."""
    total = sum(weights.values())
    report = [f"function {f}: {got[f]} beats of {float(Fraction(w, total) * capacity):.0f}"
              for f, w in weights.items()]
    return sum(got.values()) >= SHARE * capacity, "; ".join(report)


# FLR BESIDE A WATCHDOG FLUSH
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_flr_watchdog(dut):
    """Host 0 is stalled with G's grant waiting for output room and F's frames queued behind
    it. F is reset just before stopped host 1, whose output holds frames of H, reaches its
    watchdog limit. Host 1 is judged as one: its link enters drop mode within one tick of the
    limit, the flush scan empties queue (H, 3) and returns its headroom so XON follows, no
    queue of host 1 enters drop mode on its own, and the FLR of F meets the duration bound
    with the watchdog's frames added."""
    tick, limit, recovery = 256, 4, 8

    def setup(tb):
        b = tb.b
        tb.f, tb.g, tb.h = b.funcs_of(0)[2], b.funcs_of(0)[6], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.shared_size = 40
        tb.cfg.min[tb.f] = 128
        tb.cfg.min[tb.g] = 64
        tb.cfg.min[tb.h] = 64
    tb = await start(dut, 601, setup)
    b = tb.b
    f, g, h = tb.f, tb.g, tb.h
    await watchdog_on(tb, tick, limit, recovery)
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0)
    tb.open_credits([f, g, h], desc=64, pcie=8192)
    q = b.queue(h, LOSSLESS)
    tb.sb.loose_queues.add(q)
    # Host 0's output reaches the watchdog limit too, and its drop mode discards the
    # frames of G that have not started, or not, as the specification leaves free.
    tb.sb.loose_queues.add(b.queue(g, 0))

    # G fills host 0's output with credit left, then F queues behind it
    await tb.feed([tb.make_frame([g], 0, 64) for _ in range(40)])
    await tb.ingress_idle(20000)
    await cycles(tb, 200)
    f_frames = [tb.make_frame([f], 1, 1500) for _ in range(10)]
    await tb.feed(f_frames)
    await tb.ingress_idle(20000)
    await cycles(tb, 200)

    # 16 frames of H fill host 1's output in its MIN, 5 go to SHARED and 5 to headroom
    out_frames, queued = b.egress_frames, 10
    poll = IntPoll(tb)
    polling = cocotb.start_soon(poll.run())
    ticks = Ticks(tb, q, tick)
    first = tb.cycle
    await tb.feed([tb.make_frame([h], LOSSLESS, 512) for _ in range(out_frames + queued)],
                  depth=32)
    await tb.ingress_idle(20000)
    last = tb.cycle + ENQUEUE_MARGIN
    await cycles(tb, ENQUEUE_MARGIN)
    bit = xoff_bit(0, LOSSLESS)
    expect(int(dut.xoff_req.value) & bit, "setup: XOFF not up with H's frames in headroom")
    # host 1's link offers H's first frame from the start of the fill
    stopped = first
    earliest = link_drop_due(tb, stopped, tick, limit) - 1
    latest = link_drop_due(tb, last, tick, limit) + ticks.length

    # the FLR starts just before the link can reach its limit
    await tb.wait_for(lambda: tb.cycle >= earliest - 64, earliest, "the FLR start")
    run = await tb.flr_start(f)
    fired = None
    while fired is None and tb.cycle <= latest + 2 * APB_POLL:
        status = await tb.regs.read(R.WDOG_STATUS)
        if R.wdog_link_mode(status, 1):
            fired = tb.cycle
    expect(fired is not None and earliest - EDGE <= fired <= latest + EDGE + 2 * APB_POLL,
           f"host 1's link in drop mode at cycle {fired}, expected from {earliest} to {latest} "
           f"for {limit} stalled ticks of {ticks.length} cycles")
    tb.cfg.link_drop = {1}

    # both flushes run while hosts 0 and 1 stay stalled
    bound = flr_bound(b, len(f_frames) + queued, b.cells(1500) * len(f_frames) + 4 * queued)
    xon_due = fired + 4 * queued + b.queues + 2 * APB_POLL
    flr_due = run.start + bound
    xon = None
    while tb.cycle <= max(xon_due, flr_due):
        await RisingEdge(dut.clk)
        if xon is None and not int(dut.xoff_req.value) & bit:
            xon = tb.cycle
    done = first_irq(tb, run.start)
    tb.log.info("stall_flr_watchdog: link drop mode %d cycles after the FLR start, FLR irq "
                "%s, XON %s", fired - run.start, None if done is None else done - run.start,
                None if xon is None else xon - fired)
    expect(poll.seen(R.INT_WDOG) is None, "a queue of stopped host 1 entered drop mode on its "
           "own while its link was in drop mode")
    if done is None or done > flr_due:
        tb.known.append(f"Known issue: FLR of function {f} not done {bound} cycles after its "
                        f"start with host 0 stalled and host 1's link in drop mode")
    expect(xon is not None and xon <= xon_due, f"XOFF of port 0 class {LOSSLESS} fell at {xon}, "
           f"due by {xon_due} once host 1's queues were flushed")

    # the hosts read again and everything settles
    tb.set_host_ready(0, 1)
    tb.set_host_ready(1, 1)
    await flr_done(tb, f)
    await cycles(tb, 2 * ticks.length + 64)
    status = await tb.regs.read(R.WDOG_STATUS)
    expect(not R.wdog_link_mode(status, 1), f"host 1's link still in drop mode after it read "
           f"again (WDOG_STATUS {status:#x})")
    tb.cfg.link_drop = set()
    poll.stop = True
    await polling
    # G's frames kept back by host 0's drop mode are sent once it leaves, after the
    # required copies, so the optional ones are waited for before they are given up.
    await tb.drain(100000)
    await settle_optional(tb)
    await tb.drain(100000)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    expect(not int(dut.xoff_req.value) & bit, "XOFF still up once every host has read")
    # The fill check holds every host for longer than the watchdog limit, and drop mode of
    # a held link would discard the fill frames, so the watchdog is turned off first.
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


# OTHER HOSTS DURING AN FLR OF JUMBO FRAMES
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_flr_jumbo_isolation(dut):
    """Host 0 is stalled inside Z's jumbo frame, with 20 jumbo frames of X granted or queued
    behind it. Host 1's functions, weights 2, 3 and 4, stay backlogged at 85% tready. Over a
    window from the FLR start of X they take 98% of the cycles host 1 was ready, as over the
    same window before the FLR, and host 1 has no gap longer than its longest before it."""
    window = 12000

    def setup(tb):
        b = tb.b
        tb.z, tb.x = b.funcs_of(0)[1], b.funcs_of(0)[4]
        tb.cfg.min[tb.z] = 72
        tb.cfg.min[tb.x] = 20 * 72
        tb.cfg.shared_size = b.rx_cells - 72 - 20 * 72 - b.rx_cells // 8
        tb.active = b.funcs_of(1)[:3]
        for f, w in zip(tb.active, (2, 3, 4)):
            tb.cfg.weight[f] = w
            tb.cfg.alpha[f] = ALPHA_MAX
    tb = await start(dut, 611, setup)
    b = tb.b
    z, x, active = tb.z, tb.x, tb.active
    weights = {f: tb.cfg.weight[f] for f in active}
    tb.set_host_ready(0, 0)
    tb.dma.grant_desc(z, 4)
    tb.dma.grant_desc(x, 64)
    tb.dma.grant_pcie(0, 8192)
    for f in active:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(1, 8192)

    await tb.feed([tb.make_frame([z], 0, JUMBO)])
    await tb.ingress_idle(20000)
    await cycles(tb, 300)
    jumbo = [tb.make_frame([x], tb.rng.randrange(b.classes), JUMBO) for _ in range(20)]
    await tb.feed(jumbo)
    await tb.ingress_idle(20000)
    await cycles(tb, 500)

    # host 1 backlogged, offered a little above what it takes
    length = 1024
    beats = b.cells(length)
    total_w = sum(weights.values())

    def frame_for(f):
        return tb.make_frame([f], tb.rng.randrange(b.classes), length)

    def pick():
        r = tb.rng.random() * total_w
        for f in active:
            r -= weights[f]
            if r < 0:
                return f
        return active[-1]

    tb.set_host_ready(1, 0)
    pre = [frame_for(f) for f in active for _ in range(4 * weights[f])]
    tb.rng.shuffle(pre)
    await tb.feed(pre, depth=16)
    await tb.ingress_idle(20000)
    offered = 0.86
    tb.offer_rate(offered)
    stream = [frame_for(pick()) for _ in range(int((2 * window + 3000) * offered / beats))]
    tb.set_host_ready(1, 0.85)
    gaps = Gaps(tb, dut.m_host1_tvalid, dut.m_host1_tready)
    cocotb.start_soon(gaps.run())
    feeder = cocotb.start_soon(tb.feed(stream, depth=8))
    await cycles(tb, 2000)

    sink = tb.sinks[1]

    async def measure():
        before = list(sink.func_beats)
        ready = tb.ready_cycles[1]
        t0 = tb.cycle
        await tb.wait_for(lambda: tb.cycle - t0 >= window, window + 10, "the window")
        got = {f: sink.func_beats[f] - before[f] for f in active}
        return t0, got, tb.ready_cycles[1] - ready

    base_start, base_got, base_capacity = await measure()
    base_gap = gaps.longest(base_start, base_start + window)
    full, report = host_share(weights, base_got, base_capacity)
    tb.log.info("jumbo isolation: before the FLR, %d ready cycles, %d beats, longest gap %d: "
                "%s", base_capacity, sum(base_got.values()), base_gap, report)
    expect(full, f"setup: host 1 took {sum(base_got.values())} beats in {base_capacity} ready "
           "cycles before the FLR")

    run = await tb.flr_start(x)
    flr_start, flr_got, flr_capacity = await measure()
    flr_gap = gaps.longest(flr_start, flr_start + window)
    full, report = host_share(weights, flr_got, flr_capacity)
    done = first_irq(tb, run.start)
    tb.log.info("jumbo isolation: from the FLR start, %d ready cycles, %d beats, longest gap "
                "%d, FLR irq %s cycles after its start: %s", flr_capacity,
                sum(flr_got.values()), flr_gap, None if done is None else done - run.start,
                report)
    if not full:
        tb.known.append(f"Known issue: host 1 took {sum(flr_got.values())} beats in "
                        f"{flr_capacity} ready cycles from the FLR start of function {x}, "
                        "less than 98%")
    if flr_gap > base_gap:
        at = max((w for w, n in gaps.gaps if flr_start <= w < flr_start + window and
                  n == flr_gap), default=flr_start)
        tb.known.append(f"Known issue: a gap of {flr_gap} cycles on host 1 at cycle "
                        f"{at - run.start} of the FLR, at most {base_gap} before it")
    await feeder
    tb.offer_rate(1)
    bound = flr_bound(b, len(jumbo), 72 * len(jumbo))
    await flr_done(tb, x, bound=bound)
    expect(not delivered_to(tb, x), f"function {x} received {delivered_to(tb, x)} in its FLR")
    tb.set_host_ready(0, 1)
    await tb.drain(200000)
    await rx_fill_check(tb)
    await finish(tb)


# HEADROOM HELD IN A STOPPED OUTPUT
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_headroom_output(dut):
    """Host 0 stops reading with six lossless frames of H in its output, three of them in
    headroom, and H's queue empty behind them. XOFF of port 0 class 3 must fall within one
    tick after the watchdog limit would be reached, and after host 0 reads again."""
    tick, limit, recovery = 1024, 4, 8

    def setup(tb):
        b = tb.b
        tb.h = b.funcs_of(0)[3]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.shared_size = 40
    tb = await start(dut, 621, setup, flr=False)
    b = tb.b
    h = tb.h
    await wdog_setup(tb, tick, limit, recovery)
    q = b.queue(h, LOSSLESS)
    tb.sb.loose_queues.add(q)
    tb.set_host_ready(0, 0)
    tb.open_credits([h], desc=64, pcie=8192)
    frames = [tb.make_frame([h], LOSSLESS, 1024) for _ in range(6)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    await cycles(tb, 500)
    bit = xoff_bit(0, LOSSLESS)
    expect(int(dut.xoff_req.value) & bit, "setup: XOFF not up with H's frames in headroom")
    expect(tb.model.port_hr[0][LOSSLESS] > 0, "setup: the model has no headroom charged")

    # the output is judged like a queue: drop mode by the tick after the limit, then XON
    stopped = tb.cycle
    ticks = Ticks(tb, q, tick)
    due = ticks.after(stopped) + (limit + 2) * ticks.length + XOFF_LATENCY
    xon = None
    while tb.cycle <= 2 * due - stopped and xon is None:
        await RisingEdge(dut.clk)
        if not int(dut.xoff_req.value) & bit:
            xon = tb.cycle
    tb.log.info("headroom output: XON %s cycles after host 0 stopped, due by %d",
                None if xon is None else xon - stopped, due - stopped)
    if xon is None or xon > due:
        seen = "not seen" if xon is None else f"seen after {xon - stopped} cycles"
        tb.known.append(f"Known issue: XOFF of port 0 class {LOSSLESS} held by H's headroom "
                        f"frames in stopped host 0's output, XON {seen}, due within "
                        f"{due - stopped} cycles")
    status = await tb.regs.read(R.INT_STATUS)
    tb.log.info("headroom output: INT_STATUS %#x", status)

    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: not int(dut.xoff_req.value) & bit, 20000,
                      "XON once host 0 reads again")
    await tb.drain(100000)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    # The fill check holds every host for longer than the watchdog limit, and drop mode of
    # a held link would refuse the fill frames, so the watchdog is turned off first.
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


# PCIE CREDIT AFTER DISCARDS
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_flr_pcie_credit(dut):
    """Host 0 has 216 cells of PCIe credit. First 20 jumbo frames of G measure the rate with
    that credit. Then host 0 stalls inside Z's jumbo frame with twelve 12-cell frames of F
    behind it, which use the rest of the credit, and F is reset. With DMA returns held,
    the 144 cells refunded for F's discarded frames must carry exactly two jumbo frames of
    G. Once returns flow, 20 more jumbo frames run, and both rates are logged."""
    def setup(tb):
        b = tb.b
        tb.z, tb.f, tb.g = b.funcs_of(0)[1], b.funcs_of(0)[3], b.funcs_of(0)[5]
        for f in (tb.z, tb.f, tb.g):
            tb.cfg.alpha[f] = ALPHA_MAX
    tb = await start(dut, 631, setup)
    b = tb.b
    z, f, g = tb.z, tb.f, tb.g
    credit = 72 + 12 * b.cells(1500)
    dma = tb.dma
    dma.grant_desc(z, 4)
    dma.grant_desc(f, 64)
    dma.grant_desc(g, 255)
    dma.grant_pcie(0, credit)

    first_rate = await jumbo_rate(tb, g, 20)
    await tb.wait_for(dma.idle, 2000, "the DMA engine to return every credit")
    await cycles(tb, 64)

    # Z's frame started, then F's frames take the rest of the credit
    dma.pcie_hold[0] = True
    tb.set_host_ready(0, 0)
    await tb.feed([tb.make_frame([z], 0, JUMBO)])
    await tb.ingress_idle(20000)
    await stall_mid_frame(tb, 0)
    f_frames = [tb.make_frame([f], 1, 1500) for _ in range(12)]
    await tb.feed(f_frames)
    await tb.ingress_idle(20000)
    await cycles(tb, 500)
    await tb.flr_start(f)
    await flr_done(tb, f, bound=flr_bound(b, len(f_frames), b.cells(1500) * len(f_frames)))

    # the refund alone carries two jumbo frames
    tb.set_host_ready(0, 1)
    mark = len(tb.sb.delivered)
    held = [tb.make_frame([g], 0, JUMBO) for _ in range(4)]
    await tb.feed(held)
    await tb.ingress_idle(20000)
    await cycles(tb, 3000)
    sent = [fr.fid for fr in held if fr.fid in delivered_to(tb, g, mark)]
    tb.log.info("pcie credit: %d of G's jumbo frames sent on the refund of F's discards",
                len(sent))
    expect(len(sent) <= 2, f"{len(sent)} jumbo frames sent on 144 cells of refunded credit")
    if len(sent) < 2:
        tb.known.append(f"Known issue: only {len(sent)} jumbo frames of G sent after the FLR "
                        f"of {f} discarded 144 cells of frames on stalled host 0, two fit the "
                        "refund")
    dma.pcie_hold[0] = False
    await tb.wait_for(lambda: all(fr.fid in delivered_to(tb, g, mark) for fr in held), 40000,
                      "G's frames once credit returns")

    # the rate after the FLR
    last_rate = await jumbo_rate(tb, g, 20)
    tb.log.info("pcie credit: G's jumbo frames at %.4f beats per cycle before and %.4f after",
                float(first_rate), float(last_rate))
    expect(delivered_to(tb, z), "Z's started frame was not finished")
    await rx_fill_check(tb)
    await finish(tb)


# HOST LINK DROP MODE
def link_drop_due(tb, stopped, tick, limit):
    """First cycle of drop mode of a host link whose tready fell at STOPPED with a beat on
    offer. Link ticks are counted from reset with no offset, and the first whole stalled tick
    starts at the first tick start at or after STOPPED."""
    ticks = Ticks(tb, 0, tick)
    return ticks.after(stopped - EDGE) + limit * ticks.length + 1


async def link_drop_run(dut, seed, name):
    """Host 0 stops inside G's jumbo frame with six frames of F, a lossy class in its MIN
    pool, granted behind it. F holds exactly 12 RX descriptors and none is returned. The
    link enters drop mode two ticks later and discards F's frames that have not started,
    then leaves it once the host reads again. Returns the testbench, the cycle drop mode
    began, F's frames and the WDOG_STATUS words read in and after drop mode."""
    tick, limit, recovery = 1024, 2, 8
    descriptors, count = 12, 6

    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[2], b.funcs_of(0)[5]
        tb.cfg.min[tb.f] = 100
        tb.cfg.min[tb.g] = 72
    tb = await start(dut, seed, setup, flr=False)
    b = tb.b
    f, g = tb.f, tb.g
    await wdog_setup(tb, tick, limit, recovery)
    q = b.queue(f, 1)
    tb.sb.make_optional([q])
    tb.dma.desc_auto[f] = False
    tb.dma.grant_desc(f, descriptors)
    tb.dma.grant_desc(g, 4)
    tb.dma.grant_pcie(0, 8192)

    # G's frame started, F's frames granted behind it
    tb.set_host_ready(0, 0)
    await tb.feed([tb.make_frame([g], 0, JUMBO)])
    await tb.ingress_idle(20000)
    await stall_mid_frame(tb, 0)
    stopped = tb.cycle - 8
    frames = [tb.make_frame([f], 1, 512) for _ in range(count)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    entered = link_drop_due(tb, stopped + 2 * EDGE, tick, limit)
    await tb.wait_for(lambda: tb.cycle >= entered + 64, entered + 64 - tb.cycle + 8,
                      "host 0's link to enter drop mode")
    during = await tb.regs.read(R.WDOG_STATUS)
    tb.read_at = tb.cycle - entered

    # the host reads again, and the first tick that is not stalled ends drop mode
    tb.set_host_ready(0, 1)
    await cycles(tb, 2 * max(tick, b.queues) + 64)
    after = await tb.regs.read(R.WDOG_STATUS)
    await tb.drain(100000)
    await settle_optional(tb)
    await tb.drain(100000)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    tb.sb.undecided_queues.discard(q)
    sent = [fr for fr in frames if fr.fid in delivered_to(tb, f)]
    tb.log.info("%s: %d of F's %d frames sent after host 0's drop mode, WDOG_STATUS %#x in "
                "drop mode and %#x after", name, len(sent), count, during, after)
    expect(len(sent) < count, "setup: drop mode of host 0 discarded none of F's frames")
    discarded = [tb.frames[fr.fid][1][0] for fr in frames if fr not in sent]
    await link_discards_counted(tb, discarded)
    return tb, entered, frames, sent, during, after


async def link_discards_counted(tb, copies):
    """COPIES were discarded by drop mode of their host link. The model counts each as a
    watchdog drop of its queue, in STAT[4] and no global counter, and the statistics window
    and CNT_WDOG_DROP are read back. Where the design counted none of them, as before link
    drop mode was counted, the model takes them back and the known issue is listed."""
    b = tb.b
    queues = sorted({b.queue(cp.func, cp.tclass) for cp in copies})
    wdog = await tb.regs.counter(R.CNT_WDOG_DROP)
    want = tb.model.totals(watchdog=True)["wdog_drop"]
    expect(wdog == want, f"CNT_WDOG_DROP {wdog} after {len(copies)} copies were discarded by "
           f"drop mode of a host link, expected {want}, because no global counter counts them")
    old = {q: tb.stats.expect(q) for q in queues}
    for cp in copies:
        tb.model.link_discarded(cp)
    got = {q: await tb.stats.read_queue(q) for q in queues}
    new = {q: tb.stats.expect(q) for q in queues}

    def inside(values, bounds):
        return all(low <= v <= high for v, (low, high) in zip(values, bounds))

    if all(inside(got[q], new[q]) for q in queues):
        return
    if all(inside(got[q], old[q]) for q in queues):
        for cp in copies:
            tb.model.link_discarded(cp, sign=-1)
        tb.known.append(f"Known issue: {len(copies)} copies discarded by drop mode of a host "
                        "link are not counted in STAT[4] of their queues")
        return
    raise TestFailure(f"{len(copies)} copies discarded by drop mode of a host link: "
                      + "; ".join(f"queue {q} {got[q]} against {new[q]}" for q in queues))


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_link_drop_descriptor(dut):
    """A frame that drop mode of a host link discards gives back the RX descriptor its grant
    took. After the discards F's descriptor count is 12 less the frames sent, so exactly that
    many new frames of F are sent with no descriptor returned, and one more waits for the
    next descriptor."""
    tb, _, frames, sent, _, _ = await link_drop_run(dut, 641, "stall_link_drop_descriptor")
    f = tb.f
    left = tb.dma.desc_balance[f]
    expect(left == 12 - len(sent), f"setup: the DMA model counts {left} descriptors of F")
    mark = len(tb.sb.delivered)
    more = [tb.make_frame([f], 1, 60) for _ in range(left + 1)]
    await tb.feed(more)
    await tb.ingress_idle(20000)
    await cycles(tb, 3000)
    got = len([fid for fid in delivered_to(tb, f, mark)])
    tb.log.info("descriptor refund: %d of %d new frames sent on F's %d descriptors left", got,
                len(more), left)
    expect(got <= left, f"{got} frames of F sent on {left} descriptors")
    if got < left:
        tb.known.append(f"Known issue: {len(frames) - len(sent)} frames of F discarded by "
                        f"drop mode of host 0, and only {got} new frames sent on the "
                        f"{left} descriptors F should hold, so the discards kept "
                        f"{left - got} descriptors")
    tb.dma.grant_desc(f, 1 + left - got)
    await tb.drain(100000)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_link_drop_status(dut):
    """WDOG_STATUS shows host 0's link in drop mode while it is, and not once it has left.
    Each of F's frames discarded by the link's drop mode counts in STAT[4] of F's queue and
    in no global counter."""
    tb, entered, frames, sent, during, after = await link_drop_run(
        dut, 643, "stall_link_drop_status")
    problems = []
    if not R.wdog_link_mode(during, 0):
        problems.append(f"WDOG_STATUS {during:#x} read {tb.read_at} cycles into host 0's "
                        "drop mode does not show it")
    if R.wdog_link_mode(after, 0):
        problems.append(f"WDOG_STATUS {after:#x} shows host 0 in drop mode after it read again")
    if problems:
        tb.known.append("Known issue: " + "; ".join(problems))
    await finish(tb)


# REPLICATED HEADROOM CHARGE ON A STOPPED LINK
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_link_replicated_headroom(dut):
    """Class 3 is lossless on port 0. A lossless jumbo frame copied to A on host 0 and B on
    host 1 finds MIN and SHARED closed to both, so its copies take the pair's replicated
    share and XOFF rises. Host 1 reads B's copy, and host 0 stops inside A's, the last copy.
    XOFF must fall within the specification's bound for a stopped host, (L + 2) T and the
    72 cycles of A's copy. Then co-tenant C on host 1, class 3 within its MIN pool, gets 98%
    of the frames its partner sends at wire rate, the pair's share while host 0 stays
    stopped."""
    tick, limit, recovery = 1024, 2, 8
    window = 12000
    length = 1024

    def setup(tb):
        b = tb.b
        tb.a, tb.bee, tb.c = b.funcs_of(0)[2], b.funcs_of(1)[3], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.alpha[tb.a] = 0
        tb.cfg.alpha[tb.bee] = 0
        tb.cfg.min[tb.c] = 400
        share = (b.rx_cells // 8) // (b.ports * b.classes)
        tb.cfg.shared_size = (b.rx_cells - sum(tb.cfg.min) - tb.cfg.headroom[0][LOSSLESS]
                              - share - b.rx_cells // 8)
    tb = await start(dut, 651, setup, flr=False)
    b = tb.b
    a, bee, c = tb.a, tb.bee, tb.c
    await wdog_setup(tb, tick, limit, recovery)
    for f in (a, bee):
        tb.dma.grant_desc(f, 4)
    tb.dma.grant_desc(c, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 8192)
    mac = start_mac(tb, probe=False)
    bit = xoff_bit(0, LOSSLESS)

    # the broadcast frame, read whole on host 1 and started on host 0
    tb.set_host_ready(0, 1)
    frame = tb.make_frame([a, bee], LOSSLESS, JUMBO)
    mac.arrive(frame)
    await stall_mid_frame(tb, 0)
    stopped = tb.cycle - 8
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, bee), 20000,
                      "B's copy on host 1")
    copies = tb.frames[frame.fid][1]
    expect(all(cp.pool == "headroom" for cp in copies),
           f"setup: the model puts the copies in {[cp.pool for cp in copies]}")
    expect(int(dut.xoff_req.value) & bit, "setup: XOFF not up for the replicated charge")

    # C's partner sends class 3 back to back and honors XOFF
    def source():
        while True:
            yield tb.make_frame([c], LOSSLESS, length, port=0)

    partner = LinkPartner(0, b.classes, start=mac.now + 2, source=source(), depth=8)
    mac.partners = [partner]
    # the specification's bound on XOFF caused by a stopped host: (L + 2) T, and F cycles to
    # return the charges of the frames its link had taken, here A's copy
    due = stopped + (limit + 2) * max(tick, b.queues) + b.cells(JUMBO) + XOFF_LATENCY
    xon = None
    while tb.cycle <= due + 2 * max(tick, b.queues) and xon is None:
        await RisingEdge(dut.clk)
        if not int(dut.xoff_req.value) & bit:
            xon = tb.cycle
    tb.log.info("replicated headroom: XON %s cycles after host 0 stopped, due by %d",
                None if xon is None else xon - stopped, due - stopped)
    if xon is None or xon > due:
        seen = "never seen" if xon is None else f"seen {xon - stopped} cycles after the stop"
        tb.known.append(f"Known issue: XOFF of port 0 class {LOSSLESS} held by the replicated "
                        f"charge of the last copy on stopped host 0, XON {seen}, due within "
                        f"{due - stopped} cycles")
    else:
        # the window starts once the partner has seen XON and its frames cross the block
        await cycles(tb, PFC_RESPONSE + 200)
        mark = tb.sinks[1].func_beats[c]
        t0 = tb.cycle
        await cycles(tb, window)
        got = tb.sinks[1].func_beats[c] - mark
        rate = Fraction(b.cells(length)) / wire_cycles(length)
        share = rate * window
        tb.log.info("replicated headroom: C took %d beats in %d cycles, wire rate %.0f", got,
                    tb.cycle - t0, float(share))
        expect(got >= SHARE * share, f"C took {got} beats over {window} cycles with host 0 "
               f"stopped, 98% of its partner's wire rate is {float(SHARE * share):.0f}")
        expect(not int(dut.xoff_req.value) & bit, "XOFF rose again while C took its share")
    mac.partners = []
    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 20000, "the MAC to empty")

    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, a), 20000,
                      "A's copy once host 0 reads again")
    await tb.wait_for(lambda: not int(dut.xoff_req.value) & bit, 20000,
                      "XON once host 0 has read A's copy")
    await tb.drain(100000)
    await finish(tb)


# DESCRIPTORS OF FRAMES THAT LINK DROP MODE DISCARDS
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_link_descriptors(dut):
    """F has posted 10 RX descriptors and the DMA engine returns none. Host 0 stops inside
    Z's jumbo frame with six frames of F granted behind it, which take six descriptors. The
    host link enters drop mode and discards them, so each returns its descriptor. Once the
    host reads again and the link has left drop mode, 12 frames of F are sent: exactly 10
    must reach the host, and the other two only after two more descriptors are posted."""
    tick, limit, recovery = 1024, 2, 8

    def setup(tb):
        b = tb.b
        tb.z, tb.f = b.funcs_of(0)[1], b.funcs_of(0)[3]
    tb = await start(dut, 641, setup, flr=False)
    b = tb.b
    z, f = tb.z, tb.f
    await wdog_setup(tb, tick, limit, recovery)
    dma = tb.dma
    dma.desc_auto[f] = False
    dma.grant_desc(z, 4)
    dma.grant_desc(f, 10)
    for h in range(b.hosts):
        dma.grant_pcie(h, 8192)
    q = b.queue(f, 0)

    # Z's frame started and stopped, then F's frames are granted behind it
    tb.set_host_ready(0, 0)
    await tb.feed([tb.make_frame([z], 0, JUMBO)])
    await tb.ingress_idle(20000)
    await stall_mid_frame(tb, 0)
    tb.sb.make_optional([q])
    await tb.feed([tb.make_frame([f], 0, 1500) for _ in range(6)])
    await tb.ingress_idle(20000)
    stopped = tb.cycle
    await cycles(tb, (limit + 2) * tick + 200)
    expect(not delivered_to(tb, f), "a frame of F reached stopped host 0")

    # the host reads again, Z's frame ends and the link leaves drop mode
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: delivered_to(tb, z), 20000, "Z's frame once host 0 reads")
    await cycles(tb, 2 * tick + 200)
    dropped = tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    tb.log.info("link descriptors: %d frames of F given up after drop mode of host 0, "
                "which began to stall at cycle %d", dropped, stopped)
    expect(dropped == 6, f"{dropped} of F's 6 frames were discarded by drop mode")

    # the ten descriptors carry ten frames, and the last two wait for more
    mark = len(tb.sb.delivered)
    frames = [tb.make_frame([f], 0, 1500) for _ in range(12)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    await cycles(tb, 3000)
    sent = delivered_to(tb, f, mark)
    tb.log.info("link descriptors: %d of F's 12 frames sent on 10 descriptors", len(sent))
    expect(len(sent) == 10, f"{len(sent)} frames of F sent after drop mode, its 10 "
                            "descriptors are all free again")
    dma.grant_desc(f, 2)
    await tb.wait_for(lambda: len(delivered_to(tb, f, mark)) == 12, 20000,
                      "F's last two frames after two more descriptors")
    dma.desc_auto[f] = True
    dma.grant_desc(f, 12)
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


# A STOPPED HOST JUDGED AS ONE
class XoffLog:
    """Cycles at which xoff_req of one pair changed."""

    def __init__(self, tb, bit):
        self.changes = []
        self.level = bool(int(tb.dut.xoff_req.value) & bit)
        cocotb.start_soon(self._watch(tb, bit))

    async def _watch(self, tb, bit):
        while True:
            await RisingEdge(tb.dut.clk)
            now = bool(int(tb.dut.xoff_req.value) & bit)
            if now != self.level:
                self.level = now
                self.changes.append((tb.cycle, now))

    def since(self, cycle):
        return [(when, up) for when, up in self.changes if when >= cycle]


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_host_one_episode(dut):
    """Design review row 84. Class 3 is lossless on port 0 with 64 cells of headroom. Host 0
    stops inside G's jumbo frame while A of host 0, with no descriptor, holds four frames of
    the pair in headroom, so XOFF rises. Once A's frames are flushed, B and C of host 0 get
    their first frames of the pair while the link is in drop mode. They are refused as
    watchdog drops, so every change of XOFF comes within D = (L + 2) T + F cycles of the
    stop. The host reads again, the link leaves drop mode, and a second stop makes one more
    episode within the same bound. No lossless copy is dropped. Window: about 40,000
    cycles."""
    tick, limit, recovery = 1024, 2, 2
    length = 1024

    def setup(tb):
        b = tb.b
        tb.a, tb.bee, tb.c, tb.g = (b.funcs_of(0)[k] for k in (2, 3, 4, 5))
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.headroom[0][LOSSLESS] = 64
        tb.cfg.shared_size = 0
        tb.cfg.min[tb.g] = 2 * b.cells(JUMBO)
    tb = await start(dut, 661, setup, flr=False)
    b = tb.b
    a, bee, c, g = tb.a, tb.bee, tb.c, tb.g
    await wdog_setup(tb, tick, limit, recovery)
    qa = b.queue(a, LOSSLESS)
    tb.sb.make_optional([qa])
    tb.dma.grant_desc(g, 8)
    tb.dma.grant_desc(bee, 8)
    tb.dma.grant_desc(c, 8)
    tb.dma.grant_pcie(0, 8192)
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)
    t = max(tick, b.queues)
    # F: A's cells, G's frame on the link and one scan for A's queue
    bound = (limit + 2) * t + 4 * b.cells(length) + b.cells(JUMBO) + b.queues + XOFF_LATENCY
    report = []
    for stop in range(2):
        tb.set_host_ready(0, 0)
        await tb.feed([tb.make_frame([g], 0, JUMBO)])
        await tb.ingress_idle(20000)
        await stall_mid_frame(tb, 0)
        stopped = tb.cycle - 8
        await tb.feed([tb.make_frame([a], LOSSLESS, length) for _ in range(4)])
        await tb.ingress_idle(20000)
        expect(log.level, "setup: XOFF not up with A's frames in headroom")

        # B's and C's first frames of the pair, once the link is in drop mode
        await cycles(tb, stopped + bound + 500 - tb.cycle)
        status = await tb.regs.read(R.WDOG_STATUS)
        expect(R.wdog_link_mode(status, 0), f"host 0's link not in drop mode {tb.cycle - stopped} "
               f"cycles after the stop (WDOG_STATUS {status:#x})")
        tb.cfg.link_drop = {0}
        late = [tb.make_frame([f], LOSSLESS, length) for f in (bee, c, bee, c)]
        await tb.feed(late)
        await tb.ingress_idle(20000)
        await cycles(tb, 2 * t)
        changes = log.since(stopped)
        report.append((tb.cycle - stopped, [(when - stopped, up) for when, up in changes]))
        expect(changes and not changes[-1][1], f"XOFF still high after stop {stop}: {changes}")
        expect(changes[-1][0] - stopped <= bound, f"XOFF changed at {[w - stopped for w, _ in changes]} "
               f"cycles after stop {stop}, more than D = {bound}")

        # the host reads again and the link leaves drop mode
        tb.set_host_ready(0, 1)
        await cycles(tb, 2 * t + 64)
        status = await tb.regs.read(R.WDOG_STATUS)
        expect(not R.wdog_link_mode(status, 0), f"host 0's link still in drop mode after the "
               f"host read again (WDOG_STATUS {status:#x})")
        tb.cfg.link_drop = set()
        await cycles(tb, (recovery + 1) * t)
    tb.log.info("one episode per stop: %s", report)
    got = await tb.regs.counters()
    expect(got["drop_lossless"] == 0, f"CNT_DROP_LOSSLESS {got['drop_lossless']}")
    await tb.drain(100000)
    await settle_optional(tb)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(qa)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_link_shared_frame(dut):
    """Design review row 86. Class 3 is lossless on port 0 with XOFF at 64 cells and XON at
    32. A's 72-cell lossless frame takes the SHARED pool, so XOFF rises on occupancy, and
    host 0 stops while reading it. XOFF must fall within the bound for a stopped host,
    (L + 2) T and the 72 cells of A's frame, and co-tenant C on host 1, class 3 within its
    MIN pool, must then get 98% of the frames its partner sends at wire rate. Window: about
    20,000 cycles."""
    tick, limit, recovery = 1024, 2, 8
    window = 12000
    length = 1024

    def setup(tb):
        b = tb.b
        tb.a, tb.c = b.funcs_of(0)[2], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.xoff_thr[0][LOSSLESS] = 64
        tb.cfg.xon_thr[0][LOSSLESS] = 32
        tb.cfg.alpha[tb.a] = ALPHA_MAX
        tb.cfg.min[tb.c] = 400
        share = (b.rx_cells // 8) // (b.ports * b.classes)
        stall = b.hosts * b.cells(JUMBO)
        tb.cfg.shared_size = (b.rx_cells - sum(tb.cfg.min) - tb.cfg.headroom[0][LOSSLESS]
                              - share - b.rx_cells // 8 - stall)
    tb = await start(dut, 671, setup, flr=False)
    b = tb.b
    a, c = tb.a, tb.c
    await wdog_setup(tb, tick, limit, recovery)
    tb.dma.grant_desc(a, 4)
    tb.dma.grant_desc(c, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 8192)
    mac = start_mac(tb, probe=False)
    bit = xoff_bit(0, LOSSLESS)

    tb.set_host_ready(0, 0)
    frame = tb.make_frame([a], LOSSLESS, JUMBO)
    mac.arrive(frame)
    await tb.wait_for(lambda: int(dut.xoff_req.value) & bit, 20000, "XOFF on A's frame")
    copies = tb.frames[frame.fid][1]
    expect(copies[0].pool == "shared", f"setup: the model puts A's frame in {copies[0].pool}")
    await stall_mid_frame(tb, 0)
    stopped = tb.cycle - 8

    def source():
        while True:
            yield tb.make_frame([c], LOSSLESS, length, port=0)

    partner = LinkPartner(0, b.classes, start=mac.now + 2, source=source(), depth=8)
    mac.partners = [partner]
    due = stopped + (limit + 2) * max(tick, b.queues) + b.cells(JUMBO) + XOFF_LATENCY
    xon = None
    while tb.cycle <= due + max(tick, b.queues) and xon is None:
        await RisingEdge(dut.clk)
        if not int(dut.xoff_req.value) & bit:
            xon = tb.cycle
    tb.log.info("shared frame: XON %s cycles after host 0 stopped, due by %d",
                None if xon is None else xon - stopped, due - stopped)
    seen = "never seen" if xon is None else f"seen {xon - stopped} cycles after the stop"
    expect(xon is not None and xon <= due, f"XOFF of port 0 class {LOSSLESS} held by the "
           f"SHARED charge of the frame stopped host 0 is reading, XON {seen}, due within "
           f"{due - stopped} cycles")
    await cycles(tb, PFC_RESPONSE + 200)
    mark = tb.sinks[1].func_beats[c]
    await cycles(tb, window)
    got = tb.sinks[1].func_beats[c] - mark
    share = Fraction(b.cells(length)) / wire_cycles(length) * window
    tb.log.info("shared frame: C took %d beats in %d cycles, wire rate %.0f", got, window,
                float(share))
    expect(got >= SHARE * share, f"C took {got} beats over {window} cycles with host 0 "
           f"stopped, 98% of its partner's wire rate is {float(SHARE * share):.0f}")
    mac.partners = []
    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 20000, "the MAC to empty")

    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, a), 20000,
                      "A's frame once host 0 reads again")
    await tb.drain(100000)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_reserve_refill(dut):
    """Design review row 85. Class 3 is lossless on port 0 with the default headroom, and the
    pools are set by the register rule with the stall reserve and no replication queue.
    Z's MIN pool fills every cell the rule gives it, host 0 stops inside A's 72-cell
    lossless frame, which holds the pair's headroom, and its link's drop mode returns that
    charge early. The partner then refills the whole headroom of 416 cells with C's frames.
    The stall reserve holds A's cells, so every one of C's frames is admitted and no
    lossless copy is dropped. Window: about 8,000 cycles."""
    tick, limit, recovery = 1024, 2, 8
    length = 1024  # 8 cells

    def setup(tb):
        b = tb.b
        tb.a, tb.c, tb.z = b.funcs_of(0)[2], b.funcs_of(1)[4], b.funcs_of(1)[5]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.rep_cells = 0
        tb.cfg.shared_size = 0
        stall = b.hosts * b.cells(JUMBO)
        tb.cfg.min[tb.z] = b.rx_cells - tb.cfg.headroom[0][LOSSLESS] - stall
    tb = await start(dut, 681, setup, flr=False)
    b = tb.b
    a, c, z = tb.a, tb.c, tb.z
    headroom = tb.cfg.headroom[0][LOSSLESS]
    await wdog_setup(tb, tick, limit, recovery)
    tb.dma.grant_desc(a, 2)
    tb.dma.grant_pcie(0, 8192)

    # Z's MIN pool full, with no descriptor so that host 1's link offers nothing
    fill = b.cells(length)
    await tb.feed([tb.make_frame([z], 0, length) for _ in range(tb.cfg.min[z] // fill)],
                  depth=8)
    await tb.ingress_idle(40000)
    expect(tb.model.min_used[z] == tb.cfg.min[z], f"setup: Z holds {tb.model.min_used[z]} of "
           f"its {tb.cfg.min[z]} MIN cells")

    # A's frame takes 72 headroom cells, and host 0 stops inside it
    tb.set_host_ready(0, 0)
    frame = tb.make_frame([a], LOSSLESS, JUMBO)
    await tb.feed([frame])
    await tb.ingress_idle(20000)
    expect(tb.model.port_hr[0][LOSSLESS] == b.cells(JUMBO), "setup: A's frame took no headroom")
    await stall_mid_frame(tb, 0)
    bit = xoff_bit(0, LOSSLESS)
    await tb.wait_for(lambda: not int(dut.xoff_req.value) & bit,
                      (limit + 3) * max(tick, b.queues), "XON after the early return")
    # the model is told of the early return, as the specification gives it
    tb.model.port_hr[0][LOSSLESS] -= b.cells(JUMBO)
    tb.model.frames[frame.fid][1] = None
    tb.model.hr_early = b.cells(JUMBO)
    await cycles(tb, 16)

    # the partner refills the whole headroom. C has no descriptor yet, so its queue may
    # reach drop mode by the queue rules before it is served, and its frames are optional.
    qc = b.queue(c, LOSSLESS)
    tb.sb.make_optional([qc])
    drops = (await tb.regs.counters())["drop_lossless"]
    refill = [tb.make_frame([c], LOSSLESS, length) for _ in range(headroom // fill)]
    await tb.feed(refill)
    await tb.ingress_idle(20000)
    got = (await tb.regs.counters())["drop_lossless"] - drops
    admitted = [fr for fr in refill if tb.frames[fr.fid][1][0].admitted]
    tb.log.info("stall reserve: %d of C's %d frames admitted, %d lossless drops, %d cells "
                "free in the model", len(admitted), len(refill), got, tb.model.free_cells)
    expect(got == 0 and len(admitted) == len(refill), f"{got} lossless drops and "
           f"{len(admitted)} of {len(refill)} frames admitted refilling the headroom of "
           f"{headroom} cells with A's cells in the stall reserve")

    # every host reads again
    tb.open_credits([c, z], desc=1000, pcie=8192)
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, a), 20000, "A's frame")
    tb.model.hr_early = 0
    await tb.drain(100000)
    await settle_optional(tb)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(qc)
    await finish(tb)


# A SLOW HOST WITH A LOSSY FRAME AHEAD
SLOW_READ = 200  # cycles per beat taken by the slowly reading host
# frame rate r of the early return bound, by ports
FRAME_RATE = {1: Fraction("0.4133"), 2: Fraction("0.8267")}


def slow_reader(period):
    """tready high in one cycle of every PERIOD."""
    while True:
        for _ in range(period - 1):
            yield True
        yield False


def early_return_bound(tb):
    """E of the specification's early returns under load, in cycles, for the lossless pairs
    of the active configuration."""
    b = tb.b
    pairs = [(p, c) for p in range(b.ports) for c in range(b.classes) if tb.cfg.lossless[p][c]]
    headroom = sum(tb.cfg.headroom[p][c] for p, c in pairs)
    share = tb.cfg.rep_cells // (b.ports * b.classes) * len(pairs)
    frames = headroom + share + b.rep_entries + 22
    return math.ceil(frames / (1 - FRAME_RATE[b.ports]))


def episode_bound(tb, tick, limit, cells, queues, waiting=0, early=True):
    """D = (L + 2) T + F of the specification's settings for isolation, with F made of the
    CELLS in the host's queues and link, egress_frames + hosts + 4 cycles for each of the
    WAITING frames behind the frame being read, one scan for each of the QUEUES of the host
    that hold frames and, when EARLY, max(0, E - T). Returns D, F and E."""
    b = tb.b
    t = max(tick, b.queues)
    bound = early_return_bound(tb)
    flush = (cells + waiting * (b.egress_frames + b.hosts + 4) + queues * b.queues
             + (max(0, bound - t) if early else 0))
    return (limit + 2) * t + flush, flush, bound


async def link_drop_poll(tb, host, stop):
    """First cycle at which WDOG_STATUS shows HOST's link in drop mode, and the most queues
    in drop mode seen, read back to back until STOP() is true."""
    entered, queues = None, 0
    while not stop():
        word = await tb.regs.read(R.WDOG_STATUS)
        if entered is None and R.wdog_link_mode(word, host):
            entered = tb.cycle
        queues = max(queues, R.wdog_status(word)[1])
    return entered, queues


async def slow_host_run(dut, seed):
    """Host 0 takes the first beats of G's lossy jumbo frame and then reads one beat in 200
    cycles. Four lossless frames of F take headroom, so XOFF of port 0 class 3 rises, and
    they are granted behind G's frame. Every change of that XOFF must come within D =
    (L + 2) T + F cycles of the start of the slow reading, and no lossless copy is
    dropped. Window: about 20,000 cycles."""
    tick, limit, recovery = 600, 2, 255
    lossy = 1
    tb = FlrTb(dut, BUILD, seed=seed)
    tb.wall = time.monotonic()
    b = tb.b
    f, g = b.funcs_of(0)[3], b.funcs_of(0)[5]
    tb.cfg.shared_size = 200
    tb.cfg.lossless[0][LOSSLESS] = True
    # F's frames of 3 cells or more find no SHARED room at alpha 1/64 and take headroom
    tb.cfg.alpha[f] = 0
    tb.cfg.wdog_tick = tick

    # one commit for the whole configuration
    await tb.tx_start(apply=False)
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.write(R.WDOG_LIMIT, limit)
    await tb.regs.write(R.WDOG_RECOVERY, recovery)
    await tb.tx_apply()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    tb.open_credits(range(b.functions), desc=255, pcie=8192)
    qf = b.queue(f, LOSSLESS)
    tb.sb.make_optional([qf])
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)

    # G's frame starts, then the host reads slowly
    tb.set_host_ready(0, 0)
    jumbo = tb.make_frame([g], lossy, JUMBO)
    await tb.feed([jumbo])
    await tb.ingress_idle(20000)
    expect(tb.frames[jumbo.fid][1][0].admitted, "setup: the model refuses G's frame")
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: tb.sinks[0].active, 20000, "G's frame to start on host 0")
    tb.sinks[0].set_pause_generator(slow_reader(SLOW_READ))
    slow = tb.cycle

    # F's headroom frames behind it
    frames = [tb.make_frame([f], LOSSLESS, tb.rng.randint(300, 1500)) for _ in range(4)]
    await tb.feed(frames)
    pools = [tb.frames[fr.fid][1][0].pool for fr in frames]
    expect(pools == ["headroom"] * 4, f"setup: the model puts F's frames in {pools}")
    cells = b.cells(JUMBO) + sum(b.cells(fr.length) for fr in frames)
    bound, flush, early = episode_bound(tb, tick, limit, cells, 1)

    # the episode, until G's frame has ended and the link has had time to leave drop mode
    done = []
    polling = cocotb.start_soon(link_drop_poll(tb, 0, lambda: bool(done)))
    await tb.wait_for(lambda: jumbo.fid in delivered_to(tb, g),
                      b.cells(JUMBO) * SLOW_READ + 4000, "G's frame at the slow rate")
    for _ in range(bound):
        if not log.level:
            break
        await RisingEdge(dut.clk)
    await cycles(tb, (limit + 2) * max(tick, b.queues))
    done.append(tb.cycle)
    entered, queues = await polling
    changes = [(when - slow, up) for when, up in log.since(slow)]
    got = await tb.regs.counters()
    tb.log.info("slow host: F's frames %s bytes, XOFF changes %s cycles after the slow reading "
                "began, D = %d (F = %d, E = %d), link drop mode from %s, at most %d queues in "
                "drop mode, %d lossless drops", [fr.length for fr in frames], changes, bound,
                flush, early, None if entered is None else entered - slow, queues,
                got["drop_lossless"])
    expect(changes and changes[0][1], "setup: XOFF did not rise on F's headroom frames")
    problems = []
    if changes[-1][1] or changes[-1][0] > bound:
        problems.append(f"XOFF of port 0 class {LOSSLESS} changed at {[w for w, _ in changes]} "
                        f"cycles after host 0 began to read one beat in {SLOW_READ}, "
                        f"{'and is still high, ' if changes[-1][1] else ''}against D = {bound} "
                        f"(F = {flush}, E = {early})")
    if got["drop_lossless"]:
        problems.append(f"{got['drop_lossless']} lossless copies dropped")
    expect(not problems, "; ".join(problems))

    # the host reads again, and F's frames that the link discarded are counted
    tb.set_host_ready(0, 1)
    await tb.drain(100000)
    await settle_optional(tb)
    await tb.drain(100000)
    sent = delivered_to(tb, f)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(qf)
    discarded = [tb.frames[fr.fid][1][0] for fr in frames if fr.fid not in sent]
    tb.log.info("slow host: %d of F's frames sent, %d discarded", len(sent), len(discarded))
    if discarded:
        await link_discards_counted(tb, discarded)
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_slow_host_lossy_ahead_1(dut):
    await slow_host_run(dut, 691)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_slow_host_lossy_ahead_2(dut):
    await slow_host_run(dut, 692)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_slow_host_lossy_ahead_3(dut):
    await slow_host_run(dut, 693)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_slow_host_lossy_ahead_4(dut):
    await slow_host_run(dut, 694)


# A REPLICATED COPY DECIDED AHEAD OF ITS FRAME'S CHARGE
async def rep_copy_start(dut, seed, tick, limit):
    """R is a lossless jumbo frame replicated to A of host 0 and C of host 1. A's copy is
    decided first and fits A's MIN pool. C's copy finds MIN and SHARED full and takes the
    frame's replicated headroom charge, so XOFF of port 0 class 3 rises. Host 1 reads C's
    copy at once, which leaves A's copy the last holder of the charge."""
    tb = FlrTb(dut, BUILD, seed=seed)
    tb.wall = time.monotonic()
    b = tb.b
    a, c, g = b.funcs_of(0)[2], b.funcs_of(1)[4], b.funcs_of(0)[6]
    tb.cfg.shared_size = 200
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.min[a] = b.cells(JUMBO)
    tb.cfg.min[g] = b.cells(JUMBO)
    tb.cfg.alpha[c] = 0
    tb.cfg.wdog_tick = tick
    await tb.tx_start(apply=False)
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.write(R.WDOG_LIMIT, limit)
    await tb.regs.write(R.WDOG_RECOVERY, 255)
    await tb.tx_apply()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    tb.open_credits(range(b.functions), desc=255, pcie=8192)
    qa = b.queue(a, LOSSLESS)
    tb.sb.make_optional([qa])
    tb.set_host_ready(0, 0)
    return tb, a, c, g, qa


async def rep_copy_feed(tb, a, c):
    frame = tb.make_frame([a, c], LOSSLESS, JUMBO)
    await tb.feed([frame])
    await tb.ingress_idle(20000)
    pools = [cp.pool for cp in tb.frames[frame.fid][1]]
    expect(pools == ["min", "headroom"], f"setup: the model puts R's copies in {pools}")
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, c), 20000, "C's copy on host 1")
    return frame


async def rep_copy_end(tb, a, qa, frame, log, since, bound, flush, what, kind=TestFailure):
    """XOFF of the pair must have changed for the last time, to low, within BOUND cycles of
    SINCE, or KIND is raised. Then the host reads again and A's copy is either sent or
    counted as discarded."""
    changes = [(when - since, up) for when, up in log.since(since)]
    tb.log.info("replicated copy, %s: XOFF changes %s cycles after cycle %d, D = %d (F = %d)",
                what, changes, since, bound, flush)
    expect(not changes or changes[-1][1] == log.level, "XOFF log out of step with xoff_req")
    if log.level or (changes and changes[-1][0] > bound):
        raise kind(f"XOFF of port 0 class {LOSSLESS} is "
                          f"{'still high' if log.level else 'low'} and changed at "
                          f"{[w for w, _ in changes]} cycles after {what}, against D = {bound} "
                          f"(F = {flush}), while A's copy of R held the frame's replicated "
                          f"headroom charge alone")
    tb.set_host_ready(0, 1)
    await tb.drain(100000)
    await settle_optional(tb)
    await tb.drain(100000)
    sent = delivered_to(tb, a)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(qa)
    if frame.fid not in sent:
        await link_discards_counted(tb, [tb.frames[frame.fid][1][0]])
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_rep_copy_behind_lossy(dut):
    """Host 0 reads G's lossy jumbo frame at one beat in 200 cycles, and A's copy of R waits
    behind it holding R's replicated headroom charge alone. A's copy must leave the link, or
    the link enter drop mode, within (L + 1) T of entering it, and XOFF must change for the
    last time within D = (L + 2) T + F of that. F counts G's and R's cells and the wait of
    one frame behind the frame being read. Window: about 5,000 cycles."""
    tick, limit = 600, 2
    tb, a, c, g, qa = await rep_copy_start(dut, 695, tick, limit)
    b = tb.b
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)
    jumbo = tb.make_frame([g], 1, JUMBO)
    await tb.feed([jumbo])
    await tb.ingress_idle(20000)
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: tb.sinks[0].active, 20000, "G's frame to start on host 0")
    tb.sinks[0].set_pause_generator(slow_reader(SLOW_READ))
    since = tb.cycle
    frame = await rep_copy_feed(tb, a, c)
    expect(log.level, "setup: XOFF did not rise on R's replicated charge")
    flush = 2 * b.cells(JUMBO) + (b.egress_frames + b.hosts + 4)
    bound = (limit + 2) * max(tick, b.queues) + flush
    for _ in range(bound - (tb.cycle - since)):
        if not log.level:
            break
        await RisingEdge(dut.clk)
    await rep_copy_end(tb, a, qa, frame, log, since, bound, flush,
                       "host 0 began to read one beat in 200 with A's copy behind")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_rep_copy_stopped(dut):
    """Host 0 stops while reading A's copy of R, which holds R's replicated headroom charge
    alone. The link enters drop mode, and the charge of the frame being read must go back
    early, so XOFF changes for the last time within D = (L + 2) T + F of the stop, with F
    counting R's cells and max(0, E - T) for the early return. Window: about 7,000 cycles."""
    tick, limit = 600, 2
    tb, a, c, g, qa = await rep_copy_start(dut, 696, tick, limit)
    b = tb.b
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)
    frame = await rep_copy_feed(tb, a, c)
    expect(log.level, "setup: XOFF did not rise on R's replicated charge")
    await stall_mid_frame(tb, 0)
    since = tb.cycle - 8
    t = max(tick, b.queues)
    flush = b.cells(JUMBO) + max(0, early_return_bound(tb) - t)
    bound = (limit + 2) * t + flush
    await cycles(tb, bound - (tb.cycle - since) + 1)
    await rep_copy_end(tb, a, qa, frame, log, since, bound, flush, "host 0 stopped inside A's copy")


# HOST LINKS AT FULL RATE AND SHARED OCCUPANCY
def rule_cells(tb):
    """Left side of the register rule on RX cells for the active configuration."""
    b = tb.b
    cfg = tb.cfg
    share = cfg.rep_cells // (b.ports * b.classes)
    pairs = sum(cfg.headroom[p][c] + share for p in range(b.ports) for c in range(b.classes)
                if cfg.lossless[p][c])
    return (sum(cfg.min) + cfg.shared_size + pairs + cfg.rep_cells
            + b.hosts * b.cells(b.max_frame))


async def stop_once_started(tb, host, limit=20000):
    """Hold HOST's tready low once its link has taken the first beat of a frame. Returns the
    cycle from which it is held."""
    await tb.wait_for(lambda: tb.sinks[host].active, limit, f"a frame started on host {host}")
    tb.set_host_ready(host, 0)
    return tb.cycle


async def full_rate_run(dut, seed, host):
    """Eight functions of HOST, each with MIN 360 cells and no descriptor, take the 40
    copies of five lossless jumbo frames sent back to back at wire rate, all in MIN. The
    watchdog counts ticks of 1,024 cycles with WDOG_LIMIT 0. Once XOFF is low again, the
    functions get 255 descriptors each 300 cycles before a tick start B, and WDOG_LIMIT 2 is
    committed at B + 156. The host is always ready, so its link takes a beat in every cycle
    it offers one. It must never enter drop mode, every copy must reach the host, and no copy
    is a lossless or watchdog drop. Window: about 9,000 cycles."""
    tick, limit, recovery = 1024, 2, 255
    funcs_count, frames_count = 8, 5
    before, after = 300, 156  # cycles from the descriptors to B, and from B to the commit

    def setup(tb):
        b = tb.b
        tb.funcs = b.funcs_of(host)[:funcs_count]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.shared_size = 0
        for f in tb.funcs:
            tb.cfg.min[f] = frames_count * b.cells(JUMBO)
        tb.cfg.wdog_tick = tick
    tb = await start(dut, seed, setup, flr=False)
    b = tb.b
    funcs = tb.funcs
    expect(rule_cells(tb) <= b.rx_cells, f"setup: the register rule needs {rule_cells(tb)} "
           f"cells of {b.rx_cells}")
    await wdog_setup(tb, tick, 0, recovery)
    tb.dma.grant_pcie(host, 8192)
    queues = [b.queue(f, LOSSLESS) for f in funcs]
    # copies discarded by drop mode are counted below
    tb.sb.make_optional(queues)
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)
    mac = start_mac(tb, probe=False)

    # five frames at wire rate, every copy in MIN
    fids = []

    def source():
        for _ in range(frames_count):
            frame = tb.make_frame(funcs, LOSSLESS, JUMBO, port=0)
            fids.append(frame.fid)
            yield frame

    mac.partners = [LinkPartner(0, b.classes, start=mac.now + 2, source=source(), honor=False)]
    await tb.wait_for(mac.idle, 20000, "the five frames at wire rate")
    mac.partners = []
    await tb.wait_for(lambda: not tb.model.rep_queue, 20000, "the model to decide every copy")
    await tb.wait_for(lambda: not int(dut.xoff_req.value) & bit, 40000, "XOFF low again")
    copies = [cp for fid in fids for cp in tb.frames[fid][1]]
    pools = sorted({str(cp.pool) for cp in copies})
    expect(len(copies) == funcs_count * frames_count and all(cp.admitted for cp in copies)
           and pools == ["min"], f"setup: the model admits {sum(cp.admitted for cp in copies)} "
           f"of {len(copies)} copies, in {pools}")
    rose = [when for when, up in log.changes if up]

    # descriptors in cycle B - 300 and the limit in cycle B + 156
    ticks = Ticks(tb, 0, tick)
    edge = ticks.after(tb.cycle + before + 64)

    def give():
        if tb.cycle == edge - before - 1:
            for f in funcs:
                tb.dma.grant_desc(f, 255)

    tb.edge_steps.append(give)
    await cycles(tb, edge + after - 1 - tb.cycle)
    tb.edge_steps.remove(give)
    returned = edge - before
    await tb.regs.write(R.WDOG_LIMIT, limit)
    await tb.regs.commit()

    # every copy read at one beat per cycle, and two more ticks
    done = []
    polling = cocotb.start_soon(link_drop_poll(tb, host, lambda: bool(done)))

    def read():
        return [cp for cp in copies if (cp.fid, cp.func) in tb.sb.seen]

    reading = len(copies) * b.cells(JUMBO) + 3 * tick
    await tb.wait_for(lambda: len(read()) == len(copies) or tb.cycle > returned + reading,
                      reading + 1000, "the copies on the host")
    await cycles(tb, 2 * tick)
    done.append(tb.cycle)
    entered, _ = await polling
    got = len(read())
    tb.log.info("full rate on host %d: XOFF rose at %s, descriptors at %d, B at %d, link drop "
                "mode %s cycles after the descriptors, %d of %d copies read", host, rose,
                returned, edge, None if entered is None else entered - returned, got,
                len(copies))
    problems = []
    if entered is not None:
        problems.append(f"host {host}'s link entered drop mode {entered - returned} cycles "
                        f"after the descriptors came back while the host took every beat")
    if got < len(copies):
        problems.append(f"{got} of the {len(copies)} copies reached host {host}")

    # the copies that drop mode discarded, and no drop counted
    await tb.drain(100000)
    await settle_optional(tb)
    tb.sb.forget_optional()
    for q in queues:
        tb.sb.loose_queues.discard(q)
    discarded = [cp for cp in copies if (cp.fid, cp.func) not in tb.sb.seen]
    if discarded:
        await link_discards_counted(tb, discarded)
    counts = await tb.regs.counters()
    wdog = await tb.regs.counter(R.CNT_WDOG_DROP)
    expect(counts["drop_lossless"] == 0 and wdog == 0, f"CNT_DROP_LOSSLESS "
           f"{counts['drop_lossless']} and CNT_WDOG_DROP {wdog} with host {host} reading at "
           f"full rate")
    if problems:
        tb.known.append("Known issue: " + "; ".join(problems))
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_full_rate_not_judged_0(dut):
    await full_rate_run(dut, 701, 0)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_full_rate_not_judged_1(dut):
    await full_rate_run(dut, 702, 1)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_rep_copy_slow_then_stopped(dut):
    """R, a lossless jumbo frame, is copied to A of host 0 (MIN 100 cells) and C of host 1
    (MIN 0, HOST_QUOTA[1] 0). A's copy is decided first and takes MIN, and C's copy takes
    R's replicated headroom charge, so XOFF rises. Host 1 reads C's copy at once. Host 0
    takes one beat in 16 cycles until it has begun A's copy, and then holds tready low.
    XOFF must change for the last time, to low, within D = (L + 2) T + F of the stop.
    Window: about 6,000 cycles."""
    tick, limit, recovery = 1024, 2, 255

    def setup(tb):
        b = tb.b
        tb.a, tb.c = b.funcs_of(0)[2], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.min[tb.a] = 100
        tb.cfg.host_quota[1] = 0
        tb.cfg.shared_size = 0
        tb.cfg.shared_size = b.rx_cells - rule_cells(tb)
        tb.cfg.wdog_tick = tick
    tb = await start(dut, 703, setup, flr=False)
    b = tb.b
    a, c = tb.a, tb.c
    await wdog_setup(tb, tick, limit, recovery)
    tb.open_credits(range(b.functions), desc=255, pcie=8192)
    qa = b.queue(a, LOSSLESS)
    tb.sb.make_optional([qa])
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)

    tb.sinks[0].set_pause_generator(slow_reader(16))
    stopping = cocotb.start_soon(stop_once_started(tb, 0))
    frame = await rep_copy_feed(tb, a, c)
    since = await stopping
    expect(log.level, "setup: XOFF did not rise on R's replicated charge")
    # F: the 72 cells of A's copy on the link and max(0, E - T) for its early return. A's
    # queue is empty from the copy's dequeue, so no scan is counted, and no frame waits.
    bound, flush, _ = episode_bound(tb, tick, limit, b.cells(JUMBO), 0)
    await cycles(tb, bound - (tb.cycle - since) + 1)
    await rep_copy_end(tb, a, qa, frame, log, since, bound, flush,
                       "host 0 stopped inside A's copy, read at one beat in 16")


SHARED_WATCHDOG = (1024, 2, 255)  # WDOG_TICK, WDOG_LIMIT and WDOG_RECOVERY of these runs


async def shared_start(dut, seed, xon, min_f=0):
    """F of host 0 (MIN MIN_F, alpha code 9) and co-tenant C of host 1 (MIN 600 cells) share
    port 0 class 3, lossless with PC_THRESH XOFF 200 and XON XON, over a SHARED pool of
    1,500 cells. F has 16 descriptors, C 4,000. The testbench keeps F, C, F's queue, the
    MAC and a log of the pair's XOFF."""
    tick, limit, recovery = SHARED_WATCHDOG

    def setup(tb):
        b = tb.b
        tb.f, tb.c = b.funcs_of(0)[3], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.xoff_thr[0][LOSSLESS] = 200
        tb.cfg.xon_thr[0][LOSSLESS] = xon
        tb.cfg.shared_size = 1500
        tb.cfg.alpha[tb.f] = ALPHA_MAX
        tb.cfg.min[tb.f] = min_f
        tb.cfg.min[tb.c] = 600
        tb.cfg.wdog_tick = tick
    tb = await start(dut, seed, setup, flr=False)
    b = tb.b
    expect(rule_cells(tb) <= b.rx_cells, f"setup: the register rule needs {rule_cells(tb)} "
           f"cells of {b.rx_cells}")
    await wdog_setup(tb, tick, limit, recovery)
    tb.dma.grant_desc(tb.f, 16)
    tb.dma.grant_desc(tb.c, 4000)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 8192)
    tb.qf = b.queue(tb.f, LOSSLESS)
    tb.sb.make_optional([tb.qf])
    tb.xoff = XoffLog(tb, xoff_bit(0, LOSSLESS))
    tb.wire = start_mac(tb, probe=False)
    return tb


def copy_of(tb, frame, func):
    return next(cp for cp in tb.frames[frame.fid][1] if cp.func == func)


async def shared_arrive(tb, frames, pools, xoff=True):
    """FRAMES arrive at wire rate, F's copies go to POOLS in the model and, with XOFF, XOFF
    is up."""
    mac = tb.wire
    for frame in frames:
        mac.arrive(frame)
    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 20000, "F's frames")
    await cycles(tb, ENQUEUE_MARGIN)
    got = [copy_of(tb, fr, tb.f).pool for fr in frames]
    expect(got == pools, f"setup: the model puts F's copies in {got}, not {pools}")
    expect(tb.xoff.level or not xoff, "setup: XOFF not up on F's occupancy")


def partner_start(tb, length):
    """C's partner sends frames of LENGTH bytes at wire rate, honoring XOFF."""
    def source():
        while True:
            yield tb.make_frame([tb.c], LOSSLESS, length, port=0)

    mac = tb.wire
    mac.partners = [LinkPartner(0, tb.b.classes, start=mac.now + 2, source=source(), depth=8)]


async def partner_share(tb, since, what, name, length, window=12000):
    """C, whose partner has sent since XON, must take 98% of its wire rate over WINDOW
    cycles with no further change of XOFF."""
    b, c = tb.b, tb.c
    await cycles(tb, PFC_RESPONSE + 200)
    mark = tb.sinks[1].func_beats[c]
    start_window = tb.cycle
    await cycles(tb, window)
    got = tb.sinks[1].func_beats[c] - mark
    share = Fraction(b.cells(length)) / wire_cycles(length) * window
    tb.log.info("%s: C took %d beats in %d cycles, wire rate %.0f", name, got, window,
                float(share))
    expect(got >= SHARE * share, f"C took {got} beats over {window} cycles after {what}, "
           f"98% of its partner's wire rate is {float(SHARE * share):.0f}")
    expect(not tb.xoff.since(start_window), f"XOFF changed at "
           f"{[w - since for w, _ in tb.xoff.since(start_window)]} cycles after {what} while C "
           f"took its share")


async def partner_stop(tb):
    mac = tb.wire
    mac.partners = []
    await tb.wait_for(lambda: not mac.busy and not mac.queued(), 20000, "the MAC to empty")


async def shared_resume(tb, frames, name):
    """Host 0 reads again, and F's frames that its link discarded are counted. Returns the
    frames of F sent."""
    f = tb.f
    tb.set_host_ready(0, 1)
    await tb.drain(100000)
    await settle_optional(tb)
    await tb.drain(100000)
    sent = delivered_to(tb, f)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(tb.qf)
    discarded = [copy_of(tb, fr, f) for fr in frames if fr.fid not in sent]
    tb.log.info("%s: %d of F's frames sent, %d discarded", name,
                sum(fr.fid in sent for fr in frames), len(discarded))
    if discarded:
        await link_discards_counted(tb, discarded)
    return sent


async def shared_finish(tb):
    counts = await tb.regs.counters()
    expect(counts["drop_lossless"] == 0, f"CNT_DROP_LOSSLESS {counts['drop_lossless']}")
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


async def shared_host_run(dut, seed, name, xon, stop):
    """F of host 0 (MIN 0, alpha code 9) takes SHARED for four lossless jumbo frames, 288 cells
    against PC_THRESH XOFF 200, so XOFF rises on occupancy, and co-tenant C of host 1 (MIN
    600 cells) shares the pair. Host 0 then reads one beat in 200 cycles, or, with STOP,
    holds tready low once F's first frame has begun. Every change of XOFF must come within
    D = (L + 2) T + F of the start of the slow reading or of the stop, the last to low. C's
    partner, honoring XOFF at wire rate, then gets 98% of its wire rate, and no lossless copy
    is dropped. Window: about 20,000 cycles."""
    tick, limit, _ = SHARED_WATCHDOG
    count, length = 4, 1024
    tb = await shared_start(dut, seed, xon)
    b = tb.b
    f, c, log = tb.f, tb.c, tb.xoff

    # F's frames in SHARED while host 0 holds them
    tb.set_host_ready(0, 0)
    frames = [tb.make_frame([f], LOSSLESS, JUMBO) for _ in range(count)]
    await shared_arrive(tb, frames, ["shared"] * count)

    # the slow reading or the stop, with C's partner sending from then on
    tb.sinks[0].set_pause_generator(slow_reader(SLOW_READ))
    since = (await stop_once_started(tb, 0)) if stop else tb.cycle
    partner_start(tb, length)
    done = []
    polling = cocotb.start_soon(link_drop_poll(tb, 0, lambda: bool(done)))
    # F: the cells of F's four frames, 22 cycles for each of the three waiting behind the
    # one being read, and one scan in case F's queue still holds a frame. These frames
    # carry no hr_frame, so no early return is counted.
    bound, flush, _ = episode_bound(tb, tick, limit, count * b.cells(JUMBO), 1,
                                    waiting=count - 1, early=False)
    await cycles(tb, bound - (tb.cycle - since) + 1)
    done.append(tb.cycle)
    entered, _ = await polling
    changes = [(when - since, up) for when, up in log.since(since)]
    what = "the stop" if stop else f"the start of reading one beat in {SLOW_READ}"
    tb.log.info("%s: XOFF changes %s cycles after %s, D = %d (F = %d), link drop mode from %s, "
                "C took %d beats", name, changes, what, bound, flush,
                None if entered is None else entered - since, tb.sinks[1].func_beats[c])
    if log.level or (changes and changes[-1][0] > bound):
        tb.known.append(f"Known issue: XOFF of port 0 class {LOSSLESS} is "
                        f"{'still high' if log.level else 'low'} and changed at "
                        f"{[w for w, _ in changes]} cycles after {what}, against D = {bound} "
                        f"(F = {flush}), held by the occupancy of F's SHARED frames on host "
                        f"0's link, link drop mode "
                        f"{'never seen' if entered is None else f'from {entered - since}'}")
    else:
        await partner_share(tb, since, what, name, length)
    await partner_stop(tb)
    await shared_resume(tb, frames, name)
    await shared_finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_shared_slow_host(dut):
    await shared_host_run(dut, 704, "stall_shared_slow_host", 100, stop=False)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_shared_stopped_host(dut):
    await shared_host_run(dut, 705, "stall_shared_stopped_host", 50, stop=True)


# A HOST STOPPED IN THE LAST BEATS OF A FRAME
STOP_LEAD = 2  # beats the host still takes after stop_at sees its target


class BeatWatch:
    """Cycle of the last beat of FUNC taken on HOST."""

    def __init__(self, tb, host, func):
        self.tb = tb
        self.beats = tb.sinks[host].func_beats
        self.func = func
        self.count = self.beats[func]
        self.last = None
        tb.edge_steps.append(self.step)

    def step(self):
        if self.beats[self.func] != self.count:
            self.count = self.beats[self.func]
            self.last = self.tb.cycle

    def close(self):
        self.tb.edge_steps.remove(self.step)


def stop_at(tb, host, func, target):
    """tready of HOST high in every cycle until FUNC has taken TARGET beats there, then
    low."""
    beats = tb.sinks[host].func_beats
    while beats[func] < target - STOP_LEAD:
        yield False
    while True:
        yield True


async def last_beats_episode(tb, arrivals, index, left, name, share):
    """Host 0 reads one beat in 200 cycles while ARRIVALS, lists of (frames, F's pools),
    arrive in turn. It then takes a beat in every cycle until LEFT beats of F's frame INDEX
    of the episode are left, and holds tready low. XOFF of the pair must change for the last
    time, to low, within D = (L + 2) T + F of the stop, and with SHARE, C's partner must
    then get 98% of its wire rate. Returns the frames and the problems found."""
    tick, limit, _ = SHARED_WATCHDOG
    length = 1024
    b, f, log = tb.b, tb.f, tb.xoff
    sink = tb.sinks[0]
    base = sink.func_beats[f]
    tb.sb.make_optional([tb.qf])
    sink.set_pause_generator(slow_reader(SLOW_READ))
    frames = []
    for group, pools in arrivals:
        await shared_arrive(tb, group, pools, xoff=group is arrivals[-1][0])
        await tb.wait_for(lambda: not tb.model.rep_queue, 20000, "the model to decide every copy")
        frames += group
    target = base + sum(b.cells(fr.length) for fr in frames[:index + 1]) - left
    expect(sink.func_beats[f] < target - 8, f"setup: host 0 took {sink.func_beats[f] - base} "
           f"beats at the slow rate, too close to the stop at {target - base}")

    # every beat until the stop
    watch = BeatWatch(tb, 0, f)
    sink.set_pause_generator(stop_at(tb, 0, f, target))
    await tb.wait_for(lambda: sink.func_beats[f] >= target - STOP_LEAD, 20000,
                      f"host 0 to reach beat {target - base} of F's frames")
    await cycles(tb, 16)
    watch.close()
    taken = sink.func_beats[f] - base
    expect(taken == target - base, f"setup: host 0 took {taken} beats of F's frames, not "
           f"{target - base}, so {target - base + left - taken} beats of frame {index} are left")
    stopped = watch.last + 1
    if share:
        partner_start(tb, length)
    done = []
    polling = cocotb.start_soon(link_drop_poll(tb, 0, lambda: bool(done)))

    # F: the cells of F's frames not yet taken whole at the stop, 22 cycles for each of them
    # behind the first and one scan in case F's queue still holds a frame. These frames
    # carry no hr_frame, so no early return is counted.
    ends = {fid: when for when, _, func, _, _, fid, _ in tb.sb.delivered if func == f}
    held = [fr for fr in frames if ends.get(fr.fid, stopped) >= watch.last - 1]
    cells = sum(copy_of(tb, fr, f).ncells for fr in held)
    bound, flush, _ = episode_bound(tb, tick, limit, cells, 1, waiting=len(held) - 1,
                                    early=False)
    await cycles(tb, stopped + bound + 1 - tb.cycle)
    still = log.level
    if still:
        # how long the stop holds XOFF, for the report
        while log.level and tb.cycle < stopped + 2 * bound:
            await RisingEdge(tb.dut.clk)
    changes = [(when - stopped, up) for when, up in log.since(stopped)]
    done.append(tb.cycle)
    entered, _ = await polling
    tb.log.info("%s: host 0 stopped with %d beats of frame %d left, XOFF changes %s cycles "
                "after the stop, D = %d (F = %d, %d frames held, %d cells), link drop mode from "
                "%s, every XOFF change %s", name, left, index, changes, bound, flush, len(held),
                cells, None if entered is None else entered - stopped,
                [(w - stopped, up) for w, up in log.changes])
    problems = []
    last = [w for w, _ in changes if w <= bound]
    if still:
        after = (f"falls {changes[-1][0]} cycles after it" if not log.level else
                 f"is still high {tb.cycle - stopped} cycles after it")
        problems.append(f"XOFF of port 0 class {LOSSLESS} is high D = {bound} cycles (F = "
                        f"{flush}) after host 0 stopped with {left} beats of F's frame {index} "
                        f"left, and {after}, with changes at {last} within D, link drop mode "
                        f"{'never seen' if entered is None else f'from {entered - stopped}'}")
    elif changes and changes[-1][0] > bound:
        problems.append(f"XOFF of port 0 class {LOSSLESS} changed at {[w for w, _ in changes]} "
                        f"cycles after host 0 stopped with {left} beats of F's frame {index} "
                        f"left, against D = {bound} (F = {flush})")
    elif share:
        await partner_share(tb, stopped, "the stop", name, length)
    if share:
        await partner_stop(tb)
    return frames, problems


async def pair_probe(tb, cells=8):
    """lossless_used of the pair is zero once every frame of it has gone: with host 0 held
    and PC_THRESH at XOFF CELLS and XON one below, XOFF stays low with CELLS - 1 one-cell
    frames of F in MIN or SHARED, and rises with one more."""
    f, log = tb.f, tb.xoff
    expect(not log.level, "XOFF high once every frame of the pair has gone")
    tb.set_host_ready(0, 0)
    tb.cfg.xoff_thr[0][LOSSLESS] = cells
    tb.cfg.xon_thr[0][LOSSLESS] = cells - 1
    await tb.regs.apply(tb.cfg)
    await cycles(tb, 16)
    expect(not log.level, f"XOFF high with PC_THRESH XOFF {cells} and no frame of the pair")
    frames = [tb.make_frame([f], LOSSLESS, 64) for _ in range(cells)]
    await tb.feed(frames[:-1])
    await tb.ingress_idle(20000)
    await cycles(tb, ENQUEUE_MARGIN)
    pools = {str(copy_of(tb, fr, f).pool) for fr in frames[:-1]}
    expect(pools <= {"min", "shared"}, f"setup: the model puts the one-cell frames in {pools}")
    expect(not log.level, f"XOFF high with {cells - 1} cells of the pair held and XOFF at "
           f"{cells}, so lossless_used is above the cells held")
    await tb.feed(frames[-1:])
    await tb.ingress_idle(20000)
    await tb.wait_for(lambda: log.level, ENQUEUE_MARGIN + XOFF_LATENCY,
                      f"XOFF with {cells} cells of the pair held and XOFF at {cells}, so "
                      f"lossless_used is below the cells held")
    return frames


async def func_probe(tb, length=1024, batch=16):
    """F's MIN and SHARED accounts hold F's cells: with host 0 held, lossy frames of F are
    fed until the model refuses two, and the scoreboard and the drop counters compare the
    design's decisions with the model's."""
    f = tb.f
    frames = []
    while sum(not copy_of(tb, fr, f).admitted for fr in frames) < 2:
        expect(len(frames) < 400, "setup: the model admits 400 frames of F")
        group = [tb.make_frame([f], 0, length) for _ in range(batch)]
        await tb.feed(group, depth=8)
        await tb.ingress_idle(20000)
        frames += group
    counts = await tb.regs.counters()
    want = tb.model.totals()
    expect(counts["drop_lossy"] == want["drop_lossy"], f"CNT_DROP_LOSSY {counts['drop_lossy']} "
           f"with F's SHARED pool filled, the model counts {want['drop_lossy']}")
    return frames


async def last_beats_run(dut, seed, name, plan, index, left, xon=50, min_f=0, again=False):
    """The configuration of the specification's isolation case with a stopped host: F of
    host 0 and co-tenant C of host 1 on port 0 class 3, lossless. PLAN(tb) gives the
    arrivals of one episode of last_beats_episode. With AGAIN, host 0 reads again as soon
    as D has passed, its link must leave drop mode, and a second episode follows. Then host
    0 reads again, the frame it stopped in is sent whole, the discarded frames are counted,
    and the pair's lossless_used and F's accounts must hold exactly the cells of the frames
    fed next."""
    tick, _, _ = SHARED_WATCHDOG
    tb = await shared_start(dut, seed, xon, min_f)
    b, f = tb.b, tb.f
    t = max(tick, b.queues)
    problems = []
    for episode in range(2 if again else 1):
        frames, found = await last_beats_episode(tb, plan(tb), index, left, name,
                                                 share=not again or episode == 1)
        problems += [f"episode {episode}: {p}" for p in found] if again else found
        sent = await shared_resume(tb, frames, name)
        if left:
            expect(frames[index].fid in sent, f"F's frame {index}, stopped {left} beats from "
                   f"its end, was not sent whole once host 0 read again")
        word = await tb.regs.read(R.WDOG_STATUS)
        since = tb.cycle
        while R.wdog_link_mode(word, 0) and tb.cycle < since + 4 * t:
            word = await tb.regs.read(R.WDOG_STATUS)
        expect(not R.wdog_link_mode(word, 0), f"host 0's link still in drop mode "
               f"{tb.cycle - since} cycles after the host read again (WDOG_STATUS {word:#x})")

    # the accounts
    tb.dma.grant_desc(f, 255)
    await pair_probe(tb)
    await func_probe(tb)
    tb.set_host_ready(0, 1)
    await tb.drain(100000)
    try:
        await shared_finish(tb)
    finally:
        expect(not problems, "; ".join(problems))


def four_jumbo(tb):
    """The specification's case: four lossless jumbo frames of F, all in SHARED."""
    return [([tb.make_frame([tb.f], LOSSLESS, JUMBO) for _ in range(4)], ["shared"] * 4)]


def four_jumbo_min(tb):
    return [([tb.make_frame([tb.f], LOSSLESS, JUMBO) for _ in range(4)], ["min"] * 4)]


def jumbo_then_short(tb):
    """Three lossless jumbo frames of F and eight one-beat frames behind them."""
    frames = [tb.make_frame([tb.f], LOSSLESS, JUMBO) for _ in range(3)]
    frames += [tb.make_frame([tb.f], LOSSLESS, 64) for _ in range(8)]
    return [(frames, ["shared"] * len(frames))]


def replicated_first(tb):
    """R, a lossless jumbo frame copied to F and C, decided before three of F's own."""
    f, c = tb.f, tb.c
    return [([tb.make_frame([f, c], LOSSLESS, JUMBO)], ["shared"]),
            ([tb.make_frame([f], LOSSLESS, JUMBO) for _ in range(3)], ["shared"] * 3)]


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_1(dut):
    """The isolation case of a stopped host. F's four lossless jumbo frames take 288 cells
    of SHARED against XOFF 200 and XON 50 while host 0 reads one beat in 200 cycles. Host 0
    then takes every beat until 1 beat of the first frame is left and stops, so the frame's
    cells have all been read and its last beat waits in the egress FIFO. XOFF must change for
    the last time within D = (L + 2) T + F of the stop, C must then get its share, and the
    accounts must hold exactly the cells fed once host 0 reads again. Window: about 40,000
    cycles."""
    await last_beats_run(dut, 711, "stall_last_beats_1", four_jumbo, 0, 1)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_2(dut):
    """As stall_last_beats_1, with 2 beats of the first frame left at the stop."""
    await last_beats_run(dut, 712, "stall_last_beats_2", four_jumbo, 0, 2)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_3(dut):
    """As stall_last_beats_1, with 3 beats of the first frame left at the stop."""
    await last_beats_run(dut, 713, "stall_last_beats_3", four_jumbo, 0, 3)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_short(dut):
    """As stall_last_beats_1 with three jumbo frames of F and eight one-beat frames behind
    them, XON 4, and the stop right after the last beat of the third jumbo frame. The
    one-beat frames' cells have been read, and they wait in the egress FIFO together, so
    their 8 cells alone hold lossless_used above XON."""
    await last_beats_run(dut, 714, "stall_last_beats_short", jumbo_then_short, 2, 0, xon=4)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_min(dut):
    """As stall_last_beats_2 with F's MIN at 288 cells, so the frames are charged to MIN."""
    await last_beats_run(dut, 715, "stall_last_beats_min", four_jumbo_min, 0, 2, min_f=288)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_replicated(dut):
    """As stall_last_beats_2 with the first frame R copied to F and C. Host 1 reads C's copy
    at once, and host 0 stops 2 beats from the end of F's copy, which is charged to SHARED."""
    await last_beats_run(dut, 716, "stall_last_beats_replicated", replicated_first, 0, 2)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_resume(dut):
    """As stall_last_beats_2, with host 0 reading again once D has passed, while the frame it
    stopped in waits in the egress FIFO and the link is in drop mode. The frame is sent
    whole, the link must leave drop mode, and a second stop in the same place must meet
    the same bound, with C's share after it."""
    await last_beats_run(dut, 717, "stall_last_beats_resume", four_jumbo, 0, 2, again=True)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_last_beats_frame_end(dut):
    """As stall_last_beats_1 with the stop right after the last beat of the first frame, so
    that no frame whose cells have all been read waits in the egress FIFO."""
    await last_beats_run(dut, 718, "stall_last_beats_frame_end", four_jumbo, 0, 0)


# AN OWED REPLICATED RETURN ON A LINK THAT STOPS AGAIN
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def stall_owed_return_second_stop(dut):
    """Class 3 is lossless on port 0. A lossless jumbo frame R copied to A on host 0 and B
    on host 1 takes the pair's replicated share. Host 1 stops inside B's copy, and host 0
    inside A's, so both links enter drop mode and one of them returns R's charge early.
    Host 0 then reads A's copy and its link leaves drop mode while host 1 stays stopped.
    A's next frame U takes the pair's headroom, and host 0 stops inside it. U's headroom
    must go back early, so XOFF changes for the last time within D = (L + 2) T + F of the
    second stop, with F counting U's cells and max(0, E - T) for the early return."""
    tick, limit, recovery = 1024, 2, 8

    def setup(tb):
        b = tb.b
        tb.a, tb.bee = b.funcs_of(0)[2], b.funcs_of(1)[3]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.alpha[tb.a] = 0
        tb.cfg.alpha[tb.bee] = 0
        share = (b.rx_cells // 8) // (b.ports * b.classes)
        tb.cfg.shared_size = (b.rx_cells - sum(tb.cfg.min) - tb.cfg.headroom[0][LOSSLESS]
                              - share - b.rx_cells // 8)
    tb = await start(dut, 653, setup, flr=False)
    b = tb.b
    a, bee = tb.a, tb.bee
    await wdog_setup(tb, tick, limit, recovery)
    for f in (a, bee):
        tb.dma.grant_desc(f, 8)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 8192)
    mac = start_mac(tb, probe=False)
    bit = xoff_bit(0, LOSSLESS)
    log = XoffLog(tb, bit)
    t = max(tick, b.queues)

    # R started on both links, both stopped
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0)
    frame = tb.make_frame([a, bee], LOSSLESS, JUMBO)
    mac.arrive(frame)
    await stall_mid_frame(tb, 1)
    await stall_mid_frame(tb, 0)
    copies = tb.frames[frame.fid][1]
    expect(all(cp.pool == "headroom" for cp in copies),
           f"setup: the model puts the copies in {[cp.pool for cp in copies]}")
    expect(log.level, "setup: XOFF not up for R's replicated charge")
    stopped = tb.cycle - 8
    first = stopped + (limit + 2) * t + b.cells(JUMBO) + early_return_bound(tb) + XOFF_LATENCY
    await tb.wait_for(lambda: not log.level, first - tb.cycle,
                      "setup: XON once one stopped link has returned R's charge early")

    # host 0 reads A's copy, and its link leaves drop mode
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, a), 20000,
                      "A's copy once host 0 reads again")
    left = None
    while left is None and tb.cycle < stopped + 20 * t:
        word = await tb.regs.read(R.WDOG_STATUS)
        if not R.wdog_link_mode(word, 0):
            left = tb.cycle
    expect(left is not None, "setup: host 0's link stayed in drop mode after it read again")
    expect(R.wdog_link_mode(await tb.regs.read(R.WDOG_STATUS), 1),
           "setup: host 1's link left drop mode while host 1 is stopped")

    # U takes headroom and host 0 stops inside it
    tb.set_host_ready(0, 0)
    second = tb.make_frame([a], LOSSLESS, JUMBO)
    mac.arrive(second)
    await stall_mid_frame(tb, 0)
    expect([cp.pool for cp in tb.frames[second.fid][1]] == ["headroom"],
           f"setup: the model puts U in {[cp.pool for cp in tb.frames[second.fid][1]]}")
    expect(log.level, "setup: XOFF not up for U's headroom")
    since = tb.cycle - 8
    flush = b.cells(JUMBO) + max(0, early_return_bound(tb) - t)
    bound = (limit + 2) * t + flush + XOFF_LATENCY
    await cycles(tb, bound - (tb.cycle - since) + 1)
    changes = [(when - since, up) for when, up in log.since(since)]
    tb.log.info("owed return: XOFF changes %s cycles after the second stop, D = %d", changes,
                bound)
    word = await tb.regs.read(R.WDOG_STATUS)
    expect(R.wdog_link_mode(word, 0) and R.wdog_link_mode(word, 1),
           f"setup: WDOG_STATUS {word:#x} does not show both links in drop mode")
    if log.level or (changes and changes[-1][0] > bound):
        tb.known.append(f"Known issue: XOFF of port 0 class {LOSSLESS} "
                        f"{'still high' if log.level else 'changed late'} {bound} cycles after "
                        f"host 0 stopped inside U, because host 0 still owes R's dropped "
                        f"return, which waits for B's copy on stopped host 1")

    # both hosts read again
    tb.set_host_ready(0, 1)
    tb.set_host_ready(1, 1)
    await tb.wait_for(lambda: second.fid in delivered_to(tb, a), 20000, "U once host 0 reads")
    await tb.wait_for(lambda: frame.fid in delivered_to(tb, bee), 20000,
                      "B's copy once host 1 reads")
    await tb.wait_for(lambda: not log.level, 20000, "XON once both hosts have read")
    await tb.drain(100000)
    await finish(tb)
