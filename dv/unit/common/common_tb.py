"""Drivers shared by the primitive testbenches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

PERIOD_NS = 10


async def start(dut, reset=True):
    """Start the clock and, for modules with rst_n, apply a reset."""
    Clock(dut.clk, PERIOD_NS, unit="ns").start()
    if reset:
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def settle():
    """Let combinational outputs follow inputs driven at the falling edge."""
    await Timer(1, unit="ns")


def value(signal):
    return int(signal.value)


__all__ = ["cocotb", "start", "settle", "value", "FallingEdge"]
