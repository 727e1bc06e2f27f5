"""Fetch scheduler and TX accounts against the doorbell, cap and account rules."""

import cocotb
from cocotb.triggers import Timer

from txf_bench import CLASSES, FUNCTIONS, PORTS, TX_CELLS, Bench
from txf_model import cells

FRAME_RATE = 0.8267  # 64-byte frames on both ports, per cycle


def any_length(rng):
    return rng.choice([60, 64, 128, 129, 256, 1500, 4000, 9216, rng.randint(60, 9216)])


def random_source(rng, lengths=any_length, bad_p=0.0, funcs=None):
    """Doorbells for random queues that hold a credit."""
    funcs = list(range(FUNCTIONS)) if funcs is None else funcs

    def source(bench):
        if rng.random() < bad_p:
            kind = rng.randrange(3)
            if kind == 0:
                return (rng.randrange(FUNCTIONS), 0, rng.choice([0, 59, 9217, 16383]), True)
            if kind == 1:
                return (rng.randrange(FUNCTIONS), rng.randrange(CLASSES, 8), 64, False)
            return (rng.randrange(FUNCTIONS, 512), rng.randrange(CLASSES), 64, False)
        for _ in range(8):
            func = rng.choice(funcs)
            tclass = rng.randrange(CLASSES)
            if bench.credited(func, tclass):
                return (func, tclass, lengths(rng), True)
        return None

    return source


def sweep_source(queues, length):
    """Doorbells for the listed queues in turn, skipping those without a credit."""
    state = {"next": 0}

    def source(bench):
        for _ in range(len(queues)):
            func, tclass = queues[state["next"]]
            state["next"] = (state["next"] + 1) % len(queues)
            if bench.credited(func, tclass):
                return (func, tclass, length, True)
        return None

    return source


@cocotb.test()
async def test_random_traffic(dut):
    """Random lengths, caps that bind, backpressure, drops and bad doorbells."""
    bench = Bench(dut, 11)
    rng = bench.rng
    bench.default_config(pc_cap=256)
    for f in range(FUNCTIONS):
        bench.set_quota(f, rng.choice([150, 300, 1024]))
    for c in range(CLASSES):
        bench.set_shift(c, rng.choice([0, 0, 1]))
    bench.enable &= ~(1 << 7)
    bench.fetch_ready_p = 0.8
    bench.ofs_ready_p = 0.9
    bench.release_delay = lambda: rng.randint(5, 400)
    bench.drop_p = 0.1
    await bench.start()
    bench.source = random_source(rng, bad_p=0.03)
    for _ in range(8000):
        await bench.cycle()
    await bench.drain()
    dut._log.info("%d doorbells, %d fetches, %d errors", len(bench.doorbells_taken),
                  len(bench.fetches), bench.errors)
    assert len(bench.fetches) > 300, "too few fetches to mean anything"
    assert bench.errors > 0, "no bad doorbell was sent"
    bench.finish()


@cocotb.test()
async def test_throughput(dut):
    """64-byte doorbells over every queue with nothing short: one fetch per cycle."""
    bench = Bench(dut, 12)
    bench.default_config(quota=1024)
    bench.release_delay = lambda: 30
    bench.check_accounts_every = 16
    await bench.start()
    queues = [(f, c) for c in range(CLASSES) for f in range(FUNCTIONS)]
    bench.source = sweep_source(queues, 64)
    cycles = 6000
    start = bench.t
    for _ in range(cycles):
        await bench.cycle()
    half = start + cycles // 2
    issued = sum(1 for t, *_ in bench.issues if t > half)
    taken = sum(1 for t in bench.doorbells_taken if t > half)
    rate = issued / (bench.t - half)
    db_rate = taken / (bench.t - half)
    dut._log.info("second half: %.4f fetches and %.4f doorbells per cycle", rate, db_rate)
    await bench.drain()
    assert rate >= FRAME_RATE, f"{rate:.4f} fetches per cycle, need {FRAME_RATE}"
    assert db_rate >= FRAME_RATE, f"{db_rate:.4f} doorbells per cycle, need {FRAME_RATE}"
    bench.finish()


@cocotb.test()
async def test_full_buffer(dut):
    """A cell buffer short of cells holds fetches back, and nothing is dropped."""
    bench = Bench(dut, 13)
    rng = bench.rng
    bench.default_config(quota=2048)
    bench.cb_free = 160
    bench.release_delay = lambda: rng.randint(200, 600)
    await bench.start()
    bench.source = random_source(rng)
    for _ in range(6000):
        await bench.cycle()
    held = bench.source_idle
    await bench.drain(limit=40000)
    dut._log.info("%d fetches, %d cycles with no doorbell to send", len(bench.fetches), held)
    assert held > 1000, "the hosts were never held back by credits"
    bench.finish()


@cocotb.test()
async def test_cap_claim(dut):
    """A 72-cell doorbell is not starved by 64-byte floods against its full (port, class) cap."""
    bench = Bench(dut, 14)
    rng = bench.rng
    bench.default_config(quota=1024, pc_cap=200)
    bench.set_pc_cap(0, 2, 72)
    bench.release_gap = 6
    bench.release_delay = lambda: 10
    await bench.start()
    flood = [(f, 2) for f in (0, 2, 4, 6, 8, 12, 14)] + [(1, 2), (3, 2)]
    flood_source = sweep_source(flood, 64)
    state = {"sent": False}

    def source(b):
        if b.t > 600 and not state["sent"] and b.credited(10, 2):
            state["sent"] = True
            return (10, 2, 9216, True)
        return flood_source(b)

    bench.source = source
    big_issue = None
    for _ in range(8000):
        await bench.cycle()
        if big_issue is None:
            for t, f, c, p, n in bench.issues[-1:]:
                if f == 10:
                    big_issue = t
    pc0 = [t for t, f, c, p, n in bench.issues if p == 0 and c == 2 and t > 400]
    pc1 = [t for t, f, c, p, n in bench.issues if p == 1 and c == 2 and t > 600]
    dut._log.info("72-cell doorbell fetched at cycle %s, %d port 0 and %d port 1 fetches",
                  big_issue, len(pc0), len(pc1))
    await bench.drain(limit=40000)
    assert big_issue is not None, "the 72-cell doorbell was starved"
    assert big_issue < 600 + 3000, f"72-cell doorbell fetched only at cycle {big_issue}"
    assert len(pc1) > 200, "port 1 was held by port 0's claim"
    bench.finish()


@cocotb.test()
async def test_cap_claim_standing(dut):
    """The top-level cap claim case. Port 0 class 0 is capped at 144 cells and filled by
    four functions' 64-byte frames while nothing is released, so one of them holds the claim.
    J then rings 9,216-byte doorbells and the cap is let out 16 cells at a time. Once the
    standing claim is met, J's head fits its quota and class cap but not the cap, so J
    claims it and no other fetch against the cap comes before J's. J is never starved."""
    bench = Bench(dut, 21)
    j_func = 1
    small = [3, 7, 9, 12]
    bench.default_config(quota=144, pc_cap=200)
    for f in [j_func] + small:
        bench.set_port(f, 0)
    bench.set_pc_cap(0, 0, 144)
    bench.fetch_ready_p = 0.5
    bench.release_budget = 0
    await bench.start()
    flood = sweep_source([(f, 0) for f in small], 64)
    state = {"rung": 0, "ring": False}

    def source(b):
        if state["ring"] and state["rung"] < 12 and b.credited(j_func, 0):
            state["rung"] += 1
            return (j_func, 0, 9216, True)
        return flood(b)

    bench.source = source

    def cap_fetches(after, before=None):
        return [(t, f) for t, f, c, p, n in bench.issues
                if p == 0 and c == 0 and t > after and (before is None or t < before)]

    async def settle(quiet):
        last = len(bench.issues)
        still = 0
        while still < quiet:
            await bench.cycle()
            still = still + 1 if len(bench.issues) == last else 0
            last = len(bench.issues)

    await settle(300)
    held = bench.view.pc[0][0]
    assert held == 144, f"port 0 class 0 filled to {held} of its 144 cells"

    state["ring"] = True
    await settle(300)
    t_claim = bench.t
    j_fetches = [t for t, f, *_ in bench.issues if f == j_func]
    assert not j_fetches, "J fetched into a full cap"

    for _ in range(200):
        bench.release_budget = 16
        while bench.release_budget:
            await bench.cycle()
        await settle(40)
        j_fetches = [t for t, f, *_ in bench.issues if f == j_func]
        if len(j_fetches) == 12:
            break
    assert j_fetches, "J's doorbell was never fetched"
    before = cap_fetches(t_claim, j_fetches[0])
    dut._log.info("J fetched at cycles %s, %d fetches against the cap before its first",
                  j_fetches, len(before))
    assert len(before) <= 1, (f"{len(before)} fetches against the cap before J's first, "
                              f"functions {[f for _, f in before]}, only the standing claim "
                              "may go first")
    assert len(j_fetches) == 12, f"J fetched {len(j_fetches)} of its 12 doorbells"
    bench.release_budget = None
    await bench.drain(limit=40000)
    bench.finish()


@cocotb.test()
async def test_cap_claim_over_quota(dut):
    """A queue over its quota does not hold a cap claim. Port 0 class 1 is capped at 72
    cells and kept full by A and B's 64-byte frames. X's quota is held by its class 0 frames,
    and X rings a 9,216-byte class 1 doorbell while A or B holds the claim. Every cell then
    released is fetched again by A or B, and X is fetched only once its quota is free."""
    bench = Bench(dut, 22)
    a_func, x_func, b_func = 2, 4, 6
    bench.default_config(quota=1024, pc_cap=200)
    for f in (a_func, x_func, b_func):
        bench.set_port(f, 0)
    bench.set_quota(x_func, 144)
    bench.set_pc_cap(0, 1, 72)
    bench.release_budget = 0
    bench.release_hold = {(x_func, 0)}
    await bench.start()
    items = [(x_func, 0, 9216, True), (x_func, 0, 9216, True)]
    flood = sweep_source([(a_func, 1), (b_func, 1)], 64)
    bench.source = lambda b: items.pop(0) if items else flood(b)

    async def settle(quiet):
        last = len(bench.issues)
        still = 0
        while still < quiet:
            await bench.cycle()
            still = still + 1 if len(bench.issues) == last else 0
            last = len(bench.issues)

    await settle(200)
    assert bench.view.func[x_func] == 144, f"X holds {bench.view.func[x_func]} of 144 cells"
    assert bench.view.pc[0][1] == 72, f"port 0 class 1 filled to {bench.view.pc[0][1]} of 72"
    items.append((x_func, 1, 9216, True))
    await settle(200)

    short = []
    for step in range(24):
        bench.release_budget = 1
        await settle(40)
        if bench.view.pc[0][1] != 72:
            short.append((step, bench.view.pc[0][1]))
    x_class1 = [t for t, f, c, *_ in bench.issues if f == x_func and c == 1]
    dut._log.info("%d of 24 single releases not fetched again", len(short))
    assert not x_class1, "X's class 1 was fetched over its quota"
    assert not short, (f"cells released under the claim were not fetched again: "
                       f"(step, cells held) {short[:4]}")
    bench.release_budget = None
    bench.release_hold = set()
    await bench.drain(limit=40000)
    bench.finish()


@cocotb.test()
async def test_token_debt(dut):
    """No fetch while fetch_ok is low, and a rate-limited function fetches no more than
    its tokens and one frame when fetch_ok follows the fetched pulses a cycle late."""
    bench = Bench(dut, 15)
    rng = bench.rng
    bench.default_config(quota=1024)
    limited = list(range(0, FUNCTIONS, 3))
    for f in limited:
        bench.set_rate(f, rng.choice([16, 64, 200]))
    bench.token_period = 8
    bench.release_delay = lambda: rng.randint(10, 100)
    await bench.start()
    bench.source = random_source(rng, lengths=lambda r: r.choice([64, 200, 1500]))
    blocked_cycles = 0
    for _ in range(6000):
        if rng.random() < 0.3:
            f = rng.randrange(FUNCTIONS)
            if f not in limited:
                bench.fetch_ok ^= 1 << f
        await bench.cycle()
        blocked_cycles += bin(((1 << FUNCTIONS) - 1) & ~bench.fetch_ok).count("1")
    limited_fetches = sum(1 for _, f, *_ in bench.issues if f in limited)
    dut._log.info("%d fetches of limited functions, %d function-cycles blocked",
                  limited_fetches, blocked_cycles)
    for f in limited:
        bench.set_rate(f, 0)
    bench.token_period = 0
    bench.fetch_ok = (1 << FUNCTIONS) - 1
    await bench.drain()
    assert blocked_cycles > 10000, "fetch_ok was hardly ever low"
    assert limited_fetches > 100, "limited functions hardly fetched"
    bench.finish()


@cocotb.test()
async def test_doorbell_errors(dut):
    """Bad, disabled, stopped and overflowing doorbells."""
    bench = Bench(dut, 16)
    bench.default_config()
    bench.enable &= ~(1 << 7)
    await bench.start()
    bench.fetch_ok &= ~(1 << 5)
    script = [(5, 1, 64, True)] * 4 + [(5, 1, 64, False)]
    script += [(3, 0, 59, True), (3, 1, 9217, True), (3, 2, 0, True), (4, 0, 16383, True)]
    script += [(3, 4, 64, False), (3, 7, 64, False), (34, 0, 64, False), (300, 3, 64, False)]
    script += [(7, 0, 64, True), (7, 3, 9216, True)]
    bench.stop |= 1 << 9
    script += [(9, 2, 64, True)]
    script += [(3, 3, 60, True), (3, 3, 9216, True)]
    items = list(script)
    bench.source = lambda b: items.pop(0) if items else None
    for _ in range(200):
        await bench.cycle()
    bench.fetch_ok |= 1 << 5
    bench.stop &= ~(1 << 9)
    await bench.drain()
    dut._log.info("%d errors, %d overflows, %d fetches", bench.errors, bench.overflows,
                  len(bench.fetches))
    assert bench.errors == 8, f"{bench.errors} TX errors, 8 bad doorbells"
    assert bench.overflows == 1, f"{bench.overflows} overflows, one doorbell to a full FIFO"
    assert len(bench.fetches) == 6, f"{len(bench.fetches)} fetches, 6 good doorbells"
    bench.finish()


@cocotb.test()
async def test_flush(dut):
    """A stopped function's doorbells come back as credits without a fetch."""
    bench = Bench(dut, 17)
    bench.default_config()
    await bench.start()
    bench.fetch_ok &= ~(1 << 12)
    items = [(12, c, 64 + 100 * k, True) for c in range(CLASSES) for k in range(4)]
    items += [(13, 0, 64, True)]
    bench.source = lambda b: items.pop(0) if items else None
    for _ in range(60):
        await bench.cycle()
    assert int(dut.db_pending.value) >> 12 & 1, "function 12 shows no pending doorbell"
    fetched_before = len(bench.fetches)
    bench.stop_function(12)
    for _ in range(60):
        await bench.cycle()
    assert not int(dut.db_pending.value) >> 12 & 1, "function 12 still holds doorbells"
    assert len(bench.fetches) == fetched_before, "a stopped function was fetched"
    bench.stop &= ~(1 << 12)
    bench.fetch_ok |= 1 << 12
    items += [(12, 3, 1500, True)]
    for _ in range(40):
        await bench.cycle()
    await bench.drain()
    assert len(bench.fetches) == 2, f"{len(bench.fetches)} fetches, expected 2"
    bench.finish()


@cocotb.test()
async def test_commit(dut):
    """Quotas and caps lowered and raised while traffic runs."""
    bench = Bench(dut, 18)
    rng = bench.rng
    bench.default_config(quota=600, pc_cap=256)
    bench.release_delay = lambda: rng.randint(50, 300)
    await bench.start()
    bench.source = random_source(rng)
    for step in range(6):
        for _ in range(1000):
            await bench.cycle()
        for f in rng.sample(range(FUNCTIONS), 10):
            bench.set_quota(f, rng.choice([72, 100, 400, 2000]))
        bench.set_shift(rng.randrange(CLASSES), rng.choice([0, 1, 2]))
        bench.set_pc_cap(rng.randrange(PORTS), rng.randrange(CLASSES), rng.choice([72, 128, 256]))
    for f in range(FUNCTIONS):
        bench.set_quota(f, 1024)
    for c in range(CLASSES):
        bench.set_shift(c, 0)
    await bench.drain(limit=40000)
    assert len(bench.fetches) > 500
    assert cells(9216) <= TX_CELLS
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic empties every FIFO and account, and doorbells sent in the
    first cycle after it are fetched."""
    bench = Bench(dut, 19)
    rng = bench.rng
    bench.default_config(quota=300)
    bench.release_delay = lambda: rng.randint(20, 200)
    bench.fetch_ready_p = 0.7
    await bench.start()
    bench.source = random_source(rng)
    for _ in range(1500):
        await bench.cycle()
    assert int(dut.pool_used.value) > 0, "nothing in flight at the reset"
    bench = Bench(dut, 20)
    rng = bench.rng
    bench.default_config(quota=300)
    bench.release_delay = lambda: rng.randint(20, 200)
    await bench.start(clock=False)
    assert int(dut.db_pending.value) == 0, "doorbells left after reset"
    bench.source = random_source(rng)
    for _ in range(1500):
        await bench.cycle()
    await bench.drain()
    assert bench.doorbells_taken[0] == bench.t_init + 1, "no doorbell taken in the first cycle after reset"
    bench.finish()


@cocotb.test()
async def test_void_on_stop(dut):
    """Commands of a function that is stopped while they wait for m_fetch_ready are not
    offered, except one already on offer, and their outstanding entries come out void."""
    bench = Bench(dut, 18)
    bench.default_config()
    await bench.start()
    bench.fetch_ready_p = 0.0
    bench.ofs_ready_p = 0.0  # no data comes before its fetch has left
    items = [(12, c, 64 + 100 * k, True) for k in range(2) for c in range(CLASSES)]
    items += [(13, 0, 64 + k, True) for k in range(3)]
    bench.source = lambda b: items.pop(0) if items else None
    for _ in range(80):
        await bench.cycle()
    bench.stop_function(12)
    for _ in range(4):
        await bench.cycle()
    bench.fetch_ready_p = 1.0
    for _ in range(20):
        await bench.cycle()
    bench.ofs_ready_p = 1.0
    for _ in range(200):
        await bench.cycle()
    bench.stop &= ~(1 << 12)
    await bench.drain()
    assert bench.void_seen > 0, "no outstanding fetch came out void"
    late = [f for f in bench.fetch_funcs if f == 12]
    assert len(late) <= 1, f"{len(late)} fetches of the stopped function left"
    bench.finish()


# Outputs that must come from registers, and the inputs that must not reach them within
# a cycle. m_fetch_valid still follows func_stop in the cycle, because no fetch of a
# function may be offered once its FLR has started.
REGISTERED_OUTPUTS = ("s_db_ready", "m_dbc_valid", "m_dbc_queue", "m_fetch_valid", "m_fetch_func",
                      "m_fetch_class", "m_fetch_port", "m_fetch_len", "m_fetch_handle",
                      "ofs_valid", "ofs_handle", "ofs_void", "fetched_valid", "fetched_func",
                      "fetched_len", "rsv_valid", "rsv_func", "rsv_class", "rsv_port",
                      "rsv_cells", "cb_rsv_valid", "cb_rsv_cells", "db_pending", "db_ovf",
                      "err_valid", "err_func", "err_class", "commit_ack")
STOP_OUTPUTS = tuple(n for n in REGISTERED_OUTPUTS if n != "m_fetch_valid")


@cocotb.test()
async def test_registered_outputs(dut):
    """Under random traffic, every input of the scheduler is changed for part of each
    cycle and put back before the clock edge, and no output may move with it."""
    bench = Bench(dut, 23)
    rng = bench.rng
    bench.default_config(quota=400)
    bench.fetch_ready_p = 0.7
    bench.release_delay = lambda: rng.randint(10, 200)
    await bench.start()
    bench.source = random_source(rng)
    moved = []

    def outputs(names):
        return {n: str(getattr(dut, n).value) for n in names}

    async def probe(b):
        await Timer(500, unit="ps")
        trials = [
            (REGISTERED_OUTPUTS, {
                "init_done": 0, "fetch_ok": 0, "func_enable": 0, "cb_avail": 0,
                "s_db_valid": 1 - int(dut.s_db_valid.value), "s_db_func": rng.randrange(64),
                "s_db_class": rng.randrange(8), "s_db_len": rng.randrange(1 << 14),
                "m_fetch_ready": 1 - int(dut.m_fetch_ready.value),
                "ofs_ready": 1 - int(dut.ofs_ready.value), "cfg_commit": 1, "commit_req": 1}),
            (STOP_OUTPUTS, {"func_stop": (1 << FUNCTIONS) - 1}),
        ]
        for names, changes in trials:
            before = outputs(names)
            saved = {n: getattr(dut, n).value for n in changes}
            for n, v in changes.items():
                getattr(dut, n).value = v
            await Timer(500, unit="ps")
            after = outputs(names)
            for n, v in saved.items():
                getattr(dut, n).value = v
            await Timer(500, unit="ps")
            diff = [n for n in names if before[n] != after[n]]
            if diff:
                moved.append((b.t, sorted(changes), diff))

    bench.probe = probe
    for _ in range(1500):
        await bench.cycle()
    bench.probe = None
    await bench.drain()
    assert len(bench.fetches) > 200, "too few fetches to mean anything"
    assert not moved, f"outputs moved with inputs in the cycle: {moved[:3]}"
    bench.finish()


@cocotb.test()
async def test_cap_claim_hand_on_room(dut):
    """The hand-on search reads the room left under the cap with every reservation made
    against it, including the claimant's last one still on its way to the accounts. Port 0
    class 0 is capped at 144 cells and kept full by four functions' 1-cell frames, while J
    waits with 72-cell frames. The cap is let out one cell at a time, so the claimant's
    issue leaves no room and the claim must pass to the next function with a 1-cell head,
    not to J."""
    bench = Bench(dut, 21)
    j_func = 1
    small = [3, 7, 9, 12]
    bench.default_config(quota=144, pc_cap=200)
    for f in [j_func] + small:
        bench.set_port(f, 0)
    bench.set_pc_cap(0, 0, 144)
    bench.fetch_ready_p = 0.5
    bench.release_budget = 0
    await bench.start()
    flood = sweep_source([(f, 0) for f in small], 64)
    state = {"rung": 0, "ring": False}

    def source(b):
        if state["ring"] and state["rung"] < 12 and b.credited(j_func, 0):
            state["rung"] += 1
            return (j_func, 0, 9216, True)
        return flood(b)

    bench.source = source
    claim = dut.u_sched.u_claim
    searches = []  # (cycle, room read, room in the model)
    handons = []  # (cycle, last owner, next owner, next owner in the model)

    async def cycles(n):
        for _ in range(n):
            await bench.cycle()
            t = bench.t
            if int(claim.search_state.value) == 1 and int(claim.search_port.value) == 0 \
                    and int(claim.search_class.value) == 0:
                # The model shows an issue two cycles after its decision, so the one
                # decided in the cycle before is taken off here.
                latest = sum(size for ti, f, c, p, size in bench.issues
                             if p == 0 and c == 0 and ti == t)
                want = bench.cfg.pc_cap[0][0] - bench.view.pc[0][0] - latest
                searches.append((t, claim.search_room.value.to_signed(), want))
            if int(claim.search_state.value) == 2 and int(claim.search_port.value) == 0 \
                    and int(claim.search_class.value) == 0:
                last = int(claim.search_from.value)
                found = int(claim.next_found.value)
                owner = int(claim.next_func.value) if found else None
                handons.append((t, last, owner, waiting_after(last, searches[-1][2])))

    def waiting_after(last, room):
        """First function after the last owner, in function order, whose head on the cap
        fits its quota and class cap but not the room."""
        for k in range(1, FUNCTIONS):
            f = (last + k) % FUNCTIONS
            q = bench.cfg.queue(f, 0)
            fifo = bench.doorbells.fifo[q]
            if bench.cfg.port[f] != 0 or not fifo:
                continue
            n = cells(fifo[0][0])
            fits = (bench.view.func[f] + n <= bench.cfg.quota[f]
                    and bench.view.queue[q] + n <= bench.cfg.class_cap(f, 0))
            if fits and n > room:
                return f
        return None

    await cycles(600)
    state["ring"] = True
    await cycles(300)
    for _ in range(60):
        bench.release_budget = 1
        while bench.release_budget:
            await cycles(1)
        await cycles(30)
    bad = [row for row in searches if row[1] != row[2]]
    wrong = [row for row in handons if row[2] != row[3]]
    dut._log.info("%d searches of the cap, %d read a wrong room", len(searches), len(bad))
    dut._log.info("hand-ons (cycle, last owner, next owner, model) %s", handons)
    assert not bad, (f"{len(bad)} of {len(searches)} searches read a room other than the "
                     f"model's, (cycle, read, model) {bad[:4]}")
    assert not wrong, f"claim handed on to the wrong function, {wrong[:4]}"
    assert len(handons) >= 4, f"only {len(handons)} hand-ons of the cap"
    bench.release_budget = None
    await bench.drain(limit=40000)
    bench.finish()
