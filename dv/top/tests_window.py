"""Directed top-level tests of the statistics window and the register map, run through
test_window.py."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import hum_regs as R  # noqa: E402
from hum_env import TestFailure  # noqa: E402
from hum_stats import (MASK, RX_BYTES, RX_LOSSY, RX_MARK, RX_PACKETS, TX_BYTES,  # noqa: E402
                       TX_DROP, TX_PACKETS)
from hum_tx_env import TxTb  # noqa: E402

BUILD = os.environ.get("HUM_BUILD", "small")
WORD = 0xFFFFFFFF
LOSSLESS = 3
MARKED = 1
SWEEP_DENSE = 0x3000  # every word below this address is probed, and a sample above it
SWEEP_SAMPLE = 512
ACCESS_BOUND = 32  # access-phase cycles of a window access with every output ready

FLR_STATUS = 0x0054


def expect(cond, text):
    if not cond:
        raise TestFailure(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


async def settled(tb):
    """Wait for the end of a cycle, so that every monitor has seen its edge."""
    await RisingEdge(tb.dut.clk)
    await ReadOnly()


async def start(dut, seed, setup=None):
    tb = TxTb(dut, BUILD, seed=seed)
    b = tb.b
    tb.cfg.lossless[0][LOSSLESS] = True
    tb.cfg.xoff_thr[0][LOSSLESS] = 1
    tb.cfg.xon_thr[0][LOSSLESS] = 0
    tb.cfg.ecn_enable[MARKED] = True
    tb.cfg.ecn_thr[MARKED] = 0
    if setup:
        setup(tb)
    await tb.tx_start()
    tb.open_credits(range(b.functions), desc=255, pcie=2048)
    await tb.wait_for(tb.dma.idle, 4 * b.functions + 200, "credit pulses to go out")
    return tb


async def finish(tb, limit=200000):
    await tb.drain(limit)
    await tb.tx_drain(limit)
    tb.check()
    tb.check_model_idle()
    await tb.check_counters(stats=False)
    await tb.tx_check()
    expect(tb.stats.checks >= 1, "the statistics window was never compared")


def queue_name(tb, q):
    return f"({q // tb.b.classes},{q % tb.b.classes})"


async def read_stat(tb, q, k):
    await tb.regs.write(R.STAT_INDEX, q)
    low = await tb.regs.read(R.STAT(k))
    high = await tb.regs.read(R.STAT(k) + 4)
    return high << 32 | low


async def write_stat(tb, q, k, word, value):
    """Write one word of counter K of queue Q while it has no event, and keep the expected
    value: the word written changes and the other word stays."""
    low, high = tb.stats.expect(q)[k]
    expect(low == high, f"setup: queue {queue_name(tb, q)} counter {k} is not settled")
    await tb.regs.write(R.STAT_INDEX, q)
    await tb.regs.write(R.STAT(k) + 4 * word, value)
    shift = 32 * word
    new = (low & ~(WORD << shift) & MASK) | ((value & WORD) << shift)
    tb.stats.written(q, k, new)
    return new


def time_addr(kind, p, c):
    return R.XOFF_TIME(p, c) if kind == "xoff" else R.PAUSE_TIME(p, c)


async def write_time(tb, kind, p, c, word, value):
    """Write one word of XOFF_TIME or PAUSE_TIME. The word replaces that word of the count
    up to and including the first cycle of the access phase."""
    _, setup, end = await tb.stats.access(time_addr(kind, p, c) + 4 * word, write=value)
    current, _ = tb.stats.time_expect(kind, p, c, setup + 1, end)
    shift = 32 * word
    new = (current & ~(WORD << shift) & MASK) | ((value & WORD) << shift)
    tb.stats.time_written(kind, p, c, new, setup, end)
    return new


async def check_time(tb, kind, p, c):
    value, setup, end = await tb.stats.read64(time_addr(kind, p, c))
    low, high = tb.stats.time_expect(kind, p, c, setup, end)
    expect(low <= value <= high, f"{kind} time [{p}][{c}] read {value:#x}, expected "
           f"{low:#x} to {high:#x}")
    return value


async def send_rx(tb, func, tclass, length, count=1, port=0):
    for _ in range(count):
        await tb.send(tb.make_frame([func], tclass, length, port=port))


def background(tb, funcs, stop):
    """RX frames to FUNCS and TX doorbells of other functions until STOP is set."""
    b = tb.b

    async def rx():
        while not stop["now"]:
            await tb.feed([tb.make_frame([tb.rng.choice(funcs)], tb.rng.randrange(b.classes),
                                         tb.rng.randint(60, 2000))], depth=2)
            await cycles(tb, tb.rng.randint(0, 20))

    async def tx():
        while not stop["now"]:
            if tb.pending() < 16:
                tb.ring([tb.doorbell(tb.rng.choice(funcs), tb.rng.randrange(b.classes),
                                     tb.rng.randint(60, 2000))])
            await cycles(tb, tb.rng.randint(5, 40))

    return [cocotb.start_soon(rx()), cocotb.start_soon(tx())]


# LATCHED HIGH WORD
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_latch(dut):
    """The high word read after a low word is the one latched with it, while the counter
    carries past 2^32 in between, for a byte counter and a pause time, with traffic on
    other queues all along. Pairs read while the counter runs lie between the counts
    before and after their access."""
    tb = await start(dut, 401)
    b = tb.b
    f = b.funcs_of(0)[1]
    q = b.queue(f, 0)
    others = [g for g in range(b.functions) if b.host_of(g) != 0]
    stop = {"now": False}
    tasks = background(tb, others, stop)

    # byte counter just below 2^32
    async def arrived(count):
        await tb.wait_for(lambda: tb.stats.events[q][RX_PACKETS] >= count, 20000,
                          f"{count} frames of queue {queue_name(tb, q)}")
        await cycles(tb, 8)

    await write_stat(tb, q, RX_BYTES, 0, WORD - 4095)
    await send_rx(tb, f, 0, 1500, count=2)
    await arrived(2)
    base = tb.stats.expect(q)[RX_BYTES][0]
    expect(base < 1 << 32, "setup: the byte counter passed 2^32 too early")
    await tb.regs.write(R.STAT_INDEX, q)
    low = await tb.regs.read(R.STAT(RX_BYTES))
    expect(low == base & WORD, f"RX bytes low word {low:#x}, expected {base & WORD:#x}")
    await send_rx(tb, f, 0, 1500)
    await arrived(3)
    now = tb.stats.expect(q)[RX_BYTES][0]
    expect(now >> 32 == 1, "setup: the byte counter did not pass 2^32")
    high = await tb.regs.read(R.STAT(RX_BYTES) + 4)
    expect(high == base >> 32, f"RX bytes high word {high:#x} after the carry, the low word "
           f"was read before it and latched {base >> 32:#x}")
    value = await read_stat(tb, q, RX_BYTES)
    expect(value == now, f"RX bytes {value:#x}, expected {now:#x}")

    # pairs read while frames of the queue arrive
    target = tb.stats.events[q][RX_PACKETS] + 40
    cocotb.start_soon(send_rx(tb, f, 0, 1000, count=40))
    reads = 0
    await tb.regs.write(R.STAT_INDEX, q)
    while tb.stats.events[q][RX_PACKETS] < target:
        await settled(tb)
        before = tb.stats.expect(q)[RX_BYTES][0]
        low = await tb.regs.read(R.STAT(RX_BYTES))
        await settled(tb)
        after = tb.stats.expect(q)[RX_BYTES][0]
        high = await tb.regs.read(R.STAT(RX_BYTES) + 4)
        value = high << 32 | low
        expect(before <= value <= after, f"RX bytes read {value:#x} while running, expected "
               f"{before:#x} to {after:#x}")
        reads += 1
    expect(reads >= 4, f"setup: only {reads} reads while the queue took frames")

    # pause time across 2^32, read low, carried, then high
    await write_time(tb, "pause", 0, 1, 0, WORD - 255)
    tb.set_pause(0, 1, 1)
    await cycles(tb, 8)
    low, setup, end = await tb.stats.access(R.PAUSE_TIME(0, 1))
    lo, hi = tb.stats.time_expect("pause", 0, 1, setup, end)
    expect(hi < 1 << 32 and lo <= low <= hi,
           f"PAUSE_TIME low word {low:#x}, expected {lo:#x} to {hi:#x}")
    await cycles(tb, 400)
    high = await tb.regs.read(R.PAUSE_TIME(0, 1) + 4)
    expect(high == 0, f"PAUSE_TIME high word {high:#x} after the carry, latched 0 with the low "
           "word read before it")
    value = await check_time(tb, "pause", 0, 1)
    expect(value >> 32 == 1, f"PAUSE_TIME {value:#x} did not carry")
    tb.set_pause(0, 1, 0)

    stop["now"] = True
    for task in tasks:
        await task
    await finish(tb)


# CARRY INTO THE HIGH WORD
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_carry(dut):
    """0xFFFFFFFF written to low words, then events from every source: the next event
    carries into the high word. A high word written alone keeps the low word."""
    disabled = None

    def setup(tb):
        nonlocal disabled
        disabled = tb.b.funcs_of(1)[2]
        tb.cfg.enable[disabled] = False

    tb = await start(dut, 402, setup)
    b = tb.b
    fa, fm, ft, fh = b.funcs_of(0)[3], b.funcs_of(0)[4], b.funcs_of(1)[5], b.funcs_of(1)[6]
    qa, qd, qm = b.queue(fa, 0), b.queue(disabled, 0), b.queue(fm, MARKED)
    qt, qh, ql = b.queue(ft, 2), b.queue(fh, 0), b.queue(fa, LOSSLESS)
    every = [(q, k) for q in (qa, qd, qm, qt, ql) for k in range(9)]
    for q, k in every:
        await write_stat(tb, q, k, 0, WORD)
    await write_stat(tb, qh, RX_PACKETS, 1, 0x12345678)
    for p in range(b.ports):
        for c in range(b.classes):
            for kind in ("xoff", "pause"):
                await write_time(tb, kind, p, c, 0, WORD)

    expect(await read_stat(tb, qh, RX_PACKETS) == 0x12345678 << 32,
           "a write of the high word changed the low word")
    for q, k in every:
        value = await read_stat(tb, q, k)
        expect(value == WORD, f"queue {queue_name(tb, q)} counter {k} reads {value:#x} after "
               "0xFFFFFFFF was written to its low word")

    await send_rx(tb, fa, 0, 60)
    await send_rx(tb, fa, 0, 100)
    await send_rx(tb, disabled, 0, 200)
    await send_rx(tb, fm, MARKED, 300, count=2)
    await send_rx(tb, fh, 0, 64)
    tb.set_host_ready(0, 0)
    await send_rx(tb, fa, LOSSLESS, 500)
    tb.set_pause(0, 2, 1)
    tb.ring([tb.doorbell(ft, 2, 700), tb.doorbell(ft, 2, 800),
             tb.doorbell(ft, 2, 900, fault="error")])
    await cycles(tb, 300)
    tb.set_pause(0, 2, 0)
    tb.set_host_ready(0, 1)
    await tb.drain(20000)
    await tb.tx_drain(20000)

    carried = {(qa, RX_PACKETS): 2, (qa, RX_BYTES): 160, (qd, RX_LOSSY): 1, (qm, RX_PACKETS): 2,
               (qm, RX_BYTES): 600, (qm, RX_MARK): 2, (ql, RX_PACKETS): 1, (ql, RX_BYTES): 500,
               (qt, TX_PACKETS): 2, (qt, TX_BYTES): 1500, (qt, TX_DROP): 1}
    for q, k in every:
        want = WORD + carried.get((q, k), 0)
        value = await read_stat(tb, q, k)
        expect(value == want, f"queue {queue_name(tb, q)} counter {k} reads {value:#x}, "
               f"expected {want:#x}")
    value = await read_stat(tb, qh, RX_PACKETS)
    expect(value == (0x12345678 << 32) + 1, f"RX packets {value:#x} after a high word write "
           "and one frame")
    for kind, c in (("xoff", LOSSLESS), ("pause", 2)):
        value = await check_time(tb, kind, 0, c)
        expect(value > WORD, f"{kind} time [0][{c}] reads {value:#x}, so it did not carry")
    await finish(tb)


# CLEARING
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_clear(dut):
    """Counters cleared by writing zero to both words read zero, keep zero without events
    and count again from zero. Reads do not clear."""
    tb = await start(dut, 403)
    b = tb.b
    f, g = b.funcs_of(0)[5], b.funcs_of(b.hosts - 1)[1]
    q, qt = b.queue(f, MARKED), b.queue(g, 0)
    await send_rx(tb, f, MARKED, 400, count=3)
    tb.ring([tb.doorbell(g, 0, 1000) for _ in range(3)] + [tb.doorbell(g, 0, 200, fault="long")])
    tb.set_pause(0, 0, 1)
    tb.set_host_ready(0, 0)
    await send_rx(tb, f, LOSSLESS, 300)
    await cycles(tb, 200)
    tb.set_host_ready(0, 1)
    tb.set_pause(0, 0, 0)
    await tb.drain(20000)
    await tb.tx_drain(20000)
    for queue in (q, qt):
        first = [await read_stat(tb, queue, k) for k in range(9)]
        again = [await read_stat(tb, queue, k) for k in range(9)]
        expect(first == again, f"queue {queue_name(tb, queue)} changed between two reads "
               f"without events: {first} then {again}")
        expect(any(first), f"setup: queue {queue_name(tb, queue)} counted nothing")
    await tb.stats.check([q, qt])

    for queue in (q, qt, b.queue(f, LOSSLESS)):
        for k in range(9):
            await write_stat(tb, queue, k, 0, 0)
            await write_stat(tb, queue, k, 1, 0)
    for kind, c in (("xoff", LOSSLESS), ("pause", 0)):
        await write_time(tb, kind, 0, c, 0, 0)
        await write_time(tb, kind, 0, c, 1, 0)
    for queue in (q, qt):
        values = [await read_stat(tb, queue, k) for k in range(9)]
        expect(not any(values), f"queue {queue_name(tb, queue)} reads {values} after clearing")
    for kind, c in (("xoff", LOSSLESS), ("pause", 0)):
        expect(await check_time(tb, kind, 0, c) == 0, f"{kind} time [0][{c}] not cleared")

    await cycles(tb, 500)
    for queue in (q, qt):
        values = [await read_stat(tb, queue, k) for k in range(9)]
        expect(not any(values), f"queue {queue_name(tb, queue)} reads {values} with no event "
               "since it was cleared")
    await send_rx(tb, f, MARKED, 128)
    tb.ring([tb.doorbell(g, 0, 256)])
    await tb.drain(20000)
    await tb.tx_drain(20000)
    got = [await read_stat(tb, q, k) for k in (RX_PACKETS, RX_BYTES, RX_MARK)]
    expect(got == [1, 128, 1], f"queue {queue_name(tb, q)} RX packets, bytes and marks {got} "
           "after one frame, expected [1, 128, 1]")
    got = [await read_stat(tb, qt, k) for k in (TX_PACKETS, TX_BYTES, TX_DROP)]
    expect(got == [1, 256, 0], f"queue {queue_name(tb, qt)} TX packets, bytes and drops {got} "
           "after one frame, expected [1, 256, 0]")

    # a pause time cleared while its level is high counts the cycles after the writes
    tb.set_pause(0, 1, 1)
    await cycles(tb, 50)
    await write_time(tb, "pause", 0, 1, 0, 0)
    await write_time(tb, "pause", 0, 1, 1, 0)
    await cycles(tb, 100)
    value = await check_time(tb, "pause", 0, 1)
    expect(100 <= value < 200, f"PAUSE_TIME[0][1] {value} about 100 cycles after a clear with "
           "pause_rx high")
    tb.set_pause(0, 1, 0)

    # a carry between the two writes of a clear stays when the high word goes first
    qo = b.queue(f, 0)
    await write_stat(tb, qo, RX_PACKETS, 0, WORD)
    await write_stat(tb, qo, RX_PACKETS, 1, 0)
    await send_rx(tb, f, 0, 64)
    await tb.drain(20000)
    await write_stat(tb, qo, RX_PACKETS, 0, 0)
    value = await read_stat(tb, qo, RX_PACKETS)
    expect(value == 1 << 32, f"RX packets {value:#x} after a high-first clear around a carry, "
           "expected 0x100000000")
    await write_stat(tb, qo, RX_PACKETS, 0, WORD)
    await write_stat(tb, qo, RX_PACKETS, 0, 0)
    await send_rx(tb, f, 0, 64)
    await tb.drain(20000)
    await write_stat(tb, qo, RX_PACKETS, 1, 0)
    value = await read_stat(tb, qo, RX_PACKETS)
    expect(value == 1, f"RX packets {value:#x} after a low-first clear and one frame, "
           "expected 1")
    await finish(tb)


# ONE LATCH
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_latch_rules(dut):
    """One latch serves the window. It reads zero after reset, a low-word read of a counter
    or a pause time loads it, and high-word reads return it whatever was accessed since:
    STAT_INDEX writes, counter writes and reads of other high words leave it."""
    tb = await start(dut, 406)
    b = tb.b
    qa, qb = b.queue(b.funcs_of(0)[1], 0), b.queue(b.funcs_of(b.hosts - 1)[2], 1)
    value = await tb.regs.read(R.STAT(RX_PACKETS) + 4)
    expect(value == 0, f"a high word reads {value:#x} before any low word since reset")
    await write_stat(tb, qa, RX_BYTES, 1, 0x55)
    await write_stat(tb, qb, TX_BYTES, 1, 0x66)

    await tb.regs.write(R.STAT_INDEX, qa)
    await tb.regs.read(R.STAT(RX_BYTES))
    await tb.regs.write(R.STAT_INDEX, qb)
    value = await tb.regs.read(R.STAT(TX_BYTES) + 4)
    expect(value == 0x55, f"TX bytes high word of another queue reads {value:#x}, the latch "
           "holds 0x55")
    await write_stat(tb, qb, RX_LOSSY, 0, 7)
    for name, addr in (("RX packets high word", R.STAT(RX_PACKETS) + 4),
                       ("XOFF_TIME[0][0] high word", R.XOFF_TIME(0, 0) + 4),
                       ("PAUSE_TIME[0][0] high word", R.PAUSE_TIME(0, 0) + 4)):
        value = await tb.regs.read(addr)
        expect(value == 0x55, f"{name} reads {value:#x} after a counter write, the latch "
               "holds 0x55")

    await write_time(tb, "pause", 0, 0, 1, 0x77)
    await tb.regs.read(R.PAUSE_TIME(0, 0))
    await write_stat(tb, qa, RX_PACKETS, 1, 0x99)
    value = await tb.regs.read(R.STAT(RX_PACKETS) + 4)
    expect(value == 0x77, f"RX packets high word reads {value:#x} after it was written 0x99, "
           "the latch holds 0x77 from a PAUSE_TIME low-word read")
    value = await read_stat(tb, qa, RX_PACKETS)
    expect(value == 0x99 << 32, f"RX packets {value:#x}, expected 0x9900000000")
    await finish(tb)


# REPLICATED FRAMES DROPPED WHOLE
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_whole_drop(dut):
    """A lossy replicated frame dropped whole at the replication queue and a replicated frame
    with a data error count in no queue. Their copies' queues keep their counters, and the
    global lossy drops rise by the copies."""
    tb = await start(dut, 408)
    b = tb.b
    await tb.regs.write(R.REP_LIMIT, (b.rep_entries // 2) << 16)
    await tb.regs.commit()
    tb.cfg.rep_lossy = 0
    fa, fb = b.funcs_of(0)[3], b.funcs_of(b.hosts - 1)[7]
    await tb.feed([tb.make_frame([fa, fb], 0, 300), tb.make_frame([fa, fb], 2, 9000)])
    await tb.send_fault(tb.make_frame([fa, fb], 1, 1000), "error")
    await tb.send_fault(tb.make_frame([fa, fb], LOSSLESS, 1000), "error")
    await tb.feed([tb.make_frame([fa, fb], LOSSLESS, 500)])
    await tb.drain(20000)
    got = await tb.regs.counters()
    expect(got["drop_lossy"] == 6, f"CNT_DROP_LOSSY {got['drop_lossy']}, expected 6 for three "
           "lossy frames of two copies dropped whole")
    for f in (fa, fb):
        for c in range(3):
            values = [await read_stat(tb, b.queue(f, c), k) for k in range(6)]
            expect(not any(values), f"queue ({f},{c}) counts {values} for frames dropped whole")
    await finish(tb)


# TWO PORTS ON ONE QUEUE
@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_tx_rebind(dut):
    """Frames of one TX queue wait in port 0's output when a commit binds the function to
    port 1. Both ports are then released together, so both count frames of the queue in the
    same cycles, and the window shows the sum."""
    tb = await start(dut, 409)
    b = tb.b
    f, c = b.funcs_of(1)[4], 2
    q = b.queue(f, c)
    tb.port_mode(0, "hold")
    tb.port_mode(1, "hold")

    def answered():
        return sum(1 for db in tb.fetch_log if db.func == f and db.t_answer is not None)

    tb.ring([tb.doorbell(f, c, 64) for _ in range(8)])
    await tb.until(lambda: answered() == 8, 20000, "the first eight frames fetched")
    await cycles(tb, 300)
    # the specification gives no order between frames of one queue sent on two ports
    tb.order_per_port.add(q)
    tb.tx.port[f] = 1
    await tb.tx_apply(rx=False)
    tb.ring([tb.doorbell(f, c, 64) for _ in range(8)])
    await tb.until(lambda: answered() == 16, 20000, "the next eight frames fetched")
    await cycles(tb, 100)
    tb.port_mode(0, "always")
    tb.port_mode(1, "always")
    await tb.tx_drain(20000)
    sent = [len(tb.sent(p, func=f)) for p in range(b.ports)]
    expect(sent == [8, 8], f"setup: ports sent {sent} frames of the queue, expected 8 each")
    got = [await read_stat(tb, q, k) for k in (TX_PACKETS, TX_BYTES)]
    expect(got == [16, 1024], f"TX packets and bytes {got} over both ports, expected [16, 1024]")
    await finish(tb)


# ERRORS
def window_words(b):
    """Word addresses of the statistics window that the build lists."""
    listed = {R.STAT_INDEX}
    for k in range(11):
        listed |= {R.STAT(k), R.STAT(k) + 4}
    for p in range(b.ports):
        for c in range(b.classes):
            for addr in (R.XOFF_TIME(p, c), R.PAUSE_TIME(p, c)):
                listed |= {addr, addr + 4}
    return listed


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stats_errors(dut):
    """STAT_INDEX at or above the build's queues, and every unlisted word of the window, end
    with PSLVERR on reads and writes and change nothing."""
    tb = await start(dut, 404)
    b = tb.b
    f = b.funcs_of(0)[2]
    q = b.queue(f, 0)
    await send_rx(tb, f, 0, 700, count=2)
    await tb.drain(20000)
    await tb.regs.write(R.STAT_INDEX, q)
    for bad in (b.queues, b.queues + 1, 0xFFF):
        await tb.regs.write(R.STAT_INDEX, bad, error=True)
        index = await tb.regs.read(R.STAT_INDEX)
        expect(index == q, f"STAT_INDEX reads {index} after a failed write of {bad}, "
               f"expected {q}")
        value = await tb.regs.read(R.STAT(RX_PACKETS))
        expect(value == 2, f"STAT[0] reads {value} after a failed STAT_INDEX write, expected 2")
        await tb.regs.read(R.STAT(RX_PACKETS) + 4)
    listed = window_words(b)
    unlisted = [a for a in range(R.STAT_WINDOW[0], R.STAT_WINDOW[1] + 1, 4) if a not in listed]
    for addr in unlisted:
        value = await tb.regs.read(addr, error=True)
        expect(value == 0, f"failed read of {addr:#06x} returned {value:#x}")
        await tb.regs.write(addr, WORD, error=True)
    index = await tb.regs.read(R.STAT_INDEX)
    expect(index == q, f"STAT_INDEX reads {index} after the failed accesses, expected {q}")
    tb.log.info("statistics window: %d unlisted words failed on read and write", len(unlisted))
    await finish(tb)


# REGISTER MAP
def listed_words(b):
    words = {R.ID, R.VERSION, R.BUILD, R.STATUS, R.INT_STATUS, R.INT_ENABLE, R.COMMIT,
             R.SHARED_SIZE, R.WDOG_TICK, R.WDOG_LIMIT, R.WDOG_RECOVERY, R.WDOG_STATUS,
             R.FLR_CTRL, FLR_STATUS, R.REP_LIMIT, R.REP_CELLS, R.TX_TOKEN_PERIOD}
    words |= {R.HOST_QUOTA(h) for h in range(b.hosts)}
    for addr in list(R.COUNTERS.values()) + list(R.WDOG_TX_COUNTERS.values()):
        words |= {addr, addr + 4}
    for c in range(b.classes):
        words |= {R.CLASS(c), R.TX_CLASS(c)}
        for p in range(b.ports):
            words |= {R.PC_HEADROOM(p, c), R.PC_THRESH(p, c), R.TX_PC_CAP(p, c)}
    for f in range(b.functions):
        words |= {R.FUNC(f), R.TX_FUNC(f), R.TX_RATE(f)}
    return words | window_words(b)


@cocotb.test(timeout_time=500, timeout_unit="ms")
async def reg_map_sweep(dut):
    """Every address the register map lists for the build reads without PSLVERR. Every
    unlisted word below 0x3000, and a fixed sample above it, reads with PSLVERR and zero."""
    tb = await start(dut, 405)
    b = tb.b
    listed = listed_words(b)
    rng = random.Random(405)
    probes = list(range(0, SWEEP_DENSE, 4))
    probes += sorted(rng.sample(range(SWEEP_DENSE, 0x10000, 4), SWEEP_SAMPLE))
    failed = 0
    for addr in probes:
        if addr in listed:
            await tb.regs.read(addr)
        else:
            value = await tb.regs.read(addr, error=True)
            expect(value == 0, f"failed read of {addr:#06x} returned {value:#x}")
            failed += 1
    tb.log.info("register map: %d listed words read, %d words failed as expected",
                len(probes) - failed, failed)
    expect(all(a in probes for a in listed), "setup: the sweep misses listed words")
    await finish(tb)



# ACCESSES UNDER A FLOOD OF EVENTS
async def timed_read(tb, addr, pairs):
    """Read ADDR and record the cycles of its access phase."""
    value, setup, end = await tb.stats.access(addr)
    pairs.append((addr, end - setup))
    return value


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def stats_access_flood(dut):
    """Every source records an event in every cycle: one-beat frames for a disabled function
    back to back, a host link draining a backlog of one-beat frames, back-to-back faulty
    fetched frames and pause_rx held high. Every window access ends within the
    specification's bound, and a host counter read in the flood lies between the counts
    before and after its access."""
    disabled = None

    def setup(tb):
        nonlocal disabled
        disabled = tb.b.funcs_of(0)[5]
        tb.cfg.enable[disabled] = False

    tb = await start(dut, 410, setup)
    b = tb.b
    fh = b.funcs_of(1)[2]
    qh, qd = b.queue(fh, 0), b.queue(disabled, 0)
    tx_funcs = [f for f in range(b.functions) if b.host_of(f) != 1 and f != disabled][:40]

    tb.set_host_ready(1, 0)
    await tb.feed([tb.make_frame([fh], 0, 64) for _ in range(300)], depth=8)
    await tb.ingress_idle(20000)
    for p in range(b.ports):
        tb.set_pause(p, 0, 1)
    tb.ring([tb.doorbell(f, c, 64, fault="error") for f in tx_funcs for c in range(b.classes)
             for _ in range(2)])
    for _ in range(1500):
        await tb.send(tb.make_frame([disabled], 0, 64))
    tb.set_host_ready(1, 1)

    durations = []
    reads = 0
    while tb.mac.count() or tb.sb.outstanding():
        await tb.regs.write(R.STAT_INDEX, qd)
        await timed_read(tb, R.STAT(RX_LOSSY), durations)
        await tb.regs.read(R.STAT(RX_LOSSY) + 4)
        await timed_read(tb, R.PAUSE_TIME(0, 0), durations)
        await tb.regs.read(R.PAUSE_TIME(0, 0) + 4)
        await tb.regs.write(R.STAT_INDEX, qh)
        await settled(tb)
        before = tb.stats.expect(qh)[RX_PACKETS][0]
        low = await timed_read(tb, R.STAT(RX_PACKETS), durations)
        await settled(tb)
        after = tb.stats.expect(qh)[RX_PACKETS][0]
        high = await tb.regs.read(R.STAT(RX_PACKETS) + 4)
        value = high << 32 | low
        expect(before <= value <= after, f"RX packets read {value} in the flood, expected "
               f"{before} to {after}")
        await tb.regs.write(R.STAT_INDEX, b.queue(tx_funcs[reads % len(tx_funcs)], 0))
        await timed_read(tb, R.STAT(TX_DROP), durations)
        await tb.regs.read(R.STAT(TX_DROP) + 4)
        reads += 1
    for p in range(b.ports):
        tb.set_pause(p, 0, 0)
    await tb.tx_drain(100000)
    worst = max(durations, key=lambda pair: pair[1])
    tb.log.info("flood: %d accesses, longest %d cycles at %#06x", len(durations), worst[1],
                worst[0])
    expect(reads >= 4, f"setup: only {reads} rounds of reads in the flood")
    expect(worst[1] <= ACCESS_BOUND, f"an access to {worst[0]:#06x} took {worst[1]} cycles, "
           f"the bound is {ACCESS_BOUND}")
    await finish(tb)
