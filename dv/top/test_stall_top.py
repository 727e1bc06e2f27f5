"""Stalled hosts against the function-level reset and the watchdog. Each test runs in its own
simulation over the shared small build, so that the tests spread over the pytest workers."""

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

SMALL = ["stall_flr_watchdog", "stall_flr_jumbo_isolation", "stall_headroom_output",
         "stall_flr_pcie_credit", "stall_link_drop_descriptor", "stall_link_drop_status",
         "stall_link_replicated_headroom", "stall_link_descriptors", "stall_host_one_episode",
         "stall_link_shared_frame", "stall_reserve_refill", "stall_slow_host_lossy_ahead_1",
         "stall_slow_host_lossy_ahead_2", "stall_slow_host_lossy_ahead_3",
         "stall_slow_host_lossy_ahead_4", "stall_rep_copy_behind_lossy",
         "stall_rep_copy_stopped", "stall_full_rate_not_judged_0",
         "stall_full_rate_not_judged_1", "stall_rep_copy_slow_then_stopped",
         "stall_shared_slow_host", "stall_shared_stopped_host", "stall_owed_return_second_stop",
         "stall_last_beats_1", "stall_last_beats_2", "stall_last_beats_3",
         "stall_last_beats_short", "stall_last_beats_min", "stall_last_beats_replicated",
         "stall_last_beats_resume", "stall_last_beats_frame_end"]

# Tests that fail on a listed known issue, with the issue, by test.
KNOWN = {}

_outcomes = {}


class KnownIssue(AssertionError):
    """The test failed on the check that a listed known issue breaks, and on nothing else."""


def outcomes(testcase):
    """Outcome of each test by name, as (kind, message), from the simulation of one test."""
    if testcase not in _outcomes:
        name = f"verif_stall/top_small/{testcase}"
        try:
            run(name, "hum_tb_top", sources(), "tests_stall", HERE, testcase=[testcase],
                seed=1, extra_args=["-GSMALL=1"], extra_env={"HUM_BUILD": "small"},
                build_name="top/small")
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
        _outcomes[testcase] = found
    return _outcomes[testcase]


def marked(names):
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, raises=KnownIssue,
                                                       reason=KNOWN[name]))
            if name in KNOWN else name for name in names]


@pytest.mark.parametrize("testcase", marked(SMALL))
def test_small(testcase):
    outcome = outcomes(testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the small build"
    kind, message = outcome
    if kind.endswith("KnownIssue"):
        raise KnownIssue(message)
    assert kind == "passed", f"{testcase}: {kind}: {message}"
