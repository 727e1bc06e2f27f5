"""Top-level transmit tests, and checks of the transmit model on its own."""

import os
import random
import sys
import xml.etree.ElementTree as ET
from fractions import Fraction
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from model import load  # noqa: E402
from model import tx as txm  # noqa: E402
from sim import BUILD, run  # noqa: E402
from test_review import KnownIssue  # noqa: E402
from test_top import sources  # noqa: E402

LARGE = ["tx_smoke", "tx_throughput_64", "tx_throughput_129", "tx_throughput_jumbo", "tx_ets",
         "tx_token_many", "tx_paused_class", "tx_pfc"]
SMALL = ["tx_smoke", "tx_fairness", "tx_token_bucket", "tx_cap_claim", "tx_reset",
         "tx_backpressure", "tx_data_errors", "tx_budget_discard"]

# Tests that fail on a listed known issue, with the issue, by (build, test). ABORTS lists the
# ones where the issue is an RTL assertion that stops the simulation.
KNOWN = {}
ABORTS = set()

_outcomes = {}


def selected(names):
    """TX_ONLY narrows a run to some tests while debugging."""
    only = os.environ.get("TX_ONLY")
    return [n for n in names if not only or n in only.split(",")]


def outcomes(build, testcase):
    """Run one test in its own simulation and return its outcome by name as
    (passed, failure type, message)."""
    if (build, testcase) not in _outcomes:
        name = f"verif_tx/top_{build}/{testcase}"
        args = ["-GSMALL=1"] if build == "small" else []
        if os.environ.get("HUM_SIM_JOBS"):
            args += ["-j", os.environ["HUM_SIM_JOBS"]]
        try:
            run(name, "hum_tb_top", sources(), "tests_tx", HERE, testcase=[testcase],
                seed=1, extra_args=args, extra_env={"HUM_BUILD": build},
                build_name=f"top/{build}")
        except (AssertionError, SystemExit, RuntimeError):
            pass  # each test reports its own outcome below, and an abort leaves the rest out
        found = {}
        xml = BUILD / name / "results.xml"
        if xml.exists():
            for case in ET.parse(xml).getroot().iter("testcase"):
                failure = case.find("failure")
                if failure is None:
                    failure = case.find("error")
                if failure is None:
                    found[case.get("name")] = (True, "", "")
                else:
                    found[case.get("name")] = (False, failure.get("type") or "",
                                               failure.get("message") or "failed")
        _outcomes[(build, testcase)] = found
    return _outcomes[(build, testcase)]


def check(build, names, testcase):
    if testcase not in selected(names):
        pytest.skip("not in TX_ONLY")
    outcome = outcomes(build, testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    passed, kind, message = outcome
    if not passed and (kind.endswith("KnownIssue")
                       or (kind.endswith("SimFailure") and (build, testcase) in ABORTS)):
        raise KnownIssue(message)
    assert passed, f"{testcase}: {message}"


def params(names, build):
    out = []
    for name in names:
        reason = KNOWN.get((build, name))
        marks = [pytest.mark.xfail(strict=True, raises=KnownIssue, reason=reason)] if reason \
            else []
        out.append(pytest.param(name, marks=marks, id=name))
    return out


@pytest.mark.parametrize("testcase", params(LARGE, "large"))
def test_large(testcase):
    check("large", LARGE, testcase)


@pytest.mark.parametrize("testcase", params(SMALL, "small"))
def test_small(testcase):
    check("small", SMALL, testcase)


# MODEL
SMALL_BUILD = load("small")
LARGE_BUILD = load("large")


def test_model_line_rates():
    assert txm.wire_cycles(64) == Fraction(24192, 10000)
    assert txm.REQUIRED_64_PER_PORT == Fraction(4133, 10000) + Fraction(1, 30000)
    assert txm.line_rate(64) > txm.REQUIRED_64_PER_PORT
    assert round(float(txm.line_rate(129)), 4) == 0.2330
    assert round(float(txm.WIRE_BYTES_PER_CYCLE), 3) == 34.722


def test_model_doorbells():
    cfg = txm.TxConfig(SMALL_BUILD)
    cfg.enable[3] = False
    out = txm.doorbell_outcome
    assert out(cfg, 0, 0, 60) == txm.QUEUED
    assert out(cfg, 0, 3, 9216) == txm.QUEUED
    assert out(cfg, 0, 0, 59) == txm.ERROR
    assert out(cfg, 0, 0, 9217) == txm.ERROR
    assert out(cfg, 0, 4, 64) == txm.ERROR
    assert out(cfg, 34, 0, 64) == txm.ERROR
    assert out(cfg, 3, 0, 64) == txm.DISABLED
    assert out(cfg, 3, 0, 10) == txm.ERROR


def test_model_accounts():
    cfg = txm.TxConfig(SMALL_BUILD)
    cfg.quota[1] = 200
    cfg.cap_shift[2] = 1
    assert not cfg.check_rules()
    acct = txm.TxAccounts(cfg)
    acct.reserve(1, 2, 0, 72)
    assert acct.blocking(1, 2, 29) == ["class cap"]
    assert acct.blocking(1, 2, 28) == []
    acct.reserve(1, 0, 0, 128)
    assert acct.blocking(1, 0, 1) == ["quota"]
    assert acct.blocking(2, 0, 72) == []
    acct.reserve(2, 0, 0, 144)
    acct.reserve(3, 0, 0, 144)
    assert acct.blocking(4, 0, 97) == ["port-class cap"]
    for f, c, n in ((1, 2, 72), (1, 0, 128), (2, 0, 144), (3, 0, 144)):
        acct.release(f, c, 0, n)
    assert acct.idle()
    cfg.pc_cap[0][1] = 1024
    assert cfg.check_rules() == ["sum of TX_PC_CAP above the TX buffer"]


def test_model_tokens():
    assert txm.refills(0, 1024) == 1
    assert txm.refills(1023, 1024) == 1
    assert txm.refills(1024, 1024) == 2
    assert txm.fetch_allowance(10, 2880, 30000) == 110
    assert txm.send_allowance(10, 2880, 30000) == 110 + 9216


def fill(sched, funcs, tclass, total, rng, sizes=(60, 9216)):
    last = {}
    fid = max([0] + [x for q in sched.queues.values() for x, _ in q]) + 1
    for f in funcs:
        left = total[f]
        while left > 0:
            n = rng.randint(*sizes)
            sched.push(f, tclass, fid, n)
            last[f] = fid
            fid += 1
            left -= n
    return last


def test_model_function_fairness():
    rng = random.Random(5)
    cfg = txm.TxConfig(SMALL_BUILD)
    funcs = [0, 5, 17, 32, 33]
    weights = dict(zip(funcs, (3, 5, 7, 11, 19)))
    for f, w in weights.items():
        cfg.weight[f] = w
    sched = txm.PortScheduler(cfg, 0)
    last = fill(sched, funcs, 0, {f: 12000 * w for f, w in weights.items()}, rng)
    order = sched.run()
    seq = txm.backlogged_prefix([(f, n, fid) for f, _, fid, n in order], last)
    bad, worst = txm.violations([(k, n) for k, n, _ in seq], weights)
    assert not bad and worst > Fraction(1, 10)


def test_model_ets():
    rng = random.Random(6)
    cfg = txm.TxConfig(LARGE_BUILD)
    weighted = {0: 1, 1: 2, 2: 3, 3: 5}
    for c in range(8):
        cfg.class_strict[c] = c in (6, 7)
        cfg.class_weight[c] = weighted.get(c, 1)
    sched = txm.PortScheduler(cfg, 0)
    owner = {c: 2 * c for c in (0, 1, 2, 3, 6, 7)}
    last = {}
    for c, f in owner.items():
        total = 60000 if c in (6, 7) else 40000 * weighted[c]
        last.update({c: fill(sched, [f], c, {f: total}, rng)[f]})
    order = sched.run()
    classes = [c for _, c, _, _ in order]
    assert classes.index(6) > max(k for k, c in enumerate(classes) if c == 7)
    first_weighted = min(k for k, c in enumerate(classes) if c < 6)
    assert first_weighted > max(k for k, c in enumerate(classes) if c == 6)
    seq = txm.backlogged_prefix([(c, n, fid) for _, c, fid, n in order if c < 6], last)
    bad, _ = txm.violations([(k, n) for k, n, _ in seq], weighted)
    assert not bad
    share = {c: sum(n for k, n, _ in seq if k == c) for c in weighted}
    assert share[3] > 4 * share[0]


def test_model_bound_catches_unfair_order():
    weights = {1: 1, 2: 1}
    seq = [(1, 9216)] * 3 + [(2, 64)] * 10
    bad, _ = txm.violations(seq, weights)
    assert bad and bad[0][:2] == (1, 2)
