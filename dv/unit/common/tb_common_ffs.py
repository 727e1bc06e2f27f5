"""Find-first-set against a wrapping scan."""

import os
import random

import cocotb
from cocotb.triggers import Timer

from common_tb import value

N = int(os.environ["HUM_FFS_N"])
IDX_W = max(1, (N - 1).bit_length())


def model(vec, ptr):
    start = ptr if ptr < N else 0
    for step in range(N):
        index = (start + step) % N
        if (vec >> index) & 1:
            return index
    return None


@cocotb.test()
async def ffs_wrap(dut):
    rng = random.Random(51)
    cases = [(0, 0), ((1 << N) - 1, N - 1), (1, N - 1), (1 << (N - 1), 0)]
    for _ in range(3000):
        density = rng.choice([0.05, 0.2, 0.5, 0.9])
        vec = sum(1 << i for i in range(N) if rng.random() < density)
        cases.append((vec, rng.randrange(1 << IDX_W)))
    wraps = 0
    for vec, ptr in cases:
        dut.vec.value = vec
        dut.ptr.value = ptr
        await Timer(1, unit="ns")
        expected = model(vec, ptr)
        assert value(dut.found) == int(expected is not None), (vec, ptr)
        if expected is not None:
            assert value(dut.index) == expected, (hex(vec), ptr, value(dut.index), expected)
            wraps += int(expected < ptr)
    assert wraps > 100, wraps
