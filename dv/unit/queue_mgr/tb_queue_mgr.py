"""Queue manager tests. The pytest file picks which of them run on each build."""

from collections import deque

import cocotb

from qm_env import TURNS, QmEnv, config_from_env, standard_scheduler


def random_source(env, prob=1.0, queues=None, length=None):
    pool = list(range(env.queues)) if queues is None else list(queues)

    def src():
        if env.rng.random() >= prob:
            return None
        return (env.rng.choice(pool), env.random_pd(length))

    return src


def list_source(env, items):
    """Enqueues (cycle, qid, length) in order, each no earlier than its cycle."""
    todo = list(items)

    def src():
        if todo and todo[0][0] <= env.cycle:
            _, qid, length = todo.pop(0)
            return (qid, env.random_pd(length))
        return None

    return src


def directed_scheduler(env, plan):
    """Grants (cycle, out, qid, credit, desc) in order, each no earlier than its cycle."""
    todo = {o: [p for p in plan if p[1] == o] for o in range(env.outputs)}

    def pick(o):
        if todo[o] and todo[o][0][0] <= env.cycle:
            _, _, qid, credit, desc = todo[o].pop(0)
            return (qid, credit, desc)
        return None

    return pick


def owned(env, out):
    return [q for q in range(env.queues) if env.owner(q) == out]


async def preload(env, items):
    """Fills queues with no grant running, so the frames wait for the test's own grant."""
    env.scheduler = None
    base = env.stats["enq"]
    env.enq_src = list_source(env, [(0, q, n) for q, n in items])
    while env.stats["enq"] - base < len(items):
        await env.step()
    env.enq_src = None
    await env.run(4)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random enqueues over every queue with concurrent grants on every output."""
    env = QmEnv(dut, config_from_env(), seed=11)
    await env.start()
    dut._log.info("init_done %d cycles after reset", env.init_cycles)
    env.enq_src = random_source(env, prob=0.7)
    env.scheduler = standard_scheduler(env, again=0.2)
    env.deq_ready_prob = 0.8
    env.slot_delay = (1, 12)
    for phase in range(4):
        await env.run(3000)
        if phase == 1:
            longest = sorted(range(env.queues), key=env.queued, reverse=True)[:2]
            dut._log.info("flushing queues %s holding %s PDs", longest,
                          [env.queued(q) for q in longest])
            env.flush_queue.extend(longest)
    await env.drain()
    s = env.stats
    dut._log.info("random traffic: %s", s)
    assert s["deq"] + s["discard"] == s["enq"]
    assert s["flushes"] == 2
    for reason in ("CREDIT", "EMPTY", "DESC"):
        assert s[reason] > 0, f"no grant ended by {reason}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_same_cycle_enqueue(dut):
    """An enqueue meets the dequeue that empties a one-frame queue, at every offset."""
    env = QmEnv(dut, config_from_env(), seed=12)
    await env.start()
    top = dut.u_dut
    hits = {"same": 0, "after": 0, "rd_wr_same": 0, "rd_after_wr": 0}
    last = {"e1": None, "wr": None}

    def probe():
        e1 = int(top.e1_qid.value) if int(top.e1_valid.value) else None
        commit = int(top.commit_qid.value) if int(top.commit_any.value) else None
        if commit is not None and e1 == commit:
            hits["same"] += 1
        if commit is not None and last["e1"] == commit:
            hits["after"] += 1
        wr = int(top.u_tables.e1_tail.value) if int(top.e1_valid.value) else None
        rd = int(top.pd_rd_addr.value) if int(top.pd_rd_valid.value) else None
        if rd is not None and rd == wr:
            hits["rd_wr_same"] += 1
        if rd is not None and rd == last["wr"]:
            hits["rd_after_wr"] += 1
        last["e1"] = e1
        last["wr"] = wr

    env.probe = probe
    out = 1
    queues = owned(env, out)
    for offset in range(-2, 8):
        qid = queues[(offset + 2) % len(queues)]
        await preload(env, [(qid, 64)])
        g = env.cycle + 2
        env.scheduler = directed_scheduler(env, [(g, out, qid, 4000, 100)])
        env.enq_src = list_source(env, [(g + offset, qid, 64)])
        await env.run(16)
        env.scheduler = standard_scheduler(env, credit=(4000, 4000))
        await env.drain()
    dut._log.info("same-cycle cases: %s, done log %s", hits, env.done_log)
    for name, count in hits.items():
        assert count > 0, f"case {name} never happened"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_grant_ends(dut):
    """Grants end by credit, by descriptors and by an empty queue, with exact counts."""
    env = QmEnv(dut, config_from_env(), seed=13)
    await env.start()
    q0, q1, q2 = owned(env, 2)[:3]
    await preload(env, [(q0, 500)] * 10 + [(q1, 300)] * 6 + [(q2, 9216)] * 3)
    c = env.cycle
    env.scheduler = directed_scheduler(env, [
        (c, 2, q0, 1200, 50),  # 500, 1000, 1500: credit spent on the third
        (c, 2, q1, 30000, 2),  # descriptors run out after two
        (c, 2, q2, 30000, 9),  # queue empties after three
        (c, 2, q0, 1, 50),  # one frame on the smallest credit
        (c, 2, q0, 1000, 1),  # credit and descriptors both spent, DESC wins
        (c, 2, q0, 1000, 0),  # no descriptors at the start
        (c, 2, q0, 0, 5),  # no credit at the start
    ])
    await env.run(200)
    got = [(q, frames, total, reason) for _, _, q, frames, total, reason in env.done_log]
    dut._log.info("grant ends: %s", got)
    assert got == [(q0, 3, 1500, "CREDIT"), (q1, 2, 600, "DESC"), (q2, 3, 27648, "EMPTY"),
                   (q0, 1, 500, "CREDIT"), (q0, 1, 500, "DESC"), (q0, 0, 0, "DESC"),
                   (q0, 0, 0, "CREDIT")]
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_pcie_wait(dut):
    """A grant short of PCIe credit waits without ending and holds up only its output."""
    env = QmEnv(dut, config_from_env(), seed=14)
    await env.start()
    starved = 0
    grant_credit = {"cells": 0}
    env.pcie[starved] = 0

    def pcie_return(o):
        if o == starved:
            give = grant_credit["cells"]
            grant_credit["cells"] = 0
            return give
        return env.pcie_pending[o]

    env.pcie_return = pcie_return
    q = owned(env, starved)[0]
    await preload(env, [(q, 200), (q, 9216), (q, 64)])
    others = [x for o in range(1, env.outputs) for x in owned(env, o)]
    env.enq_src = random_source(env, prob=0.9, queues=others, length=64)
    c = env.cycle
    plan = directed_scheduler(env, [(c, starved, q, 30000, 10)])
    other_sched = standard_scheduler(env, credit=(2048, 2048), desc=(64, 64))
    env.scheduler = lambda o: plan(o) if o == starved else other_sched(o)
    await env.run(300)
    deq_before = env.stats["deq"]
    await env.run(1000)
    moved = env.stats["deq"] - deq_before
    assert env.grant_active[starved], "starved grant ended"
    assert env.deq_idx[q] == 0, "frame left without PCIe credit"
    dut._log.info("other outputs moved %d frames in 1000 cycles while output 0 waited", moved)
    assert moved > 800, "a waiting grant held up the other outputs"
    # Two cells let the first frame go, and the jumbo frame waits again.
    grant_credit["cells"] = 2
    await env.run(50)
    assert env.deq_idx[q] == 1 and env.grant_active[starved]
    grant_credit["cells"] = 71
    await env.run(50)
    assert env.deq_idx[q] == 1, "a 72-cell frame went on 71 cells"
    grant_credit["cells"] = 2
    await env.run(50)
    assert env.deq_idx[q] == 3 and not env.grant_active[starved]
    assert env.done_log[-1][2:] == (q, 3, 200 + 9216 + 64, "EMPTY") or any(
        d[2:] == (q, 3, 200 + 9216 + 64, "EMPTY") for d in env.done_log)
    env.pcie_return = None
    env.pcie[starved] = 4096
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slot_credits(dut):
    """An output sends only against its slots, one more PD per returned slot."""
    env = QmEnv(dut, config_from_env(), seed=15)
    await env.start()
    out = 3
    q = owned(env, out)[0]
    await preload(env, [(q, 64)] * 20)
    env.slot_hold[out] = True
    env.scheduler = directed_scheduler(env, [(env.cycle, out, q, 30000, 100)])
    await env.run(100)
    assert env.deq_idx[q] == env.egress, f"{env.deq_idx[q]} PDs left on {env.egress} slots"
    assert env.grant_active[out]
    for extra in range(1, 4):
        env.slot_hold[out] = False
        await env.step()
        env.slot_hold[out] = True
        await env.run(40)
        assert env.deq_idx[q] == env.egress + extra, "one returned slot, one more PD"
    env.slot_hold[out] = False
    await env.run(100)
    assert env.deq_idx[q] == 20 and not env.grant_active[out]
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_flush(dut):
    """A flush discards one queue while every output streams, and waits for a grant on it."""
    env = QmEnv(dut, config_from_env(), seed=16)
    await env.start()
    q = owned(env, 0)[1]
    await preload(env, [(q, 64)] * 40)
    env.slot_delay = (1, 2)
    others = [x for x in range(env.queues) if x != q]
    env.enq_src = random_source(env, prob=1.0, queues=others, length=64)
    sched = standard_scheduler(env, credit=(2048, 2048), desc=(64, 64))
    env.scheduler = sched
    env.flush_exclude = q
    await env.run(200)
    start = env.cycle
    env.flush_queue.append(q)
    env.enq_src = random_source(env, prob=1.0, queues=others + [q], length=64)
    while not env.flush_done_log:
        await env.step()
        assert env.cycle - start < 5000, "flush did not finish"
    flushed = env.commit_idx[q]
    spent = env.flush_done_log[0][0] - start
    dut._log.info("flush of %d PDs took %d cycles under full load", flushed, spent)
    assert flushed >= 40
    assert spent <= 16 * (flushed + 2) + 8, "flush got less than one cycle in 16"
    # every output streams here, so the flush must not take more than its share
    assert spent >= 12 * flushed, "flush took dequeue cycles that grants wanted"

    # A flush of a queue that a grant holds on a stalled output stops the grant at
    # its frame boundary and goes ahead while the output stays stalled.
    env.flush_exclude = None
    env.enq_src = None
    await env.drain()
    out = env.owner(q)
    await preload(env, [(q, 64)] * 12)
    base_deq, base_commit = env.deq_idx[q], env.commit_idx[q]
    env.slot_hold[out] = True
    env.scheduler = directed_scheduler(env, [(env.cycle, out, q, 30000, 100)])
    await env.run(40)
    assert env.deq_idx[q] - base_deq == env.egress, "the grant did not fill the output's slots"
    env.flush_queue.append(q)
    await env.run(40)
    assert len(env.flush_done_log) == 2, "a stalled output held up the flush"
    end = env.done_log[-1]
    assert end[2:4] == (q, env.egress) and end[5] == "ABORT", f"holding grant ended {end}"
    assert env.commit_idx[q] - base_commit == 12, "the flush left PDs behind"
    env.slot_hold[out] = False
    await env.run(100)
    env.scheduler = standard_scheduler(env)
    await env.drain()
    assert env.stats["discard"] >= 40


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_pd_exhaustion(dut):
    """pd_avail counts down to zero, enqueue stops there, and dequeues give PDs back."""
    env = QmEnv(dut, config_from_env(), seed=17)
    await env.start()
    env.enq_src = random_source(env, prob=1.0)
    seen = []
    while True:
        avail = int(dut.pd_avail.value)
        accepted = env.stats["enq"]
        assert avail == env.free_pds - accepted, f"pd_avail {avail} after {accepted} enqueues"
        seen.append(avail)
        if avail == 0 and env.cycle > 20 and seen[-5:] == [0] * 5:
            break
        await env.step()
    assert env.stats["enq"] == env.free_pds
    assert int(dut.enq_ready.value) == 0
    env.scheduler = standard_scheduler(env, credit=(200, 200), desc=(1, 1))
    await env.run(60)
    env.scheduler = None
    await env.run(20)
    held = sum(len(e) - env.deq_idx[q] for q, e in enumerate(env.entries))
    assert held == env.free_pds, "enqueues should refill the PDs given back"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_full_rate(dut):
    """Measures enqueues and dequeues per cycle with every output busy, and one stream."""
    env = QmEnv(dut, config_from_env(), seed=18)
    await env.start()
    env.slot_delay = (1, 2)
    env.enq_src = random_source(env, prob=1.0, length=64)
    env.scheduler = standard_scheduler(env, credit=(2048, 2048), desc=(64, 64))
    await env.run(500)
    lo = env.cycle
    await env.run(4000)
    hi = env.cycle
    enq_rate = env.rate(env.enq_cycles, lo, hi)
    deq_rate = env.rate(env.deq_cycles, lo, hi)
    dut._log.info("all outputs, %d queues: %.3f enqueues and %.3f dequeues per cycle",
                  env.queues, enq_rate, deq_rate)
    await env.drain()

    # One output streaming one queue
    q = owned(env, 1)[0]
    await preload(env, [(q, 64)] * 300)
    env.scheduler = directed_scheduler(env, [(env.cycle, 1, q, 30000, 1000)])
    lo = env.cycle
    base = env.deq_idx[q]
    while env.deq_idx[q] - base < 300:
        await env.step()
    window = [c for c in env.deq_cycles if c >= lo]
    assert len(window) == 300
    stream_rate = 299 / (window[-1] - window[0])
    dut._log.info("one queue on one output: %.3f dequeues per cycle", stream_rate)
    await env.drain()
    # The throughput budget asks for 0.83 frames per cycle each way.
    assert enq_rate >= 0.99, "enqueue below one per cycle"
    assert deq_rate >= 0.83, "dequeue below the budget"
    assert stream_rate >= 0.95, "one queue does not stream at one frame per cycle"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_pcie_wide_credit(dut):
    """A grant waiting for PCIe credit resumes when the credit has its top bit set."""
    env = QmEnv(dut, config_from_env(), seed=16)
    await env.start()
    out = 1
    q = owned(env, out)[0]
    await preload(env, [(q, 1500)] * 4)
    env.pcie[out] = 0
    env.scheduler = directed_scheduler(env, [(env.cycle, out, q, 30000, 100)])
    await env.run(50)
    assert env.deq_idx[q] == 0 and env.grant_active[out], "grant did not wait"
    env.pcie[out] = 1 << 15
    await env.run(100)
    got = [(qid, frames, reason) for _, _, qid, frames, _, reason in env.done_log]
    assert got == [(q, 4, "EMPTY")], f"grant ends {got}, expected four frames then empty"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_many_queue_rate(dut):
    """One output takes one 64-byte frame from each queue in turn, each queue its own
    grant, the grants after the first continuing the same credit."""
    env = QmEnv(dut, config_from_env(), seed=19)
    await env.start()
    env.slot_delay = (1, 2)
    queues = list(range(env.queues))
    await preload(env, [(q, 64) for q in queues])
    plan = list(queues)
    first = [True]

    def pick(o):
        if o != 0 or not plan:
            return None
        cont = 0 if first[0] else 1
        first[0] = False
        return (plan.pop(0), 30000, 1000, cont)

    env.scheduler = pick
    lo = env.cycle
    while sum(env.deq_idx) < len(queues):
        await env.step()
        assert env.cycle - lo < 20 * len(queues), "queues did not drain"
    window = [c for c in env.deq_cycles if c >= lo]
    rate = (len(window) - 1) / (window[-1] - window[0])
    dut._log.info("one output, one frame in each of %d queues: %.3f dequeues per cycle",
                  len(queues), rate)
    ends = [d for d in env.done_log if d[1] == 0]
    assert len(ends) == len(queues) and all(d[3] == 1 and d[5] == "EMPTY" for d in ends)
    env.scheduler = None
    await env.drain()
    assert rate >= 0.8, "switching queues costs more than a frame time in four"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_nonempty_at_rest(dut):
    """With no grant and no enqueue, the non-empty flags hold what the queues hold."""
    env = QmEnv(dut, config_from_env(), seed=20)
    await env.start()
    filled = [0, 1, env.queues - 1]
    await preload(env, [(q, 64) for q in filled])
    await env.run(50)
    flags = int(dut.q_nonempty.value)
    expected = sum(1 << q for q in filled)
    assert flags == expected, f"q_nonempty {flags:#x} at rest, queues hold {expected:#x}"
    env.scheduler = standard_scheduler(env)
    await env.drain()


def turn_scheduler(env, out, classes=4, credits=(128, 256, 2048), funcs=None):
    """A host scheduler stand-in that gives one function a turn at a time and grants
    every class of the turn back to back, the first with fresh credit and the rest
    continuing it, whether or not the class queue holds a frame."""
    mine = set(owned(env, out))
    if funcs is None:
        funcs = sorted({q // classes for q in mine
                        if all(q // classes * classes + c in mine for c in range(classes))})
    state = {"turn": [], "next": 0}

    def pick(o):
        if o != out:
            return None
        if not state["turn"]:
            f = funcs[state["next"] % len(funcs)]
            state["next"] += 1
            credit = env.rng.choice(credits)
            state["turn"] = [(f * classes + c, credit, 64, int(c > 0)) for c in range(classes)]
        return state["turn"].pop(0)

    return pick


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_turn_rate(dut):
    """One output takes turns over many queues holding one to three 64-byte frames,
    with class grants that find their queue empty and continuing grants left with no
    credit, and counts the cycles in which no frame left and why."""
    env = QmEnv(dut, config_from_env(), seed=21)
    await env.start()
    out = 0
    env.slot_delay = (1, 2)
    queues = owned(env, out)

    # Each queue is topped up to its own depth of zero to three frames, so a class
    # grant of a zero-depth queue always finds it empty.
    depth = {q: env.rng.choice([0, 1, 2, 3, 3]) for q in queues}

    def refill():
        low = [q for q in queues if env.queued(q) < depth[q]]
        if not low:
            return None
        return (env.rng.choice(low), env.random_pd(64))

    env.enq_src = refill
    env.scheduler = turn_scheduler(env, out, classes=env.classes)
    lost = {}
    cycles = {"n": 0, "frames": 0}
    last = {"cause": "no grant"}

    eng = dut.u_dut.g_out[out].u_engine
    ring = 2 * len(eng.state)
    held = {"sum": 0, "full": 0, "refused": 0, "reported": 0}

    def probe():
        cause = qm_read_cause(dut.u_dut, out)
        if measuring[0]:
            cycles["n"] += 1
            count = (int(eng.wr.value) - int(eng.act.value)) % ring
            held["sum"] += count
            held["full"] += count == len(eng.state)
            held["reported"] += int(eng.done_count.value)
            offered = int(dut.grant_valid.value) >> out & 1
            held["refused"] += offered and not int(dut.grant_ready.value) >> out & 1
            if int(dut.pcie_take_valid.value) & (1 << out):
                cycles["frames"] += 1
            else:
                key = last["cause"] or "PCIe credit"
                lost[key] = lost.get(key, 0) + 1
        last["cause"] = cause

    measuring = [False]
    env.probe = probe
    await env.run(2000)
    measuring[0] = True
    lo = env.cycle
    await env.run(20000)
    measuring[0] = False
    rate = cycles["frames"] / cycles["n"]
    ends = {}
    for cyc, o, _, frames, _, reason in env.done_log:
        if o == out and cyc >= lo:
            key = reason if frames else f"{reason} with no frame"
            ends[key] = ends.get(key, 0) + 1
    dut._log.info("turns over %d queues: %.4f frames per cycle, lost cycles %s, grant ends %s",
                  len(queues), rate, lost, ends)
    dut._log.info("grants held: %.2f on average, all %d slots held in %d cycles, "
                  "%.2f results waiting on average, a grant offered and not taken in %d cycles",
                  held["sum"] / cycles["n"], len(eng.state), held["full"],
                  held["reported"] / cycles["n"], held["refused"])
    env.scheduler = standard_scheduler(env)
    await env.drain()
    assert rate >= 0.8267, "one output below 0.8267 frames per cycle"


def qm_read_cause(top, out):
    """Why output OUT issued no PD read this cycle, from its grant engine's state, or
    None when it did. A cycle with no read costs the frame of the next cycle."""
    eng = top.g_out[out].u_engine
    if int(eng.rd_fire.value):
        return None
    if int(eng.act.value) == int(eng.wr.value):
        return "no grant"
    if int(eng.slot_count.value) <= int(eng.rdq.value):
        return "slot credit"
    if int(eng.rd_req.value) and not int(eng.rd_gnt.value):
        return "read port"
    if int(eng.rdq.value) and not int(eng.commit.value):
        return "PCIe credit"
    slots = len(eng.state)
    if int(eng.a_end.value):
        if int(eng.tgt_live.value):
            return "other"
        state = int(eng.state[int(eng.tgt.value) % slots].value)
        return "no grant" if state == 0 else "grant start"
    if not int(eng.a_ready.value):
        return "grant start"
    return "other"


def commit_log(env):
    """Records (cycle, output, qid) of every frame committed to an output."""
    log = []
    top = env.dut.u_dut

    def probe():
        takes = int(env.dut.pcie_take_valid.value)
        if takes:
            o = takes.bit_length() - 1
            log.append((env.cycle, o, int(top.commit_qid.value)))

    return log, probe


def queue_of(env, func, tclass):
    return func * env.classes + tclass


def owned_funcs(env, out):
    mine = set(owned(env, out))
    return [f for f in range(env.funcs)
            if all(queue_of(env, f, c) in mine for c in range(env.classes))]


async def hold_grants(env, out, plan):
    """Takes the grants of PLAN with the output's PCIe credit at zero, so they all
    wait in the grant engine, and returns with every one accepted."""
    env.pcie[out] = 0
    base = len(env.grant_hist[out])
    env.scheduler = directed_scheduler(env, [(env.cycle, out) + p for p in plan])
    while env.stats["grants"] < base + len(plan) or any(g is not None for g in env.grant_cur):
        await env.step()
    await env.run(6)


def fresh_turns(env, out, *turns):
    """TURNS moved together so that none repeats the number of the output's last grant,
    which the queue manager would take as the same turn going on."""
    last = env.turn_taken[out][0] if env.turn_taken[out] is not None else None
    shift = 0
    while last is not None and (last - shift) % TURNS in turns:
        shift += 1
    return [(t + shift) % TURNS for t in turns]


def turn_grants(env, plan):
    """(output, qid, credit, desc, cont[, turn]) tuples as a directed plan."""
    todo = list(plan)

    def pick(o):
        if todo and o == todo[0][0]:
            return tuple(todo.pop(0)[1:])
        return None

    return pick


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_dead_grants(dut):
    """Grants that end with no frame, empty or out of credit, cost no cycle: the
    frames of the live grants around them leave back to back."""
    env = QmEnv(dut, config_from_env(), seed=22)
    await env.start()
    out = 0
    fa, fb = owned_funcs(env, out)[:2]
    qa = [queue_of(env, fa, c) for c in range(4)]
    qb = [queue_of(env, fb, c) for c in range(4)]
    await preload(env, [(qa[0], 64)] * 2 + [(qa[3], 64)] * 2 + [(qb[0], 64)] * 3
                  + [(qb[1], 64), (qb[2], 64)] + [(qb[3], 64)] * 2)
    log, env.probe = commit_log(env)
    env.pcie[out] = 0
    env.scheduler = turn_grants(env, [
        (out, qa[0], 4000, 50, 0),  # two frames, then empty
        (out, qa[1], 0, 0, 1),  # empty
        (out, qa[2], 0, 0, 1),  # empty
        (out, qa[3], 0, 0, 1),  # two frames on the running credit
        (out, qb[0], 100, 50, 0),  # credit spent on the second frame
        (out, qb[1], 0, 0, 1),  # no credit left
        (out, qb[2], 0, 0, 1),  # no credit left
        (out, qb[3], 3000, 50, 0),  # new turn, two frames
    ])
    while env.stats["grants"] < 8:
        await env.step()
    await env.run(8)
    assert not log, "a frame left with no PCIe credit"
    env.pcie[out] = 4096
    await env.run(60)
    cycles = [c for c, o, _ in log if o == out]
    got = [(q, frames, reason) for _, o, q, frames, _, reason in env.done_log if o == out]
    dut._log.info("commit cycles %s, grant ends %s", cycles, got)
    assert got == [(qa[0], 2, "EMPTY"), (qa[1], 0, "EMPTY"), (qa[2], 0, "EMPTY"),
                   (qa[3], 2, "EMPTY"), (qb[0], 2, "CREDIT"), (qb[1], 0, "CREDIT"),
                   (qb[2], 0, "CREDIT"), (qb[3], 2, "EMPTY")]
    assert [q for _, _, q in log] == [qa[0]] * 2 + [qa[3]] * 2 + [qb[0]] * 2 + [qb[3]] * 2
    assert cycles == list(range(cycles[0], cycles[0] + 8)), "a dead grant cost a cycle"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_capped_grants(dut):
    """A grant with a cap stops once its own bytes reach the cap and passes on the credit
    it left, never past the cap or the turn's credit by more than one frame less one
    byte. A capped grant that continues a turn whose credit is spent ends with no frame
    and costs no cycle, and a grant with no cap is not held to one."""
    env = QmEnv(dut, config_from_env(), seed=23)
    await env.start()
    out = 0
    fa, fb = owned_funcs(env, out)[:2]
    qa = [queue_of(env, fa, c) for c in range(4)]
    qb = [queue_of(env, fb, c) for c in range(4)]
    await preload(env, [(qa[0], 64)] * 6 + [(qa[1], 64)] * 3 + [(qa[2], 300)] * 2
                  + [(qa[3], 64)] * 2 + [(qb[0], 64)] * 4 + [(qb[1], 64), (qb[2], 64)]
                  + [(qb[3], 64)] * 2)
    log, env.probe = commit_log(env)
    env.pcie[out] = 0
    ta, tb, tc = fresh_turns(env, out, 1, 2, 3)
    env.scheduler = turn_grants(env, [
        (out, qa[0], 1000, 50, 0, ta, 200),  # cap spent on the fourth frame, 744 left
        (out, qa[1], 0, 0, 1, ta, 100),  # cap spent on the second frame, 616 left
        (out, qa[2], 0, 0, 1, ta, 0),  # no cap, runs empty, 16 left
        (out, qa[3], 0, 0, 1, ta, 500),  # credit spent on the first frame
        (out, qb[0], 130, 50, 0, tb, 1000),  # credit spent on the third frame
        (out, qb[1], 0, 0, 1, tb, 100),  # no credit left
        (out, qb[2], 0, 0, 1, tb, 64),  # no credit left
        (out, qb[3], 3000, 50, 0, tc, 64),  # new turn, cap spent at once
    ])
    while env.stats["grants"] < 8:
        await env.step()
    await env.run(8)
    assert not log, "a frame left with no PCIe credit"
    env.pcie[out] = 4096
    await env.run(60)
    cycles = [c for c, o, _ in log if o == out]
    got = [(q, frames, total, reason) for _, o, q, frames, total, reason in env.done_log
           if o == out]
    dut._log.info("commit cycles %s, grant ends %s", cycles, got)
    assert got == [(qa[0], 4, 256, "CREDIT"), (qa[1], 2, 128, "CREDIT"),
                   (qa[2], 2, 600, "EMPTY"), (qa[3], 1, 64, "CREDIT"),
                   (qb[0], 3, 192, "CREDIT"), (qb[1], 0, 0, "CREDIT"),
                   (qb[2], 0, 0, "CREDIT"), (qb[3], 1, 64, "CREDIT")]
    assert [q for _, _, q in log] == ([qa[0]] * 4 + [qa[1]] * 2 + [qa[2]] * 2 + [qa[3]]
                                      + [qb[0]] * 3 + [qb[3]])
    assert cycles == list(range(cycles[0], cycles[0] + 13)), "a grant with no frame cost a cycle"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_random_caps(dut):
    """Random traffic with half of the grants capped, every result checked by the model."""
    env = QmEnv(dut, config_from_env(), seed=24)
    await env.start()
    env.enq_src = random_source(env, prob=0.7)
    env.scheduler = standard_scheduler(env, credit=(1, 2048), again=0.2, cap_share=0.5)
    env.deq_ready_prob = 0.8
    env.slot_delay = (1, 12)
    await env.run(8000)
    await env.drain()
    s = env.stats
    dut._log.info("random caps: %s", s)
    assert s["deq"] + s["discard"] == s["enq"]
    for reason in ("CREDIT", "EMPTY", "DESC"):
        assert s[reason] > 0, f"no grant ended by {reason}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_withdraw(dut):
    """A withdraw ends every held grant of the named turns that have sent no frame, the
    active one too, with no frame and in grant order, and leaves the other turns alone.
    A named turn that has sent a frame keeps all of its grants."""
    env = QmEnv(dut, config_from_env(), seed=23)
    await env.start()
    out = 1
    fa, fb = owned_funcs(env, out)[:2]
    qa0, qa1 = queue_of(env, fa, 0), queue_of(env, fa, 1)
    qb0, qb1 = queue_of(env, fb, 0), queue_of(env, fb, 1)
    qc0 = queue_of(env, fb, 2)
    await preload(env, [(q, 64) for q in (qa0, qa1, qb0, qb1, qc0) for _ in range(2)])
    log, env.probe = commit_log(env)
    env.pcie[out] = 0
    ta, tb, tc = fresh_turns(env, out, 3, 9, 4)
    env.scheduler = turn_grants(env, [
        (out, qa0, 4000, 50, 0, ta), (out, qa1, 0, 0, 1, ta),
        (out, qb0, 4000, 50, 0, tb), (out, qb1, 0, 0, 1, tb), (out, qc0, 4000, 50, 0, tc)])
    while env.stats["grants"] < 5:
        await env.step()
    await env.run(6)
    env.withdraw(env.cycle, out, (1 << ta) | (1 << tc))
    await env.run(4)
    env.pcie[out] = 4096
    await env.run(60)
    got = [(t, q, frames, reason) for _, o, q, frames, _, reason, t in env.done_turns(out)]
    dut._log.info("grant ends after a withdraw: %s", got)
    assert got == [(ta, qa0, 0, "WITHDRAWN"), (ta, qa1, 0, "WITHDRAWN"), (tb, qb0, 2, "EMPTY"),
                   (tb, qb1, 2, "EMPTY"), (tc, qc0, 0, "WITHDRAWN")]
    assert sorted({q for _, _, q in log}) == [qb0, qb1]
    # A turn that has sent a frame is kept whole: its grant in service and the grant
    # behind it both go on.
    await preload(env, [(q, 64) for q in (qa0, qa1) for _ in range(3)])
    held, held_b = env.queued(qa0), env.queued(qa1)
    env.pcie[out] = 0
    env.scheduler = turn_grants(env, [(out, qa0, 4000, 50, 0, ta), (out, qa1, 0, 0, 1, ta)])
    while env.stats["grants"] < 7:
        await env.step()
    await env.run(6)
    env.pcie[out] = 1
    while not [c for c, o, q in log if q == qa0 and o == out]:
        await env.step()
    env.withdraw(env.cycle, out, 1 << ta)
    await env.run(4)
    env.pcie[out] = 4096
    await env.run(40)
    got = [(q, frames, reason) for _, o, q, frames, _, reason, _ in env.done_turns(out)]
    assert got[-2:] == [(qa0, held, "EMPTY"), (qa1, held_b, "EMPTY")], f"{got[-2:]}"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_withdraw_at_commit(dut):
    """A withdraw of the second and third turns in every cycle around the hand-over from
    the first turn. A named grant whose first frame commits in the withdraw cycle or
    before keeps going, and one whose first frame would commit later is withdrawn."""
    env = QmEnv(dut, config_from_env(), seed=24)
    await env.start()
    out = 2 % env.outputs
    fa, fb = owned_funcs(env, out)[:2]
    qa, qb, qc = queue_of(env, fa, 0), queue_of(env, fb, 0), queue_of(env, fb, 1)
    seen = {"withdrawn": 0, "kept": 0, "at_handover": 0, "at_first_commit": 0,
            "after_first_commit": 0}
    for offset in range(0, 14):
        await preload(env, [(qa, 64)] * 4 + [(qb, 64)] * 2 + [(qc, 64)])
        log, commit_probe = commit_log(env)
        accepted = {}

        def probe():
            commit_probe()
            if int(dut.grant_valid.value) & int(dut.grant_ready.value) & (1 << out):
                accepted[len(accepted)] = env.cycle

        env.probe = probe
        start = env.cycle
        ta, tb, tc = fresh_turns(env, out, 1, 2, 3)
        env.scheduler = turn_grants(env, [
            (out, qa, 4000, 50, 0, ta), (out, qb, 4000, 50, 0, tb), (out, qc, 4000, 50, 0, tc)])
        w = start + offset
        mask = 0
        for _ in range(40):
            if env.cycle == w:
                # Only turns already taken may be named.
                mask = sum(1 << t for i, t in ((1, tb), (2, tc)) if i in accepted)
                if mask:
                    env.withdraw(w, out, mask)
            await env.step()
        ends = [(q, frames, reason) for _, o, q, frames, _, reason in env.done_log[-3:]]
        takes = [(c, q) for c, o, q in log if o == out]
        a_last = max(c for c, q in takes if q == qa)
        dut._log.info("withdraw at %+d of the first turn's last frame: %s", w - a_last, ends)
        assert ends[0] == (qa, 4, "EMPTY")
        # A named grant is withdrawn when its first frame would commit after the withdraw.
        expect_b = bool(mask >> tb & 1) and w <= a_last
        b_takes = [c for c, q in takes if q == qb]
        ahead_of_c = a_last if expect_b else max(b_takes)
        expect_c = bool(mask >> tc & 1) and w <= ahead_of_c
        assert (ends[1][2] == "WITHDRAWN") == expect_b, f"second turn {ends[1]}"
        assert (ends[2][2] == "WITHDRAWN") == expect_c, f"third turn {ends[2]}"
        if expect_b:
            seen["withdrawn"] += 1
            seen["at_handover"] += w == a_last
            assert not [q for _, q in takes if q == qb]
        else:
            seen["kept"] += 1
            b_first = min(c for c, q in takes if q == qb)
            assert b_first == a_last + 1, "the hand-over lost a cycle"
            seen["at_first_commit"] += w == b_first
            seen["after_first_commit"] += w == b_first + 1
        env.scheduler = standard_scheduler(env)
        await env.drain()
    dut._log.info("hand-over cases: %s", seen)
    assert seen["at_handover"] and seen["at_first_commit"] and seen["after_first_commit"], (
        f"hand-over cycle not hit: {seen}")


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_deep_queue_turns(dut):
    """One function with one deep queue of 64-byte frames on one output, with turns of
    128 to 2,048 bytes granted back to back while the queue is refilled at one frame
    per cycle. Each later grant of the queue follows the one ahead of it. The model
    checks FIFO order and every PD, and the frames per cycle over the window must reach
    the line rate of 0.8267 (window: 3,000 cycles after 500)."""
    env = QmEnv(dut, config_from_env(), seed=33)
    await env.start()
    out = 0
    env.slot_delay = (1, 2)
    q = owned(env, out)[0]
    await preload(env, [(q, 64)] * 64)
    env.enq_src = random_source(env, prob=1.0, queues=[q], length=64)

    def pick(o):
        if o != out:
            return None
        return (q, env.rng.choice((128, 256, 2048)), 64, 0)

    env.scheduler = pick
    deq = []

    def probe():
        if int(dut.pcie_take_valid.value) >> out & 1:
            deq.append(env.cycle)

    env.probe = probe
    await env.run(500)
    lo = env.cycle
    await env.run(3000)
    hi = env.cycle
    rate = sum(1 for c in deq if lo <= c < hi) / (hi - lo)
    ends = [d for d in env.done_log if d[1] == out and d[0] >= lo]
    frames = sum(d[3] for d in ends)
    dut._log.info("one deep queue, turns back to back: %.4f frames per cycle, %d grants, "
                  "%.2f frames per grant", rate, len(ends), frames / max(1, len(ends)))
    env.probe = None
    env.scheduler = standard_scheduler(env, again=0.5)
    await env.drain()
    assert rate >= 0.8267, "one deep queue below 0.8267 frames per cycle"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_flush_waiting_grant(dut):
    """Two grants of one queue wait for PCIe credit, the first with its PD read and the
    second following it, behind nothing. A flush of the queue ends both with no frame
    and takes every PD, the PD read by the first grant included, and once the credit
    returns no frame of the queue leaves. New frames of the queue then go out in order."""
    env = QmEnv(dut, config_from_env(), seed=34)
    await env.start()
    out = 2 % env.outputs
    f = owned_funcs(env, out)[0]
    q, other = queue_of(env, f, 0), queue_of(env, f, 1)
    await preload(env, [(q, 64)] * 5 + [(other, 64)] * 2)
    log, env.probe = commit_log(env)
    await hold_grants(env, out, [(q, 4000, 50), (q, 4000, 50), (other, 4000, 50)])
    eng = dut.u_dut.g_out[out].u_engine
    assert int(eng.wait_known.value), "setup: the first grant has not read its PD"
    env.flush_queue.append(q)
    while not env.flush_done_log:
        await env.step()
        assert env.cycle < 2000, "the flush of a queue with waiting grants was not taken"
    assert env.commit_idx[q] == 5, f"flush took {env.commit_idx[q]} of 5 PDs"
    env.pcie[out] = 4096
    await env.run(40)
    got = [(qid, frames, reason) for _, o, qid, frames, _, reason in env.done_log if o == out]
    dut._log.info("grant ends after the flush: %s", got)
    assert got == [(q, 0, "ABORT"), (q, 0, "ABORT"), (other, 2, "EMPTY")], got
    assert not [c for c, o, qid in log if qid == q], "a flushed queue sent a frame"
    await preload(env, [(q, 64)] * 3)
    env.scheduler = turn_grants(env, [(out, q, 4000, 50, 0), (out, q, 4000, 50, 0)])
    await env.run(40)
    env.scheduler = standard_scheduler(env)
    await env.drain()
    assert env.deq_idx[q] == 8 and env.stats["discard"] == 5


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_one_frame_grants(dut):
    """One output takes grants of exactly one 64-byte frame each, over its queues, while
    the queues are kept full and grants are offered every cycle. A cycle in which a
    grant taken at least three cycles before still owes its frame and nothing commits
    is a lost dequeue cycle. The count over the window must be zero (window: 4,000
    cycles after 500)."""
    env = QmEnv(dut, config_from_env(), seed=35)
    await env.start()
    out = 1 % env.outputs
    env.slot_delay = (1, 1)
    queues = owned(env, out)
    env.enq_src = lambda: (env.rng.choice([x for x in queues if env.queued(x) < 4] or queues),
                           env.random_pd(64))

    def pick(o):
        if o != out:
            return None
        busy = {g.qid for g in env.grant_active[o]}
        cands = [x for x in queues if env.queued(x) > 1 and x not in busy]
        if not cands:
            return None
        return (env.rng.choice(cands), 64, 1, 0)

    env.scheduler = pick
    lost = {"n": 0, "cycles": 0, "frames": 0}
    measuring = [False]
    taken = deque()  # cycles of grants taken in the last three cycles
    due = [0]  # grants taken at least three cycles before
    sent = [0]  # frames committed, the k-th belonging to the k-th grant

    def probe():
        if (int(dut.grant_valid.value) & int(dut.grant_ready.value)) >> out & 1:
            taken.append(env.cycle)
        while taken and taken[0] <= env.cycle - 3:
            taken.popleft()
            due[0] += 1
        commit = int(dut.pcie_take_valid.value) >> out & 1
        owed = due[0] > sent[0]
        sent[0] += commit
        if not measuring[0]:
            return
        lost["cycles"] += 1
        lost["frames"] += commit
        if owed and not commit:
            lost["n"] += 1

    env.probe = probe
    await env.run(500)
    measuring[0] = True
    await env.run(4000)
    measuring[0] = False
    dut._log.info("one frame per grant: %d frames in %d cycles, %d cycles lost with a grant "
                  "owing its frame", lost["frames"], lost["cycles"], lost["n"])
    env.probe = None
    env.scheduler = standard_scheduler(env)
    await env.drain()
    assert lost["n"] == 0, f"{lost['n']} dequeue cycles lost with a grant able to send"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_withdraw_whole_turn(dut):
    """A turn of two class grants is named in each cycle from three before to three after
    its first frame. The model keeps the turn when a frame of it committed in or before
    the withdraw cycle, and then every grant of the turn sends its frames. Otherwise both
    grants end withdrawn and the turn sends nothing. The next turn goes on either way."""
    env = QmEnv(dut, config_from_env(), seed=32)
    await env.start()
    out = 1 % env.outputs
    env.slot_delay = (1, 1)
    fa, fb = owned_funcs(env, out)[:2]
    qa, qc = queue_of(env, fa, 0), queue_of(env, fa, 1)
    qb0, qb1 = queue_of(env, fb, 0), queue_of(env, fb, 1)
    frames = {qa: 4, qb0: 2, qb1: 2, qc: 2}
    seen = {}

    async def one(offset):
        await preload(env, [(q, 64) for q, n in frames.items() for _ in range(n)])
        ta, tb, tc = fresh_turns(env, out, 5, 6, 7)
        plan = [(out, qa, 4000, 50, 0, ta), (out, qb0, 4000, 50, 0, tb),
                (out, qb1, 0, 0, 1, tb), (out, qc, 4000, 50, 0, tc)]
        log, env.probe = commit_log(env)
        env.scheduler = turn_grants(env, plan)
        start = env.cycle
        named = None
        base = len(env.done_log)
        for _ in range(60):
            if offset is not None and env.cycle == start + ref + offset:
                named = env.cycle
                env.withdraw(named, out, 1 << tb)
            await env.step()
        ends = [(q, n, reason) for _, o, q, n, _, reason in env.done_log[base:] if o == out]
        b_commits = [c for c, o, q in log if o == out and q in (qb0, qb1)]
        env.probe = None
        return start, named, ends, b_commits

    # Reference run with no withdraw gives the cycle of the turn's first frame.
    start, _, ends, b_commits = await one(None)
    ref = min(b_commits) - start
    assert ends == [(q, n, "EMPTY") for q, n in frames.items()], f"reference ends {ends}"
    for offset in range(-3, 4):
        start, named, ends, b_commits = await one(offset)
        decision = [d for d in env.withdraw_decisions() if d[1] == named]
        assert len(decision) == 1, f"withdraw at {named} named {decision}"
        kept = decision[0][3]
        # The model's decision: kept when the first frame committed by the withdraw cycle
        first = min(b_commits) if b_commits else None
        if first is not None:
            assert first - start == ref, "the turn's first frame moved"
        assert kept == (offset >= 0), f"offset {offset}: kept {kept}, first frame {first}"
        if kept:
            expect = [(q, n, "EMPTY") for q, n in frames.items()]
            assert len(b_commits) == 4
        else:
            expect = [(qa, 4, "EMPTY"), (qb0, 0, "WITHDRAWN"), (qb1, 0, "WITHDRAWN"),
                      (qc, 2, "EMPTY")]
            assert not b_commits, f"withdrawn turn sent frames at {b_commits}"
        dut._log.info("withdraw %+d cycles from the turn's first frame: %s", offset, ends)
        assert ends == expect, f"offset {offset}: ends {ends}, model {expect}"
        seen[offset] = "kept" if kept else "withdrawn"
        # Drain the frames left by the withdrawn turn.
        env.scheduler = standard_scheduler(env)
        await env.drain()
        env.scheduler = None
    dut._log.info("decisions by offset: %s", seen)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_pause(dut):
    """Pause rising mid-grant ends the grant at a frame boundary with no frame of the
    class committed from the next cycle, the next class of the turn goes on with the
    credit, and a grant of a paused class that becomes active ends with no frame."""
    env = QmEnv(dut, config_from_env(), seed=25)
    await env.start()
    out = env.outputs - 1
    f = owned_funcs(env, out)[0]
    q0, q1 = queue_of(env, f, 0), queue_of(env, f, 1)
    await preload(env, [(q0, 64)] * 12 + [(q1, 64)] * 3)
    log, env.probe = commit_log(env)
    env.scheduler = turn_grants(env, [(out, q0, 8000, 100, 0), (out, q1, 0, 0, 1)])
    while not [c for c, o, q in log if q == q0]:
        await env.step()
    await env.run(3)
    paused_at = env.cycle
    env.pause[out] = 1
    await env.run(30)
    q0_cycles = [c for c, o, q in log if q == q0]
    got = [(q, frames, reason) for _, o, q, frames, _, reason in env.done_log if o == out]
    dut._log.info("pause at cycle %d, class 0 commits %s, ends %s", paused_at, q0_cycles, got)
    assert max(q0_cycles) <= paused_at, "a paused class committed a frame after the pause"
    assert got[0][0] == q0 and got[0][2] == "PAUSED" and 0 < got[0][1] < 12
    assert got[1] == (q1, 3, "EMPTY"), "the next class did not go on with the credit"
    # A grant of the paused class ends at once.
    env.scheduler = turn_grants(env, [(out, q0, 8000, 100, 0)])
    await env.run(20)
    assert env.done_log[-1][2:] == (q0, 0, 0, "PAUSED")
    env.pause[out] = 0
    env.scheduler = turn_grants(env, [(out, q0, 8000, 100, 0)])
    await env.run(40)
    assert env.done_log[-1][2] == q0 and env.done_log[-1][5] == "EMPTY"
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_func_stop(dut):
    """A stopped function's grants end at a frame boundary with ABORT, held ones with no
    frame, while another function's grant on the same output goes on."""
    env = QmEnv(dut, config_from_env(), seed=26)
    await env.start()
    out = 3 % env.outputs
    fa, fb = owned_funcs(env, out)[:2]
    qa0, qa1, qb0 = queue_of(env, fa, 0), queue_of(env, fa, 1), queue_of(env, fb, 0)
    await preload(env, [(qa0, 64)] * 12 + [(qa1, 64)] * 3 + [(qb0, 64)] * 3)
    log, env.probe = commit_log(env)
    env.scheduler = turn_grants(env, [(out, qa0, 8000, 100, 0), (out, qa1, 0, 0, 1),
                                      (out, qb0, 8000, 100, 0)])
    while not [c for c, o, q in log if q == qa0]:
        await env.step()
    await env.run(2)
    stopped_at = env.cycle
    env.func_stop = 1 << fa
    await env.run(30)
    got = [(q, frames, reason) for _, o, q, frames, _, reason in env.done_log if o == out]
    dut._log.info("stop at cycle %d, ends %s", stopped_at, got)
    assert max(c for c, o, q in log if q in (qa0, qa1)) <= stopped_at
    assert got[0][0] == qa0 and got[0][2] == "ABORT" and 0 < got[0][1] < 12
    assert got[1] == (qa1, 0, "ABORT")
    assert got[2] == (qb0, 3, "EMPTY")
    env.func_stop = 0
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_held_grant_flush(dut):
    """On an output stalled for PCIe credit, grants of two other functions wait behind
    the active grant. A stop of one and a flush of the other's queue make both give
    up their queues at once, so the flushes of those queues and a flush of another
    function's queue finish while the output stays stalled. The stopped grants then
    end with no frame, in grant order, once the credit returns."""
    env = QmEnv(dut, config_from_env(), seed=29)
    await env.start()
    out = 1 % env.outputs
    other = (out + 1) % env.outputs
    fg, fa = owned_funcs(env, out)[:2]
    fc, fd = owned_funcs(env, other)[:2]
    qg, qa, qd, qc = (queue_of(env, fg, 0), queue_of(env, fa, 1), queue_of(env, fd, 2),
                      queue_of(env, fc, 3))
    await preload(env, [(qg, 64)] * 3 + [(qa, 64)] * 3 + [(qd, 64)] * 3 + [(qc, 64)] * 3)
    await hold_grants(env, out, [(qg, 30000, 10), (qa, 30000, 10), (qd, 30000, 10)])
    assert not env.done_log and env.deq_idx[qg] == 0, "setup: the stalled grant moved"

    # FLR stop of fa with its flush, and watchdog-style flushes of qc and qd
    stopped_at = env.cycle
    env.func_stop = 1 << fa
    env.flush_queue.extend([qa, qc, qd])
    take = env.outputs + 2  # cycles from an offer to its take
    bound = sum(take + 3 + 4 for _ in range(3))
    while len(env.flush_done_log) < 3:
        await env.step()
        assert env.cycle - stopped_at <= bound, (
            f"flushes done {[q for _, q in env.flush_done_log]} {bound} cycles after the "
            f"stop, with the output stalled behind the grant of queue {qg}")
    spent = env.cycle - stopped_at
    dut._log.info("three flushes done %d cycles after the stop (bound %d)", spent, bound)
    assert [q for _, q in env.flush_done_log] == [qa, qc, qd]
    for q in (qa, qc, qd):
        assert env.commit_idx[q] == 3, f"flush of queue {q} left PDs"
    assert not env.done_log, "a stopped grant reported ahead of the active grant"

    # Credit returns: the active grant sends, then the stopped ones end with no frame.
    env.pcie[out] = 4096
    await env.run(40)
    got = [(q, frames, reason) for _, o, q, frames, _, reason in env.done_log if o == out]
    assert got == [(qg, 3, "EMPTY"), (qa, 0, "ABORT"), (qd, 0, "ABORT")], f"ends {got}"
    env.func_stop = 0
    env.scheduler = standard_scheduler(env)
    await env.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_tx_ports(dut):
    """Transmit configuration: every port takes random traffic with PCIe credit tied to
    its maximum, then one port streams turns over all of its queues."""
    env = QmEnv(dut, config_from_env(), seed=27)
    await env.start()
    assert env.tx and all(p == 0xFFFF for p in env.pcie)
    env.enq_src = random_source(env, prob=0.8)
    env.scheduler = standard_scheduler(env)
    env.slot_delay = (1, 6)
    await env.run(4000)
    await env.drain()
    s = env.stats
    dut._log.info("TX ports: %s", s)
    assert s["deq"] == s["enq"] and s["deq"] > 1000


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_random_stops(dut):
    """Random traffic with withdraws, pauses and function stops coming and going on
    every output, checked by the model and the unit's assertions."""
    env = QmEnv(dut, config_from_env(), seed=28)
    await env.start()
    env.enq_src = random_source(env, prob=0.8, length=64)
    env.scheduler = standard_scheduler(env, credit=(64, 1024), desc=(1, 6), cont_share=0.6,
                                       again=0.2)
    env.slot_delay = (1, 4)
    rng = env.rng
    # Each stop holds for a few tens of cycles, so queues keep moving.
    paused = {}  # (output, class): last cycle
    stopped = {}  # function: last cycle
    for _ in range(6000):
        for o in range(env.outputs):
            if rng.random() < 0.02:
                # Turns held and closed, never the one that may still grow
                turns = {g.turn for g in env.grant_active[o]} - {env.turn_last[o]}
                mask = sum(1 << t for t in turns if rng.random() < 0.7)
                if mask:
                    env.withdraw(env.cycle, o, mask)
            if rng.random() < 0.01:
                paused[(o, rng.randrange(env.classes))] = env.cycle + rng.randint(2, 60)
        if rng.random() < 0.01:
            stopped[rng.randrange(env.funcs)] = env.cycle + rng.randint(2, 60)
        env.pause = [sum(1 << c for (p, c), end in paused.items() if p == o and end > env.cycle)
                     for o in range(env.outputs)]
        env.func_stop = sum(1 << f for f, end in stopped.items() if end > env.cycle)
        await env.step()
    env.pause = [0] * env.outputs
    env.func_stop = 0
    await env.drain()
    s = env.stats
    dut._log.info("random stops: %s", s)
    assert s["deq"] == s["enq"]
    for reason in ("WITHDRAWN", "PAUSED", "ABORT", "EMPTY", "CREDIT"):
        assert s[reason] > 0, f"no grant ended by {reason}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_flush_yield(dut):
    """A flush of 40 jumbo frames asked to yield after a few PDs ends within two cycles
    with PDs left. Flushes asked to yield from their offer still take one PD each, and a
    last flush with no yield takes the rest, so the queue is emptied in order."""
    env = QmEnv(dut, config_from_env(), seed=31)
    await env.start()
    q = owned(env, 0)[1]
    frames = 40
    await preload(env, [(q, 9216)] * frames)

    env.flush_queue.append(q)
    while env.flush_commits < 5:
        await env.step()
        assert env.cycle < 5000, "the flush committed no PD"
    env.flush_yield = True
    asked = env.cycle
    while not env.flush_done_log:
        await env.step()
        assert env.cycle - asked <= 3, "the flush did not yield after its PD"
    assert len(env.flush_more_log) == 1, "the yielded flush ended without PDs left"
    first = env.commit_idx[q]
    dut._log.info("flush yielded after %d PDs, %d cycles after the ask", first,
                  env.flush_done_log[-1][0] - asked)
    assert 5 <= first < frames

    for k in range(3):
        env.flush_queue.append(q)
        while len(env.flush_done_log) < k + 2:
            await env.step()
            assert env.cycle - asked < 200, "a yielding flush did not end"
        assert env.commit_idx[q] == first + k + 1, "a yielding flush took other than one PD"
    assert len(env.flush_more_log) == 4

    env.flush_yield = False
    env.flush_queue.append(q)
    while len(env.flush_done_log) < 5:
        await env.step()
        assert env.cycle - asked < 400, "the last flush did not end"
    assert len(env.flush_more_log) == 4, "a flush with no yield asked ended with PDs left"
    assert env.commit_idx[q] == frames, f"{frames - env.commit_idx[q]} PDs left"
    await env.run(8)
    assert not int(dut.q_nonempty.value) >> q & 1, "queue not empty after the last flush"
    await env.drain()
    assert env.deq_idx[q] == frames and env.stats["discard"] == frames
