"""Top-level receive tests, run through test_top.py."""

import os
import sys
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import RxAdmission, RxConfig, fairness  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import Tb, TestFailure  # noqa: E402
from hum_rate import BEATS_129, INGRESS_LAG, RATE_64, RATE_JUMBO, start_mac, wire_run  # noqa: E402
from hum_scoreboard import RxScoreboard  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "large")


def expect(cond, text):
    if not cond:
        raise TestFailure(text)


COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif" / "coverage"


async def finish(tb, limit, counters=True):
    await tb.drain(limit)
    cover.export(COVERAGE / f"{BUILD}_seed{tb.seed}.yml")
    tb.check()
    if tb.exact:
        tb.check_model_idle()
        if counters:
            await tb.check_counters()
            return
    await tb.check_stats()


def lengths(rng, mix):
    kind = rng.random()
    if mix == "jumbo":
        if kind < 0.4:
            return rng.randint(60, 128)
        if kind < 0.7:
            return rng.randint(129, 1518)
        return rng.randint(1519, 9216)
    return rng.randint(60, 9216)


# SMOKE
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def smoke(dut):
    tb = Tb(dut, BUILD, seed=1)
    await tb.start()
    expect(await tb.regs.read(R.ID) == R.ID_VALUE, "ID register")
    b = tb.b
    funcs = [b.funcs_of(h)[(h * 5) % b.funcs_per_host] for h in range(b.hosts)]
    funcs[-1] = b.pf_of(b.hosts - 1)
    tb.open_credits(funcs)
    sizes = [60, 129, 1500, 9216]
    for h, f in enumerate(funcs):
        await tb.send(tb.make_frame([f], h % b.classes, sizes[h % 4]))
    await finish(tb, 4000)
    expect(len(tb.sb.delivered) == b.hosts, f"{len(tb.sb.delivered)} frames delivered")


# THROUGHPUT
async def wire_throughput(dut, seed, count, length):
    """COUNT frames of LENGTH bytes from both ports at wire rate over every queue."""
    tb = Tb(dut, BUILD, seed=seed)
    await tb.start()
    b = tb.b
    tb.open_credits(range(b.functions), desc=255, pcie=2048)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 100, "credit pulses to go out")
    start_mac(tb, probe=False)

    def pick():
        return tb.rng.randrange(b.functions), tb.rng.randrange(b.classes)

    run = await wire_run(tb, list(range(b.hosts)), count, length, pick)
    tb.log.info("%d-byte frames: %s", length, run.text())
    await finish(tb, 20000)
    drops = sum(tb.model.totals()[k] for k in ("drop_lossy", "drop_lossless"))
    expect(drops == 0, f"model refused {drops} copies, so the test setup is wrong")
    expect(run.worst_lag <= INGRESS_LAG,
           f"{length}-byte frames: the ingress fell {run.worst_lag} cycles behind the wire")
    return run


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def throughput_64(dut):
    run = await wire_throughput(dut, 11, 3000, 64)
    expect(run.offered >= RATE_64, f"setup: offered {float(run.offered):.5f} frames per cycle")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def throughput_129(dut):
    run = await wire_throughput(dut, 12, 1500, 129)
    expect(run.offered * 2 >= BEATS_129,
           f"setup: offered {float(run.offered * 2):.4f} beats per cycle")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def throughput_jumbo(dut):
    run = await wire_throughput(dut, 13, 120, 9216)
    expect(run.offered >= RATE_JUMBO,
           f"setup: offered {float(run.offered):.6f} frames per cycle")


# FAIRNESS
async def fairness_run(dut, seed, cells_per_weight, sizes, ready, pcie, pcie_delay):
    tb = Tb(dut, BUILD, seed=seed)
    b = tb.b
    host = min(2, b.hosts - 1)
    base = b.funcs_of(host)
    funcs = [base[0], base[7], base[b.funcs_per_host // 3], base[b.funcs_per_host - 2],
             b.pf_of(host)]
    weights = dict(zip(funcs, (3, 5, 7, 11, 19)))
    for f, w in weights.items():
        tb.cfg.weight[f] = w
        tb.cfg.alpha[f] = 9
    await tb.start()
    for f in funcs:
        tb.dma.grant_desc(f, 1000)
    tb.dma.pcie_delay = pcie_delay
    tb.set_host_ready(host, ready)
    last = {}
    frames = []
    for f in funcs:
        budget = cells_per_weight * weights[f]
        while budget > 0:
            length = tb.rng.choice(sizes)
            frames.append(tb.make_frame([f], tb.rng.randrange(b.classes), length))
            budget -= b.cells(length)
    tb.rng.shuffle(frames)
    for fr in frames:
        last[fr.funcs()[0]] = fr.fid
    await tb.feed(frames, depth=16)
    await tb.ingress_idle(40 * len(frames) + 10000)
    expect(not tb.sb.delivered, "a frame left before the host had PCIe credit")
    tb.dma.grant_pcie(host, pcie)
    total_cells = sum(b.cells(fr.length) for fr in frames)
    await finish(tb, int(total_cells / ready * 4) + 20000)
    seq = tb.sb.sequence(host)
    window = fairness.backlogged_prefix(seq, funcs, last)
    worst = fairness.worst_ratio(window, weights, funcs)
    tb.log.info("fairness: %d frames in the backlogged window, worst pair at %.3f of the bound",
                len(window), float(worst))
    bad = fairness.violations(window, weights, funcs)
    served = {f: sum(n for g, n, _ in window if g == f) for f in funcs}
    total = sum(served.values())
    shares = ", ".join(f"{f} (w {weights[f]}): {served[f]} bytes, {served[f] / total:.3f} of the "
                       f"window against {weights[f] / sum(weights.values()):.3f}" for f in funcs)
    tb.log.info("fairness service: %s", shares)
    expect(not bad, "fairness bound broken: " + "; ".join(
        f"functions {i},{j} spread {float(s):.0f} > {float(lim):.0f}" for i, j, s, lim in bad[:4])
        + f". Window of {len(window)} frames: {shares}")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def fairness_mixed(dut):
    await fairness_run(dut, 21, 300, (60, 64, 129, 1500, 4000, 9216), 0.7, 4096, 16)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def fairness_pcie_limited(dut):
    await fairness_run(dut, 22, 150, (64, 9216), 1.0, 120, 300)


# ISOLATION
@cocotb.test(timeout_time=300, timeout_unit="ms")
async def isolation(dut):
    """Host 0 stalled by withheld PCIe credit, and one function of host 1 without
    descriptors. Every other function of host 1 keeps 98% of its weighted share of the
    beats host 1 accepts."""
    tb = Tb(dut, BUILD, seed=31)
    b = tb.b
    stalled = b.funcs_of(0)[:4]
    active = b.funcs_of(1)[:3]
    starved = b.funcs_of(1)[5]
    weights = dict(zip(active + [starved], (2, 3, 4, 5)))
    tb.cfg.host_quota[0] = 600
    for f in b.funcs_of(0) + b.funcs_of(1):
        tb.cfg.alpha[f] = 9
    for f, w in weights.items():
        tb.cfg.weight[f] = w
    await tb.start()
    for f in active:
        tb.dma.grant_desc(f, 2000)
    for f in stalled:
        tb.dma.grant_desc(f, 2000)
    tb.dma.desc_auto[starved] = False
    tb.dma.grant_pcie(1, 4096)
    length = 1024
    beats = b.cells(length)

    def frame_for(f):
        return tb.make_frame([f], tb.rng.randrange(b.classes), length)

    # preload a backlog on host 1
    tb.set_host_ready(1, 0)
    pre = [frame_for(f) for f in active for _ in range(20 * weights[f])]
    pre += [frame_for(starved) for _ in range(10)]
    tb.rng.shuffle(pre)
    await tb.feed(pre, depth=16)
    await tb.ingress_idle(20000)

    # steady load above what host 1 takes, a tenth of it for the stalled host
    ready = 0.85
    tb.set_host_ready(1, ready)
    window = 20000
    total_w = sum(weights[f] for f in active)
    stream = []
    for _ in range(int(window * 0.97 / beats)):
        pick = tb.rng.random()
        if pick < 0.1:
            stream.append(frame_for(tb.rng.choice(stalled)))
        elif pick < 0.12:
            stream.append(frame_for(starved))
        else:
            r = tb.rng.random() * total_w
            for f in active:
                r -= weights[f]
                if r < 0:
                    break
            stream.append(frame_for(f))
    sink = tb.sinks[1]
    before = list(sink.func_beats)
    ready_before = tb.ready_cycles[1]
    t0 = tb.cycle
    feeder = cocotb.start_soon(tb.feed(stream, depth=8))
    await tb.wait_for(lambda: tb.cycle - t0 >= window, window + 10, "the window")
    after = list(sink.func_beats)
    capacity = tb.ready_cycles[1] - ready_before
    await feeder
    report = []
    short = []
    for f in active:
        got = after[f] - before[f]
        share = Fraction(weights[f], total_w) * capacity
        report.append(f"function {f}: {got} beats of {float(share):.0f}")
        if got < Fraction(98, 100) * share:
            short.append(f"function {f} got {got} beats, 98% of its share is {float(share) * 0.98:.0f}")
    tb.log.info("isolation over %d cycles, %d ready cycles: %s", window, capacity, "; ".join(report))
    expect(after[starved] == 0, f"function {starved} without descriptors sent {after[starved]} beats")
    expect(not short, "; ".join(short))
    expect(all(after[f] == 0 for f in stalled), "the stalled host sent frames")
    # the starved function drains once it gets descriptors and the stalled host once it gets credit
    tb.dma.grant_desc(starved, 200)
    tb.dma.desc_auto[starved] = True
    tb.dma.grant_pcie(0, 4096)
    await finish(tb, 200000)


# REPLICATION
@cocotb.test(timeout_time=100, timeout_unit="ms")
async def replication(dut):
    tb = Tb(dut, BUILD, seed=41)
    b = tb.b
    await tb.start()
    tb.open_credits(range(b.functions), desc=64, pcie=1024)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0.8)
    frames = []
    for _ in range(400):
        if tb.rng.random() < 0.6:
            funcs = [tb.rng.randrange(b.functions)]
        elif tb.rng.random() < 0.5:
            host = tb.rng.randrange(b.hosts)
            funcs = tb.rng.sample(b.funcs_of(host), tb.rng.randint(2, 5))
        else:
            funcs = tb.rng.sample(range(b.functions), tb.rng.randint(2, 8))
        frames.append(tb.make_frame(funcs, tb.rng.randrange(b.classes), lengths(tb.rng, "jumbo")))
    frames.append(tb.make_frame(list(range(b.functions)), 0, 200))  # every function
    await tb.feed(frames, depth=8)
    await finish(tb, 200000)
    copies = sum(len(fr.funcs()) for fr in frames)
    expect(len(tb.sb.delivered) == copies, f"{len(tb.sb.delivered)} copies of {copies} delivered")


# ADMISSION (hosts held by tready while the accounts fill, so every decision is exact)
async def admission_start(dut, seed, setup):
    tb = Tb(dut, BUILD, seed=seed)
    setup(tb.cfg, tb.b)
    await tb.start()
    tb.open_credits(range(tb.b.functions), desc=255, pcie=4096)
    for h in range(tb.b.hosts):
        tb.set_host_ready(h, 0)
    return tb


async def release_hosts(tb, limit=100000):
    for h in range(tb.b.hosts):
        tb.set_host_ready(h, 0.9)
    await tb.drain(limit)
    for h in range(tb.b.hosts):
        tb.set_host_ready(h, 0)


def event(cp):
    """Counter and mark of the model's decision for one copy."""
    if cp.admitted:
        return "admit", int(cp.ecn)
    return ("drop_lossless" if cp.lossless else "drop_lossy"), 0


async def quiet(tb, cycles):
    """Wait until no frame has reached a host for CYCLES cycles."""
    seen = len(tb.sb.delivered)
    still = 0
    while still < cycles:
        await RisingEdge(tb.dut.clk)
        still = still + 1 if len(tb.sb.delivered) == seen else 0
        seen = len(tb.sb.delivered)


def count_admitted(copies_list):
    return sum(c.admitted for copies in copies_list for c in copies)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_min(dut):
    def setup(cfg, b):
        cfg.shared_size = 200
        cfg.min[1] = 50
        cfg.min[2] = 0
        cfg.min[b.funcs_per_host + 3] = 100
    tb = await admission_start(dut, 51, setup)
    b = tb.b
    funcs = [1, 2, b.funcs_per_host + 3]
    frames = [tb.make_frame([tb.rng.choice(funcs)], 0, 128 * tb.rng.randint(1, 8) - tb.rng.randint(0, 60))
              for _ in range(150)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    pools = [c.pool for fr in frames for c in tb.frames[fr.fid][1]]
    expect("min" in pools and "shared" in pools and None in pools,
           "stimulus did not reach MIN, SHARED and refusal")
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def admission_alpha(dut):
    def setup(cfg, b):
        cfg.shared_size = 600
        for code in range(10):
            cfg.alpha[b.funcs_per_host + code] = code
    tb = await admission_start(dut, 52, setup)
    b = tb.b
    for code in range(10):
        f = b.funcs_per_host + code
        refused = 0
        frames = []
        while refused < 3:
            fr = tb.make_frame([f], code % b.classes, tb.rng.choice((60, 128, 256, 512)))
            copies = await tb.send(fr)
            frames.append(fr)
            refused = refused + 1 if not copies[0].admitted else 0
        await tb.ingress_idle(20000)
        tb.log.info("alpha code %d: %d of %d frames admitted", code,
                    count_admitted(tb.frames[fr.fid][1] for fr in frames), len(frames))
        await release_hosts(tb)
    # every code at once
    frames = [tb.make_frame([b.funcs_per_host + tb.rng.randrange(10)], 0, tb.rng.choice((60, 300, 1000)))
              for _ in range(300)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_alpha_lowered(dut):
    def setup(cfg, b):
        cfg.shared_size = 600
        cfg.alpha[4] = 9
        cfg.alpha[5] = 6
    tb = await admission_start(dut, 53, setup)
    fill = [tb.make_frame([4], 1, 512) for _ in range(75)]
    await tb.feed(fill)
    await tb.ingress_idle(20000)
    expect(tb.model.shared_used[4] == 300, "setup: function 4 should hold 300 cells")
    tb.cfg.alpha[4] = 0
    await tb.regs.apply(tb.cfg)
    more = [tb.make_frame([tb.rng.choice((4, 5))], 1, 128) for _ in range(40)]
    await tb.feed(more)
    await tb.ingress_idle(20000)
    expect(not any(c.admitted for fr in more for c in tb.frames[fr.fid][1] if c.func == 4),
           "setup: the model still admits function 4")
    await release_hosts(tb)
    after = [tb.make_frame([4], 1, 128) for _ in range(20)]
    await tb.feed(after)
    await tb.ingress_idle(20000)
    expect(0 < count_admitted(tb.frames[fr.fid][1] for fr in after) < 20,
           "setup: alpha 1/64 should admit a few cells once the pool is empty")
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_host_quota(dut):
    def setup(cfg, b):
        cfg.shared_size = 3000
        cfg.host_quota[0] = 100
        cfg.min[2] = 20
        for f in range(b.functions):
            cfg.alpha[f] = 9
    tb = await admission_start(dut, 54, setup)
    b = tb.b
    funcs = [1, 2, 3, b.funcs_per_host + 1, b.funcs_per_host + 2]
    frames = [tb.make_frame([tb.rng.choice(funcs)], 2 % b.classes, tb.rng.choice((60, 256, 700)))
              for _ in range(200)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    expect(tb.model.host_used[0] <= 120 and tb.model.totals()["drop_lossy"] > 0,
           "setup: host 0 quota not reached")
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_ecn(dut):
    def setup(cfg, b):
        cfg.shared_size = 2000
        cfg.ecn_enable[1] = True
        cfg.ecn_thr[1] = 10
        cfg.ecn_enable[2] = True
        cfg.ecn_thr[2] = 0
        cfg.lossless[0][2] = True
        cfg.headroom[0][2] = 100
        cfg.ecn_enable[3] = True
        cfg.ecn_thr[3] = 3
    tb = await admission_start(dut, 55, setup)
    frames = [tb.make_frame([tb.rng.choice((6, 7))], tb.rng.choice((0, 1, 2, 3)),
                            tb.rng.choice((60, 200, 600))) for _ in range(120)]
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    expect(tb.model.totals()["mark"] > 0, "setup: nothing marked")
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_headroom(dut):
    def setup(cfg, b):
        cfg.shared_size = 50
        cfg.lossless[0][3] = True
        cfg.headroom[0][3] = 40
    tb = await admission_start(dut, 56, setup)
    b = tb.b
    frames = []
    for k in range(60):
        if k % 6 == 5:
            funcs = tb.rng.sample(range(b.functions), 4)
        else:
            funcs = [tb.rng.choice((1, 2, b.funcs_per_host + 1))]
        frames.append(tb.make_frame(funcs, tb.rng.choice((0, 3, 3)), tb.rng.choice((60, 300, 1000))))
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    t = tb.model.totals()
    expect(t["drop_lossless"] > 0 and t["drop_lossy"] > 0,
           "setup: expected lossy and lossless drops")
    expect(any(c.pool == "headroom" and len(tb.frames[fr.fid][1]) > 1 for fr in frames
               for c in tb.frames[fr.fid][1]), "setup: no replicated frame in headroom")
    await release_hosts(tb)
    await finish(tb, 20000)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def admission_credit_hold(dut):
    """Every admission rule at once, with the hosts held by PCIe credit instead of tready,
    so that no frame is dequeued while the accounts fill."""
    tb = Tb(dut, BUILD, seed=57)
    b = tb.b
    cfg = tb.cfg
    cfg.shared_size = 400
    cfg.host_quota[0] = 150
    cfg.min[1] = 20
    cfg.min[b.funcs_per_host + 3] = 30
    funcs = [1, b.funcs_per_host + 3]
    for code in range(10):
        for f in (2 + code, b.funcs_per_host + 5 + code):
            cfg.alpha[f] = code
            funcs.append(f)
    cfg.ecn_enable[1] = True
    cfg.ecn_thr[1] = 8
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 60
    # Replicated lossless copies take the pair's replicated share, REP_CELLS over the pairs
    # in cells and in PDs, so a share of 16 is filled by a few frames and a copy waits.
    cfg.rep_cells = b.ports * b.classes * 16
    await tb.start()
    await tb.regs.write(R.REP_CELLS, cfg.rep_cells)
    await tb.regs.commit()
    for f in range(b.functions):
        tb.dma.grant_desc(f, 255)
    frames = []
    for _ in range(300):
        if tb.rng.random() < 0.15:
            dest = tb.rng.sample(funcs, tb.rng.randint(2, 4))
        else:
            dest = [tb.rng.choice(funcs)]
        frames.append(tb.make_frame(dest, tb.rng.randrange(b.classes), tb.rng.randint(60, 1000)))
    await tb.feed(frames)
    await tb.ingress_idle(20000)
    t = tb.model.totals()
    expect(t["mark"] and t["drop_lossy"] and t["drop_lossless"], f"setup: model totals {t}")
    got = await tb.regs.counters()
    want = dict(t, error=tb.expected_errors)
    expect(got == want, f"counters with the hosts held {got}, model {want}")

    # A lossless replicated copy that no pool took waits at the head with every later
    # replicated frame behind it. Those copies are decided while the hosts read, so each
    # lossy one may be admitted or refused, and every lossless one must be admitted.
    timed = tb.sb.make_timed()
    expect(any(cp.reason == "wait" for cp in timed), "setup: no replicated copy waits")
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 4096)
    await tb.wait_for(lambda: not tb.model.rep_queue, 50000, "the waiting replicated copies")
    await tb.drain(50000)
    await quiet(tb, 4000)
    events = [event(cp) for cp in timed]
    tb.sb.forget_optional()
    cover.export(COVERAGE / f"{BUILD}_seed{tb.seed}.yml")
    tb.check()
    tb.check_model_idle()
    lost = [(cp.fid, cp.func) for cp in timed if cp.lossless and not cp.seen]
    expect(not lost, f"lossless replicated copies lost after waiting at the head: {lost[:6]}")
    want = tb.model.totals()
    for cp, (key, mark) in zip(timed, events):
        want[key] -= 1
        want["mark"] += int(cp.seen_ecn) - mark
        want["admit" if cp.seen else "drop_lossy"] += 1
    want["error"] = tb.expected_errors
    got = await tb.regs.counters()
    expect(got == want, f"counters after the drain {got}, expected {want} with "
           f"{sum(cp.seen for cp in timed)} of {len(timed)} waiting copies delivered")
    await tb.check_stats()


# ERRORS
FAULTS = ("error", "long", "unterminated", "short", "length", "keep", "keep_last")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def errors(dut):
    tb = Tb(dut, BUILD, seed=61)
    b = tb.b
    await tb.start()
    tb.open_credits(range(b.functions), desc=255, pcie=4096)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0.8)
    frames = []
    faults = []
    for k in range(240):
        funcs = tb.rng.sample(range(b.functions), tb.rng.choice((1, 1, 3)))
        length = tb.rng.randint(257, 3000)
        fault = tb.rng.choice(FAULTS) if k % 3 == 1 else None
        fr = tb.make_frame(funcs, tb.rng.randrange(b.classes), length)
        if k % 3 == 2 and k % 9 == 2:
            kind = tb.rng.choice(("bitmap", "class", "port", "short_len", "long_len"))
            if kind == "bitmap":
                fr.bitmap = 0
            elif kind == "class" and b.classes < 8:
                fr.tclass = tb.rng.randint(b.classes, 7)
            elif kind == "port" and b.ports < 2:
                fr.port = 1
            elif kind == "short_len":
                fr.length = 59
                fr.data = fr.data[:59]
            elif kind == "long_len":
                fr.length = 9217
                fr.data = fr.data + tb.rng.randbytes(9217 - len(fr.data))
        frames.append(fr)
        faults.append(fault)
    await tb.feed(frames, faults=faults)
    await finish(tb, 100000)
    got = await tb.regs.counters()
    tb.log.info("errors: %d ingress errors counted", got["error"])

    # buffer still whole after faults: fill it exactly with hosts held. The cell reserve
    # test keeps the stall reserve out of SHARED, so SHARED ends there and its limit, not
    # the free cells, refuses the last frame. The held links have read cells ahead, which
    # are free but which the model counts until their frames end.
    tb.cfg.shared_size = b.rx_cells - b.hosts * b.cells(b.max_frame)
    for f in range(b.functions):
        tb.cfg.alpha[f] = 9
    await tb.regs.apply(tb.cfg)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0)
    fill = []
    left = tb.cfg.shared_size - 2
    while left > 0:
        n = min(left, tb.rng.randint(1, 72))
        func = tb.rng.choice([f for f in range(b.functions) if f not in (5, 6)])
        fill.append(tb.make_frame([func], 0, max(60, 128 * n - tb.rng.randint(0, 100))))
        left -= n
    await tb.feed(fill)
    await tb.feed([tb.make_frame([3], 0, 60)], faults=["unterminated"])
    tail = [tb.make_frame([5], 0, 256), tb.make_frame([6], 0, 60)]
    await tb.feed(tail)
    await tb.ingress_idle(100000)
    expect(tb.frames[tail[0].fid][1][0].admitted, "setup: the model refuses the last two cells")
    await release_hosts(tb, 200000)
    await finish(tb, 20000)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def credit_overflow(dut):
    tb = Tb(dut, BUILD, seed=62)
    b = tb.b
    await tb.start()
    status = await tb.regs.read(R.INT_STATUS)
    expect(status == R.INT_COMMIT, f"INT_STATUS {status:#x} after reset and one commit")
    await tb.regs.write(R.INT_STATUS, R.INT_COMMIT)
    f = b.funcs_of(1)[2]
    tb.dma.grant_desc(f, 65535 + 300)
    tb.dma.grant_pcie(1, 70000)
    tb.dma.grant_pcie(0, 256)
    await tb.wait_for(tb.dma.idle, 2000, "credit pulses to go out")
    for _ in range(8):
        await RisingEdge(dut.clk)
    status = await tb.regs.read(R.INT_STATUS)
    expect(status & R.INT_DESC_OVF, f"DESC_OVF not set, INT_STATUS {status:#x}")
    expect(status & R.PCIE_OVF(1), f"PCIE_OVF[1] not set, INT_STATUS {status:#x}")
    expect(not status & R.PCIE_OVF(0), f"PCIE_OVF[0] set, INT_STATUS {status:#x}")
    st = await tb.regs.read(R.STATUS)
    expect(st & (1 << 8) and st & (1 << 13), f"STATUS {st:#x} lacks the overflow copies")
    await tb.regs.write(R.INT_STATUS, status)
    left = await tb.regs.read(R.INT_STATUS)
    expect(left == 0, f"INT_STATUS {left:#x} after writing {status:#x} to clear it")
    # saturated counts still work
    frames = [tb.make_frame([f], 0, 1000) for _ in range(20)]
    await tb.feed(frames)
    await finish(tb, 20000)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def credit_return_range(dut):
    """Descriptor returns of 255 naming every value from FUNCTIONS to 511, one pulse per
    cycle right after the initialization sweep, with 260, 511, 472 and 261 (93, 155, 350
    and 511 in the small build) first. They are ignored, so one 64-byte frame to every
    function stays undelivered with every host ready and holding PCIe credit. Each frame
    is delivered once its function gets one descriptor."""
    tb = Tb(dut, BUILD, seed=63)
    b = tb.b
    await tb.start()
    first = [260, 511, 472, 261] if b.functions == 260 else [93, 155, 350, 511]
    beyond = first + [v for v in range(b.functions, 512) if v not in first]
    for value in beyond:
        tb.dma.grant_desc(value, 255)
    for h in range(b.hosts):
        tb.dma.grant_pcie(h, 4096)
    await tb.wait_for(tb.dma.idle, 4000, "the credit pulses to go out")

    # no function holds a descriptor
    frames = [tb.make_frame([f], f % b.classes, 64) for f in range(b.functions)]
    await tb.feed(frames, depth=16)
    await tb.ingress_idle(20000)
    await quiet(tb, 4000)
    got = sorted(f for _, _, f, _, _, _, _ in tb.sb.delivered)
    expect(not got, f"{len(got)} frames delivered after descriptor returns for functions "
           f"{b.functions} to 511 only, to functions {got}")

    # one descriptor each carries every frame
    for f in range(b.functions):
        tb.dma.grant_desc(f, 1)
    await finish(tb, 40000)
    expect(len(tb.sb.delivered) == b.functions, f"{len(tb.sb.delivered)} of "
           f"{b.functions} frames delivered with one descriptor per function")


# RESET
@cocotb.test(timeout_time=100, timeout_unit="ms")
async def reset_mid_traffic(dut):
    tb = Tb(dut, BUILD, seed=71, exact=False)
    b = tb.b
    await tb.start()
    await tb.regs.write(R.SHARED_SIZE, 1234)
    tb.open_credits(range(b.functions), desc=64, pcie=1024)
    for h in range(b.hosts):
        tb.set_host_ready(h, 0.5)
    frames = [tb.make_frame(tb.rng.sample(range(b.functions), tb.rng.choice((1, 1, 2))),
                            tb.rng.randrange(b.classes), lengths(tb.rng, "jumbo")) for _ in range(150)]
    feeder = cocotb.start_soon(tb.feed(frames, depth=8))
    await tb.wait_for(lambda: len(tb.sb.delivered) >= 10, 30000, "traffic before the reset")
    for _ in range(tb.rng.randint(0, 40)):
        await RisingEdge(dut.clk)
    feeder.cancel()
    pre_reset = len(tb.sb.delivered)

    # asynchronous assertion in mid-cycle
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    tb.in_reset = True
    tb.mac.clear()
    tb.dma.reset()
    for _ in range(10):
        await RisingEdge(dut.clk)
    await ReadOnly()
    expect(int(dut.pready.value) == 0, "pready high in reset")
    await RisingEdge(dut.clk)

    # fresh model and scoreboard for the traffic after reset
    tb.exact = True
    tb.cfg = R.reset_config(RxConfig(b))
    tb.model = RxAdmission(tb.cfg)
    tb.sb = RxScoreboard(b, tb.model, tb.log, exact=True)
    tb.regs.forget()
    tb.dma.reset()
    tb.expected_errors = 0
    first = tb.make_frame([b.funcs_of(1)[1]], 1, 100)
    copies = tb.model.admit(first)
    tb.frames[first.fid] = (first, copies)
    tb.sb.offer(first, copies)
    for h in range(b.hosts):
        tb.sinks[h].func_beats = [0] * b.functions

    # first cycle after reset: a beat on the ingress and an APB access
    tb.apb.write_nowait(R.FUNC(3), 0x80070002)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    tb.in_reset = False
    tb.reset_end = tb.cycle
    dut.s_rx_tdata.value = int.from_bytes(first.data + bytes(128 - len(first.data)), "little")
    dut.s_rx_tkeep.value = (1 << len(first.data)) - 1
    dut.s_rx_tlast.value = 1
    dut.s_rx_tuser.value = tb.sideband(first)
    dut.s_rx_tvalid.value = 1
    release = tb.cycle
    ready_at = None
    for _ in range(4096):
        await RisingEdge(dut.clk)
        if int(dut.s_rx_tready.value):
            ready_at = tb.cycle
            break
    expect(ready_at is not None, "s_rx_tready still low 4,096 cycles after reset")
    dut.s_rx_tvalid.value = 0
    tb.log.info("reset: ingress ready %d cycles after reset", ready_at - release)
    await tb.apb.wait()
    st = await tb.regs.read(R.STATUS)
    expect(st & R.STATUS_INIT_DONE, "INIT_DONE low once ingress is ready")
    expect(await tb.regs.read(R.FUNC(3)) == 0x80070002, "write in the first cycle after reset lost")
    expect(await tb.regs.read(R.SHARED_SIZE) == b.rx_cells, "SHARED_SIZE not back at reset value")
    tb.cfg.weight[3] = 7
    tb.cfg.min[3] = 2
    tb.regs.shadow = tb.regs._reset_words(b)
    tb.regs.shadow[R.FUNC(3)] = 0x80070002
    await tb.regs.commit()
    tb.open_credits(range(b.functions), desc=64, pcie=1024)
    after = [tb.make_frame([tb.rng.randrange(b.functions)], tb.rng.randrange(b.classes),
                           lengths(tb.rng, "jumbo")) for _ in range(60)]
    await tb.feed(after, depth=8)
    await finish(tb, 100000)
    tb.log.info("reset: %d frames delivered before reset, %d after", pre_reset, len(tb.sb.delivered))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_ports_idle(dut):
    """No port takes a transfer in reset or initialization, with every input offered."""
    tb = Tb(dut, BUILD, seed=72)
    dut.s_db_valid.value = 1
    dut.s_db_len.value = 60
    dut.s_txd_tvalid.value = 1
    dut.m_fetch_ready.value = 1
    frame = tb.make_frame([1], 0, 60)
    await tb.send(frame)
    early = []
    first_ready = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_rx_tready.value):
                first_ready.append(tb.cycle)
                return
            for name in ("s_db_ready", "s_txd_tready"):
                if int(getattr(dut, name).value):
                    early.append(f"{name} at cycle {tb.cycle - tb.reset_end}")

    watcher = cocotb.start_soon(watch())
    await tb.reset()
    # No fetch is outstanding, so the fetched-data offer could never be taken. It is
    # withdrawn early in the initialization sweep, where a source may still replace a
    # beat, because after it the offer would have to be held.
    for _ in range(16):
        await RisingEdge(dut.clk)
    dut.s_txd_tvalid.value = 0
    zero_reads = []
    for _ in range(2000):
        st = await tb.regs.read(R.STATUS)
        if st & R.STATUS_INIT_DONE:
            break
        zero_reads.append(tb.cycle)
        expect(tb.cycle - tb.reset_end < 4096, "INIT_DONE still low 4,096 cycles after reset")
    await tb.wait_ready()
    watcher.cancel()
    dut.s_db_valid.value = 0
    tb.log.info("reset: INIT_DONE read low %d times, ingress ready %d cycles after reset",
                len(zero_reads), first_ready[0] - tb.reset_end if first_ready else -1)
    expect(first_ready, "s_rx_tready never rose")
    expect(not zero_reads or first_ready[0] >= zero_reads[-1] - 1,
           f"s_rx_tready rose at cycle {first_ready[0]} while INIT_DONE read 0 at {zero_reads[-1]}")
    expect(not early, "stream inputs ready during initialization: " + "; ".join(early[:4]))
    tb.open_credits([1])
    await finish(tb, 4000)
