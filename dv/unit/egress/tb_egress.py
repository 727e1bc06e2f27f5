"""Output link adapter against its port rules: beats in order, link holds, the hold of a
statistics access, and link outputs that no input moves within a cycle."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CREDIT = 8  # beats the read engine may have in flight towards the link
READ_DELAY = 4  # cell read to beat, CB_RD_LAT + 1
LINK_OUTPUTS = ("m_tag", "m_tlast", "m_tvalid", "m_func", "m_len")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.t = 0
        self.frames = []  # (func, len, beats)
        self.reads = []  # (cycle the beat arrives, tag, last, func, len)
        self.next_tag = 0
        self.frame_of = {}  # tag -> (func, len, last)
        self.credit = CREDIT
        self.taken = []  # tags in link order
        self.ends = 0
        self.ready_p = 1.0
        self.hold_p = 0.0
        self.hold_driven = 0
        self.prev = None
        self.moved = []
        self.probe = False
        self.beat_index = 0
        self.failures = []

    def check(self, cond, message):
        if not cond and len(self.failures) < 10:
            self.failures.append(f"cycle {self.t}: {message}")
            self.dut._log.error("cycle %d: %s", self.t, message)

    def add_frames(self, count, lengths):
        for _ in range(count):
            length = self.rng.choice(lengths)
            self.frames.append((self.rng.randrange(64), length, (length + 127) // 128))

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("beat_valid", "beat_tag", "beat_last", "beat_func", "beat_len", "hold_next",
                     "m_tready"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycle(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.t += 1
        t = self.t

        # CELL READ
        if self.credit and self.frames:
            func, length, beats = self.frames[0]
            last = self.beat_index == beats - 1
            self.reads.append((t + READ_DELAY, self.next_tag, last, func, length))
            self.frame_of[self.next_tag] = (func, length, last)
            self.next_tag += 1
            self.credit -= 1
            self.beat_index += 1
            if last:
                self.frames.pop(0)
                self.beat_index = 0

        # BEAT ARRIVAL
        if self.reads and self.reads[0][0] == t:
            _, tag, last, func, length = self.reads.pop(0)
            dut.beat_valid.value = 1
            dut.beat_tag.value = tag
            dut.beat_last.value = int(last)
            dut.beat_func.value = func
            dut.beat_len.value = length
        else:
            dut.beat_valid.value = 0
            dut.beat_tag.value = rng.getrandbits(32)

        dut.m_tready.value = int(rng.random() < self.ready_p)
        hold_before = self.hold_driven
        if rng.random() < 0.05:
            self.hold_driven = int(rng.random() < self.hold_p)
        dut.hold_next.value = self.hold_driven

        if self.probe:
            await self.probe_inputs()
        await ReadOnly()
        self.sample(hold_before)

    async def probe_inputs(self):
        dut = self.dut
        await Timer(500, unit="ps")
        before = {n: str(getattr(dut, n).value) for n in LINK_OUTPUTS}
        changes = {"m_tready": 1 - int(dut.m_tready.value),
                   "hold_next": 1 - int(dut.hold_next.value),
                   "beat_valid": 1 - int(dut.beat_valid.value),
                   "beat_last": 1 - int(dut.beat_last.value)}
        saved = {n: getattr(dut, n).value for n in changes}
        for n, v in changes.items():
            getattr(dut, n).value = v
        await Timer(500, unit="ps")
        after = {n: str(getattr(dut, n).value) for n in LINK_OUTPUTS}
        for n, v in saved.items():
            getattr(dut, n).value = v
        await Timer(500, unit="ps")
        moved = [n for n in LINK_OUTPUTS if before[n] != after[n]]
        if moved:
            self.moved.append((self.t, moved))

    def sample(self, hold_in_force):
        dut = self.dut
        now = {
            "valid": int(dut.m_tvalid.value),
            "ready": int(dut.m_tready.value),
            "last": int(dut.m_tlast.value),
            "tag": int(dut.m_tag.value) if int(dut.m_tvalid.value) else None,
            "func": int(dut.m_func.value),
            "len": int(dut.m_len.value),
        }
        take = now["valid"] and now["ready"]
        prev = self.prev
        # CREDIT
        # The read engine counts a beat that leaves from the link handshake, and reads
        # again from the next cycle.
        if take:
            self.credit += 1
            self.ends += int(now["last"])

        # STREAM RULES
        if prev is not None and prev["valid"] and not prev["ready"]:
            self.check(now["valid"] and now["tag"] == prev["tag"], "offered beat withdrawn or changed")
        if now["valid"]:
            func, length, last = self.frame_of.get(now["tag"], (None, None, None))
            self.check((now["func"], now["len"], bool(now["last"])) == (func, length, last),
                       f"beat {now['tag']} carries the wrong sideband or last")
            self.check(now["tag"] == len(self.taken), f"beat {now['tag']} offered out of order, "
                       f"expected {len(self.taken)}")

        # STATISTICS HOLD
        # Under a hold only a last beat already offered and not taken may be offered.
        if hold_in_force and now["valid"] and now["last"]:
            self.check(prev is not None and prev["valid"] and not prev["ready"]
                       and prev["tag"] == now["tag"], "new last beat offered under a hold")

        if take:
            self.taken.append(now["tag"])
        self.prev = now

    def finish(self):
        assert not self.failures, "; ".join(self.failures[:4])


@cocotb.test()
async def test_random_links(dut):
    """Random frame lengths, tready and holds, with the link outputs probed in every cycle."""
    bench = Bench(dut, 1)
    bench.ready_p = 0.6
    bench.hold_p = 0.4
    bench.probe = True
    await bench.start()
    bench.add_frames(300, [60, 64, 128, 129, 256, 500, 1024])
    for _ in range(3000):
        await bench.cycle()
    bench.hold_p = 0.0
    bench.hold_driven = 0
    bench.ready_p = 1.0
    for _ in range(400):
        await bench.cycle()
    dut._log.info("%d beats and %d frames taken", len(bench.taken), bench.ends)
    assert bench.ends == 300, f"{bench.ends} of 300 frames left the link"
    assert not bench.moved, f"link outputs moved with an input in the cycle: {bench.moved[:3]}"
    bench.finish()


@cocotb.test()
async def test_line_rate(dut):
    """With tready high and no hold the link takes a beat in every cycle, with the read
    engine's credit of 8 beats and its read delay."""
    bench = Bench(dut, 2)
    await bench.start()
    bench.add_frames(2000, [60, 129, 1024])
    for _ in range(2000):
        await bench.cycle()
    start = len(bench.taken)
    for _ in range(2000):
        await bench.cycle()
    rate = (len(bench.taken) - start) / 2000
    dut._log.info("%.4f beats per cycle", rate)
    assert rate == 1.0, f"{rate:.4f} beats per cycle, the link takes one per cycle"
    bench.finish()
