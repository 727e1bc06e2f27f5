"""Lossless receive, watchdog and replication tests. Each test runs in its own simulation."""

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

LARGE = ["lossless_64", "lossless_129", "lossless_jumbo", "lossless_mix", "rep_broadcast_lossless"]
SMALL = ["wdog_stalled_host", "wdog_trickle_headroom", "wdog_trickle_occupancy",
         "wdog_broadcast_headroom", "rep_stalled_pds", "rep_headroom_last_copy",
         "rep_wait_headroom", "rep_wait_stalled_host", "lossless_rep_headroom",
         "rep_limit_over", "rep_limit_under", "rep_limit_lossless", "stats_pause_time"]
KNOWN = {}

_outcomes = {}


class KnownIssue(AssertionError):
    """The test failed on the check that a listed known issue breaks, and on nothing else."""


def outcomes(build, testcase):
    """Outcome of each test by name, as (kind, message), from the simulation of one test."""
    if (build, testcase) not in _outcomes:
        name = f"verif_lossless/top_{build}/{testcase}"
        args = ["-GSMALL=1"] if build == "small" else []
        try:
            run(name, "hum_tb_top", sources(), "tests_lossless", HERE, testcase=[testcase], seed=1,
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


def check(build, names, testcase):
    outcome = outcomes(build, testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    kind, message = outcome
    if kind.endswith("KnownIssue"):
        raise KnownIssue(message)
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
