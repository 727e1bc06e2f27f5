# Gate-level reset check in Icarus: usage gate_reset.py NETLIST TOP BUILD_DIR
import os
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

RESET_CYCLES = 16
CHECK_CYCLES = 200
PORT = re.compile(r"^\s*(input|output)\s+(?:\[\d+:\d+\]\s+)?(\w+)\s*;", re.M)


def ports(netlist):
    found = {"input": [], "output": []}
    for direction, name in PORT.findall(Path(netlist).read_text()):
        found[direction].append(name)
    return found


def qualifier(name, outputs):
    """The valid output of a payload output, or None for a control output.

    A payload is named by its valid with the suffix replaced (grant and
    grant_valid, rd_rsp and rd_rsp_valid, flush_done_qid and flush_done_valid,
    m_tdata and m_tvalid). A valid that is an input does not count, so a ready
    is always a control output.
    """
    if name.endswith("_ready"):
        return None
    parts = name.split("_")
    for cut in range(len(parts), 0, -1):
        stem = "_".join(parts[:cut])
        for valid in (f"{stem}_valid", f"{stem}_tvalid"):
            if valid != name and valid in outputs:
                return valid
    return None


@cocotb.test()
async def reset_from_x(dut):
    """Hold reset with every input at zero and the flops at X, then require known outputs."""
    found = ports(os.environ["GATE_NETLIST"])
    inputs = [name for name in found["input"] if name not in ("clk", "rst_n")]
    outputs = found["output"]
    assert outputs, "no outputs found in the netlist"
    valids = {name: qualifier(name, outputs) for name in outputs}

    dut.rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in outputs:
            value = getattr(dut, name).value
            if value.is_resolvable:
                continue
            valid = valids[name]
            if valid is not None:
                valid_value = getattr(dut, valid).value
                if valid_value.is_resolvable and int(valid_value) == 0:
                    continue
            unknown.setdefault(name, cycle)
    assert not unknown, "outputs unknown after reset (first cycle): " + ", ".join(
        f"{name} ({cycle})" for name, cycle in sorted(unknown.items()))


def main():
    from cocotb_tools.runner import get_runner

    netlist, top, build = sys.argv[1:4]
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    here = Path(__file__).resolve().parent
    runner = get_runner("icarus")
    runner.build(sources=[*models, here / "asap7_macros_sim.v", Path(netlist).resolve()],
                 hdl_toplevel=top, build_dir=build, always=True, timescale=("1ns", "1ps"))
    results = runner.test(test_module="gate_reset", hdl_toplevel=top, test_dir=here,
                          build_dir=build, extra_env={"GATE_NETLIST": str(Path(netlist).resolve())})
    from cocotb_tools.runner import get_results
    total, failed = get_results(results)
    sys.exit(1 if failed or total == 0 else 0)


if __name__ == "__main__":
    main()
