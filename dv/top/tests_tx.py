"""Top-level transmit tests, run through test_tx.py."""

import os
import sys
import time
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import tx as txm  # noqa: E402

from hum_env import TestFailure  # noqa: E402
from hum_flr import FlrTb  # noqa: E402
from hum_tx_env import KnownIssue, TxTb, export_coverage  # noqa: E402, F401

BUILD = os.environ.get("HUM_BUILD", "large")
COVERAGE = Path(__file__).resolve().parents[2] / "build" / "verif_tx" / "coverage"
FETCH_SETTLE = 2000  # cycles without a fetch before a fill counts as complete
RELEASE_FIFO = 540  # cycles a port FIFO of 144 cells takes to empty at 100 Gb/s


def expect(cond, text):
    if not cond:
        raise TestFailure(text)


def lengths(rng, mix):
    if mix == "jumbo":
        kind = rng.random()
        if kind < 0.4:
            return rng.randint(60, 128)
        if kind < 0.7:
            return rng.randint(129, 1518)
        return rng.randint(1519, 9216)
    if mix == "any":
        return rng.randint(60, 9216)
    if mix == "large":
        return rng.randint(1500, 9216)
    return mix


async def finish(tb, limit, ovf=None):
    await tb.tx_drain(limit)
    await tb.tx_check(ovf)
    tb.check()
    export_coverage(COVERAGE / f"{BUILD}.yml")
    wall = time.monotonic() - tb.wall_start
    tb.log.info("%d cycles simulated in %.1f s", tb.now, wall)


async def start(dut, seed, setup=None, apply=True):
    tb = TxTb(dut, BUILD, seed=seed)
    tb.wall_start = time.monotonic()
    if setup:
        setup(tb)
    t_commit = await tb.tx_start(apply=apply)
    tb.t_commit = t_commit
    return tb


def pause_port(tb, port, level):
    for c in range(tb.b.classes):
        tb.set_pause(port, c, level)


async def settle_fetches(tb, quiet=FETCH_SETTLE, limit=100000):
    """Wait until no fetch has been issued for QUIET cycles."""
    start = tb.now
    last = (len(tb.fetch_log), tb.now)
    while tb.now - last[1] < quiet:
        if len(tb.fetch_log) != last[0]:
            last = (len(tb.fetch_log), tb.now)
        expect(tb.now - start < limit, f"fetches still issued after {limit} cycles"
               + tb.tx_progress())
        expect(not tb.tx_errors, f"TX errors: {tb.tx_errors[:2]}")
        await RisingEdge(tb.dut.clk)


def wire_bytes(frames):
    return sum(db.length + txm.WIRE_OVERHEAD for db in frames)


def port_funcs(tb, port, count, skip=()):
    return [f for f in range(tb.b.functions) if tb.tx.port[f] == port and f not in skip][:count]


# SMOKE
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def tx_smoke(dut):
    """One doorbell of each size on every port, sent whole with its sideband."""
    def setup(tb):
        for f in range(tb.b.functions):
            tb.tx.port[f] = f % tb.b.ports
    tb = await start(dut, 101, setup)
    b = tb.b
    dbs = []
    for p in range(b.ports):
        funcs = port_funcs(tb, p, 4)
        funcs[-1] = max(f for f in range(b.functions) if tb.tx.port[f] == p)
        for k, length in enumerate((60, 129, 1500, 9216)):
            dbs.append(tb.doorbell(funcs[k], (k + p) % b.classes, length))
    tb.ring(dbs)
    await finish(tb, 20000)
    sent = sum(len(log) for log in tb.port_log)
    expect(sent == len(dbs), f"{sent} frames sent of {len(dbs)}")


# THROUGHPUT
async def throughput(dut, seed, count, mix, label):
    def setup(tb):
        for f in range(tb.b.functions):
            tb.tx.port[f] = f % tb.b.ports
    tb = await start(dut, seed, setup)
    b = tb.b
    rng = tb.trng
    on_port = [port_funcs(tb, p, b.functions) for p in range(b.ports)]
    dbs = [tb.doorbell(rng.choice(on_port[k % b.ports]), rng.randrange(b.classes),
                       lengths(rng, mix)) for k in range(count)]
    tb.ring(dbs)
    await tb.tx_drain(40 * count + 20000)
    first = tb.fetch_log[0].t_fetch
    last = tb.fetch_log[-1].t_fetch
    mid = (first + last) // 2
    span = last - mid
    expect(span > 0, "no fetch span to measure")
    rates = []
    for p in range(b.ports):
        frames = tb.sent(p, mid, last)
        fpc = Fraction(len(frames), span)
        wpc = Fraction(wire_bytes(frames), span)
        rates.append((fpc, wpc))
        tb.log.info("%s: port %d sent %d frames in %d cycles of the second half, %.4f frames "
                    "and %.2f wire bytes per cycle", label, p, len(frames), span, float(fpc),
                    float(wpc))
    await tb.tx_check()
    tb.check()
    export_coverage(COVERAGE / f"{BUILD}.yml")
    tb.log.info("%s: %d cycles, %.1f s", label, tb.now, time.monotonic() - tb.wall_start)
    return tb, rates


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def tx_throughput_64(dut):
    """64-byte doorbells over every function and class, fetched data answered at once and
    the MACs always ready, so the block sets the rate."""
    tb, rates = await throughput(dut, 111, 1500, 64, "64-byte")
    for p, (fpc, _) in enumerate(rates):
        expect(fpc >= txm.REQUIRED_64_PER_PORT,
               f"port {p} sent {float(fpc):.4f} 64-byte frames per cycle, required "
               f"{float(txm.REQUIRED_64_PER_PORT):.4f}")
    total = sum(fpc for fpc, _ in rates)
    expect(tb.b.ports < 2 or total >= txm.REQUIRED_64_BOTH,
           f"both ports sent {float(total):.4f} frames per cycle, required "
           f"{float(txm.REQUIRED_64_BOTH):.4f}")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def tx_throughput_129(dut):
    tb, rates = await throughput(dut, 112, 1000, 129, "129-byte")
    need = txm.line_rate(129)
    for p, (fpc, _) in enumerate(rates):
        expect(fpc >= need, f"port {p} sent {float(fpc):.4f} 129-byte frames per cycle, line "
               f"rate {float(need):.4f}")


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def tx_throughput_jumbo(dut):
    tb, rates = await throughput(dut, 113, 800, "jumbo", "jumbo mix")
    for p, (_, wpc) in enumerate(rates):
        expect(wpc >= txm.WIRE_BYTES_PER_CYCLE,
               f"port {p} sent {float(wpc):.2f} wire bytes per cycle, line rate "
               f"{float(txm.WIRE_BYTES_PER_CYCLE):.2f}")


# FAIRNESS
def backlog(tb, func, tclass, total, mix):
    dbs = []
    while total > 0:
        length = lengths(tb.trng, mix)
        dbs.append(tb.doorbell(func, tclass, length))
        total -= length
    return dbs


def interleave(lists):
    out = []
    k = 0
    while any(k < len(x) for x in lists):
        out.extend(x[k] for x in lists if k < len(x))
        k += 1
    return out


def check_bound(tb, frames, key, weights, what):
    """The pair bound on FRAMES (doorbells in start order) keyed by KEY, until the first
    key's last frame. Returns the worst spread over bound."""
    last = {}
    for db in tb.rung:
        if key(db) in weights and db.outcome == txm.QUEUED:
            last[key(db)] = db.fid
    seq = txm.backlogged_prefix([(key(db), db.length, db.fid) for db in frames
                                 if key(db) in weights], last)
    bad, worst = txm.violations([(k, n) for k, n, _ in seq], weights)
    tb.log.info("%s: %d frames checked, worst spread %.3f of the bound", what, len(seq),
                float(worst))
    expect(not bad, f"{what}: bound broken, " + "; ".join(
        f"{i} and {j} spread {float(s):.0f} above {float(limit):.0f}" for i, j, s, limit
        in bad[:3]))
    return worst


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def tx_fairness(dut):
    """Five functions of one class on port 0 with weights 3, 5, 7, 11 and 19, frames of 60 to
    9,216 bytes, backlog in proportion to the weight, MAC at 100 Gb/s."""
    weights = (3, 5, 7, 11, 19)

    def setup(tb):
        b = tb.b
        tb.funcs = [0, 5, b.functions // 2, b.functions - 2, b.functions - 1]
        for f, w in zip(tb.funcs, weights):
            tb.tx.weight[f] = w
            tb.tx.quota[f] = 400
            tb.tx.port[f] = 0
        caps = tb.tx.pc_cap
        for p in range(b.ports):
            for c in range(b.classes):
                caps[p][c] = 72
        caps[0][0] = b.tx_cells - 72 * (b.ports * b.classes - 1)
    tb = await start(dut, 121, setup)
    tb.port_mode(0, "line")
    tb.set_pause(0, 0, 1)
    per_weight = 12000
    lists = [backlog(tb, f, 0, per_weight * w, "any") for f, w in zip(tb.funcs, weights)]
    tb.ring(interleave(lists))
    await settle_fetches(tb)
    release = tb.now + 1
    tb.set_pause(0, 0, 0)
    await finish(tb, 400000)
    w = dict(zip(tb.funcs, weights))
    check_bound(tb, tb.sent(0, release), lambda db: db.func, w, "functions of class 0")
    model = txm.PortScheduler(tb.tx, 0)
    for db in tb.rung:
        model.push(db.func, db.tclass, db.fid, db.length)
    order = model.run()
    last = {f: [db.fid for db in lst][-1] for f, lst in zip(tb.funcs, lists)}
    seq = txm.backlogged_prefix([(f, n, fid) for f, _, fid, n in order], last)
    _, worst = txm.violations([(k, n) for k, n, _ in seq], w)
    tb.log.info("reference scheduler on the same backlog: worst spread %.3f of the bound",
                float(worst))


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def tx_ets(dut):
    """Port 0 with strict classes 7 and 6 and weighted classes 0 to 3 (weights 1, 2, 3 and 5),
    one function each. Every class is paused until the buffer holds a backlog of each, then
    all are released in one cycle. Strict classes go first in descending order, and the
    weighted classes share by weight."""
    strict = (7, 6)
    weighted = {0: 1, 1: 2, 2: 3, 3: 5}

    def setup(tb):
        b = tb.b
        tb.classes = list(weighted) + list(strict)
        tb.owner = {c: 8 * c + 3 for c in tb.classes}
        for c in range(b.classes):
            tb.tx.class_strict[c] = c in strict
            tb.tx.class_weight[c] = weighted.get(c, 1)
        for c, f in tb.owner.items():
            tb.tx.port[f] = 0
            tb.tx.quota[f] = 1000
        caps = tb.tx.pc_cap
        for p in range(b.ports):
            for c in range(b.classes):
                caps[p][c] = 72
        for c in tb.classes:
            caps[0][c] = 1000
    if BUILD != "large":
        raise TestFailure("tx_ets needs the large build's 8 classes")
    tb = await start(dut, 122, setup)
    pause_port(tb, 0, 1)
    tb.port_mode(0, "line")
    per_weight = 40000
    lists = [backlog(tb, tb.owner[c], c, 60000, "large") for c in strict]
    lists += [backlog(tb, tb.owner[c], c, per_weight * w, "any") for c, w in weighted.items()]
    tb.ring(interleave(lists))
    await settle_fetches(tb)
    release = tb.now + 1
    buffered = {c: [db for db in tb.fetch_log if db.tclass == c and db.t_answer is not None]
                for c in tb.classes}
    pause_port(tb, 0, 0)
    await finish(tb, 600000)
    frames = tb.sent(0, release)
    expect(frames, "nothing sent after the release")
    for k, c in enumerate(strict):
        held = buffered[c]
        expect(held, f"strict class {c} had nothing in the buffer at the release")
        last_start = max(db.t_start for db in held)
        lower = [db for db in frames if db.t_start < last_start and db.tclass != c
                 and db.tclass not in strict[:k]]
        expect(not lower, f"{len(lower)} frames of lower classes (first class {lower[0].tclass} "
               f"at edge {lower[0].t_start}) started before the last of the {len(held)} "
               f"class {c} frames buffered at the release (edge {last_start})" if lower else "")
    check_bound(tb, frames, lambda db: db.tclass, weighted, "weighted classes")


# TOKEN BUCKETS
def check_tokens(tb, func, t0):
    """Fetches and sends of a limited function against its refills since T0."""
    rate = tb.tx.rate[func]
    period = tb.tx.period()
    fetched = 0
    for db in tb.fetch_log:
        if db.func != func:
            continue
        allowance = txm.fetch_allowance(rate, period, db.t_fetch - t0)
        if fetched > allowance:
            raise KnownIssue(f"function {func} fetched at edge {db.t_fetch}, "
                             f"{db.t_fetch - t0} cycles after its limit, with {fetched} bytes "
                             f"fetched before it, above the {allowance} bytes its tokens allow "
                             "(token debt)")
        if not db.fault:
            fetched += db.length
    sent = 0
    for p in range(tb.b.ports):
        for db in tb.sent(p, func=func):
            sent += db.length
            allowance = txm.send_allowance(rate, period, db.t_start - t0)
            expect(sent <= allowance,
                   f"function {func} had sent {sent} bytes by edge {db.t_start}, above the "
                   f"{allowance} its rate and one frame allow")
    return fetched


def late_allowance(tb, func, start, end):
    """Wire bytes a limited function may still start in [START, END): its allowance since
    its limit took effect, less what it sent before START, with a gap per frame."""
    before = sum(db.length for p in range(tb.b.ports) for db in tb.sent(p, 0, start, func=func))
    most = txm.send_allowance(tb.tx.rate[func], tb.tx.period(), end - tb.t_commit) - before
    frames = most // tb.b.min_frame + 1
    return max(0, most + frames * txm.WIRE_OVERHEAD)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def tx_token_bucket(dut):
    """Function R limited to 2,048 bytes per 1,024 cycles with a burst of 9,216 and jumbo
    doorbells, and U1 and U2 unlimited on the same port and class, MAC at 100 Gb/s."""
    def setup(tb):
        tb.r, tb.u1, tb.u2 = 2, 4, 6
        for f in (tb.r, tb.u1, tb.u2):
            tb.tx.port[f] = 0
            tb.tx.quota[f] = 300
        tb.tx.rate[tb.r] = 2048
        tb.tx.burst[tb.r] = 9216
        tb.tx.token_period = 1024
    tb = await start(dut, 131, setup)
    tb.port_mode(0, "line")
    r_list = [tb.doorbell(tb.r, 0, 9216) for _ in range(40)]
    u_lists = [backlog(tb, f, 0, 240000, "any") for f in (tb.u1, tb.u2)]
    tb.ring(interleave([r_list] + u_lists))
    u_all = u_lists[0] + u_lists[1]
    await tb.until(lambda: all(db.t_fetch is not None for db in u_all), 60000,
                   "the unlimited functions' doorbells to be fetched")
    end = tb.now
    fetched = check_tokens(tb, tb.r, tb.t_commit)
    tb.log.info("R fetched %d bytes by edge %d", fetched, end)
    check_bound(tb, tb.port_log[0], lambda db: db.func, {tb.u1: 1, tb.u2: 1},
                "unlimited functions")
    start_edge = tb.port_log[0][0].t_start
    mid = (start_edge + end) // 2
    window = end - mid
    u_bytes = wire_bytes(tb.sent(0, mid, end, func=tb.u1) + tb.sent(0, mid, end, func=tb.u2))
    r_most = late_allowance(tb, tb.r, mid, end)
    need = window * txm.WIRE_BYTES_PER_CYCLE - r_most - 2 * (txm.MAX_FRAME + txm.WIRE_OVERHEAD)
    tb.log.info("unlimited functions: %d wire bytes in the %d cycles of the second half, at "
                "least %d required", u_bytes, window, int(need))
    expect(u_bytes >= need, f"unlimited functions sent {u_bytes} wire bytes in {window} cycles, "
           f"below the {int(need)} left by the port at 100 Gb/s after R's most")
    tb.to_ring.clear()
    await lift_limits(tb, [tb.r])
    await finish(tb, 400000)


async def lift_limits(tb, funcs):
    """Commit a rate of zero, so that the doorbells left waiting for tokens drain."""
    for f in funcs:
        tb.tx.rate[f] = 0
    tb.port_mode(0, "always")
    await tb.tx_apply(rx=False)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def tx_token_many(dut):
    """Review case: 113 functions limited to 10 Mb/s (10 bytes every 2,880 cycles) ring
    9,216-byte doorbells on port 0 class 0 beside unlimited function U. Each limited function
    gets one fetch, and once their frames are out U has the port."""
    def setup(tb):
        b = tb.b
        if b.functions < 115:
            raise TestFailure("tx_token_many needs the large build")
        tb.u = b.functions - 1
        tb.limited = [f for f in range(113)]
        for f in tb.limited + [tb.u]:
            tb.tx.port[f] = 0
        for f in tb.limited:
            tb.tx.rate[f] = 10
            tb.tx.burst[f] = 9216
        tb.tx.quota[tb.u] = 512
        tb.tx.token_period = 2880
    tb = await start(dut, 132, setup)
    tb.port_mode(0, "line")
    limited = interleave([[tb.doorbell(f, 0, 9216) for _ in range(2)] for f in tb.limited])
    u_list = backlog(tb, tb.u, 0, 700000, "any")
    tb.ring(interleave([limited, u_list]))

    def firsts_out():
        done = {db.func for db in tb.port_log[0] if db.func in tb.limited}
        return len(done) == len(tb.limited)
    await tb.until(firsts_out, 80000, "every limited function to send its first frame")
    t_a = tb.now + int(txm.wire_cycles(9216)) + RELEASE_FIFO
    await tb.edges(t_a - tb.now + 12000)
    t_b = tb.now
    for f in tb.limited:
        check_tokens(tb, f, tb.t_commit)
    u_frames = tb.sent(0, t_a, t_b, func=tb.u)
    u_bytes = wire_bytes(u_frames)
    others = tb.sent(0, t_a, t_b)
    need = (t_b - t_a) * txm.WIRE_BYTES_PER_CYCLE - 2 * (txm.MAX_FRAME + txm.WIRE_OVERHEAD)
    need -= sum(late_allowance(tb, f, t_a, t_b) for f in tb.limited)
    tb.log.info("U sent %d wire bytes in cycles %d to %d (%d frames of others), at least %d "
                "required", u_bytes, t_a, t_b, len(others) - len(u_frames), int(need))
    expect(u_bytes >= need, f"U sent {u_bytes} wire bytes in {t_b - t_a} cycles after the "
           f"limited frames, below the {int(need)} the port leaves it")
    # the second doorbells of the limited functions wait for tokens far beyond the run
    tb.to_ring.clear()
    await lift_limits(tb, tb.limited)
    await finish(tb, 400000)


# CAPS
@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def tx_cap_claim(dut):
    """TX_PC_CAP of port 0 class 0 at 144 cells, filled by four functions' 64-byte frames
    while the class is paused. J then rings 9,216-byte doorbells, and the class is let out a
    few frames at a time. Apart from the fetch of the claim that stands when J rings, no
    other fetch against the cap is issued until J's is, and with the port ready half the
    time J is never starved."""
    def setup(tb):
        tb.j = 1
        tb.small = [3, 7, 9, 12]
        for f in [tb.j] + tb.small:
            tb.tx.port[f] = 0
        tb.tx.pc_cap[0][0] = 144
    tb = await start(dut, 141, setup)
    tb.port_mode(0, "random", 0.5)
    tb.set_pause(0, 0, 1)
    s_lists = [[tb.doorbell(f, 0, 64) for _ in range(12 * 9216 // 64 + 200)] for f in tb.small]
    tb.ring(interleave(s_lists))
    await settle_fetches(tb)
    held = held_by_class(tb)[0]
    expect(held == 144, f"paused class 0 filled to {held} cells of its 144-cell cap")
    j_list = [tb.doorbell(tb.j, 0, 9216) for _ in range(12)]
    tb.ring(j_list)
    await settle_fetches(tb)
    expect(j_list[0].t_fetch is None, "J fetched into a full cap")
    t_claim = tb.now
    for step in range(8):
        tb.set_pause(0, 0, 0)
        goal = len(tb.port_log[0]) + 16
        await tb.until(lambda: len(tb.port_log[0]) >= goal or j_list[0].t_fetch is not None,
                       20000, "16 more frames out of the cap")
        tb.set_pause(0, 0, 1)
        await settle_fetches(tb, quiet=400)
        if j_list[0].t_fetch is not None:
            break
    t_j = j_list[0].t_fetch
    others = [db for db in tb.fetch_log if db.t_fetch > t_claim and db.tclass == 0
              and db.func != tb.j]
    if t_j is None:
        raise KnownIssue(f"J's doorbell never fetched while the cap was let out "
                         f"{len(tb.sent(0, t_claim))} frames, and {len(others)} other fetches "
                         "against the cap were issued meanwhile")
    taken = [db for db in tb.fetch_log if t_claim < db.t_fetch < t_j and db.tclass == 0]
    tb.log.info("J fetched %d cycles after its claim, %d frames let out meanwhile", t_j - t_claim,
                len(tb.sent(0, t_claim, t_j)))
    # The claim that stands when J rings goes first, so one fetch can precede J's.
    expect(len(taken) <= 1, f"{len(taken)} fetches against the claimed cap before J's, the "
           f"second of function {taken[1].func} at edge {taken[1].t_fetch}"
           if len(taken) > 1 else "")
    release = tb.now + 1
    tb.set_pause(0, 0, 0)
    await finish(tb, 600000)
    frames = tb.sent(0, release)
    last_j = j_list[-1].fid
    cut = next(k for k, db in enumerate(frames) if db.fid == last_j)
    per = {f: sum(db.length for db in frames[:cut + 1] if db.func == f) for f in tb.small}
    got = sum(db.length for db in frames[:cut + 1] if db.func == tb.j)
    tb.log.info("J sent %d bytes while the 64-byte functions sent %s", got, per)
    floor = max(per.values()) - 2 * txm.GRANULE
    expect(got >= floor, f"J sent {got} bytes while a 64-byte function of equal weight sent "
           f"{max(per.values())}, more than the bound of {2 * txm.GRANULE} ahead")


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def tx_paused_class(dut):
    """Port 0 class 3 is paused from the start. Function F rings class 3 and class 0 doorbells
    alternately and eight more port 0 functions ring class 3, while 16 functions on port 1
    ring 64-byte class 3 doorbells. F's class 3 stops at its class cap, port 0 class 3 at its
    cap, F's class 0 is all sent and port 1 keeps its line rate."""
    def setup(tb):
        b = tb.b
        if b.ports < 2:
            raise TestFailure("tx_paused_class needs two ports")
        tb.f = 10
        tb.others = [20 + k for k in range(8)]
        tb.far = [100 + k for k in range(16)]
        for g in [tb.f] + tb.others:
            tb.tx.port[g] = 0
        for g in tb.far:
            tb.tx.port[g] = 1
        tb.tx.cap_shift[3] = 1
    tb = await start(dut, 142, setup)
    tb.set_pause(0, 3, 1)
    f3 = [tb.doorbell(tb.f, 3, 1500) for _ in range(12)]
    f0 = [tb.doorbell(tb.f, 0, 64) for _ in range(400)]
    near = [tb.doorbell(g, 3, 1500) for g in tb.others for _ in range(12)]
    far = [tb.doorbell(tb.far[k % 16], 3, 64) for k in range(5000)]
    tb.ring(interleave([interleave([f3, f0[:12]]) + f0[12:], near, far]))
    await tb.until(lambda: all(db.t_start is not None for db in f0 + far), 40000,
                   "F's class 0 and port 1 frames to be sent while port 0 class 3 is paused")
    held_f = sum(db.ncells for db in tb.fetch_log if db.func == tb.f and db.tclass == 3)
    held_p = sum(db.ncells for db in tb.fetch_log if db.port == 0 and db.tclass == 3)
    cap_f = tb.tx.class_cap(tb.f, 3)
    cap_p = tb.tx.pc_cap[0][3]
    size = tb.b.cells(1500)
    tb.log.info("paused: F class 3 holds %d of %d cells, port 0 class 3 %d of %d", held_f,
                cap_f, held_p, cap_p)
    expect(held_f <= cap_f, f"F's class 3 holds {held_f} cells, above its class cap {cap_f}")
    expect(held_p <= cap_p, f"port 0 class 3 holds {held_p} cells, above its cap {cap_p}")
    expect(held_p > cap_p - size or held_f > cap_f - size,
           f"port 0 class 3 stopped at {held_p} cells of {cap_p}, F's class 3 at {held_f} of "
           f"{cap_f}, with room for another frame")
    sent3 = tb.sent(0, tclass=3)
    expect(not sent3, f"{len(sent3)} frames of paused class 3 sent on port 0")
    first = far[0].t_start
    last = max(db.t_start for db in far)
    mid = (first + last) // 2
    fpc = Fraction(len([db for db in far if db.t_start >= mid]), max(1, last - mid))
    tb.log.info("port 1 sent %.4f 64-byte frames per cycle beside the paused class", float(fpc))
    expect(fpc >= txm.REQUIRED_64_PER_PORT, f"port 1 sent {float(fpc):.4f} frames per cycle "
           f"beside the paused class, required {float(txm.REQUIRED_64_PER_PORT):.4f}")
    tb.set_pause(0, 3, 0)
    await finish(tb, 200000)


# RECEIVED PFC
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def tx_pfc(dut):
    """Port 0 carries class 2 (9,216-byte frames) beside classes 0 and 1, and port 1 carries
    class 2, MACs at 100 Gb/s. pause_rx[0][2] rises five times, the first while a class 2
    frame is on the wire. At most 18,432 bytes of class 2 start on port 0 after each rise,
    the started frame is finished, port 1 and the other classes go on."""
    def setup(tb):
        b = tb.b
        if b.ports < 2:
            raise TestFailure("tx_pfc needs two ports")
        tb.a, tb.x, tb.y, tb.d = 30, 31, 32, 33
        for f in (tb.a, tb.x, tb.y):
            tb.tx.port[f] = 0
            tb.tx.quota[f] = 400
        tb.tx.port[tb.d] = 1
        tb.tx.quota[tb.d] = 400
    tb = await start(dut, 151, setup)
    for p in range(tb.b.ports):
        tb.port_mode(p, "line")
    a_list = [tb.doorbell(tb.a, 2, 9216) for _ in range(120)]
    x_list = backlog(tb, tb.x, 0, 600000, "any")
    y_list = backlog(tb, tb.y, 1, 600000, "any")
    d_list = [tb.doorbell(tb.d, 2, 9216) for _ in range(200)]
    tb.ring(interleave([a_list, x_list, y_list, d_list]))
    await tb.until(lambda: len(tb.sent(0, tclass=2)) >= 4, 20000, "class 2 to start on port 0")
    episodes = []
    for k in range(5):
        if k == 0:
            await tb.until(lambda: tb.macs[0].busy
                           and (tb.macs[0].user >> tb.b.widths["FUNC_W"]) & 7 == 2,
                           20000, "a class 2 frame on port 0's wire")
        tb.set_pause(0, 2, 1)
        await tb.edges(2)
        rise = tb.pause_log[-1][0]
        await tb.edges(3000 + 500 * k)
        tb.set_pause(0, 2, 0)
        await tb.edges(2)
        fall = tb.pause_log[-1][0]
        episodes.append((rise, fall))
        await tb.edges(2000)
    end = tb.now
    overrun = []
    for rise, fall in episodes:
        after = tb.sent(0, rise, fall, tclass=2)
        late = sum(db.length for db in after)
        tb.log.info("pause at edge %d: %d bytes of class 2 started after it", rise, late)
        if late > txm.PAUSE_ALLOWANCE:
            overrun.append(f"{late} bytes of class 2 started on port 0 after pause_rx rose at "
                           f"edge {rise}, above {txm.PAUSE_ALLOWANCE}")
        far = tb.sent(1, rise, fall, tclass=2)
        expect(far, f"port 1 sent no class 2 frame while port 0 was paused from edge {rise}")
        near = tb.sent(0, rise + RELEASE_FIFO, fall, tclass=None)
        busy = wire_bytes([db for db in near if db.tclass != 2])
        need = (fall - rise - RELEASE_FIFO) * txm.WIRE_BYTES_PER_CYCLE - txm.PAUSE_ALLOWANCE \
            - 2 * (txm.MAX_FRAME + txm.WIRE_OVERHEAD)
        expect(busy >= need, f"classes 0 and 1 sent {busy} wire bytes while class 2 was paused "
               f"from edge {rise} to {fall}, below the {int(need)} the port had for them")
    check_bound(tb, tb.sent(0, 0, end), lambda db: db.tclass, {0: 1, 1: 1}, "classes 0 and 1")
    tb.to_ring.clear()
    for p in range(tb.b.ports):
        tb.port_mode(p, "always")
    await finish(tb, 400000)
    if overrun:
        raise KnownIssue("; ".join(overrun))


# RESET
async def offer(tb):
    """Every TX input offered: a doorbell, a fetched-data beat, fetch and port ready."""
    dut = tb.dut
    dut.s_db_valid.value = 1
    dut.s_db_func.value = 1
    dut.s_db_class.value = 0
    dut.s_db_len.value = 60
    dut.s_db_handle.value = 77
    dut.s_txd_tvalid.value = 1
    dut.s_txd_tlast.value = 1
    dut.s_txd_tkeep.value = 1
    dut.m_fetch_ready.value = 1
    dut.pause_rx.value = 0
    for p in range(tb.b.ports):
        getattr(dut, f"m_port{p}_tready").value = 1


async def reset_dropping_data(tb, cycles=8):
    """Reset with every TX input offered. The fetched-data beat is withdrawn in the last
    reset cycle, because no fetch can be outstanding after the reset and a beat offered then
    would have to wait for one."""
    tb.in_reset = True
    tb.dut.rst_n.value = 0
    for k in range(cycles):
        await RisingEdge(tb.dut.clk)
        if k == cycles - 2:
            tb.dut.s_txd_tvalid.value = 0
    tb.dut.rst_n.value = 1
    tb.in_reset = False
    tb.reset_count += 1
    tb.reset_end = tb.cycle


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tx_reset(dut):
    """Reset in mid-traffic on the TX ports, with every TX input offered through reset, and
    all but the fetched data in the first cycle after it. Nothing is taken in reset or initialization, the doorbell offered
    then is served after, no frame from before the reset appears, and later traffic checks
    exactly."""
    tb = await start(dut, 181)
    b = tb.b
    rng = tb.trng
    tb.port_mode(0, "random", 0.5)
    dbs = [tb.doorbell(rng.randrange(b.functions), rng.randrange(b.classes),
                       lengths(rng, "jumbo")) for _ in range(300)]
    tb.ring(dbs)
    await tb.until(lambda: len(tb.fetch_log) > 60 and tb.macs[0].busy and tb.txd_cur, 20000,
                   "traffic on every TX port")
    tb.freeze(True)
    await offer(tb)
    await reset_dropping_data(tb)
    reset_end = tb.now
    early = []
    rx_ready = None
    taken = None
    for k in range(4 * 4096):
        await RisingEdge(dut.clk)
        if rx_ready is None and int(dut.s_rx_tready.value):
            rx_ready = tb.now
        if rx_ready is None and (int(dut.s_db_ready.value) or int(dut.s_txd_tready.value)):
            early.append(tb.now - reset_end)
        if int(dut.s_db_ready.value):
            taken = tb.now
            break
    expect(taken is not None, "the doorbell offered after reset was never taken")
    expect(not early, f"TX inputs ready during initialization, {early[:3]} cycles after reset")
    db = tb.doorbell(1, 0, 60)
    db.handle = 77
    tb.freeze(False)
    tb._doorbell_taken(db)
    tb._drive("s_db_valid", 0)
    tb.log.info("reset: doorbell taken %d cycles after reset, RX ingress ready after %d",
                taken - reset_end, rx_ready - reset_end)
    tb.port_mode(0, "random", 0.7)
    tb.ring([tb.doorbell(rng.randrange(b.functions), rng.randrange(b.classes),
                         lengths(rng, "jumbo")) for _ in range(200)])
    await finish(tb, 200000)
    expect(db.t_start is not None, "the doorbell offered after reset was not sent")


# BACKPRESSURE, ERRORS AND FILLS
def fill_caps(tb):
    """Every class of port 0 gets an equal cap that adds up to the buffer, two functions per
    class with quota enough for it."""
    b = tb.b
    caps = tb.tx.pc_cap
    for p in range(b.ports):
        for c in range(b.classes):
            caps[p][c] = 72 if p else 0
    spare = b.tx_cells - 72 * b.classes * (b.ports - 1)
    for c in range(b.classes):
        caps[0][c] = spare // b.classes
    tb.owners = {c: (2 * c + 1, 2 * c + 2) for c in range(b.classes)}
    for c, fs in tb.owners.items():
        for f in fs:
            tb.tx.port[f] = 0
            tb.tx.quota[f] = caps[0][c]


def held_by_class(tb):
    return [sum(db.ncells for db in tb.fetch_log if db.port == 0 and db.tclass == c
                and db.t_start is None and not (db.fault and db.t_answer is not None))
            for c in range(tb.b.classes)]


def check_held_back(tb):
    """With nothing dequeued, a queue's head doorbell may wait only when it does not fit, or
    when another queue holds the claim on its (port, class) cap."""
    claims = set()
    heads = [(q, fifo[0]) for q, fifo in tb.unfetched.items() if fifo]
    for q, db in heads:
        caps = tb.acct.blocking(db.func, db.tclass, db.ncells)
        if caps == ["port-class cap"]:
            claims.add((tb.tx.port[db.func], db.tclass, q))
    for q, db in heads:
        caps = tb.acct.blocking(db.func, db.tclass, db.ncells)
        if caps:
            continue
        port = tb.tx.port[db.func]
        if any(p == port and c == db.tclass and cq != q for p, c, cq in claims):
            continue
        raise TestFailure(f"queue ({db.func},{db.tclass}) head of {db.ncells} cells fits every "
                          f"cap but was not fetched: {tb._acct_text(db)}")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def tx_backpressure(dut):
    """Port 0 paused on every class while doorbells for three times the buffer arrive with
    the fetch port and the fetched data stalling at random. Fetches stop at the caps with
    every fetch fitting, doorbells wait for credits, bad doorbells return their credit and
    count, a doorbell to a full FIFO sets DB_OVF, and after the release nothing is lost."""
    tb = await start(dut, 161, fill_caps)
    b = tb.b
    pause_port(tb, 0, 1)
    tb.fetch_ready = 0.6
    tb.txd_gaps = 0.3
    tb.db_gaps = 0.2
    rng = tb.trng
    dbs = []
    for c, fs in tb.owners.items():
        for f in fs:
            dbs.append([tb.doorbell(f, c, lengths(rng, "any"))
                        for _ in range(3 * b.tx_cells // (2 * b.classes * 36))])
    ring = interleave(dbs)
    bad = [tb.doorbell(1, 0, 59), tb.doorbell(2, 0, 9217), tb.doorbell(3, 1, 0),
           tb.doorbell(b.functions, 0, 64), tb.doorbell(511, 1, 1000)]
    if b.classes < 8:
        bad.append(tb.doorbell(b.functions - 1, b.classes, 64))
    ring[10:10] = bad
    off = b.functions - 3
    tb.cfg.enable[off] = False
    ring[40:40] = [tb.doorbell(off, 0, 128) for _ in range(3)]
    await tb.regs.apply(tb.cfg, funcs=[off])
    tb.ring(ring)
    await settle_fetches(tb)
    held = held_by_class(tb)
    tb.log.info("paused fill: %s cells held by class, caps %s", held, tb.tx.pc_cap[0])
    check_held_back(tb)
    full = [q for q in range(b.queues) if tb.credits[q] == 0]
    expect(full, "no queue's doorbell FIFO filled up")
    q = full[0]
    tb.ring([tb.doorbell(q // b.classes, q % b.classes, 64, credit=False)])
    await tb.edges(200)
    expect(tb.overflows == 1, "the doorbell without a credit was not taken")
    pause_port(tb, 0, 0)
    await finish(tb, 400000)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def tx_data_errors(dut):
    """Fetched frames with data errors (error flag, long, unterminated, short, length mismatch,
    tkeep hole, bad last tkeep) among good ones, then with port 0 paused the buffer filled to
    two frames short of full, two bad frames fetched into it, and a fill of 64-byte frames.
    Every bad frame is dropped and counted, and the buffer then holds exactly its size."""
    tb = await start(dut, 171, fill_caps)
    b = tb.b
    rng = tb.trng
    faults = ["error", "long", "unterminated", "short", "length", "keep", "keep_last"]
    dbs = []
    for k in range(120):
        c = rng.randrange(b.classes)
        f = tb.owners[c][k % 2]
        fault = faults[k % len(faults)] if k % 3 == 0 else None
        length = rng.randint(300, 9216) if fault in ("short", "keep") else lengths(rng, "any")
        dbs.append(tb.doorbell(f, c, length, fault=fault))
    tb.ring(dbs)
    await tb.tx_drain(200000)
    sent = sum(len(log) for log in tb.port_log)
    expect(sent == 80, f"{sent} good frames sent, expected 80")
    pause_port(tb, 0, 1)
    await tb.edges(8)
    cap = tb.tx.pc_cap[0]
    fill = []
    for c in range(b.classes):
        fill.append([tb.doorbell(tb.owners[c][k % 2], c, 64) for k in range(cap[c] - 2 * 9)])
    tb.ring(interleave(fill))
    await settle_fetches(tb)
    held = held_by_class(tb)
    expect(held == [cap[c] - 18 for c in range(b.classes)],
           f"buffer filled to {held} cells by class before the bad frames, caps "
           f"{cap[:b.classes]}" + tb.tx_progress() + tb._stuck())
    tb.ring([tb.doorbell(tb.owners[c][0], c, 1100, fault=faults[(c + k) % len(faults)])
             for c in range(b.classes) for k in range(2)])
    await settle_fetches(tb)
    tb.ring(interleave([[tb.doorbell(tb.owners[c][1], c, 64) for _ in range(18 + 4)]
                        for c in range(b.classes)]))
    await settle_fetches(tb)
    held = held_by_class(tb)
    tb.log.info("after the bad frames: %s cells held by class, caps %s", held, cap)
    expect(held == [cap[c] for c in range(b.classes)],
           f"buffer filled to {held} cells by class, caps {cap[:b.classes]}: a bad frame kept "
           "its reservation or a fetch passed a cap")
    check_held_back(tb)
    pause_port(tb, 0, 0)
    await finish(tb, 200000)




# PORT BUDGET
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tx_budget_discard(dut):
    """Port 0 is held. Frame A of class 1 (8 cells) fills the port FIFO, and frame B of
    function G (class 0, one cell) waits behind it in the read context. An FLR of G discards
    B, whose slot returns before A has left. C (9,216 bytes) and D (9,088 bytes) of class 1
    follow, then pause_rx[0][1] rises and the port is released. A, C and D together are
    19,304 bytes, so D must wait for A's cells, and at most 18,432 bytes of class 1 start
    after the rise."""
    def setup(tb):
        tb.f, tb.g = 3, 5
        tb.tx.port[tb.f] = 0
        tb.tx.port[tb.g] = 0
        tb.tx.quota[tb.f] = 400
    tb = FlrTb(dut, BUILD, seed=191)
    tb.wall_start = time.monotonic()
    setup(tb)
    await tb.tx_start()
    await tb.flr_check_built()
    tb.port_mode(0, "hold")
    a = tb.doorbell(tb.f, 1, 1000)
    tb.ring([a])
    await tb.until(lambda: a.t_answer is not None, 20000, "frame A to be fetched")
    await tb.edges(300)
    b = tb.doorbell(tb.g, 0, 64)
    tb.ring([b])
    await tb.until(lambda: b.t_answer is not None, 20000, "frame B to be fetched")
    await tb.edges(300)
    await tb.flr_start(tb.g)
    await tb.flr_wait(tb.g, 40000)
    c = tb.doorbell(tb.f, 1, 9216)
    d = tb.doorbell(tb.f, 1, 9088)
    tb.ring([c, d])
    await tb.until(lambda: c.t_answer is not None and d.t_answer is not None, 20000,
                   "frames C and D to be fetched")
    await tb.edges(300)
    tb.set_pause(0, 1, 1)
    await tb.edges(2)
    rise = tb.pause_log[-1][0]
    tb.port_mode(0, "always")
    await tb.edges(3000)
    after = tb.sent(0, rise, tclass=1)
    late = sum(db.length for db in after)
    tb.log.info("%d bytes of class 1 in %d frames started after pause_rx rose", late, len(after))
    expect(b.t_start is None, "frame B of the function in FLR was sent")
    expect(late <= txm.PAUSE_ALLOWANCE,
           f"{late} bytes of class 1 ({[db.length for db in after]}) started on port 0 after "
           f"pause_rx rose at edge {rise}, above {txm.PAUSE_ALLOWANCE}")
    tb.set_pause(0, 1, 0)
    await finish(tb, 100000)
