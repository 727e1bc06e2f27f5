"""Top-level tests of the receive path. The long runs use the small build."""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

from sim import BUILD, run  # noqa: E402

HERE = Path(__file__).resolve().parent


def sources():
    """Package files first, then the rest of rtl/, then the harness and what of it VPI may
    reach (hum_tb_top.vlt)."""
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
    # The harness comes last, after its Verilator configuration (the runner takes the last
    # source as the top's language).
    return files + [HERE / "hum_tb_top.vlt", HERE / "hum_tb_top.sv"]


def top(build, testcase, seed):
    args = ["-GSMALL=1"] if build == "small" else []
    run(f"verif/top_{build}/{testcase}", "hum_tb_top", sources(), "tests_rx", HERE,
        testcase=testcase, seed=seed, extra_args=args, extra_env={"HUM_BUILD": build},
        build_name=f"top/{build}")


LARGE = ["smoke", "throughput_64", "throughput_129", "throughput_jumbo", "fairness_mixed",
         "fairness_pcie_limited", "replication", "credit_return_range"]
SMALL = ["isolation", "admission_min", "admission_alpha", "admission_alpha_lowered",
         "admission_host_quota", "admission_ecn", "admission_headroom", "admission_credit_hold",
         "errors", "credit_overflow", "credit_return_range", "reset_mid_traffic",
         "reset_ports_idle"]

_outcomes = {}


def outcomes(build, testcase):
    """Run one test in its own simulation over the shared build, so that the tests spread over
    the pytest workers. Returns the outcome of each test by name."""
    if (build, testcase) not in _outcomes:
        try:
            top(build, testcase, seed=1)
        except (AssertionError, SystemExit):
            pass  # the runner exits on a failed test, and each test reports its own outcome below
        found = {}
        xml = BUILD / f"verif/top_{build}/{testcase}" / "results.xml"
        if xml.exists():
            for case in ET.parse(xml).getroot().iter("testcase"):
                failure = case.find("failure")
                if failure is None:
                    failure = case.find("error")
                found[case.get("name")] = "passed" if failure is None else (
                    failure.get("message") or "failed")
        _outcomes[(build, testcase)] = found
    return _outcomes[(build, testcase)]


def check(build, names, testcase):
    outcome = outcomes(build, testcase).get(testcase)
    assert outcome is not None, f"{testcase} did not run in the {build} build"
    assert outcome == "passed", f"{testcase}: {outcome}"


@pytest.mark.parametrize("testcase", LARGE)
def test_large(testcase):
    check("large", LARGE, testcase)


@pytest.mark.parametrize("testcase", SMALL)
def test_small(testcase):
    check("small", SMALL, testcase)
