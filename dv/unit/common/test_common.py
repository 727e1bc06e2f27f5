"""Unit tests of the shared primitives."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


def build(name, toplevel, files, module, params, env):
    args = [f"-G{key}={val}" for key, val in params.items()]
    run(
        name=f"common/{name}",
        toplevel=toplevel,
        sources=rtl(*files),
        test_module=module,
        test_dir=BUILD / "common" / name,
        extra_args=args,
        extra_env=env,
    )


@pytest.mark.parametrize("depth", [1, 5, 8])
def test_fifo(depth):
    build(f"fifo_{depth}", "hum_fifo", ["hum_fifo.sv"], "tb_common_fifo",
          {"DEPTH": depth, "WIDTH": 16},
          {"HUM_FIFO_DEPTH": str(depth), "HUM_FIFO_WIDTH": "16"})


def test_ram_1rw():
    build("ram_1rw", "hum_ram_1rw", ["hum_ram_1rw.sv"], "tb_common_ram_1rw",
          {"DEPTH": 37, "WIDTH": 70},
          {"HUM_RAM_DEPTH": "37", "HUM_RAM_WIDTH": "70"})


def test_ram_1r1w():
    build("ram_1r1w", "hum_ram_1r1w", ["hum_ram_1r1w.sv"], "tb_common_ram_1r1w",
          {"DEPTH": 40, "WIDTH": 20},
          {"HUM_RAM_DEPTH": "40", "HUM_RAM_WIDTH": "20"})


def test_rr_arb():
    build("rr_arb", "hum_rr_arb", ["hum_ffs.sv", "hum_rr_arb.sv"], "tb_common_rr_arb",
          {"N": 5}, {"HUM_ARB_N": "5"})


@pytest.mark.parametrize("n", [13, 16])
def test_ffs(n):
    build(f"ffs_{n}", "hum_ffs", ["hum_ffs.sv"], "tb_common_ffs",
          {"N": n}, {"HUM_FFS_N": str(n)})
