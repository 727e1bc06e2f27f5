"""Top-level tests of the receive path. The long runs use the small build."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

from sim import run  # noqa: E402

HERE = Path(__file__).resolve().parent


def sources():
    """Package files first, then the rest of rtl/, then the harness."""
    rtl = ROOT / "rtl"
    listed = sorted(rtl.glob("**/*.f"))
    files = []
    for flist in listed:
        if flist.stem in ("hum_top", "rtl", "hum"):
            for line in flist.read_text().splitlines():
                line = line.split("//")[0].strip()
                if line.endswith(".sv"):
                    path = Path(line)
                    files.append(path if path.is_absolute() else (flist.parent / path).resolve()
                                 if (flist.parent / path).exists() else ROOT / path)
    if not files:
        every = sorted(p for p in rtl.glob("**/*.sv") if "lint" not in p.parts)
        files = [p for p in every if p.name.endswith("_pkg.sv")]
        files.sort(key=lambda p: p.name != "hum_pkg.sv")
        files += [p for p in every if not p.name.endswith("_pkg.sv")]
    return files + [HERE / "hum_tb_top.sv"]


def top(build, testcase, seed):
    args = ["-GSMALL=1"] if build == "small" else []
    run(f"verif/top_{build}", "hum_tb_top", sources(), "tests_rx", HERE, testcase=testcase,
        seed=seed, extra_args=args, extra_env={"HUM_BUILD": build})


LARGE = ["smoke", "throughput_64", "throughput_129", "throughput_jumbo", "fairness_mixed",
         "fairness_pcie_limited", "replication"]
SMALL = ["isolation", "admission_min", "admission_alpha", "admission_alpha_lowered",
         "admission_host_quota", "admission_ecn", "admission_headroom", "admission_credit_hold", "errors",
         "credit_overflow", "reset_mid_traffic", "reset_ports_idle"]


@pytest.mark.parametrize("testcase", LARGE)
def test_large(testcase):
    top("large", testcase, seed=1)


@pytest.mark.parametrize("testcase", SMALL)
def test_small(testcase):
    top("small", testcase, seed=1)
