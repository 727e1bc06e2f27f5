"""Unit tests of the function-level reset sequencer."""

from pathlib import Path
import sys

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


def test_flr():
    run(
        name="flr",
        toplevel="hum_flr_tb",
        sources=rtl("hum_pkg.sv", "hum_ffs.sv", "hum_flr.sv") + [HERE / "hum_flr_tb.sv"],
        test_module="tb_flr",
        test_dir=BUILD / "flr",
        extra_args=["-j", "2"],
    )
