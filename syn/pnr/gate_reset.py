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

# Payload outputs that may stay unknown while their valid is low. A valid of several bits
# qualifies as many equal slices of its payload, the lowest slice by bit 0.
QUALIFIED = {
    "grant": "grant_valid",
    "done": "done_valid",
    "deq": "deq_valid",
    "flush_done_qid": "flush_done_valid",
    "pcie_take_cells": "pcie_take_valid",
    "m_host_tdata": "m_host_tvalid",
    "m_host_tkeep": "m_host_tvalid",
    "m_host_tlast": "m_host_tvalid",
    "m_host_func": "m_host_tvalid",
    "m_host_class": "m_host_tvalid",
    "m_host_len": "m_host_tvalid",
    "m_host_ecn": "m_host_tvalid",
    "m_dbc_queue": "m_dbc_valid",
    "m_fetch_func": "m_fetch_valid",
    "m_fetch_class": "m_fetch_valid",
    "m_fetch_len": "m_fetch_valid",
    "m_fetch_handle": "m_fetch_valid",
    "m_port_tdata": "m_port_tvalid",
    "m_port_tkeep": "m_port_tvalid",
    "m_port_tlast": "m_port_tvalid",
    "m_port_func": "m_port_tvalid",
    "m_port_class": "m_port_tvalid",
    "m_port_len": "m_port_tvalid",
    "prdata": "pready",
}


def ports(netlist, top):
    """Ports of module TOP, which need not be the only module of the netlist."""
    text = Path(netlist).read_text()
    body = re.search(rf"^module\s+\\?{top}\b.*?^endmodule", text, re.M | re.S)
    assert body, f"no module {top} in the netlist"
    found = {"input": [], "output": []}
    for direction, name in PORT.findall(body.group(0)):
        found[direction].append(name)
    return found


def unknown_bits(value, valid_value):
    """Whether VALUE has an unknown bit in a slice whose valid bit is not known zero."""
    bits = str(value)
    if valid_value is None:
        return any(b not in "01" for b in bits)
    flags = str(valid_value)
    width = len(bits) // len(flags)
    for lane, flag in enumerate(reversed(flags)):
        if flag == "0":
            continue
        if any(b not in "01" for b in bits[len(bits) - (lane + 1) * width:len(bits) - lane * width]):
            return True
    return False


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
    found = ports(os.environ["GATE_NETLIST"], os.environ["GATE_TOP"])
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
            valid = QUALIFIED.get(name) or valids[name]
            if unknown_bits(value, None if valid is None else getattr(dut, valid).value):
                unknown.setdefault(name, cycle)
    assert not unknown, "outputs unknown after reset (first cycle): " + ", ".join(
        f"{name} ({cycle})" for name, cycle in sorted(unknown.items()))


def main():
    from cocotb_tools.runner import get_runner

    netlist, top, build = sys.argv[1:4]
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    # GATE_CELLS names other views of the cells, for a netlist too large for these models
    if os.environ.get("GATE_CELLS"):
        models = [Path(os.environ["GATE_CELLS"])]
    here = Path(__file__).resolve().parent
    runner = get_runner("icarus")
    runner.build(sources=[*models, here / "asap7_macros_sim.v", Path(netlist).resolve()],
                 hdl_toplevel=top, build_dir=build, always=True, timescale=("1ns", "1ps"))
    results = runner.test(test_module="gate_reset", hdl_toplevel=top, test_dir=here,
                          build_dir=build, extra_env={"GATE_NETLIST": str(Path(netlist).resolve()),
                                                     "GATE_TOP": top})
    from cocotb_tools.runner import get_results
    total, failed = get_results(results)
    sys.exit(1 if failed or total == 0 else 0)


if __name__ == "__main__":
    main()
