# Gate-level runs of the whole small build: usage gate_top.py NETLIST BUILD_DIR
# Environment: HUM_LIBS (cell libraries), as for syn/synth.tcl.
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(ROOT / "dv" / "top"))

TOP = "hum_top"
# The smoke tests of both directions: every frame is checked byte for byte against the model
# and the scoreboard, and then the counters and the statistics window.
TESTS = os.environ.get("HUM_GATE_TESTS", "tests_rx:smoke,tests_tx:tx_smoke").split(",")
SEED = 1


def fail(text):
    print(f"gate_top: {text}", file=sys.stderr)
    sys.exit(1)


def cell_views(out):
    """Verilog views of the cells from their Liberty functions (syn/pnr/gate_cells.tcl)."""
    env = dict(os.environ, HUM_GATE_CELLS=str(out))
    out.parent.mkdir(parents=True, exist_ok=True)
    done = subprocess.run(["yosys", "-q", "-c", str(HERE / "gate_cells.tcl")], env=env, cwd=ROOT)
    if done.returncode != 0 or not out.is_file():
        fail(f"yosys could not write the cell views (exit {done.returncode})")


def main():
    netlist, build = Path(sys.argv[1]).resolve(), Path(sys.argv[2]).resolve()
    if not netlist.is_file():
        fail(f"{netlist} missing, so there is no netlist to run")
    if not re.search(rf"^module\s+\\?{TOP}\b", netlist.read_text(), re.M):
        fail(f"{netlist} holds no module {TOP}")
    for tool in ("yosys", "verilator", "iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"{tool} not found on PATH")

    from sim import BUILD, run
    from test_top import sources

    if not build.is_relative_to(BUILD):
        fail(f"{build} is not under {BUILD}")
    where = build.relative_to(BUILD)

    cells = build / "cells.v"
    cell_views(cells)
    package = [s for s in sources() if s.name == "hum_pkg.sv"]
    if len(package) != 1:
        fail("hum_pkg.sv not found in the file lists")
    harness = [ROOT / "dv/top/hum_tb_gate.vlt", ROOT / "dv/top/hum_tb_top.sv"]
    files = [cells, HERE / "asap7_macros_sim.v", netlist] + package + harness
    args = ["-GSMALL=1", "+define+HUM_GATE", "--timescale", "1ns/1ps", "-Wno-TIMESCALEMOD"]

    results = []
    for entry in TESTS:
        module, test = entry.split(":")
        start = time.monotonic()
        try:
            run(f"{where}/{test}", "hum_tb_top", files, module, ROOT / "dv/top",
                testcase=[test], seed=SEED, extra_args=args, extra_env={"HUM_BUILD": "small"},
                build_name=f"{where}/verilator")
            outcome = "passed"
        except (AssertionError, SystemExit, RuntimeError) as err:
            outcome = f"FAILED ({err})"
        results.append((test, outcome, time.monotonic() - start))
        print(f"gate_top: {test} {outcome} in {time.monotonic() - start:.0f} s", flush=True)

    start = time.monotonic()
    reset = subprocess.run([sys.executable, str(HERE / "gate_reset.py"), str(netlist), TOP,
                            str(build / "reset")], env=dict(os.environ, GATE_CELLS=str(cells)))
    outcome = "passed" if reset.returncode == 0 else f"FAILED (exit {reset.returncode})"
    results.append(("reset_from_x", outcome, time.monotonic() - start))
    print(f"gate_top: reset_from_x {outcome} in {time.monotonic() - start:.0f} s", flush=True)

    failed = [name for name, outcome, _ in results if outcome != "passed"]
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
