"""Requirement tests of the top level. Each test runs in its own simulation over the shared
build, so that the tests spread over the pytest workers."""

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

LARGE = ["req_isolation_line_rate", "req_tx_port_stall"]
SMALL = ["req_isolation_flood", "req_isolation_flood_backlogged", "req_isolation_lossless",
         "req_tag_wrap_rejoin", "req_isolation_lossless_cotenant", "req_isolation_lossless_mixed"]

# Tests that fail on a listed known issue, with the issue, by (build, test).
KNOWN = {
}

_outcomes = {}


class KnownIssue(AssertionError):
    """The test failed on the check that a listed known issue breaks, and on nothing else."""


def selected(names):
    """REQ_ONLY narrows a run to some tests while debugging."""
    only = os.environ.get("REQ_ONLY")
    return [n for n in names if not only or n in only.split(",")]


def outcomes(build, testcase):
    """Outcome of each test by name, as (kind, message), from the simulation of one test."""
    if (build, testcase) not in _outcomes:
        name = f"verif_req/top_{build}/{testcase}"
        args = ["-GSMALL=1"] if build == "small" else []
        try:
            run(name, "hum_tb_top", sources(), "tests_req", HERE, testcase=[testcase],
                seed=1, extra_args=args, extra_env={"HUM_BUILD": build},
                build_name=f"top/{build}")
        except (AssertionError, SystemExit, RuntimeError):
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
    if testcase not in selected(names):
        pytest.fail(f"{testcase} left out by REQ_ONLY, so it did not run")
    outcome = outcomes(build, testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    kind, message = outcome
    if kind.endswith("KnownIssue"):
        raise KnownIssue(message)
    assert kind == "passed", f"{testcase}: {kind}: {message}"


def marked(build, names):
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, raises=KnownIssue,
                                                       reason=KNOWN[(build, name)]))
            if (build, name) in KNOWN else name for name in names]


@pytest.mark.parametrize("testcase", marked("large", LARGE))
def test_large(testcase):
    check("large", LARGE, testcase)


@pytest.mark.parametrize("testcase", marked("small", SMALL))
def test_small(testcase):
    check("small", SMALL, testcase)
