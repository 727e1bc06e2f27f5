"""Selector unit tests at the RX, TX and example sizes."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, ROOT, rtl, run  # noqa: E402

SIZES = [
    (4, 8, 2),
    (4, 8, 3),
    (8, 20, 2),
    (65, 20, 3),
    (65, 20, 2),
    (260, 20, 3),
]


@pytest.mark.parametrize("n,key_w,slices", SIZES)
def test_selector(n, key_w, slices):
    name = f"sched/selector_{n}_{key_w}_{slices}"
    run(
        name=name,
        toplevel="hum_sel_tb",
        sources=rtl("hum_pkg.sv", "hum_wfq_pkg.sv", "hum_ffs.sv", "hum_wfq_selector.sv")
        + [ROOT / "formal" / "hum_sel_check.sv", HERE / "hum_sel_tb.sv"],
        test_module="tb_selector",
        test_dir=HERE,
        extra_args=[f"-GN={n}", f"-GKEY_W={key_w}", f"-GSLICES={slices}"],
        extra_env={"SEL_N": str(n), "SEL_KEY_W": str(key_w), "SEL_SLICES": str(slices)},
    )
