"""Expected statistics window and pause times, and the end-of-test read over APB."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import hum_regs as R

NAMES = ("RX packets", "RX bytes", "RX lossy drops", "RX lossless drops", "RX watchdog drops",
         "RX ECN marks", "TX packets", "TX bytes", "TX drops")
RX_PACKETS, RX_BYTES, RX_LOSSY, RX_LOSSLESS, RX_WDOG, RX_MARK, TX_PACKETS, TX_BYTES, TX_DROP = \
    range(9)
MODEL_KEYS = {RX_LOSSY: "drop_lossy", RX_LOSSLESS: "drop_lossless", RX_WDOG: "wdog_drop",
              RX_MARK: "mark"}
SAMPLE = 32  # queues a large-build test did not touch that are read as well
TOUCHED_MAX = 64  # touched queues read on the large build, a fixed sample when more
MASK = (1 << 64) - 1
TIME_KINDS = ("xoff", "pause")
RX_PAUSE, TX_PAUSE = 9, 10  # per-queue pause times, kept apart from the nine event counters
PAUSE_NAMES = {RX_PAUSE: "RX pause time", TX_PAUSE: "TX pause time"}


def int_reader(handle):
    """A function that returns the value of HANDLE as an integer, read straight from the
    simulator: a signal of up to 31 bits as a number, a wider one as a string of bits. Both
    skip the LogicArray that handle.value builds, which costs several times the read. The
    simulator has two states, so no bit is X or Z."""
    raw = handle._handle
    if len(handle) <= 31:
        return raw.get_signal_val_long
    get = raw.get_signal_val_binstr
    return lambda: int(get(), 2)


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
        self.snapshots = {}  # setup edge -> per-queue pause times up to it
        self.checks = 0
        self.pause_regs = None  # whether the block has STAT[9] and STAT[10], probed once
        b = tb.b
        self.class_masks = [sum(1 << q for q in range(c, b.queues, b.classes))
                            for c in range(b.classes)]
        self._clear()
        self._in_reset = True
        self._bind()

    def _queue_bitmaps(self):
        """The non-empty bitmaps of the RX and TX queue managers, which the specification
        names as the source of every queue's pause time."""
        try:
            top = self.tb.dut.dut
            return top.u_rx_queue_mgr.q_nonempty, top.u_tx_path.u_queue_mgr.q_nonempty
        except AttributeError:
            return None

    def _clear(self):
        b = self.tb.b
        self.events = [[0] * len(NAMES) for _ in range(b.queues)]
        self.event_base = {}  # (queue, k) -> (value written, raw count at the write)
        self.time_base = {}  # (kind, bit) -> (value written, setup edge, last access edge)
        self.runs = {}  # (kind, bit) -> [[first high edge, last high edge or None]]
        self.level = {kind: 0 for kind in TIME_KINDS}
        self.touched = set()
        self.released = None  # first edge sampled with rst_n high
        queues = self.tb.b.queues
        self.queue_pause = {RX_PAUSE: [0] * queues, TX_PAUSE: [0] * queues}
        self.pause_base = {}  # (queue, k) -> (value written, count up to the write's setup)
        self.tx_port = {}  # TX queue -> port it follows while not empty
        self.nonempty = {RX_PAUSE: 0, TX_PAUSE: 0}
        self.fell = {}  # RX queue -> first edge of its last empty span
        self.toggles = {}  # RX queue -> changes of its bit
        self.one_cycle_gaps = 0  # RX queues empty for exactly one cycle between backlogs
        self.backlogs = 0  # cycles in which some queue was not empty and its pair paused

    # MONITOR
    def _bind(self):
        """Readers of the signals sampled at every edge. They read the simulator's value
        straight into an integer, without building a LogicArray. The APB inputs and pause_rx
        are read as the harness holds them for the design, because the testbench drives the
        next value of an input at the same edge."""
        dut = self.tb.dut
        self._rst_n = int_reader(dut.rst_n)
        self._xoff = int_reader(dut.xoff_req)
        self._pause = int_reader(dut.lat_pause_rx)
        self._psel = int_reader(dut.lat_psel)
        self._penable = int_reader(dut.lat_penable)
        self._paddr = int_reader(dut.lat_paddr)
        self._pready = int_reader(dut.pready)
        bitmaps = self._queue_bitmaps()
        self.bitmaps_found = bitmaps is not None
        self._bitmaps = None if bitmaps is None else (int_reader(bitmaps[0]),
                                                      int_reader(bitmaps[1]))

    def tick(self):
        """One rising edge, called by the testbench at every edge before its other work."""
        self.edge += 1
        if not self._rst_n():
            if not self._in_reset:
                self._in_reset = True
                self._clear()
            return
        if self._in_reset:
            self._in_reset = False
            self._clear()
            self.released = self.edge
        xoff = self._xoff()
        pause = self._pause()
        if self._bitmaps is not None:
            self._count_pause(self._bitmaps[0](), self._bitmaps[1](), xoff, pause)
        for kind, value in (("xoff", xoff), ("pause", pause)):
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
        if self.apb_watch and self._psel():
            if not self._penable():
                self._setup = (self._paddr() & ~3, self.edge)
                if R.STAT(RX_PAUSE) <= self._setup[0] <= R.STAT(TX_PAUSE) + 4:
                    self.snapshots[self.edge] = {k: list(v) for k, v in
                                                 self.queue_pause.items()}
            elif self._pready() and self._setup is not None:
                addr, setup = self._setup
                self.windows.append((addr, setup, self.edge))
                self._setup = None

    def _count_pause(self, rx_bits, tx_bits, xoff, pause):
        """One cycle of every queue's pause time: an RX queue counts while it is not empty
        and its class is in XOFF on some port, a TX queue while it is not empty and its
        class is paused on the port it took when it turned non-empty."""
        b = self.tb.b
        tx_rose = tx_bits & ~self.nonempty[TX_PAUSE]
        changed = rx_bits ^ self.nonempty[RX_PAUSE]
        while changed:
            low = changed & -changed
            q = low.bit_length() - 1
            changed ^= low
            self.toggles[q] = self.toggles.get(q, 0) + 1
            if rx_bits & low:
                if self.fell.get(q) == self.edge - 1:
                    self.one_cycle_gaps += 1
            else:
                self.fell[q] = self.edge
        self.nonempty[RX_PAUSE] = rx_bits
        self.nonempty[TX_PAUSE] = tx_bits
        if tx_rose:
            ports = getattr(self.tb, "tx", None)
            while tx_rose:
                low = tx_rose & -tx_rose
                q = low.bit_length() - 1
                self.tx_port[q] = ports.port[q // b.classes] if ports is not None else 0
                tx_rose ^= low
        if not (xoff or pause):
            return
        rx_mask = 0
        for c in range(b.classes):
            if any((xoff >> (p * self.stride + c)) & 1 for p in range(b.ports)):
                rx_mask |= self.class_masks[c]
        counts = self.queue_pause[RX_PAUSE]
        bits = rx_bits & rx_mask
        while bits:
            low = bits & -bits
            counts[low.bit_length() - 1] += 1
            bits ^= low
        counts = self.queue_pause[TX_PAUSE]
        bits = tx_bits if pause else 0
        while bits:
            low = bits & -bits
            q = low.bit_length() - 1
            bits ^= low
            if (pause >> (self.tx_port.get(q, 0) * self.stride + q % b.classes)) & 1:
                counts[q] += 1

    def pause_expect(self, q, k, setup):
        """RX or TX pause time of queue Q read by an access whose setup cycle ends at edge
        SETUP: the cycles before the access phase, on top of a value written."""
        snap = self.snapshots.get(setup)
        count = (snap[k] if snap is not None else self.queue_pause[k])[q]
        base = self.pause_base.get((q, k))
        if base is not None:
            value, at = base
            count = value + count - at
        return count & MASK

    def pause_written(self, q, k, value, setup):
        """A write of VALUE whose setup cycle ended at edge SETUP replaced the count of the
        cycles before its access phase."""
        snap = self.snapshots.get(setup)
        self.pause_base[(q, k)] = (value & MASK, (snap[k] if snap else self.queue_pause[k])[q])

    async def probe_pause_regs(self):
        """Whether STAT[9] and STAT[10] are listed: one read driven directly, so that a
        PSLVERR does not stop the APB host."""
        if self.pause_regs is None:
            tb = self.tb
            dut = tb.dut
            await tb.apb.wait()
            await RisingEdge(dut.clk)
            dut.paddr.value = R.STAT(RX_PAUSE)
            dut.pwrite.value = 0
            dut.psel.value = 1
            dut.penable.value = 0
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            await FallingEdge(dut.clk)
            for _ in range(2000):
                if int(dut.pready.value):
                    break
                await FallingEdge(dut.clk)
            else:
                raise StatsError("pready never rose for a read of STAT[9]")
            error = int(dut.pslverr.value)
            await RisingEdge(dut.clk)
            dut.psel.value = 0
            dut.penable.value = 0
            dut.paddr.value = 0
            self.pause_regs = not error
            if error:
                tb.log.warning("STAT[9] ends with PSLVERR, so the block has no per-queue "
                               "pause times and they are not checked")
        return self.pause_regs

    async def read_pause(self, q, k):
        """STAT[K] of queue Q, low word first, with its expected value."""
        await self.tb.regs.write(R.STAT_INDEX, q)
        value, setup, _ = await self.read64(R.STAT(k))
        want = self.pause_expect(q, k, setup)
        self.snapshots.pop(setup, None)
        return value, want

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
        # An admitted copy given up by the scoreboard may have been discarded by drop mode
        # of its host link, which counts it as a watchdog drop of its queue.
        vanished = sum(1 for e in tb.sb.dropped if not e.copy.undecided and e.copy.pool
                       and self.tb.b.queue(e.copy.func, e.copy.tclass) == q)
        if not undecided:
            for k, v in known.items():
                bounds[k] = (v, v)
            bounds[RX_WDOG] = (known[RX_WDOG], known[RX_WDOG] + vanished)
            return bounds
        for cp in undecided:
            for k, v in model_events(cp).items():
                known[k] -= v
        missing = sum(not cp.seen for cp in undecided)
        marked = sum(cp.seen and cp.seen_ecn for cp in undecided)
        for k in (RX_LOSSY, RX_LOSSLESS, RX_WDOG):
            bounds[k] = (known[k], known[k] + missing)
        bounds[RX_WDOG] = (known[RX_WDOG], known[RX_WDOG] + missing + vanished)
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
        """Every queue on the small build. On the large build, the queues the test touched
        (a fixed sample of 64 when there are more) and a fixed sample of 32 others."""
        b = self.tb.b
        if b.name == "small":
            return list(range(b.queues))
        touched = self.touched_queues()
        others = sorted(set(range(b.queues)) - touched)
        rng = random.Random(0x57A7 + self.tb.seed)
        sample = rng.sample(others, min(SAMPLE, len(others)))
        # Each queue costs about 60 cycles of APB reads, so a test that touched every
        # queue reads a fixed sample of them.
        if len(touched) > TOUCHED_MAX:
            touched = set(rng.sample(sorted(touched), TOUCHED_MAX))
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
        pauses = await self.probe_pause_regs()
        # Without the bitmaps (a netlist keeps no internal names) every queue's pause time
        # is still known exactly, as zero, while no pair has been paused since the reset.
        if pauses and not self.bitmaps_found and self.runs:
            raise StatsError("the queue managers' non-empty bitmaps are not found, so the "
                             "per-queue pause times cannot be checked")
        for q in order:
            got = await self.read_queue(q)
            want = self.expect(q)
            for k, value in enumerate(got):
                low, high = want[k]
                if not low <= value <= high:
                    problems.append(f"queue ({q // b.classes},{q % b.classes}) {NAMES[k]} "
                                    f"{value}, expected "
                                    + (f"{low}" if low == high else f"{low} to {high}"))
            for k in PAUSE_NAMES if pauses else ():
                value, expected = await self.read_pause(q, k)
                if value != expected:
                    problems.append(f"queue ({q // b.classes},{q % b.classes}) "
                                    f"{PAUSE_NAMES[k]} {value}, expected {expected}")
        self.checks += 1
        tb.log.info("statistics: %d queues and %d pause times read, %d differences", len(order),
                    2 * b.ports * b.classes, len(problems))
        if problems:
            raise StatsError(f"statistics differ in {len(problems)} counters: "
                             + "; ".join(problems[:6]))
        return order
