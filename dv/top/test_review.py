"""Top-level tests of the design review cases. The long runs use the small build."""

import os
import re
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(HERE))

from sim import BUILD, run  # noqa: E402
from test_top import sources  # noqa: E402


class KnownIssue(AssertionError):
    """The test failed on the check that a listed known issue breaks, and on nothing else."""


def known_failure(build_dir):
    """Messages of the failed tests, and whether every failure was raised as a known issue."""
    xml = (build_dir / "results.xml").read_text()
    failures = re.findall(r'<failure message="([^"]*)" type="([^"]*)"', xml)
    known = bool(failures) and all(kind == "KnownIssue" for _, kind in failures)
    return known, "; ".join(message for message, _ in failures)


def top(build, testcase, seed=1, env=None, suffix=""):
    name = f"verif2/top_{build}/{testcase}{suffix}"
    args = ["-GSMALL=1"] if build == "small" else []
    try:
        run(name, "hum_tb_top", sources(), "tests_review", HERE, testcase=testcase, seed=seed,
            extra_args=args, extra_env={"HUM_BUILD": build, **(env or {})},
            build_name=f"top/{build}")
    except (AssertionError, SystemExit):
        known, message = known_failure(BUILD / name)
        if known:
            raise KnownIssue(message) from None
        raise AssertionError(message or f"{testcase} did not run") from None


SMALL = ["review_headroom_cells", "review_replicated_stalled", "review_release_at_read",
         "review_length_mismatch", "review_pcie_fairness", "review_same_cycle_enqueue",
         "review_fixed_quantum", "review_byte_credit"]

ONE_HOST_RATE = ("Known issue: one host receives 64-byte frames spread over many queues "
                 "slightly below the line rate of both ports")


@pytest.mark.parametrize("testcase", SMALL)
def test_small(testcase):
    top("small", testcase)


# Host 0 every run, and one other host chosen by HUM_RATE_SEED, because a run of the large
# build per host would add about half an hour of CI time.
RATE_SEED = int(os.environ.get("HUM_RATE_SEED", "1"))
RATE_HOSTS = [0, 1 + (RATE_SEED - 1) % 3]


# Hosts 1 to 3 reach the line rate, and host 0 stays below it.
RATE_KNOWN = {0}


@pytest.mark.parametrize("host", [
    pytest.param(h, marks=pytest.mark.xfail(strict=True, raises=KnownIssue,
                                            reason=ONE_HOST_RATE) if h in RATE_KNOWN else ())
    for h in RATE_HOSTS])
def test_review_egress_fifo(host):
    top("large", "review_egress_fifo", env={"HUM_RATE_HOST": str(host)}, suffix=f"_host{host}")


def test_review_broadcast():
    top("large", "review_broadcast")


def test_review_lossless_pds():
    top("small", "review_lossless_pds")
