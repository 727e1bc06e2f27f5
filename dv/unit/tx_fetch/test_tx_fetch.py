"""Unit tests of the transmit fetch scheduler with its accounts."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_ffs.sv", "hum_rr_arb.sv", "hum_fifo.sv", "hum_ram_1r1w.sv",
           "hum_tx_fetch_sched_db.sv", "hum_tx_fetch_sched_ofq.sv", "hum_tx_fetch_sched_claim.sv",
           "hum_tx_fetch_sched_out.sv", "hum_tx_fetch_sched_check.sv",
           "hum_tx_fetch_sched_pick.sv", "hum_tx_fetch_sched.sv", "hum_tx_acct.sv"]


def test_tx_fetch():
    run(
        name="tx_fetch",
        toplevel="hum_txf_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_txf_tb.sv"],
        test_module="tb_tx_fetch",
        test_dir=HERE,
    )
