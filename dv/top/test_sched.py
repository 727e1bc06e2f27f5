"""Host scheduler tests at line rate. Each test runs in its own simulation."""

import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(HERE))

from sim import BUILD, run  # noqa: E402
from test_top import sources  # noqa: E402

LARGE = ["line_rate_all_hosts", "line_rate_heavy_joins", "line_rate_dominant",
         "line_rate_dominant_classes", "line_rate_one_function_classes"]
SMALL = ["fairness_turn_ahead", "fairness_join_leave", "weight_commit_load",
         "fairness_join_at_vtime", "fairness_join_sweep", "fairness_join_commit",
         "fairness_join_flr", "fairness_weight_commits", "fairness_weight_commits_mix",
         "turn_credit_cleared"]
TURN_AHEAD = ("Known issue: a joiner starts at the finish tag of the turn in service, and a "
              "turn that waits for PCIe credit, named and refunded, is decided again ahead of "
              "it, so function 1 (weight 1) sends 13,311 bytes before function 3 (weight 8) "
              "against a bound of 12,672")
HEAVY_JOINS = ("Known issue: one host falls well below the line rate when one function takes "
               "half of its 64-byte frames (0.690 frames per cycle) and its held copies grow")
DOMINANT = ("Known issue: one host with three quarters of its 64-byte frames to one function "
            "is delivered well below the line rate over the second half and its held copies "
            "grow")
DOMINANT_CLASSES = ("Known issue: line_rate_dominant with another seed and dominant function "
                    "is delivered well below the line rate over the second half")
DOMINANT_SEED = ("Known issue: line_rate_dominant with other seeds and dominant functions is "
                 "delivered well below the line rate over the second half")
ONE_FUNCTION = ("Known issue: one host with every 64-byte frame to one function, spread over "
                "eight weighted classes, is delivered well below the line rate over the second "
                "half")
KNOWN = {"fairness_turn_ahead": TURN_AHEAD, "line_rate_heavy_joins": HEAVY_JOINS,
         "line_rate_dominant": DOMINANT,
         "line_rate_dominant_classes": DOMINANT_CLASSES,
         "line_rate_one_function_classes": ONE_FUNCTION}

_outcomes = {}


class KnownIssue(AssertionError):
    """Expected by the xfail marks and never raised, so that any other failure fails. A
    known issue is reported through pytest.xfail with its message, which gives the figure
    measured."""


def outcomes(build, testcase, env=None, suffix=""):
    """Outcome of each test by name, as (kind, message), from the simulation of one test."""
    if (build, testcase, suffix) not in _outcomes:
        name = f"verif_sched/top_{build}/{testcase}{suffix}"
        args = ["-GSMALL=1"] if build == "small" else []
        try:
            run(name, "hum_tb_top", sources(), "tests_sched", HERE, testcase=[testcase], seed=1,
                extra_args=args, extra_env={"HUM_BUILD": build, **(env or {})},
                build_name=f"top/{build}")
        except (AssertionError, SystemExit):
            pass  # each test reports its own outcome below
        found = {}
        xml = BUILD / name / "results.xml"
        if xml.exists():
            for case in ET.parse(xml).getroot().iter("testcase"):
                failure = case.find("failure")
                if failure is None:
                    failure = case.find("error")
                found[case.get("name")] = ("passed", "") if failure is None else (
                    failure.get("type") or "failed", failure.get("message") or "")
        _outcomes[(build, testcase, suffix)] = found
    return _outcomes[(build, testcase, suffix)]


def check(build, names, testcase, env=None, suffix=""):
    outcome = outcomes(build, testcase, env, suffix).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    kind, message = outcome
    if kind.endswith("KnownIssue"):
        pytest.xfail(message)
    assert kind == "passed", f"{testcase}: {kind}: {message}"


def marked(names):
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, raises=KnownIssue,
                                                       reason=KNOWN[name]))
            if name in KNOWN else name for name in names]


@pytest.mark.parametrize("testcase", marked(LARGE))
def test_large(testcase):
    check("large", LARGE, testcase)


@pytest.mark.parametrize("testcase", marked(SMALL))
def test_small(testcase):
    check("small", SMALL, testcase)


# Seeds of line_rate_dominant_seed. The first runs in make test, and every one of them with
# HUM_DOMINANT_SEEDS=all.
DOMINANT_SEEDS = [501, 502, 503, 504, 505, 506, 507, 508]
SEEDS_RUN = DOMINANT_SEEDS if os.environ.get("HUM_DOMINANT_SEEDS") == "all" else DOMINANT_SEEDS[:1]


@pytest.mark.xfail(strict=True, raises=KnownIssue, reason=DOMINANT_SEED)
@pytest.mark.parametrize("seed", SEEDS_RUN)
def test_dominant_seed(seed):
    check("large", LARGE, "line_rate_dominant_seed", env={"HUM_DOMINANT_SEED": str(seed)},
          suffix=f"_{seed}")
