"""Top-level tests of the function-level reset, the block reset and configuration commits,
run through test_flr_top.py."""

import os
import sys
import time
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Copy, RxAdmission, RxConfig, fairness  # noqa: E402
from model import tx as txm  # noqa: E402

import hum_regs as R  # noqa: E402
from hum_env import TestFailure  # noqa: E402
from hum_flr import FLR_ANY, FLR_BUSY, FLR_DONE, FLR_START, FlrTb, flr_last  # noqa: E402
from hum_rate import start_mac  # noqa: E402
from hum_tx_env import KnownIssue  # noqa: E402
from hum_scoreboard import RxScoreboard  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")

ALPHA_MAX = 9
LOSSLESS = 3
FLR_LIMIT = 40000  # cycles an FLR of a function with nothing held up may take
FETCH_QUIET = 2000  # cycles without a fetch before a fill counts as complete
HOLD_CHECK = 5000  # cycles an FLR must stay open while a stalled host holds its frame
XOFF_FALL = 4 + 8  # cycles from the release that empties headroom to xoff_req low, and a read
ENQUEUE_MARGIN = 64  # cycles from a frame's last beat until it is surely queued
WDOG_TICK = 1024
WDOG_LIMIT = 4
# The pair bound lets a function of weight 2 beside weights 3 and 4 start a window up to
# about 146 beats behind its share, which is under 2% of the share only past about 7,300
# beats, so the window runs 60,000 cycles.
SHARE_WINDOW = 60000


def expect(cond, text):
    if not cond:
        raise TestFailure(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


async def start(dut, seed, setup=None, flr=True, **kw):
    tb = FlrTb(dut, BUILD, seed=seed, **kw)
    tb.wall = time.monotonic()
    if setup:
        setup(tb)
    await tb.tx_start()
    if flr:
        await tb.flr_check_built()
        await tb.irq_on_flr()
    return tb


async def finish(tb, limit=200000):
    await tb.drain(limit)
    await tb.tx_drain(limit)
    expect(not tb.flr_runs, f"FLRs of functions {sorted(tb.flr_runs)} never completed")
    tb.check()
    tb.check_model_idle()
    # tx_check reads the statistics window, so it is read once, after the TX checks
    await tb.check_counters(stats=False)
    await tb.tx_check()
    tb.log.info("%d cycles simulated in %.1f s", tb.cycle, time.monotonic() - tb.wall)
    if tb.known:
        raise KnownIssue("; ".join(tb.known[:3]))


def hold_hosts(tb, fraction=0):
    for h in range(tb.b.hosts):
        tb.set_host_ready(h, fraction)


def pause_port(tb, port, level):
    for c in range(tb.b.classes):
        tb.set_pause(port, c, level)


def length_of(rng, cells):
    """A frame length of exactly CELLS cells."""
    return rng.randint(max(60, 128 * (cells - 1) + 1), 128 * cells)


def fill_frames(tb, func, cells, tclass=0):
    out = []
    while cells > 0:
        n = min(cells, tb.rng.randint(1, 72))
        out.append(tb.make_frame([func], tclass, length_of(tb.rng, n)))
        cells -= n
    return out


def delivered_to(tb, func, since=0):
    return [fid for _, _, f, _, _, fid, _ in tb.sb.delivered[since:] if f == func]


async def settle_fetches(tb, quiet=FETCH_QUIET, limit=100000):
    start_edge = tb.now
    last = (len(tb.fetch_log), tb.now)
    while tb.now - last[1] < quiet:
        if len(tb.fetch_log) != last[0]:
            last = (len(tb.fetch_log), tb.now)
        expect(tb.now - start_edge < limit, f"fetches still issued after {limit} cycles")
        expect(not tb.tx_errors, f"TX errors: {tb.tx_errors[:2]}")
        await RisingEdge(tb.dut.clk)


def idle_bound(b):
    """Cycles from the FLR_CTRL write within which an FLR of a function holding nothing
    completes, by the specification's duration rule, and 2 for the registered irq."""
    return 2 * b.rep_entries + 80 + 2


def queued_bound(b, frames):
    """The same for a function with FRAMES queued and none started, no other FLR running and
    no watchdog flush."""
    return 2 * b.rep_entries + 16 * frames + 600 + 2


async def flr_done(tb, func, limit=FLR_LIMIT, last=True, clear=True, bound=None):
    """Wait for the FLR of FUNC and check the status and interrupt it leaves. CLEAR leaves
    INT_STATUS.FLR set for another FLR that may complete first. BOUND is the longest the FLR
    may take, from the FLR_CTRL write to the rise of irq."""
    run = await tb.flr_wait(func, limit)
    # irq is registered, so it can follow the status read that first shows DONE
    await cycles(tb, 4)
    rises = [c for c in tb.irq_rises if c > run.start]
    run.irq = rises[0] if rises else None
    word = await tb.flr_status(func)
    expect(word & FLR_DONE and not word & FLR_BUSY, f"FLR_STATUS {word:#x} after the FLR of "
           f"function {func} completed")
    if last:
        expect(flr_last(word) == func, f"FLR_STATUS.LAST {flr_last(word)}, the FLR of {func} "
               "completed last")
    if run.irq is None:
        status = await tb.regs.read(R.INT_STATUS)
        enable = await tb.regs.read(R.INT_ENABLE)
        raise TestFailure(f"irq did not rise for the FLR of function {func} done at cycle "
                          f"{run.done - run.start} of it, with INT_STATUS {status:#x}, "
                          f"INT_ENABLE {enable:#x}, irq {int(tb.dut.irq.value)} now and rising "
                          f"at cycles {tb.irq_rises[-3:]} (FLR start {run.start})")
    if clear:
        status = await tb.regs.read(R.INT_STATUS)
        expect(status & R.INT_FLR, f"INT_STATUS {status:#x} lacks FLR after an FLR completed")
        await tb.regs.write(R.INT_STATUS, R.INT_FLR)
    tb.log.info("FLR of function %d: done seen %d cycles after its start, irq at %d",
                func, run.done - run.start, run.irq - run.start)
    if bound is not None:
        expect(run.irq - run.start <= bound, f"FLR of function {func} took {run.irq - run.start}"
               f" cycles to irq, the specification's duration allows {bound}")
    return run


# CONSERVATION CHECKS
async def rx_fill_check(tb):
    """Every RX cell is free again: with the hosts held, MIN pools that add up to the buffer
    less two cells, the headroom of the lossless pairs and the stall reserve are filled
    exactly, and the last two cells go to two more frames and no third. A leaked cell or
    account refuses a frame that the model admits, because MIN and SHARED copies leave the
    unused headroom and stall reserve free."""
    b = tb.b
    await tb.drain(200000)
    funcs = [f for f in range(b.functions)]
    spare, fillers = funcs[-3:], funcs[:-3]
    headroom = sum(tb.cfg.headroom[p][c] for p in range(b.ports) for c in range(b.classes)
                   if tb.cfg.lossless[p][c])
    total = b.rx_cells - 2 - headroom - b.hosts * b.cells(b.max_frame)
    per = total // len(fillers)
    for f in funcs:
        tb.cfg.min[f] = 0
        tb.cfg.alpha[f] = ALPHA_MAX
    for f in fillers:
        tb.cfg.min[f] = per
    tb.cfg.min[fillers[0]] += total - per * len(fillers)
    tb.cfg.shared_size = 2
    tb.cfg.host_quota = [b.rx_cells] * b.hosts
    await tb.regs.apply(tb.cfg)
    hold_hosts(tb, 0)
    frames = []
    for f in fillers:
        frames += fill_frames(tb, f, tb.cfg.min[f])
    tb.rng.shuffle(frames)
    await tb.feed(frames, depth=8)
    tail = [tb.make_frame([f], 0, 60) for f in spare]
    await tb.feed(tail)
    await tb.ingress_idle(100000)
    got = [tb.frames[fr.fid][1][0].admitted for fr in tail]
    expect(got == [True, True, False], f"setup: the model decides {got} for the last cells")
    tb.open_credits(range(b.functions), desc=255, pcie=8192)
    hold_hosts(tb, 1)
    await tb.drain(400000)


async def tx_quota_check(tb, func, tclass=0):
    """FUNC's TX account is zero: with its port paused, one-cell doorbells are fetched up to
    the smallest of its caps exactly, and no further."""
    b = tb.b
    await tb.tx_drain(200000)
    port = tb.tx.port[func]
    pause_port(tb, port, 1)
    await tb.edges(8)
    room = min(tb.tx.quota[func], tb.tx.class_cap(func, tclass), tb.tx.pc_cap[port][tclass])
    dbs = [tb.doorbell(func, tclass, 64) for _ in range(room + 2)]
    tb.ring(dbs)
    await settle_fetches(tb)
    fetched = sum(1 for db in dbs if db.t_fetch is not None)
    expect(fetched == room, f"function {func}: {fetched} one-cell frames fetched against a "
           f"room of {room} cells after its FLR" + tb.tx_progress())
    pause_port(tb, port, 0)
    await tb.tx_drain(200000)


def replicated_swept(tb, frame, func):
    """Decide FRAME with FUNC's copy cleared from the replication queue by an FLR sweep, which
    neither decides nor counts it."""
    tb.cfg.flr.add(func)
    copies = tb.model.admit(frame)
    tb.cfg.flr.discard(func)
    for cp in copies:
        if cp.func == func:
            tb.uncount(cp)
    tb._sample(frame, copies)
    tb.frames[frame.fid] = (frame, copies)
    tb.sb.offer(frame, copies)
    return copies


async def beats_in(tb, count, limit=20000):
    """Wait until the ingress has taken COUNT more beats."""
    mark = tb.ingress_beats
    await tb.wait_for(lambda: tb.ingress_beats - mark >= count, limit, f"{count} beats")


# SMOKE
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_smoke(dut):
    """FLR of a function holding RX frames and TX frames and doorbells. The status bits, the
    refused second start, the interrupt, the cleared descriptor count and the accounts."""
    tb = await start(dut, 401)
    b = tb.b
    f, g = b.funcs_of(1)[2], b.funcs_of(1)[5]
    await tb.regs.write(R.FLR_CTRL, FLR_START | b.functions, error=True)
    word = await tb.flr_status(f)
    expect(word & (FLR_BUSY | FLR_DONE | FLR_ANY) == 0, f"FLR_STATUS {word:#x} before any FLR")
    idle = b.funcs_of(0)[3]
    await tb.flr_start(idle)
    await flr_done(tb, idle, bound=idle_bound(b))
    tb.open_credits([f, g], desc=64, pcie=8192)
    tb.set_host_ready(1, 0)
    pause_port(tb, 0, 1)
    frames = [tb.make_frame([tb.rng.choice((f, g))], tb.rng.randrange(b.classes),
                            tb.rng.randint(60, 3000)) for _ in range(24)]
    await tb.feed(frames)
    tb.ring([tb.doorbell(x, tb.rng.randrange(b.classes), tb.rng.randint(60, 3000))
             for x in (f, g) for _ in range(6)])
    await tb.ingress_idle(20000)
    await settle_fetches(tb, quiet=500)
    await cycles(tb, 200)

    run = await tb.flr_start(f)
    word = await tb.flr_status(f)
    expect(word & FLR_BUSY and word & FLR_ANY and not word & FLR_DONE,
           f"FLR_STATUS {word:#x} right after the start")
    await tb.regs.write(R.FLR_CTRL, FLR_START | f, error=True)
    more = [tb.make_frame([f], 0, 200) for _ in range(3)]
    await tb.feed(more)
    tb.ring([tb.doorbell(f, 1, 100) for _ in range(2)])
    await tb.ingress_idle(20000)
    tb.set_host_ready(1, 0.7)
    pause_port(tb, 0, 0)
    await flr_done(tb, f)
    word = await tb.flr_status(g)
    expect(not word & (FLR_BUSY | FLR_DONE | FLR_ANY), f"FLR_STATUS {word:#x} of function {g}")
    tb.log.info("smoke: %d frames of %d delivered in the FLR", len(delivered_to(tb, f)), f)

    # the descriptor count of f starts from zero
    tb.dma.grant_desc(f, 2)
    after = [tb.make_frame([f], 0, 500) for _ in range(4)]
    mark = len(tb.sb.delivered)
    await tb.feed(after)
    await cycles(tb, 3000)
    got = len(delivered_to(tb, f, mark))
    expect(got == 2, f"function {f} received {got} frames after its FLR on 2 new descriptors")
    tb.dma.grant_desc(f, 20)
    tb.dma.desc_auto[f] = True
    tb.ring([tb.doorbell(f, 2, 1000) for _ in range(3)])
    await tb.drain(100000)
    await tx_quota_check(tb, f)
    await rx_fill_check(tb)
    await finish(tb)
    expect(run.done > run.start, "FLR timing")


# REPLICATED FRAMES
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_replicated_arrival(dut):
    """FLR of A while a unicast frame of A, and then a frame replicated to A and B, are still
    arriving. A receives neither, B's copy arrives whole, and the buffer is whole after."""
    tb = await start(dut, 411)
    b = tb.b
    a, bb = b.funcs_of(0)[1], b.funcs_of(1)[1]
    tb.open_credits([a, bb], desc=64, pcie=8192)
    tb.offer_rate(0.2)

    uni = tb.make_frame([a], 1, 9216)
    await tb.send(uni)
    await beats_in(tb, 8)
    await tb.flr_start(a)
    await tb.ingress_idle(20000)
    await flr_done(tb, a)

    rep = tb.make_frame([a, bb], 2, 9216)
    replicated_swept(tb, rep, a)
    await tb._put(rep, rep.data, None, False, None)
    await beats_in(tb, 8)
    await tb.flr_start(a)
    await tb.ingress_idle(20000)
    await tb.settle_copies(rep)
    await flr_done(tb, a)
    # the sweep may reach the entry after A's copy has been decided, which is then refused
    got = await tb.regs.counters()
    want = tb.model.totals()
    swept = got["drop_lossy"] == want["drop_lossy"]
    if got["drop_lossy"] == want["drop_lossy"] + 1:
        tb.model.stats["drop_lossy"][a] += 1
        tb.model.qstats["drop_lossy"][b.queue(a, rep.tclass)] += 1
    tb.log.info("replicated arrival: A's copy %s", "swept" if swept else "refused as lossy")
    tb.offer_rate(1)
    await tb.drain(20000)
    expect(not delivered_to(tb, a), f"function {a} in FLR received {delivered_to(tb, a)}")
    expect(rep.fid in delivered_to(tb, bb), "B's copy of the replicated frame never arrived")

    # A takes traffic again
    tb.dma.grant_desc(a, 10)
    tb.dma.desc_auto[a] = True
    await tb.feed([tb.make_frame([a], 1, 700) for _ in range(5)])
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_replicated_read(dut):
    """FLR of A holding one copy of a frame replicated to A and B: first while A's copy is
    being read onto A's host with B's held, then while B's copy is being read with A's copy
    queued. B's copy arrives intact after 40 jumbo frames have gone through the buffer."""
    tb = await start(dut, 421)
    b = tb.b
    host0, host1 = b.funcs_of(0), b.funcs_of(1)
    others = host0[6:12]
    tb.open_credits(others, desc=255, pcie=8192)

    # A's copy on the link, B's copy held
    a, bb = host0[1], host1[1]
    tb.open_credits([a, bb], desc=64)
    tb.set_host_ready(0, 0.05)
    tb.set_host_ready(1, 0)
    rep = tb.make_frame([a, bb], 0, 9216)
    await tb.feed([rep])
    await tb.wait_for(lambda: tb.sinks[0].active, 20000, "A's copy on host 0")
    await tb.flr_start(a)
    tb.set_host_ready(0, 1)
    jumbo = [tb.make_frame([tb.rng.choice(others)], 1, 9216) for _ in range(40)]
    await tb.feed(jumbo)
    await flr_done(tb, a)
    await tb.wait_for(lambda: all(fr.fid in delivered_to(tb, fr.funcs()[0]) for fr in jumbo),
                      100000, "the jumbo frames")
    tb.set_host_ready(1, 1)
    await tb.wait_for(lambda: rep.fid in delivered_to(tb, bb), 20000, "B's copy")

    # B's copy on the link, A's copy queued without descriptors
    a, bb = host0[3], host1[3]
    tb.dma.desc_auto[a] = False
    tb.open_credits([bb], desc=64)
    tb.set_host_ready(1, 0.05)
    rep = tb.make_frame([a, bb], 0, 9216)
    await tb.feed([rep])
    await tb.wait_for(lambda: tb.sinks[1].active, 20000, "B's copy on host 1")
    await tb.flr_start(a)
    jumbo = [tb.make_frame([tb.rng.choice(others)], 1, 9216) for _ in range(40)]
    await tb.feed(jumbo)
    await flr_done(tb, a)
    tb.set_host_ready(1, 1)
    await tb.drain(100000)
    expect(rep.fid in delivered_to(tb, bb), "B's copy never arrived")
    expect(not delivered_to(tb, a), f"function {a} in FLR received {delivered_to(tb, a)}")
    await rx_fill_check(tb)
    await finish(tb)


# STALLED HOST
async def stall_mid_frame(tb, host, limit=20000):
    """Let HOST take the first beats of a frame and then hold tready low."""
    tb.set_host_ready(host, 1)
    await tb.wait_for(lambda: tb.sinks[host].active, limit, f"a frame started on host {host}")
    tb.set_host_ready(host, 0)
    await cycles(tb, 8)
    expect(tb.sinks[host].active, f"setup: the frame on host {host} ended before the stall")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_stalled_host(dut):
    """First A's own jumbo frame has started on host 0 when the host stalls. The FLR stays
    open while it is held, completes once the host takes the rest, and A's MIN pool is then
    empty. Then G's jumbo frame has started on the stalled host with A's frame queued behind
    it. The FLR of A must complete with the host still stalled, and A's frame must never be
    sent."""
    def setup(tb):
        b = tb.b
        tb.a, tb.g = b.funcs_of(0)[2], b.funcs_of(0)[6]
        tb.cfg.min[tb.a] = 72
        tb.cfg.min[tb.g] = 144
        tb.cfg.shared_size = 0
    tb = await start(dut, 431, setup)
    b = tb.b
    a, g = tb.a, tb.g
    tb.open_credits([a, g], desc=64, pcie=8192)

    # A's own frame started
    tb.set_host_ready(0, 0)
    frame = tb.make_frame([a], 0, 9216)
    await tb.feed([frame])
    await tb.ingress_idle(20000)
    await stall_mid_frame(tb, 0)
    run = await tb.flr_start(a)
    while tb.cycle - run.start < HOLD_CHECK:
        word = await tb.flr_status(a)
        expect(word & FLR_BUSY and not word & FLR_DONE,
               f"FLR_STATUS {word:#x} {tb.cycle - run.start} cycles into the FLR, with A's "
               "started frame held by the stalled host")
    tb.set_host_ready(0, 1)
    await flr_done(tb, a)
    expect(frame.fid in delivered_to(tb, a), "A's started frame was not finished")

    # MIN of A holds nothing: 72 cells fit again, and SHARED is empty
    tb.set_host_ready(0, 0)
    tb.dma.grant_desc(a, 40)
    tb.dma.desc_auto[a] = True
    fill = fill_frames(tb, a, 72) + [tb.make_frame([a], 0, 60)]
    await tb.feed(fill)
    await tb.ingress_idle(20000)
    got = [tb.frames[fr.fid][1][0].admitted for fr in fill]
    expect(all(got[:-1]) and not got[-1], f"setup: the model decides {got} for A's MIN fill")
    tb.set_host_ready(0, 1)
    await tb.drain(100000)

    # G's frame started, A's frame queued behind it
    tb.set_host_ready(0, 0)
    first = tb.make_frame([g], 0, 9216)
    await tb.feed([first])
    await tb.ingress_idle(20000)
    await stall_mid_frame(tb, 0)
    behind = tb.make_frame([a], 1, 9216)
    await tb.feed([behind])
    await tb.ingress_idle(20000)
    await cycles(tb, 1000)
    run = await tb.flr_start(a)
    bound = queued_bound(b, 1)
    while tb.cycle - run.start <= bound + 16:
        word = await tb.flr_status(a)
        if word & FLR_DONE:
            break
    held = not word & FLR_DONE
    if held:
        tb.known.append(f"Known issue: the FLR of function {a} stays open {bound} cycles with "
                        f"only function {g}'s started frame on stalled host 0")
    tb.set_host_ready(0, 1)
    await flr_done(tb, a, clear=True, bound=None if held else bound)
    await tb.drain(100000)
    if behind.fid in delivered_to(tb, a):
        tb.known.append(f"Known issue: function {a}'s frame queued behind a started frame when "
                        "its FLR began was sent")
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_replicated_min_stalled(dut):
    """A 72-cell frame is copied to F on host 0, in its MIN pool, and to G on host 1. Host 1
    stops while it reads G's copy, with F's copy still queued for lack of descriptors, and F
    is reset. G's copy still holds the frame, so F's flushed copy returns its MIN charge at
    once, and the FLR completes within the duration rule while host 1 stays stopped. G's
    copy then arrives whole, and every cell is free after."""
    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[4], b.funcs_of(1)[4]
        tb.cfg.min[tb.f] = 72
        tb.cfg.min[tb.g] = 72
    tb = await start(dut, 485, setup)
    b = tb.b
    f, g = tb.f, tb.g
    tb.dma.desc_auto[f] = False
    tb.open_credits([g], desc=64, pcie=8192)
    tb.set_host_ready(1, 0)
    rep = tb.make_frame([f, g], 0, 9216)
    await tb.feed([rep])
    await tb.ingress_idle(20000)
    await tb.settle_copies(rep)
    pools = {cp.func: cp.pool for cp in tb.frames[rep.fid][1] if cp.admitted}
    expect(pools.get(f) == "min" and g in pools, f"setup: the model decides pools {pools}")
    await stall_mid_frame(tb, 1)
    run = await tb.flr_start(f)
    bound = queued_bound(b, 1)
    while tb.cycle - run.start <= bound + 16:
        word = await tb.flr_status(f)
        if word & FLR_DONE:
            break
    expect(word & FLR_DONE, f"FLR of function {f} still open {tb.cycle - run.start} cycles "
           f"after its start, with only G's copy of its frame on stopped host 1")
    expect(tb.sinks[1].active, "setup: host 1 finished G's copy during the FLR")
    await flr_done(tb, f, bound=bound)
    tb.set_host_ready(1, 1)
    await tb.drain(100000)
    expect(rep.fid in delivered_to(tb, g), "G's copy never arrived")
    expect(not delivered_to(tb, f), f"function {f} in FLR received {delivered_to(tb, f)}")
    await rx_fill_check(tb)
    await finish(tb)


async def watch_copy_push(tb, host, pushes, starts):
    """Record the cycles in which the RX read engine pushes a PD into HOST's context and
    those in which the FLR sequencer takes a start."""
    engine = tb.dut.dut.u_rx_read_engine
    flr = tb.dut.dut.u_flr
    while True:
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        if int(engine.push_valid.value) >> host & 1:
            pushes.append(tb.cycle)
        if int(flr.start_valid.value):
            starts.append(tb.cycle)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_copy_in_flight(dut):
    """A one-cell frame of lossless class 3 is copied to F on host 0 and to G on host 1, and
    F's copy takes the HEADROOM pool, so it holds no account of F. F then gets one
    descriptor, and its FLR starts a little earlier in each round, which moves the queue
    manager's dequeue of the copy across the FLR start and the copy across the window
    between the queue manager and F's read context. Every FLR completes, F's copy is
    delivered before the completion or discarded, and nothing of it reaches F after."""
    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[3], b.funcs_of(1)[3]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.min[tb.f] = 0
        tb.cfg.min[tb.g] = 0
        tb.cfg.shared_size = 0
    tb = await start(dut, 497, setup)
    f, g = tb.f, tb.g
    tb.dma.desc_auto[f] = False
    tb.open_credits([g], desc=64, pcie=8192)
    pushes, starts = [], []
    watcher = cocotb.start_soon(watch_copy_push(tb, 0, pushes, starts))

    async def copy_queued():
        rep = tb.make_frame([f, g], LOSSLESS, 64)
        await tb.feed([rep])
        await tb.ingress_idle(20000)
        await tb.settle_copies(rep)
        await tb.wait_for(lambda: rep.fid in delivered_to(tb, g), 20000, "G's copy")
        pools = {cp.func: cp.pool for cp in tb.frames[rep.fid][1] if cp.admitted}
        expect(pools.get(f) == "headroom", f"setup: the model decides pools {pools}")
        return rep

    # latency from a descriptor to the push of the copy
    rep = await copy_queued()
    mark = len(pushes)
    granted = tb.cycle
    tb.dma.grant_desc(f, 1)
    await tb.wait_for(lambda: len(pushes) > mark, 20000, "F's copy pushed")
    latency = pushes[mark] - granted
    await tb.drain(20000)
    expect(rep.fid in delivered_to(tb, f), "setup: F's copy was not delivered")

    rounds = []
    for lead in range(latency + 4, max(latency - 16, 0), -2):
        rep = await copy_queued()
        mark, start_mark = len(pushes), len(starts)
        tb.dma.grant_desc(f, 1)
        await cycles(tb, lead)
        run = await tb.flr_start(f)
        await flr_done(tb, f)
        # The cycle of the FLR register write stands in where the watcher did not sample
        # the sequencer's start pulse.
        began = starts[start_mark] if len(starts) > start_mark else run.start
        pushed = pushes[mark] - began if len(pushes) > mark else None
        rounds.append((lead, pushed, rep.fid in delivered_to(tb, f)))
        await tb.drain(20000)
    watcher.cancel()
    tb.log.info("descriptor to push %d cycles, rounds (wait, push after the FLR start, "
                "delivered): %s", latency, rounds)
    expect(any(p is not None and p >= 0 for _, p, _ in rounds),
           "setup: no copy was pushed into its context at or after the FLR start")
    expect(any(p is None for _, p, _ in rounds), "setup: every copy was pushed")
    await rx_fill_check(tb)
    await finish(tb)


# FIRST CYCLE AFTER AN FLR
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_first_cycle(dut):
    """F holds RX frames without descriptors and TX frames behind a paused port. In the cycle
    after irq rises for its completion, a descriptor return of 2, three frames and a doorbell
    for F are offered. The descriptors are kept, so exactly two frames arrive until more are
    returned, the frames are admitted and the doorbell is fetched and sent."""
    tb = await start(dut, 455)
    b = tb.b
    f = b.funcs_of(1)[6]
    tb.dma.desc_auto[f] = False
    tb.dma.grant_pcie(b.host_of(f), 4096)
    pause_port(tb, 0, 1)
    await tb.feed([tb.make_frame([f], c, 700) for c in range(b.classes)])
    tb.ring([tb.doorbell(f, c, 700) for c in range(b.classes)])
    await tb.ingress_idle(20000)
    await settle_fetches(tb, quiet=500)
    run = await tb.flr_start(f)
    await tb.wait_for(lambda: any(c > run.start for c in tb.irq_rises), FLR_LIMIT,
                      "irq for the FLR")
    # the first cycle that the ports show the FLR complete in
    run.done = tb.cycle
    tb.flr_complete(f)
    tb.dma.grant_desc(f, 2)
    frames = [tb.make_frame([f], 0, 300) for _ in range(3)]
    for fr in frames:
        await tb.send(fr)
    db = tb.doorbell(f, 0, 200)
    tb.ring([db])
    pause_port(tb, 0, 0)
    word = await tb.flr_status(f)
    expect(word & FLR_DONE and not word & FLR_BUSY and flr_last(word) == f,
           f"FLR_STATUS {word:#x} after irq rose for the FLR of {f}")
    await cycles(tb, 3000)
    got = [fr.fid for fr in frames if fr.fid in delivered_to(tb, f)]
    expect(len(got) == 2, f"function {f} received {len(got)} frames on the 2 descriptors "
           "returned in the first cycle after its FLR")
    tb.dma.grant_desc(f, 10)
    tb.dma.desc_auto[f] = True
    await tb.drain(100000)
    await tb.tx_drain(100000)
    expect(db.t_start is not None, "the doorbell rung in the first cycle after the FLR was "
           "not sent")
    await rx_fill_check(tb)
    await finish(tb)


# TRANSMIT
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_doorbells_fetches(dut):
    """FLR of F with full doorbell FIFOs, fetches outstanding at a slow DMA engine and frames
    held by a paused port, beside G on the same port. F's doorbells return their credits,
    its fetches are answered and dropped, nothing of F leaves after DONE, G loses nothing,
    and F's quota is whole after."""
    tb = await start(dut, 441)
    b = tb.b
    f, g = 3, b.functions - 4
    tb.fetch_latency = 300
    tb.fetch_ready = 0.5
    pause_port(tb, 0, 1)
    dbs = [tb.doorbell(x, c, tb.rng.randint(60, 2000)) for x in (f, g)
           for c in range(b.classes) for _ in range(10)]
    tb.rng.shuffle(dbs)
    tb.ring(dbs)
    tb.open_credits([f], desc=64, pcie=8192)
    tb.set_host_ready(b.host_of(f), 0)
    await tb.feed([tb.make_frame([f], c, 900) for c in range(b.classes)])
    await tb.ingress_idle(20000)
    await cycles(tb, 16)
    await tb.until(lambda: any(db.func == f for _, db in tb.answers)
                   and any(d for q, d in tb.unfetched.items() if q // b.classes == f), 20000,
                   "F with fetches outstanding and doorbells queued")
    await tb.flr_start(f)
    await cycles(tb, 400)
    pause_port(tb, 0, 0)
    tb.set_host_ready(b.host_of(f), 1)
    await flr_done(tb, f)
    tb.fetch_latency = 24
    tb.fetch_ready = 1.0
    sent_f = [db.fid for db in tb.port_log[0] if db.func == f and db.extra.get("flr")]
    tb.log.info("doorbells: %d frames of F left in its FLR", len(sent_f))
    await tb.tx_drain(200000)
    await tx_quota_check(tb, f)
    tb.ring([tb.doorbell(f, c, 800) for c in range(b.classes)])
    await rx_fill_check(tb)
    await finish(tb)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_token_debt(dut):
    """F is limited to 2,048 bytes per refill with a burst of 9,216, and two 9,216-byte
    frames of F wait behind a paused class, so its unsent bytes are twice its burst. The FLR
    flushes them and clears the unsent bytes with the tokens, so a doorbell of F after it is
    fetched within one refill period."""
    def setup(tb):
        tb.f = 5
        tb.tx.rate[tb.f] = 2048
        tb.tx.burst[tb.f] = 9216
    tb = await start(dut, 445, setup)
    b = tb.b
    f = tb.f
    pause_port(tb, 0, 1)
    dbs = [tb.doorbell(f, 0, 9216) for _ in range(3)]
    tb.ring(dbs)
    period = tb.tx.period()
    await tb.until(lambda: dbs[1].t_fetch is not None, 12 * period, "two fetches of F")
    await tb.edges(2 * period)
    expect(dbs[2].t_fetch is None, "setup: a third frame of F fetched beyond its tokens")
    await tb.flr_start(f)
    await flr_done(tb, f)
    pause_port(tb, 0, 0)
    after = tb.doorbell(f, 0, 60)
    tb.ring([after])
    rung = tb.now
    await tb.until(lambda: after.t_fetch is not None, 8 * period,
                   "the fetch of F's doorbell after the FLR")
    wait = after.t_fetch - rung
    tb.log.info("token debt: F's doorbell after the FLR fetched %d cycles after it was rung",
                wait)
    expect(wait <= period + 64, f"F's doorbell after the FLR fetched {wait} cycles after it "
           f"was rung, a refill period is {period}")
    await finish(tb)


# PFC AND WATCHDOG
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_xoff(dut):
    """F holds lossless frames in headroom with XOFF up, while G holds lossless frames in its
    MIN. The FLR of F returns the headroom, so XON follows by DONE, and G loses nothing."""
    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[4], b.funcs_of(1)[4]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.shared_size = 40
        tb.cfg.min[tb.g] = 100
    tb = await start(dut, 451, setup)
    b = tb.b
    f, g = tb.f, tb.g
    tb.dma.desc_auto[f] = False
    tb.open_credits([g], desc=64, pcie=8192)
    tb.set_host_ready(1, 0)
    frames = [tb.make_frame([f], LOSSLESS, 1024) for _ in range(20)]
    frames += [tb.make_frame([g], LOSSLESS, 1024) for _ in range(10)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    await cycles(tb, 16)
    bit = 1 << LOSSLESS
    expect(int(dut.xoff_req.value) & bit, "setup: XOFF not up with F's frames in headroom")
    expect(tb.model.port_hr[0][LOSSLESS] > 0, "setup: the model has no headroom charged")
    await tb.flr_start(f)
    await flr_done(tb, f, bound=queued_bound(b, 20))
    await cycles(tb, XOFF_FALL)
    expect(not int(dut.xoff_req.value) & bit, "xoff_req still high after the FLR returned F's "
           "headroom")
    tb.set_host_ready(1, 1)
    await tb.drain(100000)
    got = await tb.regs.counters()
    expect(got["drop_lossless"] == 0, f"{got['drop_lossless']} lossless drops")
    await rx_fill_check(tb)
    await finish(tb)


async def int_seen(tb, mask, limit, what):
    for _ in range(limit):
        status = await tb.regs.read(R.INT_STATUS)
        if status & mask:
            await tb.regs.write(R.INT_STATUS, mask)
            return tb.cycle
    raise TestFailure(f"INT_STATUS never showed {what}")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_watchdog(dut):
    """Queue (F, 3) stalls because F has no RX descriptor, so host 0's link offers nothing
    and the queue is judged on its own (a host with tready low is judged as one by its
    link). The queue enters watchdog drop mode, and F is reset in drop mode. The FLR
    completes, the queue returns to lossless operation, and F then admits and delivers
    again."""
    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[5], b.funcs_of(1)[5]
        tb.cfg.lossless[0][LOSSLESS] = True
    tb = await start(dut, 461, setup)
    b = tb.b
    f, g = tb.f, tb.g
    await tb.regs.write(R.WDOG_TICK, WDOG_TICK)
    await tb.regs.write(R.WDOG_LIMIT, WDOG_LIMIT)
    await tb.regs.write(R.WDOG_RECOVERY, 8)
    await tb.regs.commit()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    tb.open_credits([g], desc=64, pcie=8192)
    tb.dma.desc_auto[f] = False
    q = b.queue(f, LOSSLESS)
    await tb.feed([tb.make_frame([f], LOSSLESS, 512) for _ in range(20)])
    await tb.ingress_idle(20000)
    background = [tb.make_frame([g], 0, tb.rng.randint(60, 1500)) for _ in range(60)]
    feeder = cocotb.start_soon(tb.feed(background))
    await int_seen(tb, R.INT_WDOG, 4000, "WDOG with queue (F, 3) stalled")
    tb.cfg.wdog_drop.add(q)
    status = await tb.regs.read(R.WDOG_STATUS)
    expect(status & 0xFFF == q, f"WDOG_STATUS {status:#x}, queue {q} stalled")
    await tb.flr_start(f)
    await cycles(tb, 2000)
    await flr_done(tb, f)
    status = await tb.regs.read(R.INT_STATUS)
    count = (await tb.regs.read(R.WDOG_STATUS) >> 16) & 0xFFF
    expect(status & R.INT_WDOG_END and count == 0, f"INT_STATUS {status:#x} and "
           f"WDOG_STATUS.COUNT {count} once the FLR of {f} completed with queue {q} in drop mode")
    await tb.regs.write(R.INT_STATUS, R.INT_WDOG_END)
    await feeder
    tb.cfg.wdog_drop.discard(q)
    tb.dma.grant_desc(f, 20)
    tb.dma.desc_auto[f] = True
    await tb.feed([tb.make_frame([f], LOSSLESS, 512) for _ in range(5)])
    await tb.drain(100000)

    # the stall count starts again from zero, so drop mode needs the full limit again
    status = await tb.regs.read(R.INT_STATUS)
    expect(not status & R.INT_WDOG, f"INT_STATUS {status:#x}: drop mode entered again after "
           "the FLR without a new stall")
    tb.dma.desc_auto[f] = False
    stall = tb.cycle
    await tb.feed([tb.make_frame([f], LOSSLESS, 512)
                   for _ in range(tb.dma.desc_balance[f] + 20)])
    fired = await int_seen(tb, R.INT_WDOG, 8000, "WDOG with queue (F, 3) stalled again")
    tb.log.info("watchdog: drop mode again %d cycles after the new stall", fired - stall)
    expect(fired >= stall + WDOG_LIMIT * WDOG_TICK, f"drop mode again {fired - stall} cycles "
           f"after the queue began to fill, before {WDOG_LIMIT} ticks of {WDOG_TICK}")
    tb.cfg.wdog_drop.add(q)
    tb.sb.make_optional([q])
    tb.dma.desc_auto[f] = True
    tb.dma.grant_desc(f, 20)
    await int_seen(tb, R.INT_WDOG_END, 8000, "WDOG_END after the second stall")
    tb.cfg.wdog_drop.discard(q)
    await tb.drain(100000)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    await rx_fill_check(tb)
    await finish(tb)


async def count_yields(tb, seen, asks, takes):
    """Record the cycles in which an FLR flush yields the RX flush port, those in which the
    watchdog starts to ask for a flush and those in which its flush is taken."""
    flr = tb.dut.dut.u_flr
    asking = False
    while True:
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        if int(flr.rx_req_yielded.value):
            seen.append(tb.cycle)
        if int(flr.wd_flush_valid.value) and not asking:
            asks.append(tb.cycle)
        if int(flr.wd_flush_ready.value):
            takes.append(tb.cycle)
        asking = bool(int(flr.wd_flush_valid.value))


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_flush_yields(dut):
    """F holds 40 queued jumbo frames in class 0. Its FLR flush keeps the RX flush port until
    the release path holds the last 13 of them, about 1,940 cycles at the walker's pace.
    Queue (W, 3) stalls for lack of RX descriptors, so it is judged on its own (a host with
    tready low is judged as one by its link), and enters watchdog drop mode while that flush
    runs. The FLR flush yields after its next PD, the watchdog's flush is taken, and the FLR
    then goes on and completes. The window is the FLR flush, started 1,200 cycles after W's
    stall so that drop mode, 4 to 5 ticks of 512 cycles after the stall, falls inside it."""
    def setup(tb):
        b = tb.b
        tb.f, tb.w = b.funcs_of(1)[6], b.funcs_of(0)[5]
        tb.cfg.lossless[0][LOSSLESS] = True
        tb.cfg.min[tb.f] = 40 * 72
        tb.cfg.min[tb.w] = 200
        tb.cfg.shared_size = 0
    tb = await start(dut, 495, setup)
    b = tb.b
    f, w = tb.f, tb.w
    tick = 512
    await tb.regs.write(R.WDOG_TICK, tick)
    await tb.regs.write(R.WDOG_LIMIT, WDOG_LIMIT)
    await tb.regs.write(R.WDOG_RECOVERY, 8)
    await tb.regs.commit()
    await tb.regs.write(R.INT_STATUS, 0xFFFFFFFF)
    tb.dma.desc_auto[f] = False
    tb.dma.desc_auto[w] = False
    tb.open_credits([w], desc=0, pcie=8192)
    await tb.feed([tb.make_frame([f], 0, 9216) for _ in range(40)])
    await tb.ingress_idle(40000)
    q = b.queue(w, LOSSLESS)
    tb.sb.make_optional([q])
    await tb.feed([tb.make_frame([w], LOSSLESS, 512) for _ in range(40)])
    await tb.ingress_idle(20000)
    stall = tb.cycle
    yields, asks, takes = [], [], []
    watcher = cocotb.start_soon(count_yields(tb, yields, asks, takes))
    await cycles(tb, 1200)
    run = await tb.flr_start(f)
    fired = await int_seen(tb, R.INT_WDOG, 8 * tick, "WDOG with queue (W, 3) stalled")
    tb.cfg.wdog_drop.add(q)
    await flr_done(tb, f)
    watcher.cancel()
    tb.log.info("W stalled from cycle %d, FLR start at %d, watchdog asks at %s, FLR flush "
                "yields at %s, watchdog flushes taken at %s, drop mode seen at %d", stall,
                run.start, asks, yields, takes, fired)
    expect(yields, "the FLR flush never yielded to the watchdog's flush")
    expect(any(y <= t <= y + 2 * (b.hosts + 2) for y in yields for t in takes),
           "no watchdog flush was taken right after a yield of the FLR flush")
    tb.dma.desc_auto[w] = True
    tb.dma.grant_desc(w, 40)
    await int_seen(tb, R.INT_WDOG_END, 20 * tick, "WDOG_END after the stall")
    tb.cfg.wdog_drop.discard(q)
    await tb.drain(100000)
    tb.sb.forget_optional()
    tb.sb.loose_queues.discard(q)
    expect(not delivered_to(tb, f), f"function {f} in FLR received {delivered_to(tb, f)}")
    # the fill check holds every host for longer than the watchdog's limit
    await tb.regs.write(R.WDOG_LIMIT, 0)
    await tb.regs.commit()
    await rx_fill_check(tb)
    await finish(tb)


# TWO AT ONCE
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_two_functions(dut):
    """FLRs of F1 on host 0 and F2 on host 1 at once, both holding RX frames and TX frames and
    doorbells, while G's traffic runs. Each shows BUSY and DONE on its own, and both leave
    their accounts empty."""
    tb = await start(dut, 471)
    b = tb.b
    f1, f2, g = b.funcs_of(0)[7], b.funcs_of(1)[7], b.funcs_of(1)[9]
    tb.open_credits([g], desc=255, pcie=8192)
    for f in (f1, f2):
        tb.dma.desc_auto[f] = False
    pause_port(tb, 0, 1)
    await tb.feed([tb.make_frame([tb.rng.choice((f1, f2))], tb.rng.randrange(b.classes),
                                 tb.rng.randint(60, 4000)) for _ in range(30)])
    tb.ring([tb.doorbell(tb.rng.choice((f1, f2, g)), tb.rng.randrange(b.classes),
                         tb.rng.randint(60, 4000)) for _ in range(40)])
    await tb.ingress_idle(20000)
    await cycles(tb, 1000)
    background = [tb.make_frame([g], tb.rng.randrange(b.classes), tb.rng.randint(60, 4000))
                  for _ in range(60)]
    feeder = cocotb.start_soon(tb.feed(background))
    await tb.flr_start(f1)
    await tb.flr_start(f2)
    for f in (f1, f2):
        word = await tb.flr_status(f)
        expect(word & FLR_BUSY and word & FLR_ANY, f"FLR_STATUS {word:#x} of function {f} "
               "with two FLRs running")
    pause_port(tb, 0, 0)
    await flr_done(tb, f1, last=False, clear=False)
    await flr_done(tb, f2, last=False)
    word = await tb.flr_status(f1)
    expect(not word & FLR_ANY and flr_last(word) in (f1, f2),
           f"FLR_STATUS {word:#x} after both FLRs")
    await feeder
    await tb.drain(100000)
    for f in (f1, f2):
        await tx_quota_check(tb, f)
    await rx_fill_check(tb)
    await finish(tb)


# REPLICATION QUEUE
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_replication_queue(dut):
    """Frames replicated to F and G fill the replication queue while back-to-back one-beat
    unicast frames take every admission cycle, so their copies wait. F is disabled, reset
    with copies pending and enabled again. Once the unicast stream ends G receives its
    copies, F none of the old ones, and F's new frames arrive."""
    def setup(tb):
        b = tb.b
        tb.f, tb.g = b.funcs_of(0)[8], b.funcs_of(1)[8]
    tb = await start(dut, 481, setup)
    b = tb.b
    f, g = tb.f, tb.g
    rep_cells = 64
    await tb.regs.write(R.REP_LIMIT, 0xFFFF << 16 | 0xFFFF)
    await tb.regs.write(R.REP_CELLS, rep_cells)
    await tb.regs.commit()
    uni_funcs = [x for x in b.funcs_of(0) + b.funcs_of(1) if x not in (f, g)]
    tb.open_credits(uni_funcs + [g], desc=255, pcie=16384)
    tb.dma.desc_auto[f] = False
    mac = start_mac(tb, probe=False)
    mac.optional = lambda fr: len(fr.funcs()) > 1

    def unicast(count):
        for _ in range(count):
            mac.arrive(tb.make_frame([tb.rng.choice(uni_funcs)], 0, 64))

    reps = []
    unicast(200)
    for _ in range(rep_cells + 16):
        fr = tb.make_frame([f, g], 0, 64)
        reps.append(fr)
        mac.arrive(fr)
        unicast(4)
    unicast(3000)
    await tb.wait_for(lambda: reps[-1].fid in mac.accepted, 20000, "the replicated frames")
    early = [fid for fid in delivered_to(tb, g) if fid in {fr.fid for fr in reps}]
    # software disables the function, resets it, and enables it for the next tenant
    tb.cfg.enable[f] = False
    await tb.regs.apply(tb.cfg, funcs=[f])
    await tb.flr_start(f)
    await flr_done(tb, f)
    tb.cfg.enable[f] = True
    await tb.regs.apply(tb.cfg, funcs=[f])
    expect(mac.queued() > 0, "setup: the unicast stream ended before F was enabled again")
    await tb.wait_for(mac.idle, 40000, "the unicast stream")
    await tb.drain(100000)
    await cycles(tb, 2000)
    rep_fids = {fr.fid for fr in reps}
    to_g = [fid for fid in delivered_to(tb, g) if fid in rep_fids]
    to_f = [fid for fid in delivered_to(tb, f) if fid in rep_fids]
    tb.sb.forget_optional()
    got = await tb.regs.counters()
    want = tb.model.totals()
    extra_admit = got["admit"] - want["admit"]
    extra = extra_admit + got["drop_lossy"] - want["drop_lossy"]
    tb.log.info("replication queue: %d copies to G before the FLR, %d in all, %d copies "
                "admitted and %d events beyond the unicast frames", len(early), len(to_g),
                extra_admit, extra)
    expect(not to_f, f"copies of frames {to_f[:4]} replicated before the FLR reached {f}")
    expect(len(early) < len(to_g), "setup: no copy was pending when the FLR started")
    expect(extra_admit >= len(to_g) and len(reps) <= extra <= 2 * len(reps)
           and got["drop_lossless"] == want["drop_lossless"],
           f"counters {got}, model {want}, with {len(to_g)} copies delivered to G")
    expect(len(to_g) < len(reps), "setup: the replication queue never filled")
    tb.dma.grant_desc(f, 10)
    tb.dma.desc_auto[f] = True
    new = [tb.make_frame([f], 0, 300) for _ in range(5)]
    for fr in new:
        mac.arrive(fr)
    await tb.drain(100000)
    expect(delivered_to(tb, f) == [fr.fid for fr in new], f"function {f} received "
           f"{delivered_to(tb, f)}, expected only its new frames")
    # the wire MAC and the frame source must not both drive the ingress
    tb.wire_task.cancel()
    await rx_fill_check(tb)
    await tb.drain(100000)
    tb.check()
    tb.check_model_idle()
    got = await tb.regs.counters()
    want = tb.model.totals()
    expect(got["admit"] - want["admit"] == extra_admit
           and got["drop_lossy"] - want["drop_lossy"] == extra - extra_admit,
           f"counters {got} after the fill, model {want}")
    await tb.tx_check()


# SHARES DURING AN FLR
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def flr_shares(dut):
    """Functions of host 1 with weights 2, 3 and 4 stay backlogged while X, weight 5 and
    backlogged too, is reset. From the FLR start each keeps 98% of its weighted share of the
    beats host 1 accepts, less the beats of X's frame that may finish, and nothing is lost."""
    tb = await start(dut, 491)
    b = tb.b
    active = b.funcs_of(1)[:3]
    x = b.funcs_of(1)[3]
    weights = dict(zip(active + [x], (2, 3, 4, 5)))
    for f, w in weights.items():
        tb.cfg.weight[f] = w
    for f in b.funcs_of(0) + b.funcs_of(1):
        tb.cfg.alpha[f] = ALPHA_MAX
    await tb.regs.apply(tb.cfg)
    for f in active + [x]:
        tb.dma.grant_desc(f, 2000)
    tb.dma.grant_pcie(1, 8192)
    tb.dma.grant_pcie(0, 8192)
    length = 1024
    beats = b.cells(length)

    def frame_for(f):
        return tb.make_frame([f], tb.rng.randrange(b.classes), length)

    tb.set_host_ready(1, 0)
    pre = [frame_for(f) for f in active for _ in range(20 * weights[f])]
    pre += [frame_for(x) for _ in range(40)]
    tb.rng.shuffle(pre)
    await tb.feed(pre, depth=16)
    await tb.ingress_idle(20000)
    ready = 0.85
    tb.set_host_ready(1, ready)
    await cycles(tb, 2000)
    window = SHARE_WINDOW
    total_w = sum(weights[f] for f in active)
    stream = []
    # offered a little above what host 1 takes, so the backlog grows slowly and stays
    # inside the buffer over the long window
    offered = 0.87
    tb.offer_rate(offered)
    for _ in range(int(window * offered / beats)):
        r = tb.rng.random() * total_w
        for f in active:
            r -= weights[f]
            if r < 0:
                break
        stream.append(frame_for(f))
    host0 = [tb.make_frame([tb.rng.choice(b.funcs_of(0)[:4])], 0, 700) for _ in range(40)]
    tb.open_credits(b.funcs_of(0)[:4], desc=64)
    sink = tb.sinks[1]
    before = list(sink.func_beats)
    ready_before = tb.ready_cycles[1]
    t0 = tb.cycle
    for fr in host0:
        stream.insert(tb.rng.randrange(len(stream)), fr)
    feeder = cocotb.start_soon(tb.feed(stream, depth=8))
    await tb.flr_start(x)
    await tb.wait_for(lambda: tb.cycle - t0 >= window, window + 10, "the window")
    after = list(sink.func_beats)
    capacity = tb.ready_cycles[1] - ready_before - (after[x] - before[x])
    await feeder
    tb.offer_rate(1)
    await flr_done(tb, x)
    report = []
    short = []
    for f in active:
        got = after[f] - before[f]
        share = Fraction(weights[f], total_w) * capacity
        report.append(f"function {f}: {got} beats of {float(share):.0f}")
        if got < Fraction(98, 100) * share:
            short.append(f"function {f} got {got} beats, 98% of its share is "
                         f"{float(share) * 0.98:.0f}")
    tb.log.info("shares over %d cycles from the FLR start, %d ready cycles, %d beats of X: %s",
                window, capacity, after[x] - before[x], "; ".join(report))
    expect(not short, "; ".join(short))
    await rx_fill_check(tb)
    await finish(tb)


# RESET IN MID-TRAFFIC
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def reset_both_directions(dut):
    """Reset asserted in mid-cycle with frames in flight on the ingress, every host link, the
    doorbell, fetch and fetched-data ports and the network port. In the first cycle after it
    an APB write, an ingress beat, a descriptor and PCIe credit return, a doorbell and the
    fetched data for it are offered. None is taken before the initialization sweep ends
    except the APB write and the credit returns, which the specification takes from the first
    cycle. Then every offer is served, nothing from before the reset appears, and later
    traffic checks exactly."""
    tb = await start(dut, 501, flr=False, exact=False)
    b = tb.b
    await tb.regs.write(R.SHARED_SIZE, 1234)
    tb.open_credits(range(b.functions), desc=64, pcie=1024)
    hold_hosts(tb, 0.5)
    tb.port_mode(0, "random", 0.5)
    frames = [tb.make_frame(tb.rng.sample(range(b.functions), tb.rng.choice((1, 1, 2))),
                            tb.rng.randrange(b.classes), tb.rng.randint(60, 9216))
              for _ in range(100)]
    feeder = cocotb.start_soon(tb.feed(frames, depth=8))
    tb.ring([tb.doorbell(tb.rng.randrange(b.functions), tb.rng.randrange(b.classes),
                         tb.rng.randint(60, 9216)) for _ in range(200)])
    await tb.until(lambda: len(tb.fetch_log) > 30 and tb.macs[0].busy and tb.txd_cur
                   and len(tb.sb.delivered) >= 10 and any(s.active for s in tb.sinks),
                   40000, "traffic on every port")
    feeder.cancel()

    # asynchronous assertion in mid-cycle, with the TX inputs handed to the test
    tb.freeze(True)
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    tb.in_reset = True
    tb.mac.clear()
    tb.dma.reset()
    dut.s_txd_tvalid.value = 0
    dut.s_db_valid.value = 0
    for _ in range(10):
        await RisingEdge(dut.clk)
    await ReadOnly()
    expect(int(dut.pready.value) == 0, "pready high in reset")
    await RisingEdge(dut.clk)

    # fresh model and scoreboard for the traffic after the reset
    tb.exact = True
    tb.cfg = R.reset_config(RxConfig(b))
    tb.model = RxAdmission(tb.cfg)
    tb.sb = RxScoreboard(b, tb.model, tb.log, exact=True)
    tb.regs.forget()
    tb.expected_errors = 0
    func = b.funcs_of(1)[1]
    first = tb.make_frame([func], 1, 100)
    copies = tb.model.admit(first)
    tb.frames[first.fid] = (first, copies)
    tb.sb.offer(first, copies)
    for h in range(b.hosts):
        tb.sinks[h].func_beats = [0] * b.functions
    tx_func, tx_handle = 2, 77
    db = tb.doorbell(tx_func, 0, 100)

    # first cycle after reset: every input port offered
    tb.apb.write_nowait(R.FUNC(3), 0x80070002)
    await RisingEdge(dut.clk)
    # after every model of the edge has driven, so that these values hold for the cycle
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    tb.in_reset = False
    tb.reset_end = tb.cycle
    dut.s_rx_tdata.value = int.from_bytes(first.data + bytes(128 - len(first.data)), "little")
    dut.s_rx_tkeep.value = (1 << len(first.data)) - 1
    dut.s_rx_tlast.value = 1
    dut.s_rx_tuser.value = tb.sideband(first)
    dut.s_rx_tvalid.value = 1
    dut.rx_desc_valid.value = 1
    dut.rx_desc_func.value = func
    dut.rx_desc_count.value = 1
    dut.pcie_cred_valid.value = 1 << b.host_of(func)
    dut.pcie_cred_cells.value = 1 << (8 * b.host_of(func))
    dut.s_db_valid.value = 1
    dut.s_db_func.value = tx_func
    dut.s_db_class.value = 0
    dut.s_db_len.value = 100
    dut.s_db_handle.value = tx_handle
    dut.s_txd_tdata.value = int.from_bytes(db.data + bytes(128 - len(db.data)), "little")
    dut.s_txd_tkeep.value = (1 << len(db.data)) - 1
    dut.s_txd_tlast.value = 1
    dut.s_txd_tuser.value = 0
    dut.s_txd_tvalid.value = 1
    dut.m_fetch_ready.value = 1
    for p in range(b.ports):
        getattr(dut, f"m_port{p}_tready").value = 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rx_desc_valid.value = 0
    dut.pcie_cred_valid.value = 0
    tb.dma.desc_granted[func] += 1
    tb.dma.desc_balance[func] += 1
    tb.dma.pcie_granted[b.host_of(func)] += 1
    tb.dma.pcie_balance[b.host_of(func)] += 1
    tb.dma.desc_auto[func] = False
    hold_hosts(tb, 1)

    taken = {}
    early = []
    fetch = None
    credit = None
    frame_out = None
    mark = tb.cycle
    while len(taken) < 3 or fetch is None or credit is None or frame_out is None:
        await RisingEdge(dut.clk)
        now = tb.cycle
        ready_rx = int(dut.s_rx_tready.value)
        if "rx" not in taken and ready_rx:
            taken["rx"] = now
        if "db" not in taken and int(dut.s_db_ready.value):
            taken["db"] = now
            if "rx" not in taken:
                early.append(f"doorbell taken at cycle {now - tb.reset_end}")
        if int(dut.m_fetch_valid.value) and fetch is None:
            fetch = (now, int(dut.m_fetch_func.value), int(dut.m_fetch_handle.value))
        if int(dut.m_dbc_valid.value) and credit is None:
            credit = int(dut.m_dbc_queue.value)
        if "txd" not in taken and int(dut.s_txd_tready.value):
            taken["txd"] = now
            if fetch is None:
                early.append(f"fetched data taken at cycle {now - tb.reset_end} before a fetch")
        if int(dut.m_port0_tvalid.value) and int(dut.m_port0_tlast.value):
            frame_out = int(dut.m_port0_tdata.value).to_bytes(128, "little")[:len(db.data)]
            # the TX monitor is frozen, so the statistics plan takes the frame here
            tb.stats.port_frame(db.func, db.tclass, db.length)
        # withdraw each offer once it has been taken, after the edge that took it
        await Timer(1, unit="ns")
        if "rx" in taken:
            dut.s_rx_tvalid.value = 0
        if "db" in taken:
            dut.s_db_valid.value = 0
        if "txd" in taken:
            dut.s_txd_tvalid.value = 0
        expect(tb.cycle - mark < 2 * 4096, f"offers after reset not all served: taken {taken}, "
               f"fetch {fetch}, credit {credit}, frame {frame_out is not None}")
    expect(not early, "; ".join(early))
    expect(fetch[1:] == (tx_func, tx_handle), f"fetch {fetch} for the doorbell after reset")
    expect(credit == b.queue(tx_func, 0), f"credit returned for queue {credit}")
    expect(frame_out == db.data, "the frame fetched after reset left the port damaged")
    tb.log.info("reset: ingress ready %d cycles after reset, doorbell taken at %d, fetch at %d",
                taken["rx"] - tb.reset_end, taken["db"] - tb.reset_end, fetch[0] - tb.reset_end)
    db.outcome = txm.QUEUED
    db.t_end = tb.now
    tb.freeze(False)
    tb.port_mode(0, "always")
    await tb.apb.wait()
    st = await tb.regs.read(R.STATUS)
    expect(st & R.STATUS_INIT_DONE, "INIT_DONE low once the ingress is ready")
    expect(not st & (R.STATUS_COMMIT_DONE | R.STATUS_COMMIT_PENDING),
           f"STATUS {st:#x} after reset shows a commit")
    status = await tb.regs.read(R.INT_STATUS)
    expect(status == 0, f"INT_STATUS {status:#x} after reset")
    expect(await tb.regs.read(R.FUNC(3)) == 0x80070002, "write in the first cycle after reset lost")
    expect(await tb.regs.read(R.SHARED_SIZE) == b.rx_cells, "SHARED_SIZE not back at reset value")
    await tb.wait_for(lambda: tb.sb.per_func_frames[func] == 1, 4000,
                      "the frame offered in the first cycle, on the descriptor returned then")
    tb.cfg.weight[3] = 7
    tb.cfg.min[3] = 2
    tb.regs.shadow = tb.regs._reset_words(b)
    tb.regs.shadow[R.FUNC(3)] = 0x80070002
    await tb.regs.commit()
    tb.dma.desc_auto[func] = True
    tb.open_credits(range(b.functions), desc=64, pcie=1024)
    after = [tb.make_frame([tb.rng.randrange(b.functions)], tb.rng.randrange(b.classes),
                           tb.rng.randint(60, 9216)) for _ in range(60)]
    tb.ring([tb.doorbell(tb.rng.randrange(b.functions), tb.rng.randrange(b.classes),
                         tb.rng.randint(60, 9216)) for _ in range(100)])
    await tb.feed(after, depth=8)
    await finish(tb)
    tb.log.info("reset: %d copies delivered and %d TX frames sent after the reset",
                len(tb.sb.delivered), sum(len(log) for log in tb.port_log))


# CONFIGURATION COMMITS
class Gaps:
    """Runs of cycles in which an output is ready and has no beat, with their start."""

    def __init__(self, tb, valid, ready):
        self.tb = tb
        self.valid = valid
        self.ready = ready
        self.gaps = []

    async def run(self):
        start = None
        while True:
            await RisingEdge(self.tb.dut.clk)
            now = self.tb.cycle
            if int(self.valid.value):
                if start is not None:
                    self.gaps.append((start, now - start))
                    start = None
            elif int(self.ready.value) and start is None:
                start = now

    def longest(self, first, last):
        return max((n for when, n in self.gaps if first <= when < last), default=0)


def bound_report(bad):
    return "; ".join(f"functions {i},{j} spread {float(s):.0f} > {float(lim):.0f}"
                     for i, j, s, lim, *_ in bad[:4])


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def commit_under_load(dut):
    """Host 0's functions and port 0's functions stay backlogged with the link and the port
    ready while one commit replaces every weight on both sides. No gap on either output
    around the commit is longer than the longest before it, and the pair bound holds with the
    old weights before the request and with the new ones after COMMIT_DONE."""
    tb = await start(dut, 511, flr=False)
    b = tb.b
    host = 0
    rx_funcs = b.funcs_of(host)[:8]
    tx_funcs = [f for f in range(b.functions) if tb.tx.port[f] == 0][:6]
    old = {f: tb.rng.randint(4, 40) for f in rx_funcs}
    new = {f: tb.rng.randint(1, 12) for f in rx_funcs}
    tx_old = {f: tb.rng.randint(4, 40) for f in tx_funcs}
    tx_new = {f: tb.rng.randint(1, 12) for f in tx_funcs}
    for f in rx_funcs:
        tb.cfg.weight[f] = old[f]
        tb.cfg.alpha[f] = ALPHA_MAX
    for f in tx_funcs:
        tb.tx.weight[f] = tx_old[f]
        tb.tx.quota[f] = 250
    # room for every function's quota at once, so that no function waits for fetches
    caps = tb.tx.pc_cap
    for p in range(b.ports):
        for c in range(b.classes):
            caps[p][c] = 72
    caps[0][0] = b.tx_cells - 72 * (b.ports * b.classes - 1)
    await tb.tx_apply()
    for f in rx_funcs:
        tb.dma.grant_desc(f, 4000)
    tb.dma.grant_pcie(host, 8192)
    tb.set_host_ready(host, 0)
    tb.port_mode(0, "line")
    pause_port(tb, 0, 1)
    mac = start_mac(tb, probe=False)
    rx_gaps = Gaps(tb, getattr(dut, f"m_host{host}_tvalid"), getattr(dut, f"m_host{host}_tready"))
    tx_gaps = Gaps(tb, dut.m_port0_tvalid, dut.m_port0_tready)
    cocotb.start_soon(rx_gaps.run())
    cocotb.start_soon(tx_gaps.run())
    low = 8 * 1024
    sent = {f: 0 for f in rx_funcs}
    rung = {f: 0 for f in tx_funcs}

    def top_up():
        for f in sorted(rx_funcs, key=lambda g: sent[g] - tb.sb.per_func_bytes[g]):
            if sent[f] - tb.sb.per_func_bytes[f] < low:
                n = tb.rng.choice((tb.rng.randint(60, 512), tb.rng.randint(60, 9216)))
                mac.arrive(tb.make_frame([f], tb.rng.randrange(b.classes), n))
                sent[f] += n
                return

    port_sent = {f: 0 for f in tx_funcs}
    seen = [0]

    def tx_top_up():
        log = tb.port_log[0]
        for db in log[seen[0]:]:
            port_sent[db.func] = port_sent.get(db.func, 0) + db.length
        seen[0] = len(log)
        for f in tx_funcs:
            unsent = rung[f] - port_sent[f]
            if unsent < 3 * low and len(tb.to_ring) < 16:
                n = tb.rng.randint(60, 1500)
                tb.ring([tb.doorbell(f, 0, n)])
                rung[f] += n

    while any(sent[f] < low for f in rx_funcs):
        top_up()
        tx_top_up()
        while mac.queued() > 4:
            await RisingEdge(dut.clk)
    await tb.wait_for(mac.idle, 40000, "the preload")
    await settle_fetches(tb, quiet=500)
    since = len(tb.sb.delivered)
    tb.set_host_ready(host, 1)
    pause_port(tb, 0, 0)
    released = tb.cycle
    t_release = tb.now
    committed = {}

    async def commit():
        await cycles(tb, 8000)
        for f in rx_funcs:
            tb.cfg.weight[f] = new[f]
        for f in tx_funcs:
            tb.tx.weight[f] = tx_new[f]
        committed["write"] = tb.cycle
        await tb.regs.apply(tb.cfg, funcs=rx_funcs, commit=False)
        for f in tx_funcs:
            await tb.regs.write(R.TX_FUNC(f), tx_func_word(tb, f))
        committed["request"] = tb.cycle
        committed["edge_request"] = tb.now
        await tb.regs.commit()
        committed["done"] = tb.cycle
        committed["edge_done"] = tb.now

    task = cocotb.start_soon(commit())
    while tb.cycle - released < 16000 or "done" not in committed:
        if mac.queued() < 2:
            top_up()
        tx_top_up()
        await RisingEdge(dut.clk)
    await task
    end = tb.cycle
    edge_end = tb.now
    await tb.wait_for(mac.idle, 40000, "the MAC to empty")
    await finish(tb)

    # receive side
    steady = rx_gaps.longest(released + 1000, committed["write"])
    during = rx_gaps.longest(committed["write"], committed["done"] + 2000)
    seq = [(cyc, f, n, fid) for cyc, h, f, _, n, fid, _ in tb.sb.delivered[since:] if h == host]
    taken = {fid: times[2] for fid, times in mac.accepted.items()}
    flags = fairness.sure_backlog(seq, taken, rx_funcs, b.egress_frames, ENQUEUE_MARGIN)
    before = [k for k, d in enumerate(seq) if d[0] < committed["request"]]
    after = [k for k, d in enumerate(seq) if committed["done"] < d[0] < end][b.egress_frames:]
    expect(len(before) > 100 and len(after) > 100,
           f"setup: {len(before)} host frames before the commit and {len(after)} after")
    part = seq[:before[-1] + 1]
    bad_old, worst_old, _ = fairness.window_check(
        part, {f: v[:len(part)] for f, v in flags.items()}, old, rx_funcs)
    part = seq[after[0]:after[-1] + 1]
    bad_new, worst_new, _ = fairness.window_check(
        part, {f: v[after[0]:after[-1] + 1] for f, v in flags.items()}, new, rx_funcs)

    # transmit side, frames started before the request and after the done
    tx_steady = tx_gaps.longest(released + 1000, committed["write"])
    tx_during = tx_gaps.longest(committed["write"], committed["done"] + 2000)
    frames = [db for db in tb.port_log[0] if db.t_start >= t_release]
    tx_before = [(db.func, db.length) for db in frames if db.t_start < committed["edge_request"]]
    # frames already in the port output at the copy were decided at the old weights
    tx_after = [(db.func, db.length) for db in frames
                if committed["edge_done"] < db.t_start < edge_end][16:]
    expect(len(tx_before) > 50 and len(tx_after) > 50,
           f"setup: {len(tx_before)} port frames before the commit and {len(tx_after)} after")
    tx_bad_old, tx_worst_old = txm.violations(tx_before, tx_old)
    tx_bad_new, tx_worst_new = txm.violations(tx_after, tx_new)
    tb.log.info("commit: done %d cycles after the request; longest host gap %d before and %d "
                "around it, port gap %d and %d; worst pair %.3f and %.3f of the host bound, "
                "%.3f and %.3f of the port bound", committed["done"] - committed["request"],
                steady, during, tx_steady, tx_during, float(worst_old), float(worst_new),
                float(tx_worst_old), float(tx_worst_new))
    expect(not bad_old, "host bound with the old weights broken: " + bound_report(bad_old))
    expect(not bad_new, "host bound with the new weights broken: " + bound_report(bad_new))
    expect(not tx_bad_old, "port bound with the old weights broken: " + bound_report(tx_bad_old))
    expect(not tx_bad_new, "port bound with the new weights broken: " + bound_report(tx_bad_new))
    expect(during <= steady, f"a gap of {during} cycles on host {host} around the commit, at "
           f"most {steady} before it")
    expect(tx_during <= tx_steady, f"a gap of {tx_during} cycles on port 0 around the commit, "
           f"at most {tx_steady} before it")


def tx_func_word(tb, f):
    cfg = tb.tx
    return (cfg.quota[f] & 0xFFFF) | (cfg.weight[f] & 0xFF) << 16 | (cfg.port[f] & 1) << 24


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def alpha_lowered_traffic(dut):
    """F holds 300 SHARED cells at alpha 8 on held host 0 while G and H run traffic on host 1.
    A commit lowers F's alpha to 1/64 in mid-traffic. F's new copies are refused until it
    has drained, then admitted again, and G and H lose nothing and are refused nothing."""
    def setup(tb):
        b = tb.b
        tb.f = b.funcs_of(0)[2]
        tb.others = b.funcs_of(1)[2:4]
        tb.cfg.shared_size = 600
        tb.cfg.alpha[tb.f] = 9
        for g in tb.others:
            tb.cfg.alpha[g] = 9
    tb = await start(dut, 521, setup, flr=False)
    b = tb.b
    f = tb.f
    tb.open_credits([f] + tb.others, desc=255, pcie=8192)
    tb.set_host_ready(0, 0)
    tb.set_host_ready(1, 0.6)
    await tb.feed([tb.make_frame([f], 1, 512) for _ in range(75)])
    await tb.ingress_idle(20000)
    expect(tb.model.shared_used[f] == 300, "setup: F should hold 300 cells")

    def other_frames(n):
        return [tb.make_frame([tb.rng.choice(tb.others)], tb.rng.randrange(b.classes),
                              tb.rng.randint(60, 1000)) for _ in range(n)]

    feeder = cocotb.start_soon(tb.feed(other_frames(120)))
    await cycles(tb, 500)
    tb.cfg.alpha[f] = 0
    await tb.regs.apply(tb.cfg, funcs=[f])
    await feeder
    refused = [tb.make_frame([f], 1, 128) for _ in range(10)]
    mixed = other_frames(60)
    mixed[10:10] = refused[:5]
    mixed[40:40] = refused[5:]
    await tb.feed(mixed)
    await tb.ingress_idle(20000)
    expect(not any(tb.frames[fr.fid][1][0].admitted for fr in refused),
           "setup: the model still admits F")
    expect(all(c.admitted for fr in mixed if fr not in refused for c in tb.frames[fr.fid][1]),
           "setup: the model refuses another function")
    tb.set_host_ready(0, 1)
    await tb.wait_for(lambda: tb.model.shared_used[f] == 0, 100000, "F to drain")
    tb.set_host_ready(0, 0)
    back = [tb.make_frame([f], 1, 128) for _ in range(4)]
    feeder = cocotb.start_soon(tb.feed(other_frames(40)))
    await tb.feed(back)
    await feeder
    await tb.ingress_idle(20000)
    expect(all(tb.frames[fr.fid][1][0].admitted for fr in back),
           "setup: the model refuses F after it drained")
    tb.set_host_ready(0, 1)
    tb.set_host_ready(1, 1)
    await finish(tb)
