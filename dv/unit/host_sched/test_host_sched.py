"""Receive host scheduler unit tests on the small build and a shorter large run."""

import os
from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_wfq_pkg.sv", "hum_ffs.sv", "hum_ram_1r1w.sv", "hum_wfq_selector.sv",
           "hum_rx_sched_pkg.sv", "hum_rx_sched_div.sv", "hum_rx_sched_wfq.sv",
           "hum_rx_sched_class.sv", "hum_rx_sched_pend.sv", "hum_rx_sched_rows.sv",
           "hum_rx_sched_turn.sv", "hum_rx_host_sched.sv"]


# Checks that depend on the large build's sizes (65 functions and eight classes per
# host, two ports, functions past 63, the selector's decision interval) run on both
# builds. Every other check runs on the small build only.
LARGE_TESTS = ["charge_table", "decision_rate", "classes_strict_and_weighted",
               "weight_commit_charge", "host_line_rate", "join_leave_slow_link",
               "join_leave_random", "join_every_cycle_of_decision", "commit_under_load",
               "pcie_pool_fairness"]


@pytest.mark.parametrize("large", [0, 1])
def test_host_sched(large):
    testcase = LARGE_TESTS if large else None
    if os.environ.get("HS_TESTS"):
        testcase = os.environ["HS_TESTS"].split(",")
    run(
        name=f"sched/host_sched_{'large' if large else 'small'}",
        toplevel="hum_hs_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_hs_tb.sv"],
        test_module="tb_host_sched",
        test_dir=HERE,
        testcase=testcase,
        extra_args=[f"-GLARGE={large}"],
        extra_env={"HS_LARGE": str(large), "PYTHONPATH": str(HERE)},
    )
