"""Unit tests of receive admission with its accounts."""

import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import ROOT, rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_rx_adm_pkg.sv", "hum_ram_1r1w.sv", "hum_fifo.sv",
           "hum_rx_adm_copyq.sv", "hum_rx_adm_issue.sv", "hum_rx_adm_reserve.sv", "hum_rx_adm_decide.sv",
           "hum_rx_adm_mark.sv", "hum_rx_adm_eop.sv",
           "hum_rx_rep_queue.sv", "hum_rx_rep_enq.sv",
           "hum_rx_rep_reserve.sv", "hum_rx_rep_hold.sv", "hum_rx_rep_close.sv",
           "hum_rx_rep_replay.sv", "hum_rx_adm_credit.sv", "hum_rx_admission.sv", "hum_acct.sv"]


# The random waiting-head run against the model is long, so it runs on its own.
WAIT_MODEL = "test_wait_model_random"


def cases():
    text = (HERE / "tb_admission.py").read_text()
    return re.findall(r"@cocotb\.test\(\)\nasync def (\w+)", text)


def admission(name, testcase):
    run(
        name=name,
        toplevel="hum_adm_tb",
        sources=rtl(*SOURCES) + [ROOT / "formal" / "hum_acct_check.sv", HERE / "hum_adm_tb.sv"],
        test_module="tb_admission",
        test_dir=HERE,
        testcase=testcase,
        build_name="admission",
    )


def test_admission():
    admission("admission", [c for c in cases() if c != WAIT_MODEL])


def test_admission_wait_model():
    admission("admission_wait_model", [WAIT_MODEL])


def test_ingress():
    run(
        name="ingress",
        toplevel="hum_ing_tb",
        sources=rtl("hum_pkg.sv", "hum_fifo.sv", "hum_rx_ingress.sv") + [HERE / "hum_ing_tb.sv"],
        test_module="tb_ingress",
        test_dir=HERE,
    )
