"""Top-level tests of lossless receive, the watchdog and replication, run through
test_lossless.py."""

import os
import sys
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import (PFC_RESPONSE, XOFF_STRIDE, LinkPartner, Tb, TestFailure,  # noqa: E402
                     wire_cycles)
from hum_rate import INGRESS_LAG, start_mac  # noqa: E402
from hum_stats import RX_PAUSE, TX_PAUSE  # noqa: E402
from hum_tx_env import TxTb  # noqa: E402
from tests_req import settle_optional  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")
COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif_lossless" / "coverage"

LOSSLESS = 3
ALPHA_MAX = 9
HEADROOM = 416  # PC_HEADROOM reset value, cells
XOFF_SEEN = 8 + 4  # a unicast charge is held from 8 cycles after the first beat, then 4
EDGE = 4  # cycles of doubt where a tick starts or a level is sampled
APB_POLL = 8  # cycles from an INT_STATUS bit rising to a back-to-back read showing it
ENQUEUE_SPAN = 64  # cycles around a frame's last beat in which its queue may last move


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


def expect(cond, text, kind=TestFailure):
    if not cond:
        raise kind(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


async def finish(tb, limit, name, watchdog=False, known=None):
    await tb.drain(limit)
    tb.sb.forget_optional()
    cover.export(COVERAGE / f"{name}.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.check_counters()
    if watchdog:
        got["wdog_drop"] = await tb.regs.counter(R.CNT_WDOG_DROP)
        want = tb.model.totals(watchdog=True)["wdog_drop"]
        if got["wdog_drop"] != want:
            text = f"CNT_WDOG_DROP {got['wdog_drop']} at the end, model {want}"
            if not any(k.startswith("CNT_WDOG_DROP") for k in known or []):
                raise TestFailure(text)
    return got


class Gate:
    """Lets a partner's source send a set number of frames, and then nothing until opened
    again."""

    def __init__(self):
        self.allowed = 0
        self.ended = False

    def open(self, count):
        self.allowed += count

    def source(self, make):
        while not self.ended:
            if self.allowed > 0:
                self.allowed -= 1
                yield make()
            else:
                yield None


def xoff_latency(tb, mac):
    """Cycles from the first beat of each unicast frame that the model put first into
    headroom to the rise of xoff_req for its port and priority. Crossings where XOFF was
    already up, or where it rose before the frame, are left out, and so are replicated
    frames, whose copies are charged in cycles that unicast frames leave free."""
    out = []
    for fid, p, c, length in mac.crossings:
        first = mac.accepted.get(fid, (None, None, None))[1]
        if first is None or len(tb.frames[fid][0].funcs()) > 1:
            continue
        level = 0
        for when, port, tclass, value in mac.xoff_edges:
            if (port, tclass) != (p, c):
                continue
            if when < first:
                level = value
                continue
            if value and not level:
                out.append((fid, length, when - first, mac.accepted[fid][2] - when, first))
            break
    return out


# LOSSLESS RECEIVE
def lossless_setup(tb, shared=1200):
    b = tb.b
    for p in range(b.ports):
        tb.cfg.lossless[p][LOSSLESS] = True
    tb.cfg.shared_size = shared


async def lossless_run(dut, seed, name, lengths, replicated=0.0, lower_alpha=False, phase=8000):
    """Both ports' partners send lossless frames back to back, honoring XOFF within the
    response time. Host 0 is stalled for the first phase, and host 1 is held for its first
    half and then runs at 40%, so the SHARED pool fills and headroom is charged. Then host 0
    is released."""
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    lossless_setup(tb)
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb, probe=False)
    stalled = b.funcs_of(0)[:8]
    slow = b.funcs_of(1)[:8]
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0)
    gate = Gate()

    def make(port):
        def one():
            if tb.rng.random() < replicated:
                funcs = tb.rng.sample(stalled, 2) + tb.rng.sample(slow, tb.rng.randint(1, 2))
            else:
                funcs = [tb.rng.choice(stalled + slow)]
            return tb.make_frame(funcs, LOSSLESS, tb.rng.choice(lengths), port=port)
        return one

    mac.partners = [LinkPartner(p, b.classes, start=mac.now + 2,
                                source=gate.source(make(p))) for p in range(b.ports)]
    gate.open(1 << 30)
    # both hosts held until XOFF has risen, so that the model times the first crossings exactly
    await cycles(tb, phase // 2)
    tb.set_host_ready(1, 0.4)
    await cycles(tb, phase - phase // 2)
    xoff_stall = [partner.xoff_events[LOSSLESS] for partner in mac.partners]
    if lower_alpha:
        for f in slow:
            tb.cfg.alpha[f] = 0
        await tb.regs.apply(tb.cfg, funcs=slow)
    tb.set_host_ready(0, 1)
    await cycles(tb, phase)
    gate.ended = True
    await tb.wait_for(mac.idle, 40000, "the partners to send their last frames")
    got = await finish(tb, 100000, name)
    sent = [partner.sent for partner in mac.partners]
    latency = xoff_latency(tb, mac)
    first_out = min((entry[0] for entry in tb.sb.delivered), default=tb.cycle)
    held = [lat for _, _, lat, _, first in latency if first < first_out]
    worst = max(held, default=None)
    mid = [(fid, left) for fid, length, _, left, _ in latency if length > 128 and left > 0]
    tb.log.info("%s: %s frames sent per port, XOFF raised %s times per port in the stall, %s "
                "in all, %d copies admitted, lossless drops %d, XOFF seen %s cycles after the "
                "first beat of the crossing frame with the hosts held (%d crossings, latency "
                "of the others %s), %d crossings with the frame still arriving, ingress lag "
                "at most %d cycles", name, sent,
                xoff_stall, [partner.xoff_events[LOSSLESS] for partner in mac.partners],
                got["admit"], got["drop_lossless"], worst, len(held),
                sorted(lat for _, _, lat, _, first in latency if first >= first_out)[-3:],
                len(mid), mac.worst_lag)
    expect(all(xoff_stall), f"setup: XOFF did not rise on every port while host 0 was stalled "
           f"({xoff_stall})")
    expect(got["drop_lossless"] == 0, f"{got['drop_lossless']} lossless copies dropped")
    # with replicated frames the model charges copies before the design does, so it cannot
    # name the crossing frame, and the latency is only logged
    if not replicated:
        expect(worst is not None and worst <= XOFF_SEEN,
               f"xoff_req rose {worst} cycles after the first beat of the frame whose charge "
               f"crossed, at most {XOFF_SEEN}")
    return tb, mac, mid


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def lossless_64(dut):
    await lossless_run(dut, 301, "lossless_64", (64,))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def lossless_129(dut):
    await lossless_run(dut, 302, "lossless_129", (129,))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def lossless_jumbo(dut):
    """XOFF is crossed while a jumbo frame is arriving, and the frame completes into
    headroom."""
    tb, mac, mid = await lossless_run(dut, 303, "lossless_jumbo", (9216,))
    expect(mid, "setup: XOFF never rose while a jumbo frame was arriving")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def lossless_mix(dut):
    """64-, 129-, 1,500- and 9,216-byte frames, a third replicated across both hosts, and
    the alpha of the slow host's functions lowered to 1/64 below their occupancy."""
    await lossless_run(dut, 304, "lossless_mix", (64, 129, 1500, 9216), replicated=0.3,
                       lower_alpha=True)


# WATCHDOG
class IntPoll:
    """Reads INT_STATUS back to back and records the cycle each bit was first seen set."""

    def __init__(self, tb):
        self.tb = tb
        self.first = {}
        self.stop = False

    async def run(self):
        while not self.stop:
            value = await self.tb.regs.read(R.INT_STATUS)
            for bit in range(32):
                if (value >> bit) & 1 and bit not in self.first:
                    self.first[bit] = self.tb.cycle

    def seen(self, mask):
        return self.first.get(mask.bit_length() - 1)


async def wdog_setup(tb, tick, limit, recovery):
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.write(R.WDOG_LIMIT, limit)
    await tb.regs.write(R.WDOG_RECOVERY, recovery)
    await tb.regs.commit()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)


class Ticks:
    """Tick boundaries of one queue: ticks of T = max(WDOG_TICK, queues) cycles are counted
    from the first cycle after reset, and those of queue Q end Q cycles after each multiple
    of T."""

    def __init__(self, tb, queue, tick):
        self.tb = tb
        self.length = max(tick, tb.b.queues)
        self.base = tb.reset_end + 1 + queue

    def after(self, cycle):
        """The first tick end of the queue at or after CYCLE."""
        k = -((self.base - cycle) // self.length)
        return self.base + max(k, 0) * self.length


def trickle(tb, func, ticks):
    """One descriptor for FUNC in the middle of every tick of its queue, so that each tick
    has exactly one dequeue while the queue holds frames."""
    tb.dma.desc_auto[func] = False

    async def run():
        await tb.wait_for(lambda: tb.cycle >= ticks.after(tb.cycle + 1) - ticks.length // 2,
                          2 * ticks.length, "the middle of a tick")
        while True:
            tb.dma.grant_desc(func, 1)
            await cycles(tb, ticks.length)
    return cocotb.start_soon(run())


async def wdog_fire(tb, poll, ticks, low, high, limit, what):
    """Wait for WDOG. The stall begins between LOW and HIGH, and WDOG must come within one
    tick of LIMIT ticks from it. A commit of WDOG_TICK may move the tick ends, so only the
    requirement's window is checked: the stall's first tick can be a partial one, and drop
    mode begins before the end of the tick after the last stalled one."""
    length = ticks.length
    earliest = low + (limit - 1) * length - EDGE
    latest = high + (limit + 1) * length + EDGE + APB_POLL
    await tb.wait_for(lambda: poll.seen(R.INT_WDOG) is not None, latest - tb.cycle + 64,
                      f"INT_STATUS.WDOG after {what}")
    fired = poll.seen(R.INT_WDOG)
    tb.log.info("watchdog: %s at cycle %d, WDOG seen at %d, %.2f ticks after the stall began",
                what, low, fired, (fired - low) / length)
    expect(earliest <= fired <= latest, f"WDOG seen at cycle {fired}, expected from {earliest} "
           f"to {latest} for {limit} stalled ticks of {length} cycles from cycle {low}")
    return fired


async def wdog_after(tb, poll, mac, q, fired, tick, recovery, port, tclass, xoff, send,
                     known, stalled_host=None):
    """Drop mode: XON follows, new copies are refused and counted, WDOG_STATUS names the
    queue, and after RECOVERY ticks the queue admits again. SEND(count) offers frames for
    the queue. Breaks of listed known issues are appended to KNOWN. STALLED_HOST, if given,
    is released when drop mode does not end while it is held."""
    tb.cfg.wdog_drop.add(q)
    status = await tb.regs.read(R.WDOG_STATUS)
    expect(status & 0xFFF == q and (status >> 16) & 0xFFF >= 1,
           f"WDOG_STATUS {status:#x} in drop mode of queue {q}")
    if xoff:
        def up():
            return any(p == port and c == tclass for _, p, c, _ in mac.xoff_edges) and \
                (mac.xoff_now >> (port * 8 + tclass)) & 1
        await tb.wait_for(lambda: not up(), tick + 200, "XON after the flush")
        tb.log.info("watchdog: XON %d cycles after WDOG was seen", tb.cycle - fired)
    await send(5)
    await tb.wait_for(lambda: mac.idle(), 20000, "the refused frames to be taken")
    await cycles(tb, 32)
    count = await tb.regs.counter(R.CNT_WDOG_DROP)
    want = tb.model.totals(watchdog=True)["wdog_drop"]
    expect(want >= 5, f"setup: the model refused {want} copies in drop mode")
    got = await tb.regs.counters()
    expect(got == dict(tb.model.totals(), error=tb.expected_errors),
           f"counters {got} in drop mode, model {tb.model.totals()}")
    if count != want:
        known.append(f"CNT_WDOG_DROP {count} after {want} copies refused in drop mode and "
                     f"counted as lossy drops")
    status = await tb.regs.read(R.INT_STATUS)
    expect(status & R.INT_WDOG, f"INT_STATUS {status:#x} lacks WDOG in drop mode")
    latest = fired + (recovery + 1) * tick + EDGE + APB_POLL
    await tb.wait_for(lambda: poll.seen(R.INT_WDOG_END) is not None or tb.cycle > latest,
                      latest - tb.cycle + 64, "INT_STATUS.WDOG_END")
    if poll.seen(R.INT_WDOG_END) is None and stalled_host is not None:
        known.append(f"drop mode of a queue of stalled host {stalled_host} did not end "
                     f"{recovery + 1} ticks after WDOG")
        tb.set_host_ready(stalled_host, 1)
        await tb.wait_for(lambda: poll.seen(R.INT_WDOG_END) is not None, 4 * tick,
                          "INT_STATUS.WDOG_END once the host was released")
        ended = poll.seen(R.INT_WDOG_END)
    else:
        expect(poll.seen(R.INT_WDOG_END) is not None,
               f"INT_STATUS.WDOG_END not seen {recovery + 1} ticks after WDOG")
        ended = poll.seen(R.INT_WDOG_END)
        expect(fired - APB_POLL + (recovery - 1) * tick <= ended <= latest,
               f"drop mode ended {ended - fired} cycles after WDOG was seen, recovery "
               f"{recovery} ticks of {tick}")
    tb.log.info("watchdog: drop mode ended %.2f ticks after WDOG was seen", (ended - fired) / tick)
    tb.cfg.wdog_drop.discard(q)
    tb.sb.loose_queues.discard(q)


async def wdog_start(dut, seed, cfg_setup, tick=1024, limit=4, recovery=8):
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    tb.cfg.lossless[0][LOSSLESS] = True
    cfg_setup(tb.cfg, b)
    await tb.start()
    await wdog_setup(tb, tick, limit, recovery)
    poll = IntPoll(tb)
    mac = start_mac(tb, probe=False)
    return tb, poll, mac


def direct_sender(tb, mac, func, length, tclass=LOSSLESS, port=0):
    async def send(count):
        frames = [tb.make_frame([func], tclass, length, port=port) for _ in range(count)]
        for fr in frames:
            mac.arrive(fr)
        return frames
    return send


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def wdog_stalled_host(dut):
    """A lossless queue whose function runs out of RX descriptors, so that its host link
    offers nothing and the queue is judged on its own. A host with tready low is judged as
    one by its link instead, which the stall tests cover. The watchdog fires within one tick
    of its limit, new copies are refused and counted, and the queue recovers."""
    tick, limit, recovery = 1024, 4, 8

    def setup(cfg, b):
        cfg.shared_size = 600

    tb, poll, mac = await wdog_start(dut, 311, setup, tick, limit, recovery)
    b = tb.b
    f = b.funcs_of(0)[2]
    q = b.queue(f, LOSSLESS)
    tb.open_credits([g for g in range(b.functions) if g != f], desc=255, pcie=4096)
    tb.dma.desc_auto[f] = False
    tb.dma.grant_desc(f, b.egress_frames)
    tb.sb.loose_queues.add(q)
    send = direct_sender(tb, mac, f, 256)
    frames = await send(b.egress_frames + 6)
    await tb.wait_for(mac.idle, 20000, "the frames to be taken")
    start = mac.accepted[frames[b.egress_frames].fid][2]
    task = cocotb.start_soon(poll.run())
    ticks = Ticks(tb, q, tick)
    fired = await wdog_fire(tb, poll, ticks, start - ENQUEUE_SPAN, start + ENQUEUE_SPAN, limit,
                            "the queue stopped draining")
    known = []
    await wdog_after(tb, poll, mac, q, fired, ticks.length, recovery, 0, LOSSLESS, False, send,
                     known)
    tb.dma.desc_auto[f] = True
    tb.dma.grant_desc(f, 255)
    await send(5)
    poll.stop = True
    await task
    await finish(tb, 40000, "wdog_stalled_host", watchdog=True, known=known)
    queued = frames[b.egress_frames:]
    leaked = [fr.fid for fr in queued if (fr.fid, f) in tb.sb.seen]
    if leaked:
        known.append(f"{len(leaked)} of the {len(queued)} frames still queued when drop mode "
                     f"began were delivered instead of flushed")
    if known:
        raise KnownIssue("; ".join(known))


async def wdog_xoff_case(dut, seed, name, setup, func_of, fill, tick=1024, limit=4,
                         recovery=8, preload=None):
    """A lossless queue drains one descriptor per tick while XOFF is held. The partner
    sends FILL frames for it and stops within the response time."""
    tb, poll, mac = await wdog_start(dut, seed, setup, tick, limit, recovery)
    b = tb.b
    f = func_of(b)
    q = b.queue(f, LOSSLESS)
    tb.open_credits([g for g in range(b.functions) if g != f], desc=255, pcie=4096)
    tb.sb.loose_queues.add(q)
    ticks = Ticks(tb, q, tick)
    trickle(tb, f, ticks)
    if preload:
        await preload(tb, mac, f)
    gate = Gate()
    length, count = fill

    def one():
        return tb.make_frame([f], LOSSLESS, length, port=0)

    mac.partners = [LinkPartner(0, b.classes, start=mac.now + 2, source=gate.source(one),
                                depth=1)]
    gate.open(count)
    await tb.wait_for(lambda: any(p == 0 and c == LOSSLESS and v for _, p, c, v in mac.xoff_edges),
                      40000, "XOFF to rise")
    rise = next(w for w, p, c, v in mac.xoff_edges if p == 0 and c == LOSSLESS and v)
    task = cocotb.start_soon(poll.run())
    partner = mac.partners[0]
    await tb.wait_for(lambda: partner.paused(LOSSLESS, mac.now) or not partner.xoff_since[LOSSLESS],
                      2 * PFC_RESPONSE, "the partner to pause")
    gate.allowed = 0  # what the partner sends after XON must meet drop mode
    fired = await wdog_fire(tb, poll, ticks, rise - EDGE, rise + EDGE, limit, "XOFF rose")

    async def send(n):
        gate.open(n)
        return []

    known = []
    await wdog_after(tb, poll, mac, q, fired, ticks.length, recovery, 0, LOSSLESS, True, send,
                     known)
    tb.dma.desc_auto[f] = True
    tb.dma.grant_desc(f, 255)
    await send(5)
    gate.ended = True
    await tb.wait_for(mac.idle, 40000, "the partner to send its last frames")
    poll.stop = True
    await task
    got = await finish(tb, 100000, name, watchdog=True, known=known)
    expect(got["drop_lossless"] == 0, f"{got['drop_lossless']} lossless copies dropped")
    if known:
        raise KnownIssue("; ".join(known))
    return tb


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def wdog_trickle_headroom(dut):
    """XOFF held by headroom while the queue drains one frame per tick."""
    def setup(cfg, b):
        cfg.shared_size = 40

    await wdog_xoff_case(dut, 312, "wdog_trickle_headroom", setup, lambda b: b.funcs_of(0)[3],
                         (512, 120))


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def wdog_trickle_occupancy(dut):
    """XOFF held by occupancy alone (XOFF 100, XON 50 cells), no headroom charged, while
    the queue drains one frame per tick."""
    def setup(cfg, b):
        cfg.shared_size = 2000
        cfg.xoff_thr[0][LOSSLESS] = 100
        cfg.xon_thr[0][LOSSLESS] = 50
        for f in range(b.functions):
            cfg.alpha[f] = ALPHA_MAX

    await wdog_xoff_case(dut, 313, "wdog_trickle_occupancy", setup, lambda b: b.funcs_of(1)[4],
                         (512, 120))


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def wdog_broadcast_headroom(dut):
    """A lossless jumbo broadcast charges headroom through a copy on host 0, while its copy
    for function F of host 1 waits behind 500 frames and F drains one descriptor per tick.
    XOFF is held by the other copy's headroom, and queue (F, 3) enters drop mode."""
    def setup(cfg, b):
        cfg.shared_size = 0
        cfg.min[b.funcs_of(1)[5]] = 510

    async def preload(tb, mac, f):
        b = tb.b
        tb.dma.desc_auto[f] = False
        frames = [tb.make_frame([f], LOSSLESS, 64, port=0) for _ in range(500)]
        for fr in frames:
            mac.arrive(fr)
        await tb.wait_for(mac.idle, 20000, "the 500 frames")
        others = b.funcs_of(0)[:4]
        mac.arrive(tb.make_frame(others + [f], LOSSLESS, 9216, port=0))

    await wdog_xoff_case(dut, 314, "wdog_broadcast_headroom", setup, lambda b: b.funcs_of(1)[5],
                         (64, 0), preload=preload)


# REPLICATION
async def rep_limits(tb, lossy, xoff):
    await tb.regs.write(R.REP_LIMIT, (xoff & 0xFFFF) << 16 | (lossy & 0xFFFF))
    await tb.regs.commit()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def rep_broadcast_lossless(dut):
    """Port 0 sends 64-byte lossless broadcast to every VF back to back, honoring XOFF,
    while port 1 sends unicast at line rate. Each port is a MAC with a 4,096-byte FIFO that
    cannot stop its wire. No lossless copy is dropped or lost, and every unicast frame is
    taken as it arrives and delivered."""
    tb = Tb(dut, BUILD, seed=321)
    b = tb.b
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.shared_size = b.rx_cells - HEADROOM
    await tb.start()
    await rep_limits(tb, 0xFFFF, 8)
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb, probe=False)
    mac.fifo_bytes = 4096
    mac.optional = lambda fr: len(fr.funcs()) > 1
    vfs = [f for h in range(b.hosts) for f in b.funcs_of(h)[:-1]]
    run = 2000
    ends = {"now": False}

    def broadcast():
        while not ends["now"]:
            yield tb.make_frame(vfs, LOSSLESS, 64, port=0)

    def unicast():
        while not ends["now"]:
            yield tb.make_frame([tb.rng.randrange(b.functions)], tb.rng.choice((0, 1, 2)), 64,
                                port=1)

    mac.partners = [LinkPartner(0, b.classes, start=mac.now + 2, source=broadcast(), depth=1),
                    LinkPartner(1, b.classes, start=mac.now + 2, source=unicast(), depth=1)]
    await cycles(tb, run)
    ends["now"] = True
    await tb.wait_for(mac.idle, 400000, "the partners to stop")
    # every broadcast copy must arrive, but when each is decided depends on the free slots,
    # so the copies charge nothing in the model and are counted apart
    await tb.wait_for(lambda: not any(e.optional for d in tb.sb.expect.values() for e in d),
                      400000, "every broadcast copy")
    await tb.drain(200000)
    cover.export(COVERAGE / "rep_broadcast_lossless.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    copies = sum(len(fr.funcs()) for fr, _ in tb.frames.values() if len(fr.funcs()) > 1)
    expect(got == dict(want, admit=want["admit"] + copies, error=0),
           f"counters {got}, model {want} and {copies} broadcast copies")
    await tb.check_stats()
    unicast_lag = max((mac.accepted[fid][1] - mac.ideal_start[fid] for fid, (fr, _) in
                       tb.frames.items() if fr.port == 1 and fid in mac.accepted), default=0)
    tb.log.info("lossless broadcast: %d broadcast and %d unicast frames sent, XOFF raised %d "
                "times, %d copies admitted, lossless drops %d, MAC lost %d broadcast and %d "
                "unicast frames, unicast lag %d cycles", mac.partners[0].sent,
                mac.partners[1].sent, mac.partners[0].xoff_events[LOSSLESS], got["admit"],
                got["drop_lossless"], len(mac.lost[0]), len(mac.lost[1]), unicast_lag)
    expect(got["drop_lossless"] == 0, f"{got['drop_lossless']} lossless copies dropped")
    expect(mac.partners[1].sent * wire_cycles(64) >= run - 2 * wire_cycles(64),
           "setup: port 1 did not send at line rate")
    if mac.lost[0] or mac.lost[1] or unicast_lag > INGRESS_LAG:
        raise KnownIssue(f"broadcast held the ingress off: the MAC lost {len(mac.lost[0])} "
                         f"lossless broadcast and {len(mac.lost[1])} unicast frames, worst "
                         f"unicast lag {unicast_lag} cycles")


async def fill_pds(tb, mac, shared):
    """Fill the VFs' MIN pools and then the SHARED pool with one-cell frames, so that only
    the headroom's cells and PDs are left. SHARED is filled one frame at a time, each to
    the VF holding least of it, so that alpha lets the last cell in."""
    b = tb.b
    vfs = [f for h in range(b.hosts) for f in b.funcs_of(h)[:-1]]
    fill = [tb.make_frame([f], 0, tb.rng.randint(60, 128)) for f in vfs
            for _ in range(tb.cfg.min[f])]
    for fr in fill:
        mac.arrive(fr)
    await tb.wait_for(mac.idle, 20 * len(fill) + 2000, "the MIN fill to be taken")
    while tb.model.shared_total < shared and not tb.model.totals()["drop_lossy"]:
        f = min(vfs, key=lambda g: tb.model.shared_used[g])
        mac.arrive(tb.make_frame([f], 0, 64))
        await tb.wait_for(mac.idle, 2000, "a SHARED fill frame to be taken")
    expect(tb.model.shared_total == shared and tb.model.totals()["drop_lossy"] == 0,
           f"setup: SHARED holds {tb.model.shared_total} of {shared} cells")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def rep_stalled_pds(dut):
    """Host 0 stalled with XOFF up on port 0 priority 3, lossless broadcasts to host 0's
    functions and then 216 lossless unicast frames for them, with every cell and PD outside
    the headroom in use and more copies than the headroom has PDs. No lossless drop, and
    every queue in order."""
    tb = Tb(dut, BUILD, seed=322)
    b = tb.b
    port = 0
    vfs = [f for h in range(b.hosts) for f in b.funcs_of(h)[:-1]]
    shared = 64
    stall = b.hosts * b.cells(b.max_frame)  # the stall reserve of the register rule
    per_vf = (b.rx_cells - HEADROOM - shared - stall) // len(vfs)
    for f in vfs:
        tb.cfg.min[f] = per_vf
    tb.cfg.min[vfs[0]] += b.rx_cells - HEADROOM - shared - stall - per_vf * len(vfs)
    tb.cfg.shared_size = shared
    for f in vfs:
        tb.cfg.alpha[f] = ALPHA_MAX
    tb.cfg.lossless[port][LOSSLESS] = True
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0)
    mac = start_mac(tb, probe=False)
    await fill_pds(tb, mac, shared)
    host0 = b.funcs_of(0)
    first = tb.make_frame([host0[0]], LOSSLESS, 64, port=port)
    mac.arrive(first)
    await tb.wait_for(lambda: (mac.xoff_now >> (port * 8 + LOSSLESS)) & 1, 2000,
                      "XOFF on port 0 priority 3")
    # seven broadcasts to a large-build host give 455 copies, more than the 416 PDs left with
    # the unicast frames; a small-build host has 17 functions, so it takes 15 of them
    broadcasts = 7 if len(host0) * 7 + 216 > HEADROOM + 40 else 15
    # the copies wait in the replication queue for PDs while the unicast frames take the
    # reserve, which the model cannot time, so they charge nothing in the model and are
    # counted apart
    mac.optional = lambda fr: len(fr.funcs()) > 1
    for _ in range(broadcasts):
        mac.arrive(tb.make_frame(host0, LOSSLESS, 64, port=port))
    for k in range(216):
        mac.arrive(tb.make_frame([host0[k % len(host0)]], LOSSLESS, 64, port=port))
    await tb.wait_for(mac.idle, 20000, "the frames to be taken")
    await cycles(tb, 200)
    counted = await tb.regs.counters()
    tb.log.info("stalled PDs: %d broadcasts, counters with host 0 held %s", broadcasts, counted)
    dropped = counted["drop_lossless"]
    if dropped:
        # which copies were refused is not visible, so host 0's lossless queues are checked
        # for order only, and the counters for the sum
        tb.sb.make_optional([b.queue(f, LOSSLESS) for f in host0])
        tb.sb.make_undecided([b.queue(f, LOSSLESS) for f in host0])
    for h in range(b.hosts):
        tb.set_host_ready(h, 1)
    copies = broadcasts * len(host0)
    if not dropped:
        await tb.wait_for(lambda: not any(e.optional for d in tb.sb.expect.values() for e in d),
                          200000, "every broadcast copy")
        await tb.drain(200000)
        cover.export(COVERAGE / "rep_stalled_pds.yml")
        tb.check()
        tb.check_model_idle()
        got = await tb.regs.counters()
        want = tb.model.totals()
        expect(got == dict(want, admit=want["admit"] + copies, error=0),
               f"counters {got}, model {want} and {copies} broadcast copies")
        await tb.check_stats()
        return
    await tb.drain(200000)
    tb.sb.forget_optional()
    cover.export(COVERAGE / "rep_stalled_pds.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    expect(got["admit"] + got["drop_lossless"] == want["admit"] + copies
           and got["drop_lossy"] == 0, f"counters {got}, model {want}")
    expect(len(tb.sb.dropped) == dropped, f"{len(tb.sb.dropped)} copies missing, "
           f"{dropped} counted as lossless drops")
    await tb.check_stats()
    raise KnownIssue(f"{dropped} lossless copies dropped with every PD outside the headroom in "
                     f"use and {HEADROOM - 1 - broadcasts - 216} headroom cells left")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def rep_headroom_last_copy(dut):
    """A lossless frame replicated to a function of stalled host 0 and one of host 1 is put
    in headroom. Its charge, and XOFF with it, stays until the copy on host 0 has been read."""
    tb = Tb(dut, BUILD, seed=323)
    b = tb.b
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.shared_size = 0
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    mac = start_mac(tb, probe=False)
    a, c = b.funcs_of(0)[2], b.funcs_of(1)[3]
    tb.set_host_ready(0, 0)
    frame = tb.make_frame([a, c], LOSSLESS, 4000, port=0)
    mac.arrive(frame)
    await tb.wait_for(lambda: (mac.xoff_now >> LOSSLESS) & 1, 2000, "XOFF for the headroom charge")
    await tb.wait_for(lambda: tb.sb.per_func_frames[c] == 1, 4000, "the copy on host 1")
    read_c = tb.cycle
    await cycles(tb, 400)
    up = (mac.xoff_now >> LOSSLESS) & 1
    expect(up, "xoff_req fell after the first copy was read, with the other copy still held")
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: tb.sb.per_func_frames[a] == 1, 4000, "the copy on host 0")
    read_a = tb.cycle
    await tb.wait_for(lambda: not (mac.xoff_now >> LOSSLESS) & 1, 200, "XON after the last copy")
    falls = [w for w, p, cl, v in mac.xoff_edges if p == 0 and cl == LOSSLESS and not v]
    tb.log.info("last copy: host 1 copy read at %d, host 0 copy at %d, XON at %d", read_c,
                read_a, falls[-1])
    expect(read_a - 8 <= falls[-1] <= read_a + XOFF_SEEN, f"XON at cycle {falls[-1]}, the last "
           f"copy was read at {read_a}")
    await finish(tb, 20000, "rep_headroom_last_copy")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def rep_wait_headroom(dut):
    """Port 0 sends 64-byte lossless frames replicated to function 5 of stalled host 0 and
    to 15 functions of host 1, honoring XOFF. Copies are decided more slowly than frames
    arrive, so the replication queue raises XOFF with a few hundred frames waiting.
    Function 5 has a MIN of 40 cells and no host quota, so its later copies go to the
    HEADROOM pool, and more of them are waiting than its pair's 416 cells of headroom and
    share of 416 replicated PDs hold. Those copies wait at the head of the replication
    queue until host 0 reads, and none is dropped."""
    tb = Tb(dut, BUILD, seed=324)
    b = tb.b
    victim = b.funcs_of(0)[5]
    others = b.funcs_of(1)[:15]
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.host_quota[0] = 0
    tb.cfg.min[victim] = 40
    for f in others:
        tb.cfg.alpha[f] = ALPHA_MAX
    # the cell level of the replication XOFF must not come before the frame level, and the
    # pair's replicated share (a quarter of REP_CELLS) equals the headroom
    tb.cfg.rep_cells = 1664
    await tb.start()
    await tb.regs.write(R.REP_CELLS, tb.cfg.rep_cells)
    await tb.regs.commit()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    tb.set_host_ready(0, 0)
    mac = start_mac(tb, probe=False)
    mac.optional = lambda fr: len(fr.funcs()) > 1
    ends = {"now": False}

    def frames():
        while not ends["now"]:
            yield tb.make_frame([victim] + others, LOSSLESS, 64, port=0)

    partner = LinkPartner(0, b.classes, start=mac.now + 2, source=frames(), depth=1)
    mac.partners = [partner]
    await tb.wait_for(lambda: partner.xoff_events[LOSSLESS] > 0, 20000, "XOFF from the queue")
    await cycles(tb, PFC_RESPONSE + 2000)
    # the partner holds its next frame until XON, which needs host 0 to read
    ends["now"] = True
    # the head has stopped once the queue stops shrinking
    adm = dut.dut.u_rx_admission
    seen = []
    while len(seen) < 4 or len(set(seen[-4:])) > 1:
        expect(len(seen) < 100, f"the queue never settled: {seen[-4:]} entries")
        await cycles(tb, 500)
        seen.append(int(adm.rep_count.value))
    held = await tb.regs.counters()
    waiting = seen[-1]
    tb.log.info("waiting head: %d frames sent, %d still queued with host 0 held, counters %s",
                partner.sent, waiting, held)
    expect(held["drop_lossless"] == 0 and held["drop_lossy"] == 0,
           f"copies dropped with the headroom full: {held}")
    expect(partner.sent > HEADROOM + tb.cfg.min[victim] and waiting > 0,
           f"setup: {partner.sent} frames sent and {waiting} waiting")

    tb.set_host_ready(0, 1)
    await tb.wait_for(mac.idle, 200000, "the partner to send its last frame")
    await tb.wait_for(lambda: not any(e.optional for d in tb.sb.expect.values() for e in d),
                      400000, "every replicated copy")
    await tb.drain(200000)
    cover.export(COVERAGE / "rep_wait_headroom.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    copies = partner.sent * (1 + len(others))
    expect(got == dict(want, admit=want["admit"] + copies, error=0),
           f"counters {got}, model {want} and {copies} replicated copies")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def rep_wait_stalled_host(dut):
    """rep_wait_headroom with host 0 never reading, the watchdog off (WDOG_LIMIT at reset)
    and a tick of 8,192 cycles. The copy for function 5 that finds the headroom and the
    replicated share full waits at most one tick and is refused as a lossless drop. The queue then empties, with every
    later copy for function 5 refused at once, and lossy unicast frames for host 1 sent
    during the wait are delivered."""
    tb = Tb(dut, BUILD, seed=325)
    b = tb.b
    victim = b.funcs_of(0)[5]
    others = b.funcs_of(1)[:15]
    tick = 8192
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.host_quota[0] = 0
    tb.cfg.min[victim] = 40
    for f in others:
        tb.cfg.alpha[f] = ALPHA_MAX
    tb.cfg.rep_cells = 1664
    await tb.start()
    await tb.regs.write(R.REP_CELLS, tb.cfg.rep_cells)
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.commit()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    tb.set_host_ready(0, 0)
    mac = start_mac(tb, probe=False)
    mac.optional = lambda fr: len(fr.funcs()) > 1
    ends = {"now": False}

    def frames():
        while not ends["now"]:
            yield tb.make_frame([victim] + others, LOSSLESS, 64, port=0)

    partner = LinkPartner(0, b.classes, start=mac.now + 2, source=frames(), depth=1)
    mac.partners = [partner]

    # first wait and first refusal at the bound, at stage 3 of admission
    adm = dut.dut.u_rx_admission
    marks = {"wait": None, "refuse": None}

    async def watch():
        while marks["refuse"] is None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if marks["wait"] is None and int(adm.rewind.value):
                marks["wait"] = tb.cycle
            if int(adm.u_decide.wait_refuse.value):
                marks["refuse"] = tb.cycle

    cocotb.start_soon(watch())
    await tb.wait_for(lambda: marks["wait"] is not None, 40000, "a copy to wait at the head")
    # lossy unicast frames for host 1 arrive while the head waits
    unicast = [tb.make_frame([others[k % len(others)]], 0, 64, port=0) for k in range(64)]
    for fr in unicast:
        mac.arrive(fr)
    await tb.wait_for(lambda: marks["refuse"] is not None, 2 * tick, "a refusal at the bound")
    waited = marks["refuse"] - marks["wait"]
    tb.log.info("stalled host: first wait at cycle %d, refused %d cycles later, tick %d",
                marks["wait"], waited, tick)
    expect(tick <= waited <= tick + 8, f"copy refused {waited} cycles after its first wait")

    # the backlog behind the head is decided
    ends["now"] = True
    await tb.wait_for(lambda: int(adm.rep_count.value) == 0, tick, "the replication queue")
    await cycles(tb, 200)
    held = await tb.regs.counters()
    tb.log.info("stalled host: %d frames sent, counters with host 0 held %s", partner.sent, held)
    expect(held["drop_lossless"] > 0 and held["drop_lossy"] == 0,
           f"counters {held} after the bound")
    expect(int(adm.rep_xoff.value) == 0, "rep_xoff high with the queue empty")

    # host 0 reads, and only function 5's copies may be missing. The partner's next frame
    # is dropped with it, because the model cannot follow copies refused at the bound.
    mac.partners = []
    tb.sb.make_optional([b.queue(victim, LOSSLESS)])
    tb.set_host_ready(0, 1)

    def missing():
        left = sum(1 for d in tb.sb.expect.values() for e in d if e.optional)
        return left + len(tb.sb.dropped)

    # every admitted copy has arrived once only the refused ones are missing
    await tb.wait_for(lambda: missing() == held["drop_lossless"], 200000,
                      "every admitted copy for host 0")
    await tb.drain(200000)
    tb.sb.forget_optional()
    cover.export(COVERAGE / "rep_wait_stalled_host.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    copies = partner.sent * (1 + len(others))
    expect(got["admit"] + got["drop_lossless"] == want["admit"] + copies
           and got["drop_lossy"] == want["drop_lossy"] and got["error"] == 0,
           f"counters {got}, model {want} and {copies} replicated copies")
    expect(len(tb.sb.dropped) == got["drop_lossless"],
           f"{len(tb.sb.dropped)} copies missing, {got['drop_lossless']} counted as lossless drops")


# REPLICATED HEADROOM
def xoff_up(mac, port, tclass):
    return bool((mac.xoff_now >> (port * XOFF_STRIDE + tclass)) & 1)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def lossless_rep_headroom(dut):
    """Ten lossless jumbo frames, each replicated to two functions of stalled host 1, wait in
    the replication queue below both of its XOFF levels, behind a class 2 broadcast whose
    copies wait because stalled host 0 holds every PD that replicated class 2 copies may
    take in the HEADROOM pool. Host 0 then reads, the jumbo frames' copies are decided into
    the HEADROOM pool of port 0 priority 3, and XOFF rises. From that edge the partner sends
    129-byte unicast frames of priority 3 to host 1 until it has honored XOFF for 1.5 us.
    No lossless frame may be dropped, and every copy must arrive once both hosts read."""
    tb = Tb(dut, BUILD, seed=326)
    b = tb.b
    port, held_class = 0, 2
    holders = b.funcs_of(0)[:15]
    pair = b.funcs_of(1)[:2]
    targets = b.funcs_of(1)[2:6]
    jumbo = b.max_frame
    tb.cfg.lossless[port][LOSSLESS] = True
    tb.cfg.lossless[port][held_class] = True
    tb.cfg.shared_size = 0
    # the small build's reset REP_CELLS holds fewer than ten jumbo frames below its cell level
    tb.cfg.rep_cells = max(b.rx_cells // 8, 1200)
    ride_limit = tb.cfg.rep_cells // (b.ports * b.classes)
    await tb.start()
    await tb.regs.write(R.REP_CELLS, tb.cfg.rep_cells)
    await tb.regs.commit()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0)
    mac = start_mac(tb, probe=False)
    # replicated copies are decided in cycles the model cannot tell, so they charge nothing
    # in the model and are counted apart, and the partner's queues are checked by count
    mac.optional = lambda fr: len(fr.funcs()) > 1
    unicast_queues = [b.queue(f, LOSSLESS) for f in targets]
    tb.sb.make_optional(unicast_queues)
    tb.sb.make_undecided(unicast_queues)

    # class 2 copies take every replicated headroom PD of the pair, then the head waits.
    # Host 0's output takes a few copies, whose PDs return at dequeue, so two more
    # broadcasts than the limit needs are sent.
    for _ in range(ride_limit // len(holders) + 3):
        mac.arrive(tb.make_frame(holders, held_class, 64, port=port))
    await tb.wait_for(mac.idle, 4000, "the class 2 broadcasts to be taken")
    await tb.wait_for(lambda: xoff_up(mac, port, held_class), 4000,
                      "XOFF of priority 2 for the class 2 broadcasts")

    # jumbo frames queued behind it
    jumbos = [tb.make_frame(pair, LOSSLESS, jumbo, port=port) for _ in range(10)]
    for fr in jumbos:
        mac.arrive(fr)
    await tb.wait_for(mac.idle, 4000, "the jumbo frames to be taken")
    await cycles(tb, 500)
    expect(not xoff_up(mac, port, LOSSLESS) and xoff_up(mac, port, held_class),
           f"setup: xoff_req {mac.xoff_now:#x} with the jumbo frames queued, only priority 2 "
           f"may be up")

    # host 0 reads, the head moves, and the partner sends from the XOFF edge on
    gate = Gate()

    def one():
        return tb.make_frame([tb.rng.choice(targets)], LOSSLESS, 129, port=port)

    partner = LinkPartner(port, b.classes, start=mac.now + 2, source=gate.source(one), depth=1)
    mac.partners = [partner]
    tb.set_host_ready(0, 1)
    released = tb.cycle
    # a design whose replicated charges raise no XOFF gets the partner a while after the
    # release, when the jumbo frames have been decided
    for _ in range(4000):
        if partner.xoff_since[LOSSLESS] is not None:
            break
        await cycles(tb, 1)
    rise = partner.xoff_since[LOSSLESS]
    gate.open(1 << 30)
    await tb.wait_for(lambda: partner.paused(LOSSLESS, mac.now), 2 * PFC_RESPONSE,
                      "the partner to honor XOFF")
    gate.ended = True
    await tb.wait_for(lambda: not mac.busy and not any(mac.fifos), 4000,
                      "the partner's frames to be taken")
    await cycles(tb, 500)
    held = await tb.regs.counters()
    sent = partner.sent
    tb.log.info("replicated headroom: XOFF of priority 3 %s cycles after host 0 was released, "
                "%d unicast frames of %d cells sent from then, counters with host 1 held %s",
                None if rise is None else rise - released, sent, b.cells(129), held)

    # host 1 reads, and every frame must come out
    tb.set_host_ready(1, 1)
    await tb.wait_for(mac.idle, 40000, "the partner's last frame")
    await tb.drain(200000)
    await tb.wait_for(lambda: not any(e.optional and e.replicated
                                      for d in tb.sb.expect.values() for e in d),
                      200000, "every replicated copy")
    tb.sb.forget_optional()
    cover.export(COVERAGE / "lossless_rep_headroom.yml")
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    copies = sum(len(fr.funcs()) for fr, _ in tb.frames.values() if len(fr.funcs()) > 1)
    expect(got["admit"] + got["drop_lossless"] == want["admit"] + copies
           and got["drop_lossy"] == want["drop_lossy"] and got["mark"] == want["mark"]
           and got["error"] == 0, f"counters {got}, model {want} and {copies} replicated copies")
    lost = [e for e in tb.sb.dropped if not e.replicated]
    expect(len(lost) == len(tb.sb.dropped) == got["drop_lossless"],
           f"{len(tb.sb.dropped)} copies missing, {len(lost)} of them unicast, "
           f"{got['drop_lossless']} counted as lossless drops")
    await tb.check_stats()
    if got["drop_lossless"]:
        raise KnownIssue(f"{got['drop_lossless']} of the {sent} lossless unicast frames that the "
                         f"partner sent within its response time after XOFF dropped, with the "
                         f"headroom taken by replicated jumbo frames decided after waiting below "
                         f"the replication XOFF levels")


# REPLICATION LIMIT
REP_LENGTH = 129  # bytes, two cells
REP_EVERY = 10  # one frame in ten is replicated
REP_RUN = 20000  # cycles of wire traffic
# REP_LIMIT.LOSSY of the overload run. The overload of rep_limit_over adds one entry about
# every 190 cycles, so the reset limit (rep_entries / 4, 128 entries in the small build) is
# reached only after about 25,000 cycles, past the run. At 32 entries the queue reaches
# the limit after about 7,000 cycles and drops frames for the rest of the run.
REP_OVER_LOSSY = 32


def rep_allowance(b):
    """Spare cell reads per cycle at REP_LENGTH line rate with one frame in REP_EVERY
    replicated, the specification's limit for the cells of replicated copies: one cell per
    cycle less the unicast cells admitted."""
    frames = b.ports / wire_cycles(REP_LENGTH)
    return 1 - frames * (REP_EVERY - 1) / REP_EVERY * b.cells(REP_LENGTH)


def rep_demand(b, fanout):
    """Cells per cycle that the copies of the replicated frames need."""
    frames = b.ports / wire_cycles(REP_LENGTH)
    return frames / REP_EVERY * fanout * b.cells(REP_LENGTH)


async def rep_limit_run(dut, seed, name, fanout, tclass, lossy=None):
    """Every port sends REP_LENGTH frames at line rate for REP_RUN cycles. Every tenth frame
    is copied to FANOUT functions, half on each host, and the others go to unicast tenants
    of lossy classes 0 and 1 within their MIN pools. The partners honor XOFF. Every unicast
    frame is taken as it arrives and delivered, as the model decides it. Each replicated
    frame is delivered to all its functions or dropped whole, and the counters count each
    copy of a dropped frame as a drop of its class. LOSSY sets REP_LIMIT.LOSSY. Returns the
    testbench, the MAC, the replicated frames, those dropped whole and the known issues
    met."""
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    cfg = tb.cfg
    per_host = fanout // b.hosts
    targets = [f for h in range(b.hosts) for f in b.funcs_of(h)[:per_host]]
    tenants = [f for h in range(b.hosts) for f in b.funcs_of(h)[per_host:per_host + 4]]
    expect(len(targets) == fanout and not set(targets) & set(tenants),
           f"setup: {fanout} copies do not fit the build's hosts")
    for p in range(b.ports):
        cfg.lossless[p][LOSSLESS] = True
    for f in targets:
        cfg.min[f] = 64
    for f in tenants:
        cfg.min[f] = 200
    share = (b.rx_cells // 8) // (b.ports * b.classes)
    cfg.shared_size = (b.rx_cells - sum(cfg.min) - b.ports * (HEADROOM + share)
                       - b.rx_cells // 8)
    await tb.start()
    if lossy is not None:
        cfg.rep_lossy = lossy
        await rep_limits(tb, lossy, b.rep_entries // 2)
    tb.open_credits(targets + tenants, desc=255, pcie=4096)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    mac = start_mac(tb, probe=False)
    mac.optional = lambda fr: len(fr.funcs()) > 1
    peak = {"entries": 0}

    async def watch_entries():
        adm = dut.dut.u_rx_admission
        while True:
            await cycles(tb, 64)
            peak["entries"] = max(peak["entries"], int(adm.rep_count.value))

    watcher = cocotb.start_soon(watch_entries())
    # the model decides the tenants' frames, and a frame the design refuses is counted below
    tenant_queues = [b.queue(f, c) for f in tenants for c in range(2)]
    tb.sb.make_optional(tenant_queues)
    replicated = []
    ends = {"now": False}

    def source(port):
        k = port
        while not ends["now"]:
            k += 1
            if k % REP_EVERY == 0:
                frame = tb.make_frame(targets, tclass, REP_LENGTH, port=port)
                replicated.append(frame)
            else:
                frame = tb.make_frame([tb.rng.choice(tenants)], tb.rng.randrange(2),
                                      REP_LENGTH, port=port)
            yield frame

    period = wire_cycles(REP_LENGTH)
    mac.partners = [LinkPartner(p, b.classes, start=mac.now + 2 + period * p / b.ports,
                                source=source(p), depth=1) for p in range(b.ports)]
    mac.worst_lag = 0
    begin = tb.cycle
    await cycles(tb, REP_RUN)
    ends["now"] = True
    await tb.wait_for(mac.idle, 400000, "the partners to stop")
    span = tb.cycle - begin
    watcher.cancel()
    tb.rep_peak = peak["entries"]
    await tb.drain(200000)
    await settle_optional(tb)
    await tb.drain(200000)
    tb.sb.forget_optional()
    cover.export(COVERAGE / f"{name}.yml")
    tb.check()
    tb.check_model_idle()

    # unicast tenants
    unicast = [fid for fid, (fr, _) in tb.frames.items() if len(fr.funcs()) == 1]
    lag = max((mac.accepted[fid][1] - mac.ideal_start[fid] for fid in unicast
               if fid in mac.accepted), default=0)
    lost = [e.copy for e in tb.sb.dropped
            if b.queue(e.copy.func, e.copy.tclass) in tenant_queues]
    for cp in lost:
        cp.undecided = True
    sent = sum(partner.sent for partner in mac.partners)
    expect(sent * period >= b.ports * (REP_RUN - 2 * period) or tclass == LOSSLESS,
           f"setup: {sent} frames sent in {REP_RUN} cycles, below line rate")

    # each replicated frame whole or not at all
    got = {fr.fid: sum((fr.fid, f) in tb.sb.seen for f in fr.funcs()) for fr in replicated}
    partial = [fid for fid, n in got.items() if 0 < n < fanout]
    dropped = [fid for fid, n in got.items() if n == 0]
    # a frame delivered whole counts no drop, and one dropped whole counts in no queue
    for fr in replicated:
        if fr.fid not in partial:
            for cp in tb.frames[fr.fid][1]:
                cp.undecided = False
    counters = await tb.regs.counters()
    want = tb.model.totals()
    delivered = sum(got.values())
    refused = sum(fanout - got[fid] for fid in partial)
    drop_key = "drop_lossless" if tclass == LOSSLESS else "drop_lossy"
    want = dict(want, error=tb.expected_errors)
    want["admit"] += delivered - len(lost)
    want[drop_key] += fanout * len(dropped) + refused
    want["drop_lossy"] += len(lost)
    tb.log.info("%s: %d frames in %d cycles, %d replicated to %d functions, %d of them dropped "
                "whole, %d unicast frames lost, unicast lag %d cycles, copies need %.3f cells "
                "per cycle against an allowance of %.3f, at most %d replication entries, "
                "counters %s", name, sent, span, len(replicated), fanout, len(dropped), len(lost),
                lag, float(rep_demand(b, fanout)), float(rep_allowance(b)), peak["entries"],
                counters)
    expect(counters == want, f"counters {counters}, expected {want} with {len(dropped)} "
           f"replicated frames of {fanout} copies dropped whole, {refused} copies of "
           f"{len(partial)} frames refused one by one and {len(lost)} unicast frames refused")
    await tb.check_stats()
    known = []
    if lost or partial or lag > INGRESS_LAG:
        known.append(f"Known issue: replicated copies took the cell reads of unicast tenants, "
                     f"{len(lost)} of {len(unicast)} unicast frames were refused, the worst "
                     f"unicast lag was {lag} cycles, and {len(partial)} replicated frames "
                     f"reached only some of their functions, first {partial[:4]}")
    return tb, mac, replicated, dropped, known


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def rep_limit_over(dut):
    """The copies need more cell reads than unicast leaves (16 copies per tenth frame, a
    read demand of 1.16 cells per cycle with the unicast cells, as 1.21 for one function on
    each of four hosts with both ports of the large build). The backlog stays in the
    replication queue until it reaches REP_LIMIT.LOSSY (REP_OVER_LOSSY entries, so that it
    does within the run), and the frames that arrive from then on are dropped whole as lossy.
    Unicast tenants lose nothing and are never held up."""
    tb, mac, replicated, dropped, known = await rep_limit_run(dut, 331, "rep_limit_over", 16, 0,
                                                              lossy=REP_OVER_LOSSY)
    expect(rep_demand(tb.b, 16) > rep_allowance(tb.b), "setup: the copies fit the allowance")
    expect(not known, "; ".join(known), kind=KnownIssue)
    expect(tb.rep_peak >= REP_OVER_LOSSY, f"the replication queue held at most {tb.rep_peak} "
           f"entries, so REP_LIMIT.LOSSY ({REP_OVER_LOSSY}) was never reached")
    expect(dropped, "no replicated frame was dropped whole above the limit, so the overload is "
           "not shown to stay in the replication queue")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def rep_limit_under(dut):
    """Just below the limit (12 copies per tenth frame, 96% of the spare cell reads), every
    copy is delivered."""
    tb, mac, replicated, dropped, known = await rep_limit_run(dut, 332, "rep_limit_under", 12, 0)
    demand, allowance = rep_demand(tb.b, 12), rep_allowance(tb.b)
    expect(Fraction(9, 10) * allowance < demand < allowance, f"setup: the copies need "
           f"{float(demand):.3f} cells per cycle against {float(allowance):.3f}")
    expect(not dropped, f"{len(dropped)} replicated frames dropped below the limit")
    expect(not known, "; ".join(known))


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def rep_limit_lossless(dut):
    """Lossless broadcast above the limit (16 copies per tenth frame of class 3). The
    replication queue pauses the partner instead, so no lossless copy is dropped and every
    copy is delivered."""
    tb, mac, replicated, dropped, known = await rep_limit_run(dut, 333, "rep_limit_lossless",
                                                              16, LOSSLESS)
    xoff = sum(partner.xoff_events[LOSSLESS] for partner in mac.partners)
    tb.log.info("rep_limit_lossless: XOFF of class 3 raised %d times", xoff)
    expect(not dropped, f"{len(dropped)} lossless replicated frames dropped whole")
    expect(xoff > 0, "setup: the replication queue never paused the partner")
    expect(not known, "; ".join(known), kind=KnownIssue)


# PAUSE TIME PER QUEUE
async def pause_read(tb, q, k, reads, what):
    """Read STAT[K] of queue Q and compare it with the monitor's count of the cycles before
    the access phase."""
    value, want = await tb.stats.read_pause(q, k)
    reads.append((tb.cycle, q, k, value, want, what))
    expect(value == want, f"{'RX' if k == RX_PAUSE else 'TX'} pause time of queue "
           f"({q // tb.b.classes},{q % tb.b.classes}) {value} {what}, expected {want}")
    return value


async def reads_across_empty(tb, q, bit_of, offset, reads, limit=4000):
    """Read the RX pause time of Q back to back, after OFFSET idle cycles, until the queue
    has been empty for 16 cycles. Returns whether a read was accepted in the first cycle in
    which the queue was empty."""
    await cycles(tb, offset)
    hit = False
    fell = None
    start = tb.cycle
    await tb.regs.write(R.STAT_INDEX, q)
    while fell is None or tb.cycle < fell + 16:
        value, setup, _ = await tb.stats.access(R.STAT(RX_PAUSE))
        want = tb.stats.pause_expect(q, RX_PAUSE, setup) & 0xFFFFFFFF
        tb.stats.snapshots.pop(setup, None)
        reads.append((tb.cycle, q, RX_PAUSE, value, want, "around the cycle it emptied"))
        expect(value == want, f"RX pause time of queue {q} {value} read around the cycle it "
               f"emptied, expected {want}")
        if fell is None and not bit_of(q):
            fell = tb.stats.fell[q]
        if fell is not None and setup + 1 == fell:
            hit = True
        expect(tb.cycle - start < limit, f"queue {q} never emptied")
    return hit


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def stats_pause_time(dut):
    """Per-queue pause times against the queue managers' non-empty bitmaps and the pairs'
    levels. Class 3 is lossless with XOFF at 16 cells and XON at 8, raised and lowered by
    frames that function H holds in its MIN pool. The RX queues of A and B (class 3) are
    read while XOFF rises and falls in mid-backlog, in the cycle each empties, and while
    frames stream through them so that they empty and refill in consecutive cycles, both in
    the same cycles. TX queue (T, 1) holds doorbells while pause_rx of class 1 is toggled,
    and is read in mid-backlog and after it drains. Every read is exact."""
    tb = TxTb(dut, BUILD, seed=341)
    b = tb.b
    cfg = tb.cfg
    port = 0
    a, bee, h = b.funcs_of(0)[2], b.funcs_of(1)[2], b.funcs_of(1)[6]
    t = b.funcs_of(0)[7]
    cfg.lossless[port][LOSSLESS] = True
    cfg.xoff_thr[port][LOSSLESS] = 16
    cfg.xon_thr[port][LOSSLESS] = 8
    for f in (a, bee, h):
        cfg.min[f] = 300
    await tb.tx_start()
    expect(await tb.stats.probe_pause_regs(), "Known issue: STAT[9] and STAT[10] are not in "
           "the register map", kind=KnownIssue)
    expect(tb.stats.bitmaps_found, "the queue managers' non-empty bitmaps are not found")
    tb.dma.desc_auto[a] = False
    tb.dma.desc_auto[bee] = False
    tb.dma.desc_auto[h] = False
    for hh in range(b.hosts):
        tb.dma.grant_pcie(hh, 8192)
    rx = tb.stats.nonempty
    qa, qb = b.queue(a, LOSSLESS), b.queue(bee, LOSSLESS)
    reads = []

    def bit_of(q):
        return (rx[RX_PAUSE] >> q) & 1

    def xoff_up():
        return (int(dut.xoff_req.value) >> (port * XOFF_STRIDE + LOSSLESS)) & 1

    # backlog of A and B, then XOFF raised and lowered in mid-backlog
    await tb.feed([tb.make_frame([f], LOSSLESS, 128) for f in (a, bee) for _ in range(3)])
    await tb.ingress_idle(20000)
    await cycles(tb, 64)
    expect(bit_of(qa) and bit_of(qb) and not xoff_up(), "setup: A and B backlogged, XOFF low")
    await pause_read(tb, qa, RX_PAUSE, reads, "in mid-backlog before any XOFF")
    for rounds in range(3):
        await tb.feed([tb.make_frame([h], LOSSLESS, 1024) for _ in range(3)])
        await tb.wait_for(xoff_up, 20000, "XOFF of class 3 from H's frames")
        for _ in range(4):
            await cycles(tb, 50 + 37 * rounds)
            await pause_read(tb, qa, RX_PAUSE, reads, "in mid-backlog with XOFF high")
            await pause_read(tb, qb, RX_PAUSE, reads, "in mid-backlog with XOFF high")
        tb.dma.grant_desc(h, 3)
        await tb.wait_for(lambda: not xoff_up(), 20000, "XON once H's frames are read")
        await cycles(tb, 40)
        await pause_read(tb, qa, RX_PAUSE, reads, "in mid-backlog after XON")

    # XOFF held, then each queue emptied one frame at a time with reads around the cycle
    await tb.feed([tb.make_frame([h], LOSSLESS, 1024) for _ in range(3)])
    await tb.wait_for(xoff_up, 20000, "XOFF of class 3 from H's frames")
    tb.dma.grant_desc(a, 2)
    await cycles(tb, 400)
    expect(bit_of(qa), "setup: A's last frame left with its other two")
    hits = 0
    # offsets over a whole read period, so that one read meets the cycle A empties
    for offset in range(16):
        tb.dma.grant_desc(a, 1)
        hits += await reads_across_empty(tb, qa, bit_of, offset % 8, reads)
        await tb.feed([tb.make_frame([a], LOSSLESS, 128)])
        await tb.ingress_idle(20000)
        await cycles(tb, 64)
    expect(xoff_up(), "setup: XOFF fell while the emptying reads ran")

    # streams through A and B together, so that both queues empty and refill often
    tb.dma.grant_desc(a, 255)
    tb.dma.grant_desc(bee, 255)
    tb.dma.desc_auto[a] = True
    tb.dma.desc_auto[bee] = True
    stream = [tb.make_frame([tb.rng.choice((a, bee))], LOSSLESS, tb.rng.choice((60, 200, 400)))
              for _ in range(240)]
    feeder = cocotb.start_soon(tb.feed(stream, depth=2))
    while not feeder.done():
        await pause_read(tb, qa if tb.rng.random() < 0.5 else qb, RX_PAUSE, reads,
                         "while frames stream through")
        await cycles(tb, tb.rng.randrange(20))
    await feeder
    toggles = tb.stats.toggles.get(qa, 0) + tb.stats.toggles.get(qb, 0)
    singles = tb.stats.one_cycle_gaps
    tb.dma.grant_desc(h, 3)
    await tb.wait_for(lambda: not xoff_up(), 20000, "XON at the end of the RX part")

    # TX queue held by pause_rx of class 1, toggled in mid-backlog
    tq = b.queue(t, 1)
    tb.port_mode(port, "hold")
    tb.set_pause(port, 1, 1)
    await tb.edges(8)
    tb.ring([tb.doorbell(t, 1, 512) for _ in range(30)])
    await tb.until(lambda: (tb.stats.nonempty[TX_PAUSE] >> tq) & 1, 20000,
                   "TX queue (T, 1) to hold frames")
    await cycles(tb, 400)
    for k in range(8):
        await cycles(tb, 60 + 11 * k)
        await pause_read(tb, tq, TX_PAUSE, reads, "in mid-backlog")
        tb.set_pause(port, 1, k % 2)
    expect((tb.stats.nonempty[TX_PAUSE] >> tq) & 1, "setup: TX queue (T, 1) drained early")
    tb.set_pause(port, 1, 0)
    tb.port_mode(port, "always")
    await tb.tx_drain(100000)
    await cycles(tb, 64)
    await pause_read(tb, tq, TX_PAUSE, reads, "after the queue drained")

    tb.log.info("stats_pause_time: %d exact reads, %d reads in the cycle a queue emptied, "
                "%d empty and non-empty changes on A and B while streaming, %d one-cycle gaps",
                len(reads), hits, toggles, singles)
    expect(hits > 0, "setup: no read was accepted in the cycle its queue emptied")
    expect(singles > 0, "setup: no queue was empty for a single cycle between frames")
    await tb.drain(100000)
    tb.check()
    tb.check_model_idle()
    # tx_check reads the statistics window, so it is read once, after the TX checks
    await tb.check_counters(stats=False)
    await tb.tx_check()
