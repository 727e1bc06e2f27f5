"""Receive host scheduler unit tests on the small build and a shorter large run."""

import os
from pathlib import Path
import re
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_wfq_pkg.sv", "hum_ffs.sv", "hum_ram_1r1w.sv", "hum_wfq_selector.sv",
           "hum_rx_sched_pkg.sv", "hum_rx_sched_div.sv", "hum_rx_sched_wfq.sv",
           "hum_rx_sched_class.sv", "hum_rx_sched_pend.sv", "hum_rx_sched_rows.sv",
           "hum_rx_sched_turn.sv", "hum_rx_host_sched.sv"]

# Listed known issues, run on the small build only. A joiner starts at the finish tag
# of the turn in service, and when that turn was granted but had sent nothing, is
# named and refunded, it is decided again ahead of the joiner.
KNOWN = ["turn_ahead_granted_join", "withdraw_at_first_dequeue", "join_at_equal_virtual_times"]

# Listed known issue of the large build. With three quarters of the frames to one function
# the host falls behind the line rate, because the dominant function wins only its weighted
# share of the decisions.
KNOWN_LARGE = ["host_line_rate_dominant"]

TESTS = re.findall(r"@cocotb\.test\(\)\nasync def (\w+)", (HERE / "tb_host_sched.py").read_text())

# Checks that depend on the large build's sizes (65 functions and eight classes per
# host, two ports, functions past 63, the selector's decision interval) run on both
# builds. Every other check runs on the small build only.
LARGE_TESTS = ["charge_table", "decision_rate", "classes_strict_and_weighted",
               "weight_commit_charge", "host_line_rate", "join_leave_slow_link",
               "join_leave_random", "join_every_cycle_of_decision", "commit_under_load",
               "pcie_pool_fairness", "desc_beyond_functions", "dwrr_capped_back_to_back",
               "host_line_rate_one_function"]


def bench(large, name, tests):
    run(
        name=name,
        build_name=f"sched/host_sched_{'large' if large else 'small'}",
        toplevel="hum_hs_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_hs_tb.sv"],
        test_module="tb_host_sched",
        test_dir=HERE,
        testcase=tests,
        extra_args=[f"-GLARGE={large}"],
        extra_env={"HS_LARGE": str(large), "PYTHONPATH": str(HERE)},
    )


@pytest.mark.parametrize("large", [0, 1])
def test_host_sched(large):
    if os.environ.get("HS_TESTS"):
        tests = os.environ["HS_TESTS"].split(",")
    else:
        tests = [t for t in (LARGE_TESTS if large else TESTS) if t not in KNOWN]
    bench(large, f"sched/host_sched_{'large' if large else 'small'}", tests)


@pytest.mark.xfail(strict=True, raises=(AssertionError, SystemExit),
                   reason="known issue: a refunded turn in service is decided again ahead of "
                          "the joiner that named it")
def test_host_sched_known():
    bench(0, "sched/host_sched_known", KNOWN)


@pytest.mark.xfail(strict=True, raises=(AssertionError, SystemExit),
                   reason="known issue: one host at 64-byte line rate with one function taking "
                          "three quarters of the frames falls behind the line rate and its held "
                          "frames grow")
def test_host_sched_large_known():
    bench(1, "sched/host_sched_large_known", KNOWN_LARGE)
