"""FIFO order, full and empty against a deque model."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from common_tb import settle, start, value

DEPTH = int(os.environ["HUM_FIFO_DEPTH"])
WIDTH = int(os.environ["HUM_FIFO_WIDTH"])


async def run_phase(dut, model, cycles, in_prob, out_prob, rng, stats):
    for _ in range(cycles):
        # A refused input holds its valid and data until taken.
        if stats.get("stalled") is not None:
            in_valid, data = True, stats["stalled"]
        else:
            in_valid = rng.random() < in_prob
            data = rng.getrandbits(WIDTH)
        out_ready = rng.random() < out_prob
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = data
        dut.out_ready.value = int(out_ready)
        await settle()

        assert value(dut.count) == len(model), f"count {value(dut.count)} != {len(model)}"
        assert value(dut.in_ready) == int(len(model) < DEPTH)
        assert value(dut.out_valid) == int(len(model) > 0)
        if model:
            assert value(dut.out_data) == model[0], "out_data out of order"

        pushed = in_valid and len(model) < DEPTH
        popped = out_ready and len(model) > 0
        if popped:
            model.popleft()
            stats["pops"] += 1
        if pushed:
            model.append(data)
        stats["stalled"] = data if (in_valid and not pushed) else None
        stats["full"] += int(len(model) == DEPTH)
        stats["empty"] += int(len(model) == 0)
        await FallingEdge(dut.clk)


@cocotb.test()
async def fifo_order_full_empty(dut):
    rng = random.Random(11)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await start(dut)
    model = deque()
    stats = {"pops": 0, "full": 0, "empty": 0}

    await run_phase(dut, model, 4 * DEPTH, 0.9, 0.1, rng, stats)
    await run_phase(dut, model, 4 * DEPTH, 0.1, 0.9, rng, stats)
    await run_phase(dut, model, 2000, 0.6, 0.6, rng, stats)
    await run_phase(dut, model, 300, 1.0, 1.0, rng, stats)
    await run_phase(dut, model, 4 * DEPTH, 0.0, 1.0, rng, stats)

    assert stats["full"] > 0 and stats["empty"] > 0, stats
    assert stats["pops"] > 500, stats


@cocotb.test()
async def fifo_reset_mid_traffic(dut):
    rng = random.Random(12)
    await start(dut)
    model = deque()
    stats = {"pops": 0, "full": 0, "empty": 0}
    await run_phase(dut, model, 3 * DEPTH, 0.9, 0.2, rng, stats)
    assert value(dut.count) > 0

    dut.rst_n.value = 0
    dut.in_valid.value = 0
    stats["stalled"] = None
    await settle()
    assert value(dut.count) == 0 and value(dut.out_valid) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    model.clear()

    # first cycle after reset
    await run_phase(dut, model, 200, 0.7, 0.5, rng, stats)
