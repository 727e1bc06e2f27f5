"""Unit tests of receive admission with its accounts."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import ROOT, rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_rx_adm_pkg.sv", "hum_ram_1r1w.sv", "hum_fifo.sv",
           "hum_rx_adm_copyq.sv", "hum_rx_adm_decide.sv",
           "hum_rx_rep_queue.sv", "hum_rx_rep_enq.sv",
           "hum_rx_rep_reserve.sv", "hum_rx_rep_hold.sv", "hum_rx_rep_close.sv",
           "hum_rx_rep_replay.sv", "hum_rx_admission.sv", "hum_acct.sv"]


def test_admission():
    run(
        name="admission",
        toplevel="hum_adm_tb",
        sources=rtl(*SOURCES) + [ROOT / "formal" / "hum_acct_check.sv", HERE / "hum_adm_tb.sv"],
        test_module="tb_admission",
        test_dir=HERE,
    )


def test_ingress():
    run(
        name="ingress",
        toplevel="hum_ing_tb",
        sources=rtl("hum_pkg.sv", "hum_fifo.sv", "hum_rx_ingress.sv") + [HERE / "hum_ing_tb.sv"],
        test_module="tb_ingress",
        test_dir=HERE,
    )
