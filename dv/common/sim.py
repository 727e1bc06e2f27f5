"""Verilator build and cocotb run shared by every test."""

import fcntl
import hashlib
import os
import re
import shutil
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = ROOT / "build"

COMPILE_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-WIDTHTRUNC",
    "-Wno-WIDTHEXPAND",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-O2",
]

# The C++ compile of a build takes as many jobs as the cores this process may use
# (taskset included), at most four, unless HUM_SIM_JOBS says otherwise.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(
    os.environ.get("HUM_SIM_JOBS") or min(4, len(os.sched_getaffinity(0))))

# With ccache on the path, the compiler's objects are cached in build/ccache, so
# that a build that changes one module (a mutant, or a build with other
# parameters) recompiles only the C++ files whose text changed.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))

# Line, branch and SVA cover point counts, on when HUM_COVERAGE is 1 (make test sets it).
# Toggle coverage is not collected.
COVERAGE = os.environ.get("HUM_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DATA = BUILD / "coverage" / "data"


def coverage_file(name, testcase, seed, plusargs):
    """One data file per run. Runs that share a name but differ in tests, seed or plusargs
    keep their own file, and a repeated run replaces its own."""
    key = repr((testcase, seed, list(plusargs))).encode()
    stem = re.sub(r"[^A-Za-z0-9_.-]", "_", name)
    return COVERAGE_DATA / f"{stem}-{hashlib.sha1(key).hexdigest()[:10]}.dat"


def rtl(*names):
    """Paths of RTL files found by file name anywhere under rtl/."""
    found = []
    for name in names:
        hits = sorted(RTL.rglob(name))
        if len(hits) != 1:
            raise FileNotFoundError(f"{name}: {len(hits)} matches under rtl/")
        found.append(hits[0])
    return found


def run(name, toplevel, sources, test_module, test_dir, testcase=None, seed=1,
        extra_args=(), plusargs=(), extra_env=None, build_name=None):
    """Build into build/BUILD_NAME (build/NAME by default) and run the tests of TEST_MODULE,
    with the results in build/NAME. Runs that name one build share it: the first builds
    under a lock, and Verilator skips the others because nothing changed."""
    runner = get_runner("verilator")
    build_dir = BUILD / (build_name or name)
    result_dir = BUILD / name
    result_dir.mkdir(parents=True, exist_ok=True)
    build_dir.mkdir(parents=True, exist_ok=True)
    # Verilation on several threads crashed now and then (Verilator 5.052, internal
    # fault), so it runs on one; the runner's make still compiles in parallel.
    build_args = COMPILE_ARGS + ["--verilate-jobs", "1"] + list(extra_args)
    # A build that brings a Verilator configuration file lists there what VPI may read and
    # write, so the runner's --public-flat-rw is turned off. Verilator then evaluates the
    # design's logic only when its inputs change, which runs the top level about twice as fast.
    if any(str(s).endswith(".vlt") for s in sources):
        build_args.append("--no-public-flat-rw")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs)
    if COVERAGE:
        build_args += COVERAGE_ARGS
        data = coverage_file(name, testcase, seed, plusargs)
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=build_args,
        )
    xml = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=test_dir,
        testcase=testcase,
        seed=seed,
        plusargs=plusargs,
        extra_env=extra_env or {},
        results_xml=str(result_dir / "results.xml"),
    )
    total, failed = get_results(xml)
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} failed"
