"""Queue manager tests. The pytest file picks which of them run on each build."""

import cocotb

from qm_env import QmEnv, config_from_env, standard_scheduler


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
    env.scheduler = standard_scheduler(env)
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
        wr = int(top.pd_wr_addr.value) if int(top.pd_wr_valid.value) else None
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

    # A flush of a queue that a stalled grant holds waits for the grant to end.
    env.flush_exclude = None
    env.enq_src = None
    await env.drain()
    out = env.owner(q)
    await preload(env, [(q, 64)] * 12)
    env.slot_hold[out] = True
    env.scheduler = directed_scheduler(env, [(env.cycle, out, q, 30000, 100)])
    await env.run(40)
    env.flush_queue.append(q)
    await env.run(40)
    assert env.flush_active is None and env.flush_cur == q, "flush started on a walked queue"
    env.slot_hold[out] = False
    await env.run(100)
    assert len(env.flush_done_log) == 2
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
