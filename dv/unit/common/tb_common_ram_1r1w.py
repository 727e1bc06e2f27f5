"""1R1W RAM against a dictionary model, same-address collisions included."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from common_tb import settle, start, value

DEPTH = int(os.environ["HUM_RAM_DEPTH"])
WIDTH = int(os.environ["HUM_RAM_WIDTH"])


@cocotb.test()
async def ram_1r1w_read_old_data(dut):
    rng = random.Random(31)
    dut.we.value = 0
    dut.re.value = 0
    dut.waddr.value = 0
    dut.raddr.value = 0
    dut.wdata.value = 0
    await start(dut, reset=False)

    model = {}
    expected = None
    collisions = 0
    checked = 0
    for _ in range(5000):
        we = rng.random() < 0.6
        re = rng.random() < 0.6
        waddr = rng.randrange(DEPTH)
        raddr = waddr if rng.random() < 0.3 else rng.randrange(DEPTH)
        data = rng.getrandbits(WIDTH)
        dut.we.value = int(we)
        dut.re.value = int(re)
        dut.waddr.value = waddr
        dut.raddr.value = raddr
        dut.wdata.value = data
        await settle()
        if expected is not None:
            assert value(dut.rdata) == expected, "read data wrong or not held"
            checked += 1

        # Read sees the array before this cycle's write.
        unknown_read = False
        if re:
            expected = model.get(raddr)
            unknown_read = expected is None
            if we and waddr == raddr and expected is not None:
                collisions += 1
        if we:
            model[waddr] = data
        await FallingEdge(dut.clk)
        if unknown_read:
            await settle()
            expected = value(dut.rdata)
    assert collisions > 200, collisions
    assert checked > 2000, checked
