"""Every address of the register map in doc/registers.rst answers, and no other does."""

import os
from pathlib import Path
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
BUILDS = {
    "large": dict(h=4, p=2, c=8, f=260),
    "small": dict(h=2, p=1, c=4, f=34),
}
STAT_COUNTERS = 11
WIDE_TYPES = ("CNT", "STA")  # 64-bit registers in two words


def not_built():
    """Register names that the specification's "Current build" section says are not built."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    if "\nCurrent build\n" not in text:
        return set()
    section = text.split("\nCurrent build\n")[1]
    return {re.sub(r"\[.*", "", name) for name in re.findall(r"``([A-Z_]+(?:\[[a-z]\])?)``", section)}


def listed_addresses(build):
    """Word addresses of the register map table that the build answers, expanded over its
    indices."""
    text = (ROOT / "doc" / "registers.rst").read_text()
    table = text.split("Register map\n")[1].split("Fields\n")[0]
    rows = re.findall(r"\* - (0x[0-9A-Fa-f]{4}[^\n]*)\n\s+- ``([^`]+)``\n\s+- (\w+)", table)
    assert len(rows) > 30, "register map table not found"
    ranges = dict(build, k=STAT_COUNTERS)
    found = set()
    missing = not_built()
    for expr, name, kind in rows:
        if re.sub(r"\[.*", "", name) in missing:
            continue
        terms = [t.strip() for t in expr.split("+")]
        base = int(terms[0], 16)
        steps = []
        for term in terms[1:]:
            scale, var = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d*)([a-z])", term).groups()
            steps.append((int(scale, 0) if scale else 1, var))
        addrs = [base]
        for scale, var in steps:
            addrs = [a + scale * i for a in addrs for i in range(ranges[var])]
        for a in addrs:
            found.add(a)
            if kind in WIDE_TYPES:
                found.add(a + 4)
    return found


@cocotb.test()
async def test_map_sweep(dut):
    """Read every word address and compare PSLVERR with the listed map."""
    build = os.environ.get("HUM_BUILD", "large")
    listed = listed_addresses(BUILDS[build])
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for sig in (dut.psel, dut.penable, dut.pwrite, dut.paddr, dut.pwdata, dut.pstrb, dut.pprot):
        sig.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if int(dut.init_done.value):
            break
    wrong = []
    for addr in range(0, 0x10000, 4):
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        for _ in range(64):
            await ReadOnly()
            if int(dut.pready.value):
                break
            await RisingEdge(dut.clk)
        else:
            raise AssertionError(f"0x{addr:04x}: no pready")
        error = bool(int(dut.pslverr.value))
        if error == (addr in listed):
            wrong.append(f"0x{addr:04x} {'fails' if error else 'answers'}")
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
    assert not wrong, f"{len(wrong)} addresses disagree with the map: {wrong[:12]}"
