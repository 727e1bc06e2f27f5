"""Directed tests of the statistics window and the register map. Each test runs in its own
simulation."""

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

BOTH = ["stats_latch", "stats_carry", "stats_clear", "stats_latch_rules", "stats_whole_drop",
        "stats_access_flood", "stats_errors", "reg_map_sweep"]
TESTS = {"small": BOTH, "large": BOTH + ["stats_tx_rebind"]}

_outcomes = {}


def selected(build):
    """STATS_ONLY narrows a run to some tests while debugging."""
    only = os.environ.get("STATS_ONLY")
    return [n for n in TESTS[build] if not only or n in only.split(",")]


def outcomes(build, testcase):
    """Outcome of each test by name, as (kind, message), from the simulation of one test."""
    if (build, testcase) not in _outcomes:
        name = f"verif_window/top_{build}/{testcase}"
        args = ["-GSMALL=1"] if build == "small" else []
        try:
            run(name, "hum_tb_top", sources(), "tests_window", HERE, testcase=[testcase], seed=1,
                extra_args=args, extra_env={"HUM_BUILD": build},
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
        _outcomes[(build, testcase)] = found
    return _outcomes[(build, testcase)]


def check(build, testcase):
    if testcase not in selected(build):
        pytest.skip("not in STATS_ONLY")
    outcome = outcomes(build, testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    kind, message = outcome
    assert kind == "passed", f"{testcase}: {kind}: {message}"


@pytest.mark.parametrize("testcase", TESTS["small"])
def test_small(testcase):
    check("small", testcase)


@pytest.mark.parametrize("testcase", TESTS["large"])
def test_large(testcase):
    check("large", testcase)
