"""Cell buffer unit tests on a small configuration and on the large receive size."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

from sim import BUILD, ROOT, rtl, run  # noqa: E402

RTL_FILES = [
    "hum_pkg.sv", "hum_ram_1rw.sv", "hum_ram_1r1w.sv", "hum_fifo.sv", "hum_ffs.sv",
    "hum_rr_arb.sv", "hum_cb_link_bank.sv", "hum_cb_copy_count.sv", "hum_cb_reclaim.sv",
    "hum_cell_buffer.sv",
]

SIZES = {
    # name: cells, banks, largest frame in cells, random cycles, tests
    "small": (256, 8, 8, 20000, None),
    "rx_large": (32768, 16, 72, 12000, "random_traffic,throughput,reset_mid_traffic"),
}


@pytest.mark.parametrize("size", list(SIZES))
def test_cell_buffer(size):
    cells, banks, max_cells, cycles, tests = SIZES[size]
    name = f"cellbuf/{size}"
    run(
        name=name,
        toplevel="hum_cb_tb_top",
        sources=rtl(*RTL_FILES) + [ROOT / "formal" / "hum_cb_check.sv", HERE / "hum_cb_tb_top.sv"],
        test_module="tb_cell_buffer",
        test_dir=BUILD / name,
        testcase=tests.split(",") if tests else None,
        extra_args=[f"-GCELLS={cells}", f"-GBANKS={banks}"],
        extra_env={
            "HUM_CB_CELLS": str(cells),
            "HUM_CB_BANKS": str(banks),
            "HUM_CB_MAX_CELLS": str(max_cells),
            "HUM_CB_CYCLES": str(cycles),
        },
    )
