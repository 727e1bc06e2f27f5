"""Selector tests: the documents' four-entry example and random searches."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

N = int(os.environ["SEL_N"])
KEY_W = int(os.environ["SEL_KEY_W"])
SLICES = int(os.environ["SEL_SLICES"])
STAGES = -(-KEY_W // SLICES)
LATENCY = STAGES + 1
KEY_MAX = (1 << KEY_W) - 1

# The documents' Figure 4 example ("Implementing Associative Search and Responder
# Resolution", section 2.2.3) searches these four rebates for the maximum. For
# the minimum, each bit slice is complemented before the AND, so the masks below
# were worked by hand from the same keys: bits 7, 6 and 5 leave all four in, bit 4
# keeps 170 and 160, and bit 3 keeps only 160, which then holds to bit 0.
EXAMPLE_KEYS = [170, 160, 190, 180]
EXAMPLE_MASKS = {  # bit slice -> mask bits of entries 0..3 after that slice
    7: [1, 1, 1, 1],
    6: [1, 1, 1, 1],
    5: [1, 1, 1, 1],
    4: [1, 1, 0, 0],
    3: [0, 1, 0, 0],
    2: [0, 1, 0, 0],
    1: [0, 1, 0, 0],
    0: [0, 1, 0, 0],
}
EXAMPLE_WINNER = 1


def reference(cand, keys, ptr):
    """Minimum key among candidates, ties to the first index at or after ptr."""
    live = [i for i in range(N) if cand >> i & 1]
    if not live:
        return None
    low = min(keys[i] for i in live)
    start = ptr if ptr < N else 0
    for step in range(N):
        i = (start + step) % N
        if cand >> i & 1 and keys[i] == low:
            return i
    raise AssertionError("unreachable")


def pack_keys(keys):
    word = 0
    for i, key in enumerate(keys):
        word |= (key & KEY_MAX) << (i * KEY_W)
    return word


async def reset(dut):
    Clock(dut.clk, 10, unit="ns").start()
    dut.in_valid.value = 0
    dut.in_cand.value = 0
    dut.in_key.value = 0
    dut.in_ptr.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def drive(dut, search):
    if search is None:
        dut.in_valid.value = 0
        return
    cand, keys, ptr = search
    dut.in_valid.value = 1
    dut.in_cand.value = cand
    dut.in_key.value = pack_keys(keys)
    dut.in_ptr.value = ptr


async def stream(dut, searches):
    """Drive one search per cycle (None leaves a gap) and check every result."""
    expected = []
    checked = 0
    total = sum(1 for s in searches if s is not None)
    cycle = 0
    queue = list(searches)
    while checked < total:
        search = queue.pop(0) if queue else None
        drive(dut, search)
        sent = reference(*search) if search is not None else None
        expected.append((cycle, search is not None, sent))
        await RisingEdge(dut.clk)
        await ReadOnly()
        out_valid = int(dut.out_valid.value)
        launched = [e for e in expected if e[0] == cycle + 1 - LATENCY]
        want_valid = launched[0][1] if launched else 0
        assert out_valid == want_valid, f"cycle {cycle}: out_valid {out_valid}, expected {want_valid}"
        if out_valid:
            want = launched[0][2]
            found = int(dut.out_found.value)
            if want is None:
                assert not found, f"cycle {cycle}: found with no candidate"
            else:
                assert found, f"cycle {cycle}: nothing found, expected {want}"
                got = int(dut.out_index.value)
                assert got == want, f"cycle {cycle}: index {got}, expected {want}"
            checked += 1
        await FallingEdge(dut.clk)
        cycle += 1
    drive(dut, None)
    return checked


@cocotb.test()
async def latency_matches(dut):
    await reset(dut)
    assert int(dut.latency.value) == LATENCY, (
        f"latency function gives {int(dut.latency.value)}, expected {LATENCY}")


@cocotb.test()
async def document_example(dut):
    """The four-entry example, searched for the minimum, slice by slice."""
    if N < 4 or KEY_W != 8:
        assert N >= 4 and KEY_W >= 8, "configuration cannot hold the example"
        # The example keys are 8-bit, so a wider build checks only the result.
    await reset(dut)
    keys = EXAMPLE_KEYS + [KEY_MAX] * (N - 4)
    cand = 0xF
    # Holding the search at the input fills every stage with it, so each slice's
    # combinational mask and every stage register show this one search.
    drive(dut, (cand, keys, 0))
    for _ in range(LATENCY + 1):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.out_valid.value) and int(dut.out_found.value)
    assert int(dut.out_index.value) == EXAMPLE_WINNER
    if KEY_W == 8:
        slice_word = int(dut.slice_mask.value)
        for bit, want_bits in EXAMPLE_MASKS.items():
            got = slice_word >> (bit * N) & ((1 << N) - 1)
            want = sum(b << i for i, b in enumerate(want_bits))
            assert got == want, f"slice {bit}: mask {got:04b}, expected {want:04b}"
        stage_word = int(dut.stage_mask.value)
        assert stage_word & 0xF == cand
        for stage in range(1, STAGES + 1):
            last_bit = max(0, KEY_W - stage * SLICES)
            got = stage_word >> (stage * N) & ((1 << N) - 1)
            want = sum(b << i for i, b in enumerate(EXAMPLE_MASKS[last_bit]))
            assert got == want, f"stage {stage}: mask {got:04b}, expected {want:04b}"
    await FallingEdge(dut.clk)
    drive(dut, None)
    for _ in range(LATENCY + 1):
        await FallingEdge(dut.clk)
    # The same search again as a single pulse, with every pointer position.
    searches = []
    for ptr in range(N):
        searches += [(cand, keys, ptr), None]
    await stream(dut, searches)


@cocotb.test()
async def random_searches(dut):
    rng = random.Random(0x5E1 + N * 7 + KEY_W)
    await reset(dut)
    searches = []
    for n in range(3000):
        mode = n % 5
        density = rng.choice([0.02, 0.3, 0.9, 1.0])
        cand = sum(1 << i for i in range(N) if rng.random() < density)
        if mode == 0:
            keys = [rng.getrandbits(KEY_W) for _ in range(N)]
        elif mode == 1:
            keys = [rng.randrange(4) for _ in range(N)]  # many ties
        elif mode == 2:
            # near the top of the key range and at zero
            keys = [rng.choice([KEY_MAX - rng.randrange(8), rng.randrange(8)]) for _ in range(N)]
        elif mode == 3:
            keys = [KEY_MAX - rng.randrange(16) for _ in range(N)]
        else:
            base = rng.getrandbits(KEY_W)
            keys = [base ^ (1 << rng.randrange(KEY_W)) if rng.random() < 0.5 else base
                    for _ in range(N)]
        ptr = rng.randrange(N)
        searches.append((cand, keys, ptr))
        if rng.random() < 0.1:
            searches.append(None)
    checked = await stream(dut, searches)
    dut._log.info("random searches checked: %d", checked)


@cocotb.test()
async def ties_moving_pointer(dut):
    """Equal keys, the pointer advancing past each winner, some candidates out."""
    rng = random.Random(77 + N)
    await reset(dut)
    searches = []
    ptr = 0
    key = rng.getrandbits(KEY_W)
    for n in range(4 * N):
        cand = ((1 << N) - 1) if n < 2 * N else rng.getrandbits(N) | 1
        searches.append((cand, [key] * N, ptr))
        winner = reference(cand, [key] * N, ptr)
        ptr = (winner + 1) % N
    # With every candidate in, the winners must visit each index in turn.
    order = []
    p = 0
    for _ in range(2 * N):
        w = reference((1 << N) - 1, [key] * N, p)
        order.append(w)
        p = (w + 1) % N
    assert order == [i % N for i in range(2 * N)]
    await stream(dut, searches)
