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


@pytest.mark.parametrize("large", [0, 1])
def test_host_sched(large):
    run(
        name=f"sched/host_sched_{'large' if large else 'small'}",
        toplevel="hum_hs_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_hs_tb.sv"],
        test_module="tb_host_sched",
        test_dir=HERE,
        testcase=os.environ["HS_TESTS"].split(",") if os.environ.get("HS_TESTS") else None,
        extra_args=[f"-GLARGE={large}"],
        extra_env={"HS_LARGE": str(large), "PYTHONPATH": str(HERE)},
    )
