"""Single-port RAM against a dictionary model."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from common_tb import settle, start, value

DEPTH = int(os.environ["HUM_RAM_DEPTH"])
WIDTH = int(os.environ["HUM_RAM_WIDTH"])


@cocotb.test()
async def ram_1rw_read_write(dut):
    rng = random.Random(21)
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await start(dut, reset=False)

    # Power-up contents are the model's random fill.
    seen = set()
    for address in range(DEPTH):
        dut.en.value = 1
        dut.we.value = 0
        dut.addr.value = address
        await FallingEdge(dut.clk)
        dut.en.value = 0
        await settle()
        seen.add(value(dut.rdata))
    assert len(seen) > DEPTH // 2, "power-up contents are not random"

    model = {}
    expected = None
    reads = 0
    for _ in range(4000):
        en = rng.random() < 0.7
        we = rng.random() < 0.5
        address = rng.randrange(DEPTH)
        data = rng.getrandbits(WIDTH)
        dut.en.value = int(en)
        dut.we.value = int(we)
        dut.addr.value = address
        dut.wdata.value = data
        await settle()
        if expected is not None:
            assert value(dut.rdata) == expected, "read data wrong or not held"

        if en and we:
            model[address] = data
        elif en and not we:
            expected = model.get(address)
            reads += int(expected is not None)
        await FallingEdge(dut.clk)
        if en and not we and expected is None:
            await settle()
            expected = value(dut.rdata)
    assert reads > 1000
