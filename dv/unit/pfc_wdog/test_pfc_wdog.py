"""PFC and watchdog unit tests, behind the receive accounts."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


def test_pfc_wdog():
    run(
        name="pfc/pfc_wdog",
        toplevel="hum_pfc_tb",
        sources=rtl("hum_pkg.sv", "hum_ram_1r1w.sv", "hum_acct.sv", "hum_pfc_link.sv",
                 "hum_pfc_wdog.sv")
        + [HERE / "hum_pfc_tb.sv"],
        test_module="tb_pfc_wdog",
        test_dir=BUILD / "pfc" / "pfc_wdog",
    )
