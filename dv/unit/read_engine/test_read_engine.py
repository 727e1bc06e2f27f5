"""Unit test of the read engine with the host egress adapters."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_ffs.sv", "hum_rr_arb.sv", "hum_fifo.sv", "hum_re_context.sv",
           "hum_re_accounts.sv", "hum_re_release.sv", "hum_read_engine.sv", "hum_egress.sv"]


@pytest.mark.parametrize("small", [0, 1])
def test_read_engine(small):
    name = f"read_engine/{'small' if small else 'large'}"
    run(
        name=name,
        toplevel="hum_re_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_re_tb.sv"],
        test_module="tb_read_engine",
        test_dir=BUILD / name,
        extra_args=[f"-GSMALL={small}"],
        extra_env={"HUM_RE_SMALL": str(small)},
    )
