"""Round-robin arbiter against a pointer model, with a fairness bound."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from common_tb import settle, start, value

N = int(os.environ["HUM_ARB_N"])


def model_pick(req, pointer):
    for step in range(N):
        index = (pointer + step) % N
        if (req >> index) & 1:
            return index
    return None


@cocotb.test()
async def rr_arb_fairness(dut):
    rng = random.Random(41)
    dut.req.value = 0
    dut.accept.value = 0
    await start(dut)

    pointer = 0
    waits = [0] * N  # accepts given to others while a request was held
    held = [False] * N
    accepts = 0
    for cycle in range(6000):
        if cycle < 500:
            req = (1 << N) - 1
        else:
            req = 0
            for i in range(N):
                keep = held[i] and rng.random() < 0.9
                if keep or rng.random() < 0.4:
                    req |= 1 << i
        pick = model_pick(req, pointer)
        accept = pick is not None and rng.random() < (1.0 if cycle < 500 else 0.7)
        dut.req.value = req
        dut.accept.value = int(accept)
        await settle()

        assert value(dut.grant_valid) == int(pick is not None)
        if pick is None:
            assert value(dut.grant) == 0
        else:
            assert value(dut.grant) == 1 << pick
            assert value(dut.grant_index) == pick

        for i in range(N):
            if not (req >> i) & 1:
                held[i] = False
                waits[i] = 0
            elif not held[i]:
                held[i] = True
                waits[i] = 0
        if accept and pick is not None:
            accepts += 1
            pointer = (pick + 1) % N
            for i in range(N):
                if held[i] and i != pick:
                    waits[i] += 1
                    assert waits[i] < N, f"requester {i} passed over {waits[i]} times"
            waits[pick] = 0
            held[pick] = False
        await FallingEdge(dut.clk)
    assert accepts > 3000
