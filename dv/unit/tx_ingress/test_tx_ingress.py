"""Unit tests of transmit ingress."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_fifo.sv", "hum_frame_check.sv", "hum_tx_ingress.sv"]


def test_tx_ingress():
    run(
        name="tx_ingress",
        toplevel="hum_txi_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_txi_tb.sv"],
        test_module="tb_tx_ingress",
        test_dir=HERE,
    )
