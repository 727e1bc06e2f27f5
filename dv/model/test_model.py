import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import (HEADROOM, MIN, SHARED, Frame, HostWfq, RxAdmission, RxConfig,  # noqa: E402
                   TurnsAhead, alpha_of, load)
from model import fairness  # noqa: E402

SMALL = load("small")
LARGE = load("large")


def one_function_config(build, **kw):
    cfg = RxConfig(build, **kw)
    cfg.host_quota = [build.rx_cells] * build.hosts
    return cfg


def test_alpha_every_code():
    size = 1000
    for code in range(10):
        cfg = one_function_config(SMALL, shared_size=size)
        cfg.alpha = [code] * SMALL.functions
        model = RxAdmission(cfg)
        admitted = 0
        for fid in range(2 * size):
            copies = model.admit(Frame(fid, 0, 1 << 3, 0, 100))
            admitted += copies[0].admitted
        # closed form: k + 1 <= a (S - k) for k = 0 .. admitted - 1
        a = alpha_of(code)
        expect = int((a * size - 1) / (1 + a)) + 1 if a * size >= 1 else 0
        expect = min(expect, size)
        assert admitted == expect, (code, admitted, expect)


def test_min_then_shared_then_drop():
    cfg = one_function_config(SMALL, shared_size=10)
    cfg.min[2] = 4
    cfg.alpha = [9] * SMALL.functions
    model = RxAdmission(cfg)
    pools = [model.admit(Frame(i, 0, 1 << 2, 1, 256))[0].pool for i in range(10)]
    assert pools == [MIN, MIN] + [SHARED] * 5 + [None] * 3


def test_host_quota():
    cfg = RxConfig(SMALL, shared_size=100)
    cfg.alpha = [9] * SMALL.functions
    cfg.host_quota = [6, 100]
    model = RxAdmission(cfg)
    got = [model.admit(Frame(i, 0, 1 << (i % 3), 0, 200))[0].admitted for i in range(6)]
    assert got == [True, True, True, False, False, False]


def test_headroom_once_per_frame():
    cfg = RxConfig(SMALL, shared_size=0)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 10
    model = RxAdmission(cfg)
    copies = model.admit(Frame(1, 0, 0b1111, 3, 9 * 128))
    assert [c.pool for c in copies] == [HEADROOM] * 4
    # a replicated frame charges its own share once, and never the headroom
    assert model.rep_hr_cells[0][3] == 9 and model.port_hr[0][3] == 0
    second = model.admit(Frame(2, 0, 0b1, 3, 9 * 128))
    assert second[0].pool == HEADROOM and model.port_hr[0][3] == 9
    third = model.admit(Frame(3, 0, 0b1, 3, 2 * 128))
    assert not third[0].admitted and model.stats["drop_lossless"][0] == 1
    for cp in copies[:3]:
        model.release(cp)
    assert model.rep_hr_cells[0][3] == 9
    model.release(copies[3])
    model.release(second[0])
    assert model.rep_hr_cells[0][3] == 0 and model.port_hr[0][3] == 0 and model.idle()


def test_ecn_after_admission():
    cfg = one_function_config(SMALL, shared_size=100)
    cfg.ecn_enable[1] = True
    cfg.ecn_thr[1] = 3
    cfg.alpha = [9] * SMALL.functions
    model = RxAdmission(cfg)
    marks = [model.admit(Frame(i, 0, 1, 1, 128))[0].ecn for i in range(5)]
    assert marks == [False, False, False, True, True]


def test_alpha_lowered_below_occupancy():
    cfg = one_function_config(SMALL, shared_size=100)
    cfg.alpha = [9] * SMALL.functions
    model = RxAdmission(cfg)
    copies = [model.admit(Frame(i, 0, 1, 0, 128))[0] for i in range(20)]
    assert all(c.admitted for c in copies)
    cfg.alpha[0] = 0
    assert not model.admit(Frame(99, 0, 1, 0, 128))[0].admitted
    for cp in copies:
        model.release(cp)
    assert model.admit(Frame(100, 0, 1, 0, 128))[0].admitted


def test_error_frame_releases():
    cfg = one_function_config(SMALL, shared_size=100)
    model = RxAdmission(cfg)
    copies = model.admit(Frame(1, 0, 0b110, 0, 1000))
    model.drop_frame(copies)
    assert model.idle()


def wfq_sequence(build, weights, frames_per_func, seed, sizes):
    rng = random.Random(seed)
    host = 1
    sched = HostWfq(build, host, weights)
    last = {}
    fid = 0
    for f in build.funcs_of(host):
        if weights[f] == 0:
            continue
        for _ in range(frames_per_func):
            sched.push(f, 0, fid, rng.choice(sizes))
            last[f] = fid
            fid += 1
    order = [(f, length, fid) for f, c, fid, length in sched.run()]
    return order, last


def test_wfq_bound_holds_in_model():
    weights = [0] * SMALL.functions
    for f, w in zip(SMALL.funcs_of(1)[:5], (3, 5, 7, 11, 200)):
        weights[f] = w
    funcs = [f for f in SMALL.funcs_of(1) if weights[f]]
    for seed in range(3):
        order, last = wfq_sequence(SMALL, weights, 300, seed, (60, 64, 129, 1500, 9216))
        window = fairness.backlogged_prefix(order, funcs, last)
        assert fairness.violations(window, weights, funcs) == []


def test_wfq_shares_follow_weights():
    weights = [0] * SMALL.functions
    funcs = SMALL.funcs_of(0)[:3]
    for f, w in zip(funcs, (3, 6, 9)):
        weights[f] = w
    order, last = wfq_sequence(SMALL, weights, 2000, 7, (1024,))
    window = fairness.backlogged_prefix(order, funcs, last)
    served = {f: sum(length for g, length, _ in window if g == f) for f in funcs}
    total = sum(served.values())
    for f in funcs:
        share = Fraction(weights[f], 18) * total
        assert abs(served[f] - share) <= fairness.GRANULE


def test_spread_detects_unfair_sequence():
    weights = {1: 1, 2: 1}
    seq = [(1, 9216, 0)] * 3 + [(2, 9216, 1)] * 3
    assert fairness.violations(seq, weights, [1, 2])


def test_classes_strict_first_then_dwrr():
    weights = [1] * SMALL.functions
    sched = HostWfq(SMALL, 0, weights, class_strict=[False, False, False, True],
                    class_weight=[1, 3, 1, 1])
    f = 2
    fid = 0
    for c in range(4):
        for _ in range(40):
            sched.push(f, c, fid, 512)
            fid += 1
    order = sched.run()
    classes = [c for _, c, _, _ in order]
    assert classes[:40] == [3] * 40
    rest = classes[40:]
    # class 1 takes three quanta for every one of classes 0 and 2 while all are backlogged
    head = rest[:60]
    assert abs(head.count(1) - 3 * head.count(0)) <= 4 and abs(head.count(0) - head.count(2)) <= 4
    assert sorted(fid for _, _, fid, _ in order) == list(range(160))


def test_headroom_pd_reserve():
    cfg = one_function_config(SMALL, shared_size=100)
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 10
    model = RxAdmission(cfg, free_pds=12)
    assert all(model.admit(Frame(k, 0, 0b10, 0, 64))[0].admitted for k in (1, 2))
    lossy = model.admit(Frame(3, 0, 0b10, 0, 64))[0]
    assert not lossy.admitted
    assert model.totals()["drop_lossy"] == 1
    lossless = model.admit(Frame(4, 0, 0b10, 3, 64))[0]
    assert lossless.admitted and lossless.pool == HEADROOM


def test_watchdog_drop_counted():
    cfg = one_function_config(SMALL, shared_size=100)
    cfg.lossless[0][3] = True
    cfg.wdog_drop.add(SMALL.queue(1, 3))
    model = RxAdmission(cfg)
    cp = model.admit(Frame(1, 0, 0b10, 3, 64))[0]
    assert not cp.admitted
    totals = model.totals(watchdog=True)
    assert totals["drop_lossy"] == 1 and totals["wdog_drop"] == 1 and totals["drop_lossless"] == 0
    assert "wdog_drop" not in model.totals()


def test_queue_events_match_function_events():
    """Per-queue drops and marks add up to the per-function ones, less the copies of
    replicated frames dropped whole, which belong to no queue."""
    rng = random.Random(7)
    cfg = one_function_config(SMALL, shared_size=300)
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 40
    cfg.ecn_enable[1] = True
    cfg.ecn_thr[1] = 5
    cfg.enable[9] = False
    cfg.wdog_drop.add(SMALL.queue(4, 3))
    cfg.rep_cells = 20
    model = RxAdmission(cfg)
    whole = {"drop_lossy": 0, "drop_lossless": 0}
    for fid in range(600):
        funcs = rng.sample(range(SMALL.functions), rng.choice((1, 1, 1, 2, 5)))
        bitmap = sum(1 << f for f in funcs)
        copies = model.admit(Frame(fid, 0, bitmap, rng.randrange(SMALL.classes),
                                   rng.randint(60, 3000)))
        if copies and copies[0].whole:
            whole["drop_lossless" if copies[0].lossless else "drop_lossy"] += copies[0].whole
    assert sum(whole.values()) > 0
    for key in ("drop_lossy", "drop_lossless", "wdog_drop", "mark"):
        per_queue = sum(model.qstats[key])
        assert per_queue + whole.get(key, 0) == sum(model.stats[key]), key
        assert per_queue > 0, key
    for f in range(SMALL.functions):
        for key in model.qstats:
            total = sum(model.qstats[key][SMALL.queue(f, c)] for c in range(SMALL.classes))
            assert total <= model.stats[key][f]


def test_replicated_lossless_copy_waits_at_head():
    """A lossless replicated copy that no pool takes waits with every copy behind it, unicast
    frames pass it, and it is admitted once its frame's headroom returns."""
    cfg = RxConfig(SMALL, shared_size=0)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.rep_cells = 16  # a share of 4 cells and PDs per pair
    model = RxAdmission(cfg)
    first = model.admit(Frame(1, 0, 0b11, 3, 4 * 128))
    assert [c.pool for c in first] == [HEADROOM] * 2
    held = model.admit(Frame(2, 0, 0b1100, 3, 2 * 128), now=0)
    assert [c.reason for c in held] == ["wait", "queued"]
    behind = model.admit(Frame(3, 0, 0b110000, 0, 128), now=1)
    assert [c.reason for c in behind] == ["queued"] * 2
    unicast = model.admit(Frame(4, 0, 1 << 6, 0, 128), now=2)
    assert unicast[0].reason == "limit" and model.waiting() == 4
    assert model.step(now=3) == [] and model.totals()["drop_lossless"] == 0
    model.release(first[0])
    assert model.step(now=4) == []
    model.release(first[1])
    decided = model.step(now=5, limit=None)
    assert decided == held + behind
    assert [c.pool for c in held] == [HEADROOM] * 2
    assert [c.reason for c in behind] == ["limit"] * 2
    for cp in held:
        model.release(cp)
    assert model.idle()


def test_wait_bound_refuses_the_head():
    """The head copy is refused as a lossless drop once it has waited the watchdog tick, and
    for one tick after that a lossless copy that no pool takes is refused at once."""
    cfg = RxConfig(SMALL, shared_size=0, wdog_tick=1000)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.rep_cells = 16  # a share of 4 cells and PDs per pair
    model = RxAdmission(cfg)
    first = model.admit(Frame(1, 0, 0b11, 3, 4 * 128))
    held = model.admit(Frame(2, 0, 0b1100, 3, 128), now=100)
    assert held[0].reason == "wait"
    assert model.step(now=1099) == []
    assert model.step(now=1100, limit=None) == held
    assert [c.reason for c in held] == ["limit"] * 2
    assert model.totals()["drop_lossless"] == 2
    later = model.admit(Frame(3, 0, 0b110000, 3, 128), now=2000)
    assert [c.reason for c in later] == ["limit"] * 2
    after = model.admit(Frame(4, 0, 0b11000000, 3, 128), now=3001)
    assert after[0].reason == "wait"
    for cp in first:
        model.release(cp)
    assert model.step(now=3002, limit=None) == after
    for cp in after:
        model.release(cp)
    assert model.idle()


def test_flr_clears_waiting_copies():
    """A frame accepted while a function is in FLR loses its copy at acceptance, and the sweep
    clears the function from the entries behind a waiting head. Neither is an event, and the
    waiting copy of a function in FLR is refused as a lossy drop when it is decided again."""
    cfg = RxConfig(SMALL, shared_size=0)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.rep_cells = 16  # a share of 4 cells and PDs per pair
    model = RxAdmission(cfg)
    first = model.admit(Frame(1, 0, 0b11, 3, 4 * 128))
    held = model.admit(Frame(2, 0, 0b1100, 3, 128), now=0)
    behind = model.admit(Frame(3, 0, 0b111000, 3, 128), now=1)
    assert [c.reason for c in held] == ["wait", "queued"]
    cfg.flr.update((3, 4))
    # the head entry is leaving the queue, so its copy for function 3 stays to be refused
    assert model.flr_sweep(3) == [behind[0]] and model.flr_sweep(4) == [behind[1]]
    masked = model.admit(Frame(4, 0, 0b11000, 3, 128), now=2)
    assert [c.reason for c in masked] == ["cleared"] * 2
    assert model.step(now=3, limit=None) == [] and model.waiting_copy is held[0]
    cfg.flr.add(2)
    assert model.step(now=4, limit=None) == held
    assert [c.reason for c in held] == ["disabled"] * 2 and model.waiting_copy is behind[2]
    assert model.totals()["drop_lossy"] == 2 and model.totals()["drop_lossless"] == 0
    assert model.entry_ends[-1] == (2, 2, False)
    for cp in first:
        model.release(cp)
    assert model.step(now=5, limit=None) == [behind[2]] and behind[2].admitted
    assert model.entry_ends[-2:] == [(3, 2, True), (4, 2, False)]
    model.release(behind[2])
    assert model.idle()


def test_waiting_copy_after_commit():
    """A commit that raises the headroom admits the waiting copy, and one that makes its class
    lossy turns its refusal into a lossy drop."""
    cfg = RxConfig(SMALL, shared_size=0)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.rep_cells = 16  # a share of 4 cells and PDs per pair
    model = RxAdmission(cfg)
    first = model.admit(Frame(1, 0, 0b11, 3, 4 * 128))
    held = model.admit(Frame(2, 0, 0b1100, 3, 128), now=0)
    assert model.step(now=1, limit=None) == []
    cfg.rep_cells = 20
    decided = model.step(now=2, limit=None)
    assert decided == held and [c.pool for c in held] == [HEADROOM] * 2
    later = model.admit(Frame(3, 0, 0b110000, 3, 128), now=3)
    assert later[0].reason == "wait"
    cfg.lossless[0][3] = False
    decided = model.step(now=4, limit=None)
    assert [c.reason for c in decided] == ["limit"] * 2
    assert model.totals()["drop_lossy"] == 2 and model.totals()["drop_lossless"] == 0
    for cp in first + held:
        model.release(cp)
    assert model.idle()


def test_entry_count_of_a_waiting_head():
    """The acceptance limits count an entry until its last copy leaves the head. A waiting copy
    has left it, and up to three issued copies behind it may have, so the count is a range."""
    cfg = RxConfig(SMALL, shared_size=0)
    cfg.host_quota = [0, 0]
    cfg.lossless[0][3] = True
    cfg.rep_cells = 16  # a share of 4 cells and PDs per pair
    cfg.rep_lossy = 3
    model = RxAdmission(cfg)
    first = model.admit(Frame(1, 0, 0b11, 3, 4 * 128))
    assert model.rep_entries() == (0, 0)
    held = model.admit(Frame(2, 0, 0b1100, 3, 128), now=0)
    assert held[0].reason == "wait" and model.rep_entries() == (0, 1)
    model.admit(Frame(3, 0, 0b110000, 3, 128), now=1)
    assert model.rep_entries() == (0, 2)
    model.admit(Frame(4, 0, 0b11000000, 3, 128), now=2)
    assert model.rep_entries() == (1, 3)
    lossy = model.admit(Frame(5, 0, 0b11, 0, 128), now=3)
    assert [c.reason for c in lossy] == ["rep_full"] * 2
    cfg.rep_lossy = 4
    lossy = model.admit(Frame(6, 0, 0b11, 0, 128), now=4)
    assert [c.reason for c in lossy] == ["queued"] * 2 and model.rep_entries() == (2, 4)
    for cp in first:
        model.release(cp)
    decided = model.step(now=5, limit=None)
    assert decided == held + [cp for cp in decided if cp.fid == 3]
    assert model.rep_entries() == (0, 2)
    for cp in decided:
        model.release(cp)
    last = model.step(now=6, limit=None)
    assert len(last) == 4 and model.rep_entries() == (0, 0)
    for cp in last:
        if cp.admitted:
            model.release(cp)
    assert model.idle()


def turn_ahead_case(withdraw, **rules):
    """Weights 1 and 8. Turn A of i has sent the first of two 1,024-byte frames and turn B
    (2,047 and 9,216 bytes) is decided when j, idle at virtual time, joins."""
    i, j = 1, 3
    sched = TurnsAhead({i: 1, j: 8}, withdraw=withdraw, **rules)
    sched.push(j, 0, 64)
    sched.decide()
    sched.serve()
    sched.serve()
    for fid, length in enumerate((1024, 1024, 2047, 9216, 2048, 2048, 2048), 1):
        sched.push(i, fid, length)
    sched.decide()
    sched.decide()
    sched.serve()
    sched.idle_sweep()
    for fid in range(100, 124):
        sched.push(j, fid, 1024)
    drain(sched)
    seq = sched.sent[1:]
    first_j = next(k for k, (f, _, _) in enumerate(seq) if f == j)
    return sum(n for f, n, _ in seq[:first_j] if f == i), sched


def drain(sched, limit=None):
    while sched.decide() is not None or sched.turns:
        sched.serve()
        if limit is not None and len(sched.sent) >= limit:
            break


def test_turn_ahead_without_withdraw_breaks_bound():
    sent_i, _ = turn_ahead_case(withdraw=False)
    assert sent_i == 13311
    assert sent_i > fairness.bound(1, 8) == 12672


def test_service_virtual_time_withdraws_turn_ahead():
    for key in ("start", "finish"):
        sent_i, sched = turn_ahead_case(withdraw=True, key=key)
        assert sched.withdrawn == 1
        assert sent_i == 2048
        assert sent_i <= fairness.bound(1, 8)


def search_window_case(key, tag_j, **rules):
    """Weights 1 and 8. Turn A of i [0, 2,048] has sent 64 of its 2,048 bytes and turn B
    [2,048, 4,096] (2,047 and 9,216 bytes) has been decided when j, idle at tag TAG_J, joins.
    Returns i's bytes from the join to j's first byte, the turns of j decided before B's
    decision again, and the scheduler."""
    i, j = 1, 3
    sched = TurnsAhead({i: 1, j: 8}, key=key, **rules)
    sched.tag[j] = Fraction(tag_j)
    for fid, length in enumerate((64, 1984, 2047, 9216, 2048, 2048), 1):
        sched.push(i, fid, length)
    assert sched.decide() == i and sched.decide() == i
    sched.serve()
    for fid in range(100, 132):
        sched.push(j, fid, 1024)
    drain(sched)
    seq = sched.sent[1:]
    first_j = next(k for k, (f, _, _) in enumerate(seq) if f == j)
    before = sum(n for f, n, _ in seq[:first_j] if f == i)
    b_first = next(k for k, (f, _, fid) in enumerate(seq) if fid == 3)
    j_ahead = sum(n for f, n, _ in seq[:b_first] if f == j)
    return before, j_ahead // 2048, sched


def test_search_window_start_tags_break_bound():
    """A search running when j joins at 2,148 decides B, whose start is below j's, so the
    start-tag rule keeps it."""
    before, _, sched = search_window_case("start", 2148)
    assert sched.withdrawn == 0
    assert before == 1984 + 2047 + 9216 > fairness.bound(1, 8)


def test_search_window_finish_tags():
    """B's finish tag is above j's, so B is named and decided again after every turn of j
    that finishes before it. From 2,148 that is seven turns. From the start tag of A, j
    also takes the eight turns that A's own tag span covers. From A's finish tag j's eighth
    turn ties with B and the pointer, past j, gives it to B."""
    for tag_j, rules, turns in ((2148, {}, 7), (0, {}, 15), (0, {"service": "finish"}, 7)):
        before, j_ahead, sched = search_window_case("finish", tag_j, **rules)
        assert sched.withdrawn == 1
        assert before == 1984 <= fairness.bound(1, 8)
        assert j_ahead == turns, (tag_j, rules)


def test_started_turn_is_kept():
    """A turn named after it has sent a frame is kept whole, with its credit, and the
    joiner waits for it."""
    i, j = 1, 3
    sched = TurnsAhead({i: 1, j: 8})
    for fid, length in enumerate((64, 1984, 64, 9216, 2048), 1):
        sched.push(i, fid, length)
    sched.decide()
    sched.decide()
    sched.serve()
    sched.serve()
    sched.serve()
    assert sched.turns[0]["frames"] == 1
    for fid in range(100, 108):
        sched.push(j, fid, 1024)
    assert sched.kept == 1 and sched.withdrawn == 0
    drain(sched)
    seq = [(f, n) for f, n, _ in sched.sent]
    first_j = seq.index((j, 1024))
    assert seq[:first_j] == [(i, 64), (i, 1984), (i, 64), (i, 9216)]


def test_refund_after_flr_gives_nothing():
    """A turn of i named while its grant waits comes back withdrawn only after the FLR of i
    has completed. The next tenant of i starts at V, and a weight-255 peer and the new
    tenant share the link within the bound."""
    i, j, k = 1, 2, 3
    sched = TurnsAhead({i: 1, j: 255, k: 8})
    sched.hold_dones = True
    for fid in range(1, 5):
        sched.push(i, fid, 2048)
    sched.decide()
    sched.decide()
    sched.serve()
    for fid in range(100, 104):
        sched.push(k, fid, 1024)
    assert len(sched.pending) == 1
    sched.flr(i)
    vtime = sched.vtime
    sched.release_dones()
    assert sched.withdrawn == 1
    assert sched.tag[i] == vtime and sched.credit[i] == 0
    drain(sched)
    start = len(sched.sent)
    fid = 1000
    for _ in range(40):
        sched.push(i, fid, 2048)
        sched.push(j, fid + 1, 2048)
        fid += 2
    drain(sched)
    window = fairness.backlogged_prefix(sched.sent[start:], [i, j], {i: fid - 2, j: fid - 1})
    assert fairness.violations(window, {i: 1, j: 255}, [i, j]) == []


def test_service_start_tag_breaks_bound():
    """Turn [0, 2,048] of a weight-1 function is in service while a weight-255 function
    stays backlogged with finish tags near 2,048. A weight-8 function that joins at the
    start tag of that turn is served seven turns before the weight-255 function's next
    frame. With the finish tag of the turn in service as Vs it is not."""
    def case(service):
        a, b, c = 1, 2, 3
        sched = TurnsAhead({a: 1, b: 255, c: 8}, service=service)
        for fid in range(700):
            sched.push(b, fid, 1024)
        sched.push(a, 1000, 2048)
        while sched.decide() != a:
            while sched.turns:
                sched.serve()
        sched.serve()
        sched.idle_sweep()
        for fid in range(2000, 2032):
            sched.push(c, fid, 1024)
        mark = len(sched.sent)
        drain(sched, limit=mark + 64)
        ahead = 0
        for f, n, _ in sched.sent[mark:]:
            if f == b:
                break
            ahead += n if f == c else 0
        return Fraction(ahead, 8)
    limit = fairness.bound(8, 255)
    assert case("start") == Fraction(14336, 8) > limit
    assert case("finish") <= limit


def random_joins(weights, ahead, seed, steps=20000, **rules):
    """Functions join and leave at random with up to three frames queued each and AHEAD
    turns decided ahead of service. Returns the bound's violations over every window in
    which a pair was backlogged, and the deliveries checked per pair."""
    rng = random.Random(seed)
    funcs = list(weights)
    sched = TurnsAhead(weights, **rules)
    on = {f: True for f in funcs}
    deliveries = []
    flags = {f: [] for f in funcs}
    fid = 0
    for step in range(steps):
        if step % 500 == 0:
            on = {f: rng.random() < 0.6 for f in funcs}
        for f in funcs:
            if on[f] and len(sched.queue[f]) < 3:
                fid += 1
                sched.push(f, fid, rng.choice((60, rng.randint(60, 9216), 9216)))
        if step % 64 == 0:
            sched.idle_sweep()
        while len(sched.turns) < ahead and sched.decide() is not None:
            pass
        before = {f: bool(sched.queue[f]) for f in funcs}
        frame = sched.serve()
        if frame is not None:
            deliveries.append((step, frame[0], frame[1], frame[2]))
            for f in funcs:
                flags[f].append(before[f] and bool(sched.queue[f]))
    bad, _, checked = fairness.window_check(deliveries, flags, weights, funcs)
    return bad, checked, sched


BOUND_RULES = {"service": "finish", "empty_refund": True}


def test_turns_ahead_bound_with_joins():
    """The finish-tag rules with the finish tag of the oldest unfinished turn as Vs and
    empty turns refunded keep every pair within the bound at one to six turns ahead, for
    weights 255 and 144 alone and among others."""
    mixed = {0: 1, 1: 255, 2: 144, 3: 8, 4: 37, 5: 200}
    for weights in ({0: 255, 1: 144}, mixed):
        for ahead in (1, 3, 6):
            bad, checked, sched = random_joins(weights, ahead, 11, **BOUND_RULES)
            assert bad == [], (weights, ahead, bad[:2])
            assert min(checked.values()) > 100
            assert ahead == 1 or sched.withdrawn > 0


def test_turns_ahead_rules_as_specified_break_bound():
    """With the finish-tag key alone, three turns ahead and weights 255 and 144 still exceed
    the bound, and so do five functions with no turn ahead. Either rule of BOUND_RULES
    alone leaves one of the two."""
    assert random_joins({0: 255, 1: 144}, 3, 11, steps=40000)[0]
    mixed = {0: 1, 1: 255, 2: 144, 3: 8, 4: 37}
    assert random_joins(mixed, 1, 11, steps=40000)[0]
    assert random_joins(mixed, 1, 11, steps=40000, service="finish")[0] == []
    assert random_joins(mixed, 3, 12, steps=40000, service="finish")[0]
    assert random_joins(mixed, 1, 11, steps=40000, empty_refund=True)[0]


def test_turns_the_bound_allows():
    assert fairness.turns_allowed(1, 1) == 5
    assert fairness.turns_allowed(1, 8) == 0
    assert fairness.turns_allowed(8, 1) == 44
