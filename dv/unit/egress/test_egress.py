"""Unit test of the output link adapter."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_fifo.sv", "hum_egress.sv"]


def test_egress():
    run(
        name="egress",
        toplevel="hum_egress_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_egress_tb.sv"],
        test_module="tb_egress",
        test_dir=HERE,
    )
