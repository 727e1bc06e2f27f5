"""Expected statistics window and pause times, and the end-of-test read over APB."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import RisingEdge

import hum_regs as R

NAMES = ("RX packets", "RX bytes", "RX lossy drops", "RX lossless drops", "RX watchdog drops",
         "RX ECN marks", "TX packets", "TX bytes", "TX drops")
RX_PACKETS, RX_BYTES, RX_LOSSY, RX_LOSSLESS, RX_WDOG, RX_MARK, TX_PACKETS, TX_BYTES, TX_DROP = \
    range(9)
MODEL_KEYS = {RX_LOSSY: "drop_lossy", RX_LOSSLESS: "drop_lossless", RX_WDOG: "wdog_drop",
              RX_MARK: "mark"}
SAMPLE = 64  # queues a large-build test did not touch that are read as well
MASK = (1 << 64) - 1
TIME_KINDS = ("xoff", "pause")


class StatsError(AssertionError):
    pass


def model_events(cp):
    """Window events the admission model counted for one copy, by counter index."""
    out = {}
    if cp.ecn:
        out[RX_MARK] = 1
    if cp.reason in ("disabled", "wdog"):
        out[RX_LOSSY] = 1
        if cp.reason == "wdog":
            out[RX_WDOG] = 1
    elif cp.reason in ("resources", "limit"):
        out[RX_LOSSLESS if cp.lossless else RX_LOSSY] = 1
    return out


class StatsChecker:
    """Counts every event of the statistics window as the testbench drives and sees it:
    frames on the host links and ports with their sideband, fetched frames dropped for a
    fault, and the cycles with xoff_req or pause_rx high. The admission events come from the
    model. Everything restarts when rst_n is low."""

    def __init__(self, tb):
        self.tb = tb
        self.stride = tb.b.widths["MAX_CLASSES"]
        self.edge = 0
        self.apb_watch = False
        self.windows = []  # (address, setup edge, last access edge) of APB transfers
        self._setup = None
        self.checks = 0
        self._clear()
        cocotb.start_soon(self._monitor())

    def _clear(self):
        b = self.tb.b
        self.events = [[0] * len(NAMES) for _ in range(b.queues)]
        self.event_base = {}  # (queue, k) -> (value written, raw count at the write)
        self.time_base = {}  # (kind, bit) -> (value written, setup edge, last access edge)
        self.runs = {}  # (kind, bit) -> [[first high edge, last high edge or None]]
        self.level = {kind: 0 for kind in TIME_KINDS}
        self.touched = set()
        self.released = None  # first edge sampled with rst_n high

    # MONITOR
    async def _monitor(self):
        dut = self.tb.dut
        edge = RisingEdge(dut.clk)
        signals = (("xoff", dut.xoff_req), ("pause", dut.pause_rx))
        in_reset = True
        while True:
            await edge
            self.edge += 1
            if not int(dut.rst_n.value):
                if not in_reset:
                    in_reset = True
                    self._clear()
                continue
            if in_reset:
                in_reset = False
                self._clear()
                self.released = self.edge
            for kind, sig in signals:
                value = int(sig.value)
                old = self.level[kind]
                if value != old:
                    changed = value ^ old
                    for bit in range(changed.bit_length()):
                        if not (changed >> bit) & 1:
                            continue
                        runs = self.runs.setdefault((kind, bit), [])
                        if (value >> bit) & 1:
                            runs.append([self.edge, None])
                        else:
                            runs[-1][1] = self.edge - 1
                    self.level[kind] = value
            if self.apb_watch and int(dut.psel.value):
                if not int(dut.penable.value):
                    self._setup = (int(dut.paddr.value) & ~3, self.edge)
                elif int(dut.pready.value) and self._setup is not None:
                    addr, setup = self._setup
                    self.windows.append((addr, setup, self.edge))
                    self._setup = None

    def high_edges(self, kind, bit, after, upto):
        """Edges in (AFTER, UPTO] at which the bit was sampled high."""
        total = 0
        for first, last in self.runs.get((kind, bit), ()):
            last = upto if last is None else min(last, upto)
            first = max(first, after + 1)
            if last >= first:
                total += last - first + 1
        return total

    # EVENTS
    def _queue(self, func, tclass):
        b = self.tb.b
        if func >= b.functions or tclass >= b.classes:
            return None
        return b.queue(func, tclass)

    def host_frame(self, func, tclass, length):
        q = self._queue(func, tclass)
        if q is not None:
            self.events[q][RX_PACKETS] += 1
            self.events[q][RX_BYTES] += length
            self.touched.add(q)

    def port_frame(self, func, tclass, length):
        q = self._queue(func, tclass)
        if q is not None:
            self.events[q][TX_PACKETS] += 1
            self.events[q][TX_BYTES] += length
            self.touched.add(q)

    def tx_drop(self, func, tclass):
        q = self._queue(func, tclass)
        if q is not None:
            self.events[q][TX_DROP] += 1
            self.touched.add(q)

    # EXPECTED VALUES
    def raw(self, q):
        """Counts of queue Q since reset: window events seen by the testbench, and admission
        events as (low, high) bounds from the model. Copies whose decision the model was not
        trusted with bound their queue's admission counters instead of fixing them."""
        tb = self.tb
        counts = list(self.events[q])
        bounds = [(v, v) for v in counts]
        qstats = tb.model.qstats
        known = {k: qstats[name][q] for k, name in MODEL_KEYS.items()}
        undecided = [cp for cp in tb.sb.by_queue.get(q, ()) if cp.undecided]
        if not undecided:
            for k, v in known.items():
                bounds[k] = (v, v)
            return bounds
        for cp in undecided:
            for k, v in model_events(cp).items():
                known[k] -= v
        missing = sum(not cp.seen for cp in undecided)
        marked = sum(cp.seen and cp.seen_ecn for cp in undecided)
        for k in (RX_LOSSY, RX_LOSSLESS, RX_WDOG):
            bounds[k] = (known[k], known[k] + missing)
        bounds[RX_MARK] = (known[RX_MARK] + marked, known[RX_MARK] + marked + missing)
        return bounds

    def expect(self, q):
        """(low, high) of each of the nine counters of queue Q."""
        out = []
        for k, (low, high) in enumerate(self.raw(q)):
            base = self.event_base.get((q, k))
            if base is not None:
                value, at = base
                low, high = value + low - at, value + high - at
            out.append((low & MASK, high & MASK))
        return out

    def time_expect(self, kind, p, c, setup, end):
        """(low, high) of XOFF_TIME or PAUSE_TIME read by an access whose setup cycle ends at
        edge SETUP. A read holds every cycle before the first cycle of its access phase. A
        write replaces the count up to and including that cycle, and later cycles count on
        top of it. Every cycle after rst_n rises counts."""
        bit = p * self.stride + c
        base = self.time_base.get((kind, bit))
        if base is not None:
            value, wsetup, _ = base
            count = value + self.high_edges(kind, bit, wsetup + 1, setup)
        else:
            count = self.high_edges(kind, bit, self.released - 1, setup)
        return count & MASK, count & MASK

    def written(self, q, k, value):
        """A test wrote VALUE to counter K of queue Q while it had no event."""
        low, high = self.raw(q)[k]
        assert low == high, "a counter written in the test must have an exact expectation"
        self.event_base[(q, k)] = (value & MASK, low)

    def time_written(self, kind, p, c, value, setup, end):
        self.time_base[(kind, p * self.stride + c)] = (value & MASK, setup, end)

    # APB
    async def access(self, addr, write=None, error=False):
        """One APB access, with its setup and last access edges."""
        regs = self.tb.regs
        self.apb_watch = True
        self.windows = []
        if write is None:
            value = await regs.read(addr, error=error)
        else:
            await regs.write(addr, write, error=error)
            value = None
        # the host returns at the falling edge before the access ends, so the monitor
        # records the window at the next rising edge
        for _ in range(4):
            window = next(((s, e) for a, s, e in self.windows if a == addr & ~3), None)
            if window is not None:
                break
            await RisingEdge(self.tb.dut.clk)
        self.apb_watch = False
        if window is None:
            raise StatsError(f"APB access to {addr:#06x} not seen on the bus")
        return value, window[0], window[1]

    async def read64(self, addr):
        """A 64-bit counter read low word first, with the edges of the low word's access."""
        low, setup, end = await self.access(addr)
        high = await self.tb.regs.read(addr + 4)
        return high << 32 | low, setup, end

    async def read_queue(self, q):
        await self.tb.regs.write(R.STAT_INDEX, q)
        values = []
        for k in range(len(NAMES)):
            low = await self.tb.regs.read(R.STAT(k))
            high = await self.tb.regs.read(R.STAT(k) + 4)
            values.append(high << 32 | low)
        return values

    # END OF TEST
    def touched_queues(self):
        tb = self.tb
        b = tb.b
        found = set(self.touched) | set(tb.sb.by_queue)
        for name, counts in tb.model.qstats.items():
            found |= {q for q, v in enumerate(counts) if v}
        for db in getattr(tb, "rung", ()):
            if db.func < b.functions and db.tclass < b.classes:
                found.add(b.queue(db.func, db.tclass))
        found |= {q for q, _ in self.event_base}
        return found

    def plan(self):
        """Every queue on the small build. On the large build, every queue the test touched
        and a fixed random sample of the others."""
        b = self.tb.b
        if b.name == "small":
            return list(range(b.queues))
        touched = self.touched_queues()
        others = sorted(set(range(b.queues)) - touched)
        rng = random.Random(0x57A7 + self.tb.seed)
        sample = rng.sample(others, min(SAMPLE, len(others)))
        return sorted(touched | set(sample))

    async def check(self, queues=None):
        """Read the statistics window and the pause times and compare them with the
        expected values. Raises StatsError listing the first differences."""
        tb = self.tb
        b = tb.b
        problems = []
        for p in range(b.ports):
            for c in range(b.classes):
                for kind, addr in (("xoff", R.XOFF_TIME(p, c)), ("pause", R.PAUSE_TIME(p, c))):
                    value, setup, end = await self.read64(addr)
                    low, high = self.time_expect(kind, p, c, setup, end)
                    if not low <= value <= high:
                        name = "XOFF_TIME" if kind == "xoff" else "PAUSE_TIME"
                        problems.append(f"{name}[{p}][{c}] {value}, expected "
                                        + (f"{low}" if low == high else f"{low} to {high}"))
        order = self.plan() if queues is None else list(queues)
        for q in order:
            got = await self.read_queue(q)
            want = self.expect(q)
            for k, value in enumerate(got):
                low, high = want[k]
                if not low <= value <= high:
                    problems.append(f"queue ({q // b.classes},{q % b.classes}) {NAMES[k]} "
                                    f"{value}, expected "
                                    + (f"{low}" if low == high else f"{low} to {high}"))
        self.checks += 1
        tb.log.info("statistics: %d queues and %d pause times read, %d differences", len(order),
                    2 * b.ports * b.classes, len(problems))
        if problems:
            raise StatsError(f"statistics differ in {len(problems)} counters: "
                             + "; ".join(problems[:6]))
        return order
