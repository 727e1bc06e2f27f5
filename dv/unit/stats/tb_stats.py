"""Statistics unit, checked against a reference model of the statistics window."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, with_timeout

# BUILD FIGURES
BUILDS = {
    "large": dict(hosts=4, ports=2, classes=8, functions=260, funcs_per_host=65, queues=2080),
    "small": dict(hosts=2, ports=1, classes=4, functions=34, funcs_per_host=17, queues=136),
}
INIT_LIMIT = 4096
ACCESS_LIMIT = INIT_LIMIT + 200  # cycles, an access made during the sweep included
HOLD_AFTER = 8  # cycles an access waits before it holds its source
ACCESS_BOUND = 31  # to the response, the specification's 32 cycles to pready less one
ADM_HOLD_DELAY = 7  # cycles from an admission hold to the event slot it empties
MASK64 = (1 << 64) - 1

# RECORD LAYOUTS (most significant field first)
FRAME_W = 9 + 3 + 14
EV_ADMIT, EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_MARK, EV_ERROR, EV_DELIVER, EV_DROP_WDOG = range(7)
K_RX_PACKETS, K_RX_BYTES, K_LOSSY, K_LOSSLESS, K_WDOG, K_MARK = range(6)
K_TX_PACKETS, K_TX_BYTES, K_TX_DROPS = 6, 7, 8
K_RX_PAUSE, K_TX_PAUSE = 9, 10
SPLIT = (K_WDOG, K_TX_PACKETS, K_TX_BYTES)  # counters kept in two copies
COUNTERS = 11
PAUSE_BOUND = 7  # to the response, the specification's 8 cycles to pready less one

# WINDOW OFFSETS
STAT_INDEX = 0x000


def stat_low(k):
    return 0x040 + 8 * k


def xoff_time(p, c):
    return 0x100 + 0x80 * p + 0x10 * c


def pause_time(p, c):
    return xoff_time(p, c) + 8


def frame_word(func, tclass, length):
    return (func << 17) | (tclass << 14) | length


def event_word(kind, count, func, tclass, length=0, port=0):
    """rx_event_t, flagged as a replicated frame dropped whole when it has several copies."""
    whole = int(count > 1)
    return ((((((whole << 9 | count) << 3 | kind) << 9 | func) << 3 | tclass) << 1 | port) << 14
            ) | length


def req_word(write, addr, wdata, strobe):
    return (int(write) << 45) | ((addr & 0x1FF) << 36) | ((wdata & 0xFFFFFFFF) << 4) | strobe


def is_pause(target):
    return target[0] == "q" and target[2] in (K_RX_PAUSE, K_TX_PAUSE)


def merge_bytes(old, data, bytemask):
    for b in range(8):
        if bytemask >> b & 1:
            old = (old & ~(0xFF << 8 * b)) | (data & (0xFF << 8 * b))
    return old


class StatsModel:
    """Counters of every queue and pause timer as the specification defines them."""

    def __init__(self, build):
        self.b = build
        self.reset()

    def reset(self):
        self.queue = {}
        self.time = [0] * (2 * self.b["ports"] * self.b["classes"])
        self.index = 0
        self.latch = 0
        self.busy = {"rx": set(), "tx": set()}  # queues not empty in the last cycle
        self.tx_port = {}  # port a TX queue follows through its backlog

    def counters(self, q):
        return self.queue.setdefault(q, [0] * COUNTERS)

    def pause_cycle(self, rx_busy, tx_busy, func_port, xoff, pause):
        """One cycle of pause time: every queue not empty in the cycle counts one if its pair is
        paused in the cycle. A TX queue takes its function's port in its first busy cycle."""
        b = self.b
        classes = b["classes"]
        for q in tx_busy - self.busy["tx"]:
            self.tx_port[q] = func_port[q // classes]
        for q in rx_busy:
            c = q % classes
            if any(xoff >> (p * classes + c) & 1 for p in range(b["ports"])):
                self.counters(q)[K_RX_PAUSE] += 1
        for q in tx_busy:
            if pause >> (self.tx_port[q] * classes + q % classes) & 1:
                self.counters(q)[K_TX_PAUSE] += 1
        self.busy = {"rx": set(rx_busy), "tx": set(tx_busy)}

    def qid(self, func, tclass):
        return func * self.b["classes"] + tclass

    def apply(self, ev, counting_time):
        b = self.b
        if ev.get("adm"):
            kind, count, func, tclass = ev["adm"]
            if count == 1:
                c = self.counters(self.qid(func, tclass))
                if kind in (EV_DROP_LOSSY, EV_DROP_WDOG):
                    c[K_LOSSY] += 1
                if kind == EV_DROP_WDOG:
                    c[K_WDOG] += 1
                if kind == EV_DROP_LOSSLESS:
                    c[K_LOSSLESS] += 1
                if kind == EV_MARK:
                    c[K_MARK] += 1
        for q in ev.get("link", {}).values():
            self.counters(q)[K_WDOG] += 1
        for frame in ev.get("host", {}).values():
            c = self.counters(self.qid(frame[0], frame[1]))
            c[K_RX_PACKETS] += 1
            c[K_RX_BYTES] += frame[2]
        for frame in ev.get("port", {}).values():
            c = self.counters(self.qid(frame[0], frame[1]))
            c[K_TX_PACKETS] += 1
            c[K_TX_BYTES] += frame[2]
        if ev.get("drop"):
            func, tclass, _ = ev["drop"]
            self.counters(self.qid(func, tclass))[K_TX_DROPS] += 1
        if counting_time:
            for p in range(b["ports"]):
                for c in range(b["classes"]):
                    i = (p * b["classes"] + c) * 2
                    self.time[i] += ev.get("xoff", 0) >> (p * b["classes"] + c) & 1
                    self.time[i + 1] += ev.get("pause", 0) >> (p * b["classes"] + c) & 1
        for c in self.queue.values():
            for k in range(COUNTERS):
                c[k] &= MASK64

    def target(self, addr):
        """What an offset names: ("index",), ("q", queue, k), ("t", timer) or None."""
        b = self.b
        addr &= 0x1FC
        if addr == STAT_INDEX:
            return ("index",)
        slot = addr >> 3
        if not addr & 0x100 and 8 <= slot < 8 + COUNTERS:
            return ("q", self.index, slot - 8)
        if addr & 0x100:
            p, c, which = (addr >> 7) & 1, (addr >> 4) & 7, (addr >> 3) & 1
            if p < b["ports"] and c < b["classes"]:
                return ("t", (p * b["classes"] + c) * 2 + which)
        return None

    def value(self, target):
        if target[0] == "q":
            return self.counters(target[1])[target[2]]
        return self.time[target[1]]

    def write(self, target, high, wdata, strobe):
        bytemask = strobe << 4 if high else strobe
        data = (wdata << 32 | wdata) & MASK64
        new = merge_bytes(self.value(target), data, bytemask)
        if target[0] == "q":
            self.counters(target[1])[target[2]] = new
        else:
            self.time[target[1]] = new


class Tb:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.name = os.environ.get("HUM_BUILD", "large")
        self.b = BUILDS[self.name]
        self.model = StatsModel(self.b)
        self.rng = random.Random(seed)
        self.gen = None  # callable(cycle) -> events of that cycle
        self.cycle = 0
        self.pending = []  # accesses not yet raised
        self.current = None  # access in flight
        self.gap = 0
        self.init_cycle = None
        self.blocked = set()  # (source, cycle) of events that a hold removes
        self.durations = []
        self.reset_cycle = 0
        self.in_reset = True
        self.latch_candidates = [0]
        self.busy = {"rx": set(), "tx": set()}  # queues driven not empty
        self.func_port = [0] * self.b["functions"]

    # STIMULUS HELPERS
    def host_func(self, h):
        return h * self.b["funcs_per_host"] + self.rng.randrange(self.b["funcs_per_host"])

    def host_of(self, func):
        return func // self.b["funcs_per_host"]

    def random_queue(self):
        return self.rng.randrange(self.b["queues"])

    def split(self, q):
        return q // self.b["classes"], q % self.b["classes"]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.reset_cycle = self.cycle
        cocotb.start_soon(self.loop())

    def idle_inputs(self):
        dut = self.dut
        dut.stat_req_valid.value = 0
        dut.stat_req.value = 0
        dut.rx_ev_valid.value = 0
        dut.rx_ev.value = 0
        dut.host_frame_valid.value = 0
        dut.host_frame.value = 0
        dut.port_frame_valid.value = 0
        dut.port_frame.value = 0
        dut.tx_drop_valid.value = 0
        dut.tx_drop.value = 0
        dut.xoff_req.value = 0
        dut.pause_rx.value = 0
        dut.link_discard_valid.value = 0
        dut.link_discard_qid.value = 0
        dut.link_discard_len.value = 0
        dut.rx_nonempty.value = 0
        dut.tx_nonempty.value = 0
        dut.tx_func_port.value = 0

    async def reset(self, cycles=3):
        """rst_n in mid-traffic: the generator keeps driving while reset is low."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.stat_rsp_valid.value) == 0
            assert int(dut.init_done.value) == 0
        # Stream inputs are held off during the sweep, so their events stop here.
        self.gen = None
        self.busy = {"rx": set(), "tx": set()}
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.model.reset()
        self.current = None
        self.pending = []
        self.init_cycle = None
        self.blocked = set()
        self.latch_candidates = [0]
        dut.rst_n.value = 1
        self.in_reset = False
        self.reset_cycle = self.cycle

    # CYCLE LOOP
    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if self.in_reset:
                await FallingEdge(dut.clk)
                self.drive_events()
                continue
            if int(dut.init_done.value) and self.init_cycle is None:
                self.init_cycle = self.cycle - self.reset_cycle
            rsp_valid = int(dut.stat_rsp_valid.value)
            acc = self.current
            self.sample_holds()
            if rsp_valid:
                assert acc is not None and acc["raised"], "response with no request"
                assert not acc["answered"], "second response to one request"
                word = int(dut.stat_rsp.value)
                acc["rdata"], acc["err"] = word >> 1, bool(word & 1)
                acc["answered"] = True
                acc["rsp_cycle"] = self.cycle
                assert self.init_cycle is not None, "response before the initialization sweep ended"
                self.check(acc)
            await FallingEdge(dut.clk)
            if acc is not None and acc["answered"] and not rsp_valid:
                dut.stat_req_valid.value = 0
                self.current = None
                self.gap = 1
                acc["done"].set()
            elif self.current is None and self.pending and self.gap == 0:
                acc = self.pending.pop(0)
                self.current = acc
                acc["raised"] = True
                acc["raise_cycle"] = self.cycle
                acc["target"] = self.model.target(acc["addr"])
                acc["hist"] = self.snapshot(acc)
                dut.stat_req.value = req_word(acc["write"], acc["addr"], acc["wdata"],
                                              acc["strobe"])
                dut.stat_req_valid.value = 1
            else:
                self.gap = max(0, self.gap - 1)
            ev = self.drive_events()
            self.model.apply(ev, True)
            self.model.pause_cycle(self.busy["rx"], self.busy["tx"], self.func_port,
                                   ev.get("xoff", 0), ev.get("pause", 0))
            cur = self.current
            if cur is not None and not cur["answered"]:
                cur["hist"] += self.snapshot(cur)

    def snapshot(self, acc):
        t = acc.get("target")
        if t is None or t[0] == "index" or (acc["write"] and not is_pause(t)):
            return []
        return [self.model.value(t)]

    def sample_holds(self):
        """Turn the holds seen in this cycle into the events that the sources leave out."""
        dut = self.dut
        b = self.b
        holds = {}
        if int(dut.adm_hold.value):
            holds["adm"] = self.cycle + ADM_HOLD_DELAY
        # The links register their holds, so a hold shown now holds the next cycle.
        host = int(dut.host_hold_next.value)
        port = int(dut.port_hold_next.value)
        for h in range(b["hosts"]):
            if host >> h & 1:
                holds[f"host{h}"] = self.cycle + 1
        for p in range(b["ports"]):
            if port >> p & 1:
                holds[f"port{p}"] = self.cycle + 1
        if int(dut.drop_hold.value):
            holds["drop"] = self.cycle + 1
        if holds:
            acc = self.current
            assert acc is not None and acc["raised"] and not acc["answered"], "hold with no access"
            link_only = all(name.startswith(("host", "port")) for name in holds)
            in_force = self.cycle + 1 if link_only else self.cycle
            assert in_force - acc["raise_cycle"] > HOLD_AFTER, "hold before the access waited"
        for name, cycle in holds.items():
            self.blocked.add((name, cycle))

    def apply_holds(self, ev):
        c = self.cycle
        if ("adm", c) in self.blocked:
            ev.pop("adm", None)
        for name in ("host", "port"):
            for i in list(ev.get(name, {})):
                if (f"{name}{i}", c) in self.blocked:
                    del ev[name][i]
        if ("drop", c) in self.blocked:
            ev.pop("drop", None)
        self.blocked = {(n, k) for n, k in self.blocked if k > c}

    def drive_events(self):
        dut = self.dut
        b = self.b
        ev = self.gen(self.cycle) if self.gen else {}
        ev = dict(ev or {})
        if not self.in_reset:
            self.apply_holds(ev)
        if ev.get("adm"):
            kind, count, func, tclass = ev["adm"]
            dut.rx_ev.value = event_word(kind, count, func, tclass, self.rng.randrange(9217),
                                         self.rng.randrange(2))
            dut.rx_ev_valid.value = 1
        else:
            dut.rx_ev_valid.value = 0
            dut.rx_ev.value = self.rng.getrandbits(40)
        for name, count in (("host", b["hosts"]), ("port", b["ports"])):
            valid = 0
            word = 0
            for i in range(count):
                frame = ev.get(name, {}).get(i)
                if frame:
                    valid |= 1 << i
                    word |= frame_word(*frame) << (FRAME_W * i)
                else:
                    word |= self.rng.getrandbits(FRAME_W) << (FRAME_W * i)
            getattr(dut, f"{name}_frame_valid").value = valid
            getattr(dut, f"{name}_frame").value = word
        if ev.get("drop"):
            dut.tx_drop_valid.value = 1
            dut.tx_drop.value = frame_word(*ev["drop"])
        else:
            dut.tx_drop_valid.value = 0
            dut.tx_drop.value = self.rng.getrandbits(FRAME_W)
        dut.xoff_req.value = ev.get("xoff", 0)
        dut.pause_rx.value = ev.get("pause", 0)

        # Link discards, queue state and port binding
        valid = qid = 0
        for h, q in ev.get("link", {}).items():
            valid |= 1 << h
            qid |= q << (12 * h)
        dut.link_discard_valid.value = valid
        dut.link_discard_qid.value = qid if valid else self.rng.getrandbits(12 * b["hosts"])
        dut.link_discard_len.value = self.rng.getrandbits(14 * b["hosts"])
        for f, port in ev.get("bind", {}).items():
            self.func_port[f] = port
        for side in ("rx", "tx"):
            for q in ev.get(f"{side}_fall", ()):
                self.busy[side].discard(q)
            for q in ev.get(f"{side}_rise", ()):
                self.busy[side].add(q)
        dut.rx_nonempty.value = sum(1 << q for q in self.busy["rx"])
        dut.tx_nonempty.value = sum(1 << q for q in self.busy["tx"])
        dut.tx_func_port.value = sum(p << f for f, p in enumerate(self.func_port))
        return ev

    # ACCESSES
    async def access(self, addr, write=False, wdata=0, strobe=0xF):
        acc = dict(addr=addr, write=write, wdata=wdata, strobe=strobe if write else 0,
                   raised=False, answered=False, done=Event(), hist=[])
        self.pending.append(acc)
        await with_timeout(acc["done"].wait(), ACCESS_LIMIT * 10, "ns")
        return acc

    def check(self, acc):
        """Check a response against the model, and apply a write."""
        m = self.model
        t = acc["target"]
        tag = f"{'write' if acc['write'] else 'read'} 0x{acc['addr']:03x}"
        if t is None:
            assert acc["err"] and acc["rdata"] == 0, f"{tag}: expected an error"
            return
        if t[0] == "index":
            if acc["write"]:
                new = m.index
                if acc["strobe"] & 1:
                    new = (new & ~0xFF) | (acc["wdata"] & 0xFF)
                if acc["strobe"] & 2:
                    new = (new & ~0xF00) | (acc["wdata"] & 0xF00)
                bad = new >= self.b["queues"]
                assert acc["err"] == bad, f"{tag}: error {acc['err']}, expected {bad}"
                if not bad:
                    m.index = new
            else:
                assert not acc["err"] and acc["rdata"] == m.index, f"{tag}: {acc['rdata']}"
            return
        assert not acc["err"], f"{tag}: unexpected error"
        high = bool(acc["addr"] & 4)
        took = acc["rsp_cycle"] - acc["raise_cycle"]
        self.durations.append((t, acc["write"], took))
        if is_pause(t) and acc["raise_cycle"] > self.reset_cycle + self.init_cycle:
            assert took <= PAUSE_BOUND, f"{tag}: pause time answered after {took} cycles"
        if acc["write"] and is_pause(t):
            # The write sets the count of the cycles before the access, and the
            # cycles since then count on top.
            before = acc["hist"][0]
            counted = (m.value(t) - before) & MASK64
            bytemask = acc["strobe"] << 4 if high else acc["strobe"]
            data = (acc["wdata"] << 32 | acc["wdata"]) & MASK64
            m.counters(t[1])[t[2]] = (merge_bytes(before, data, bytemask) + counted) & MASK64
            return
        if acc["write"]:
            m.write(t, high, acc["wdata"], acc["strobe"])
            return
        if high:
            lows = {v >> 32 for v in self.latch_candidates}
            assert acc["rdata"] in lows, f"{tag}: high word 0x{acc['rdata']:x}, expected {lows}"
            return
        values = acc["hist"]
        if t[0] == "t" or is_pause(t):
            # Pause time is read in the first cycle of the access phase.
            values = values[:1]
        if t[0] == "q" and t[2] in SPLIT:
            # Each copy is read in its own cycle, so the sum lies between the totals
            # at the ends of the access.
            base = values[0] & ~0xFFFFFFFF
            got = base | acc["rdata"]
            assert values[0] <= got <= values[-1], (
                f"{tag} of {t}: 0x{got:x} outside 0x{values[0]:x}..0x{values[-1]:x}")
            self.latch_candidates = [got]
            return
        matches = [v for v in values if v & 0xFFFFFFFF == acc["rdata"]]
        assert matches, (f"{tag} of {t}: 0x{acc['rdata']:08x}, expected the low word of one of "
                         f"{[hex(v) for v in values[:4]]}..{[hex(v) for v in values[-2:]]}")
        self.latch_candidates = matches

    async def read64(self, low_addr):
        low = await self.access(low_addr)
        high = await self.access(low_addr + 4)
        return high["rdata"] << 32 | low["rdata"]

    async def set_index(self, q):
        acc = await self.access(STAT_INDEX, True, q, 0x3)
        assert not acc["err"]

    async def wait_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_init(self):
        for _ in range(INIT_LIMIT):
            await RisingEdge(self.dut.clk)
            if self.init_cycle is not None:
                return
        raise AssertionError(f"init_done not raised within {INIT_LIMIT} cycles")

    async def check_queue(self, q):
        """Read every counter of a queue, with its sources quiet."""
        await self.set_index(q)
        for k in range(COUNTERS):
            await self.access(stat_low(k))
            await self.access(stat_low(k) + 4)

    async def check_timers(self):
        b = self.b
        for p in range(b["ports"]):
            for c in range(b["classes"]):
                for addr in (xoff_time(p, c), pause_time(p, c)):
                    await self.access(addr)
                    await self.access(addr + 4)


# TRAFFIC
ALL_KINDS = [EV_ADMIT, EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_MARK, EV_DROP_WDOG, EV_DROP_LOSSY,
             EV_DROP_WDOG, EV_MARK, EV_ERROR, EV_DELIVER]
COUNTED_KINDS = [EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_MARK, EV_DROP_WDOG]


def traffic(tb, queues, rate=1.0, sources=("adm", "host", "port", "drop", "time"),
            time_rate=0.5, counted_only=False, kinds=None):
    """Events on the given queues from every listed source, each valid with the rate.
    Admission events include kinds and replicated drops that no queue counts, unless
    counted_only is set."""
    b = tb.b
    rng = random.Random(tb.rng.getrandbits(32))
    by_host = {}
    for q in queues:
        f, _ = tb.split(q)
        by_host.setdefault(tb.host_of(f), []).append(q)

    def gen(_cycle):
        ev = {}
        if "adm" in sources and rng.random() < rate:
            f, c = tb.split(rng.choice(queues))
            kind = rng.choice(kinds or (COUNTED_KINDS if counted_only else ALL_KINDS))
            count = 1 if counted_only or rng.random() < 0.9 else rng.randrange(2, 261)
            ev["adm"] = (kind, count, f, c)
        if "host" in sources:
            ev["host"] = {}
            for h, hq in by_host.items():
                if rng.random() < rate:
                    f, c = tb.split(rng.choice(hq))
                    ev["host"][h] = (f, c, rng.randrange(60, 9217))
        if "port" in sources:
            ev["port"] = {}
            for p in range(b["ports"]):
                if rng.random() < rate:
                    f, c = tb.split(rng.choice(queues))
                    ev["port"][p] = (f, c, rng.randrange(60, 9217))
        if "drop" in sources and rng.random() < rate:
            f, c = tb.split(rng.choice(queues))
            ev["drop"] = (f, c, rng.randrange(60, 9217))
        if "time" in sources:
            pairs = b["ports"] * b["classes"]
            ev["xoff"] = sum(int(rng.random() < time_rate) << i for i in range(pairs))
            ev["pause"] = sum(int(rng.random() < time_rate) << i for i in range(pairs))
        return ev

    return gen


# TESTS
@cocotb.test()
async def test_init_sweep(dut):
    """Every counter reads zero after the sweep, and a window access waits for it."""
    tb = Tb(dut, seed=1)
    await tb.start()
    early = cocotb.start_soon(tb.access(stat_low(0)))
    await tb.wait_init()
    acc = await early
    assert acc["rsp_cycle"] - tb.reset_cycle > tb.init_cycle - 1
    assert tb.init_cycle <= tb.b["queues"] + 8, f"sweep took {tb.init_cycle} cycles"
    queues = list(range(tb.b["queues"])) if tb.name == "small" else (
        [0, 1, 519, 520, 2079] + random.Random(2).sample(range(tb.b["queues"]), 20))
    for q in queues:
        await tb.check_queue(q)
    await tb.check_timers()

    # Reset in mid-traffic, then the first cycle after it starts an access.
    tb.gen = traffic(tb, queues[:6], rate=0.8)
    await tb.wait_cycles(200)
    await tb.reset()
    first = cocotb.start_soon(tb.access(stat_low(K_LOSSY)))
    tb.gen = None
    await tb.wait_init()
    await first
    for q in queues[:6] + [tb.b["queues"] - 1]:
        await tb.check_queue(q)
    await tb.check_timers()


@cocotb.test()
async def test_forwarding(dut):
    """Back-to-back events on one counter, and two port events on one queue in one cycle."""
    tb = Tb(dut, seed=3)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    q = b["queues"] - 3
    r = b["funcs_per_host"] * b["classes"] + 1
    for queues, cycles in (([q], 60), ([q, r], 200), ([q, q, q, r], 200)):
        tb.gen = traffic(tb, queues, rate=1.0)
        await tb.wait_cycles(cycles)
        tb.gen = None
        await tb.wait_cycles(4)
        for queue in set(queues):
            await tb.check_queue(queue)
        await tb.check_timers()

    # Gaps of one, two and three cycles between events on one queue.
    for spacing in (2, 3, 4):
        base = traffic(tb, [q], rate=1.0, sources=("adm", "host", "port", "drop"))
        tb.gen = lambda cycle, base=base, spacing=spacing: base(cycle) if cycle % spacing == 0 else {}
        await tb.wait_cycles(60)
        tb.gen = None
        await tb.wait_cycles(4)
        await tb.check_queue(q)


@cocotb.test()
async def test_random_sources(dut):
    """Events from every source in every cycle against the model, with reads in flight."""
    tb = Tb(dut, seed=5)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    rng = random.Random(7)
    pool = rng.sample(range(b["queues"]), 6) + [0, b["queues"] - 1]
    # A source that counts in every cycle holds off the accesses to its counters,
    # so those phases read only the pause timers.
    for rate in (1.0, 0.9, 0.6, 1.0, 0.3):
        tb.gen = traffic(tb, pool, rate=rate, time_rate=rng.random())
        for _ in range(40):
            choice = rng.random()
            if choice < 0.15:
                await tb.set_index(rng.choice(pool))
            elif choice < 0.8 and rate < 1.0:
                await tb.read64(stat_low(rng.randrange(9)))
            else:
                p, c = rng.randrange(b["ports"]), rng.randrange(b["classes"])
                await tb.read64(rng.choice([xoff_time(p, c), pause_time(p, c)]))
        tb.gen = None
        await tb.wait_cycles(4)
        for q in pool:
            await tb.check_queue(q)
        await tb.check_timers()


@cocotb.test()
async def test_carry_and_latch(dut):
    """Writes of either word, the carry into the high word and the latched high word."""
    tb = Tb(dut, seed=9)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    q = 2 * b["classes"] + 1
    f, c = tb.split(q)
    h = tb.host_of(f)
    await tb.set_index(q)
    one_event = {
        K_RX_PACKETS: {"host": {h: (f, c, 100)}},
        K_RX_BYTES: {"host": {h: (f, c, 100)}},
        K_LOSSY: {"adm": (EV_DROP_LOSSY, 1, f, c)},
        K_LOSSLESS: {"adm": (EV_DROP_LOSSLESS, 1, f, c)},
        K_WDOG: {"adm": (EV_DROP_WDOG, 1, f, c)},
        K_MARK: {"adm": (EV_MARK, 1, f, c)},
        K_TX_PACKETS: {"port": {b["ports"] - 1: (f, c, 100)}},
        K_TX_BYTES: {"port": {0: (f, c, 100)}},
        K_TX_DROPS: {"drop": (f, c, 100)},
    }
    for k, ev in one_event.items():
        await tb.access(stat_low(k) + 4, True, 0x10 + k)
        await tb.access(stat_low(k), True, 0xFFFFFFFF)
        await tb.read64(stat_low(k))
        tb.gen = lambda cycle, ev=ev, start=tb.cycle: ev if cycle == start + 2 else {}
        await tb.wait_cycles(6)
        tb.gen = None
        value = await tb.read64(stat_low(k))
        assert value == tb.model.value(("q", q, k))
        assert value >> 32 == 0x11 + k, f"STAT[{k}]: no carry into the high word, 0x{value:x}"

    # The high word read returns the value latched by the low word read, while the
    # counter carries again in between.
    k = K_LOSSY
    await tb.access(stat_low(k), True, 0xFFFFFFFF)
    await tb.access(stat_low(k))
    latched = tb.model.value(("q", q, k)) >> 32
    tb.gen = lambda cycle, start=tb.cycle: one_event[k] if cycle == start + 2 else {}
    await tb.wait_cycles(6)
    tb.gen = None
    acc = await tb.access(stat_low(k) + 4)
    assert acc["rdata"] == latched
    assert tb.model.value(("q", q, k)) >> 32 == latched + 1
    await tb.read64(stat_low(k))

    # Byte strobes and clearing by writing zero to both words.
    await tb.access(stat_low(K_RX_BYTES), True, 0x00AB0000, 0x4)
    await tb.read64(stat_low(K_RX_BYTES))
    for k in range(9):
        await tb.access(stat_low(k), True, 0)
        await tb.access(stat_low(k) + 4, True, 0)
    await tb.check_queue(q)

    # Pause timers
    for p in range(b["ports"]):
        for cl in (0, b["classes"] - 1):
            for which, addr in enumerate((xoff_time(p, cl), pause_time(p, cl))):
                bit = 1 << (p * b["classes"] + cl)
                await tb.access(addr + 4, True, 7)
                await tb.access(addr, True, 0xFFFFFFF0)
                name = "pause" if which else "xoff"
                tb.gen = lambda cycle, name=name, bit=bit, start=tb.cycle: (
                    {name: bit} if start + 2 <= cycle < start + 22 else {})
                await tb.wait_cycles(30)
                tb.gen = None
                value = await tb.read64(addr)
                assert value == (8 << 32) | 4, f"timer 0x{addr:03x}: 0x{value:x}"


@cocotb.test()
async def test_access_wait(dut):
    """An access waits for a cycle with no event of its source, and holds a busy source."""
    tb = Tb(dut, seed=11)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    q = 5
    await tb.set_index(q)
    cases = ((K_LOSSY, ("adm",)), (K_MARK, ("adm",)), (K_WDOG, ("adm",)),
             (K_LOSSLESS, ("adm",)), (K_RX_BYTES, ("host",)),
             (K_TX_PACKETS, ("port",)), (K_TX_BYTES, ("port",)), (K_TX_DROPS, ("drop",)))
    for k, sources in cases:
        # The counter's own source counts in every cycle, on this queue and another.
        # Admission keeps lossy and watchdog drops in one RAM and lossless drops and
        # marks in another, so each admission counter is kept busy by its own kinds.
        kinds = ([EV_DROP_LOSSY, EV_DROP_WDOG] if k in (K_LOSSY, K_WDOG)
                 else [EV_DROP_LOSSLESS, EV_MARK])
        own = traffic(tb, [q, 7], rate=1.0, sources=sources, counted_only=True, kinds=kinds)
        rest = traffic(tb, [q], rate=0.5, sources=[s for s in ("adm", "host", "port", "drop")
                                                   if s not in sources])
        tb.gen = lambda cycle, own=own, rest=rest: {**rest(cycle), **own(cycle)}
        await tb.wait_cycles(3)
        for _ in range(4):
            acc = await tb.access(stat_low(k))
            took = acc["rsp_cycle"] - acc["raise_cycle"]
            assert HOLD_AFTER < took <= ACCESS_BOUND, f"STAT[{k}] took {took} cycles"
            await tb.access(stat_low(k) + 4)
        # A write of a counter kept in two copies sets the first copy and clears
        # the other from the total it read, so events between its two passes are
        # lost, which the specification allows for events in the access phase. The
        # model cannot follow that, so such counters are written here only once
        # they are quiet.
        for value in (0x1234, 0) if k not in SPLIT else ():
            acc = await tb.access(stat_low(k) + 4, True, value)
            took = acc["rsp_cycle"] - acc["raise_cycle"]
            assert took <= ACCESS_BOUND, f"STAT[{k}] write took {took} cycles"
        if k in SPLIT:
            acc = await tb.access(stat_low(k), True, 0x99)
            took = acc["rsp_cycle"] - acc["raise_cycle"]
            assert took <= ACCESS_BOUND, f"STAT[{k}] write took {took} cycles"
        tb.gen = None
        await tb.wait_cycles(4)
        if k in SPLIT:
            await tb.access(stat_low(k), True, 0x77)
            await tb.access(stat_low(k) + 4, True, 0)
        await tb.check_queue(q)

    # A counter of another source is served at once while one source counts in
    # every cycle, and pause time is read in any cycle.
    tb.gen = traffic(tb, [q], rate=1.0, sources=("adm", "time"), time_rate=1.0,
                     counted_only=True)
    acc = await tb.access(stat_low(K_TX_DROPS))
    assert acc["rsp_cycle"] - acc["raise_cycle"] <= 6
    for _ in range(3):
        await tb.read64(pause_time(0, 1))
    tb.gen = None
    await tb.wait_cycles(4)
    worst = max(d for _, _, d in tb.durations)
    dut._log.info("longest access: %d cycles from the first access cycle to the response", worst)


@cocotb.test()
async def test_errors(dut):
    """Undefined offsets and a STAT_INDEX outside the build fail and change nothing."""
    tb = Tb(dut, seed=13)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    holes = [0x004, 0x008, 0x03C, 0x098, 0x09C, 0x0C0, 0x0FC]
    if b["ports"] < 2:
        holes += [xoff_time(1, 0), pause_time(1, 3) + 4]
    if b["classes"] < 8:
        holes += [xoff_time(0, b["classes"]), pause_time(0, 7)]
    for addr in holes:
        await tb.access(addr)
        await tb.access(addr, True, 0xFFFFFFFF)
    await tb.set_index(b["queues"] - 1)
    for value, strobe in ((b["queues"], 0x3), (0xFFF, 0x3), (0x0F00, 0x2), (0xF005, 0x3),
                          (0xFFFF0003, 0xC), (0x0000, 0x1)):
        await tb.access(STAT_INDEX, True, value, strobe)
        await tb.access(STAT_INDEX)


# PAUSE TIME
def levels(tb, rng, xoff_rate, pause_rate, keep=0.8):
    """Pause levels that hold for a few cycles at a time, as (xoff, pause) of each cycle."""
    pairs = tb.b["ports"] * tb.b["classes"]
    state = {"xoff": 0, "pause": 0}

    def step():
        for name, rate in (("xoff", xoff_rate), ("pause", pause_rate)):
            for i in range(pairs):
                if rng.random() > keep:
                    bit = int(rng.random() < rate) << i
                    state[name] = (state[name] & ~(1 << i)) | bit
        return {"xoff": state["xoff"], "pause": state["pause"]}

    return step


def queue_traffic(tb, rx_pool, tx_pool, change, xoff_rate=0.5, pause_rate=0.5, bind_rate=0.0,
                  seed=None):
    """Queues turning non-empty and empty, at most one rise and one fall per direction and
    cycle as the queue manager makes them, under changing pause levels and bindings."""
    rng = random.Random(tb.rng.getrandbits(32) if seed is None else seed)
    step = levels(tb, rng, xoff_rate, pause_rate)

    def gen(_cycle):
        ev = step()
        for side, pool in (("rx", rx_pool), ("tx", tx_pool)):
            busy = tb.busy[side]
            idle = [q for q in pool if q not in busy]
            if busy and rng.random() < change:
                ev[f"{side}_fall"] = [rng.choice(sorted(busy))]
            if idle and rng.random() < change:
                ev[f"{side}_rise"] = [rng.choice(idle)]
        if tb.b["ports"] > 1 and rng.random() < bind_rate:
            f = rng.choice(tx_pool) // tb.b["classes"]
            ev["bind"] = {f: rng.randrange(tb.b["ports"])}
        return ev

    return gen


def pattern(tb, rx_q, tx_q, bits, xoff, pause):
    """Each queue follows BITS (1 for not empty), one cycle per bit, under fixed levels."""
    start = tb.cycle + 1

    def gen(cycle):
        ev = {"xoff": xoff, "pause": pause}
        i = cycle - start
        if 0 <= i < len(bits):
            for side, q in (("rx", rx_q), ("tx", tx_q)):
                was = q in tb.busy[side]
                if bits[i] and not was:
                    ev[f"{side}_rise"] = [q]
                if not bits[i] and was:
                    ev[f"{side}_fall"] = [q]
        return ev

    return gen


async def read_pause(tb, q):
    await tb.set_index(q)
    rx = await tb.read64(stat_low(K_RX_PAUSE))
    tx = await tb.read64(stat_low(K_TX_PAUSE))
    return rx, tx


@cocotb.test()
async def test_pause_backlog(dut):
    """A backlog read in its middle and after it counts each paused cycle once (1,000 at the
    start, read at 11,000, empty at 21,000 gives 20,000), and a level that changes in
    mid-backlog counts only its paused cycles."""
    tb = Tb(dut, seed=21)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    c = b["classes"] - 1
    rx_q, tx_q = 3 * b["classes"] + c, 5 * b["classes"] + c
    every = (1 << (b["ports"] * b["classes"])) - 1

    # Paused throughout: 1,000 cycles before the backlog, reads in its middle.
    tb.gen = lambda cycle: {"xoff": every, "pause": every}
    await tb.wait_cycles(1000)
    tb.gen = pattern(tb, rx_q, tx_q, [1] * 20000 + [0], every, every)
    await tb.wait_cycles(10000)
    await tb.set_index(rx_q)
    middle = await tb.read64(stat_low(K_RX_PAUSE))
    assert 9000 < middle < 11000, f"RX pause time {middle} in mid-backlog"
    await tb.set_index(tx_q)
    await tb.read64(stat_low(K_TX_PAUSE))
    await tb.wait_cycles(10100)
    tb.gen = None
    rx, _ = await read_pause(tb, rx_q)
    _, tx = await read_pause(tb, tx_q)
    assert rx == 20000 and tx == 20000, f"RX {rx}, TX {tx} after a backlog of 20,000 cycles"

    # Levels that change in mid-backlog, the queue read at random times.
    rng = random.Random(22)
    step = levels(tb, rng, 0.5, 0.5, keep=0.9)
    base = pattern(tb, rx_q, tx_q, [1] * 3000 + [0], 0, 0)
    tb.gen = lambda cycle: {**base(cycle), **step()}
    for _ in range(20):
        await tb.set_index(rng.choice([rx_q, tx_q]))
        await tb.read64(stat_low(rng.choice([K_RX_PAUSE, K_TX_PAUSE])))
    await tb.wait_cycles(3100)
    tb.gen = None
    for q in (rx_q, tx_q):
        await tb.check_queue(q)


@cocotb.test()
async def test_pause_transitions(dut):
    """Queues turning empty and non-empty in consecutive cycles, a rise and a fall of two
    queues in one cycle on both sides, and gaps of one to four cycles."""
    tb = Tb(dut, seed=23)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    rng = random.Random(24)
    qa, qb = 2 * b["classes"] + 1, b["queues"] - 1
    every = (1 << (b["ports"] * b["classes"])) - 1
    shapes = [[1, 0] * 30, [1, 1, 0] * 20, [1, 0, 0] * 20, [1, 0, 1, 1, 0, 0, 1, 0, 0, 0] * 6,
              [rng.randrange(2) for _ in range(300)]]
    for bits in shapes:
        # Queue B runs the opposite phase, so that one queue rises while the other falls.
        ga = pattern(tb, qa, qa, bits + [0], every, every)
        gb = pattern(tb, qb, qb, [1 - x for x in bits] + [0], every, every)
        tb.gen = lambda cycle, ga=ga, gb=gb: merge_events(ga(cycle), gb(cycle))
        await tb.wait_cycles(len(bits) + 4)
        tb.gen = None
        for q in (qa, qb):
            await tb.check_queue(q)

    # The same under random levels, with reads while the queues toggle.
    step = levels(tb, rng, 0.5, 0.5, keep=0.5)
    bits = [rng.randrange(2) for _ in range(2000)]
    ga = pattern(tb, qa, qb, bits + [0], 0, 0)
    gb = pattern(tb, qb, qa, [1 - x for x in bits] + [0], 0, 0)
    tb.gen = lambda cycle: {**merge_events(ga(cycle), gb(cycle)), **step()}
    for _ in range(40):
        await tb.set_index(rng.choice([qa, qb]))
        await tb.read64(stat_low(rng.choice([K_RX_PAUSE, K_TX_PAUSE])))
    await tb.wait_cycles(2100)
    tb.gen = None
    for q in (qa, qb):
        await tb.check_queue(q)


def merge_events(first, second):
    ev = dict(first)
    for key, value in second.items():
        if key.endswith("_rise") or key.endswith("_fall"):
            ev[key] = ev.get(key, []) + value
        else:
            ev[key] = value
    return ev


@cocotb.test()
async def test_pause_read_edges(dut):
    """Reads and writes accepted in the cycle a queue empties or fills, and a few cycles
    either side, against the model."""
    tb = Tb(dut, seed=25)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    q = 4 * b["classes"] + 2
    every = (1 << (b["ports"] * b["classes"])) - 1
    for side, k in (("rx", K_RX_PAUSE), ("tx", K_TX_PAUSE)):
        await tb.set_index(q)
        for edge in ("fall", "rise"):
            for offset in range(-1, 5):
                for write in (False, True):
                    if edge == "fall":
                        tb.gen = lambda cycle, side=side: {f"{side}_rise": [q], "xoff": every,
                                                           "pause": every}
                        await tb.wait_cycles(2)
                    state = {"done": False}

                    def gen(cycle, side=side, edge=edge, offset=offset, state=state):
                        ev = {"xoff": every, "pause": every}
                        acc = tb.current
                        if offset < 0:
                            # Raise the access in the cycle after the edge.
                            if not state["done"]:
                                ev[f"{side}_{edge}"] = [q]
                                state["done"] = True
                                tb.pending.append(state["acc"])
                        elif (acc is state["acc"] and not state["done"]
                              and cycle == acc["raise_cycle"] + offset):
                            ev[f"{side}_{edge}"] = [q]
                            state["done"] = True
                        return ev

                    acc = dict(addr=stat_low(k), write=write, wdata=0x100 if write else 0,
                               strobe=0xF if write else 0, raised=False, answered=False,
                               done=Event(), hist=[])
                    state["acc"] = acc
                    tb.gen = gen
                    if offset >= 0:
                        tb.pending.append(acc)
                    await with_timeout(acc["done"].wait(), ACCESS_LIMIT * 10, "ns")
                    assert state["done"]
                    await tb.wait_cycles(6)
                    tb.gen = lambda cycle: {"xoff": every, "pause": every}
                    await tb.read64(stat_low(k))
                    tb.gen = None
                    if q in tb.busy[side]:
                        tb.gen = lambda cycle, side=side: {f"{side}_fall": [q]}
                        await tb.wait_cycles(1)
                        tb.gen = None
                    await tb.wait_cycles(2)
                    await tb.read64(stat_low(k))


@cocotb.test()
async def test_pause_random(dut):
    """Many queues filling and emptying every cycle on both sides, changing levels and port
    bindings, random reads and writes of every counter, then every queue checked."""
    tb = Tb(dut, seed=27)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    rng = random.Random(28)
    pool = rng.sample(range(b["queues"]), 12) + [0, b["queues"] - 1]
    for change, bind_rate in ((1.0, 0.0), (0.7, 0.05), (0.3, 0.2), (1.0, 0.1)):
        tb.gen = queue_traffic(tb, pool, pool, change, rng.random(), rng.random(), bind_rate)
        for _ in range(40):
            choice = rng.random()
            if choice < 0.3:
                await tb.set_index(rng.choice(pool))
            elif choice < 0.85:
                await tb.read64(stat_low(rng.choice([K_RX_PAUSE, K_TX_PAUSE])))
            else:
                k = rng.choice([K_RX_PAUSE, K_TX_PAUSE])
                await tb.access(stat_low(k) + 4 * rng.randrange(2), True,
                                rng.getrandbits(32), rng.choice([0xF, 0x1, 0x6]))
        tb.gen = None
        await tb.wait_cycles(4)
        for q in pool:
            await tb.check_queue(q)

    # Reset with queues not empty, and an access in the first cycle after it.
    tb.gen = queue_traffic(tb, pool, pool, 1.0)
    await tb.wait_cycles(100)
    await tb.reset()
    first = cocotb.start_soon(tb.access(stat_low(K_TX_PAUSE)))
    await tb.wait_init()
    await first
    tb.gen = queue_traffic(tb, pool, pool, 0.8)
    await tb.wait_cycles(300)
    tb.gen = None
    await tb.wait_cycles(4)
    for q in pool:
        await tb.check_queue(q)
    worst = max(d for t, _, d in tb.durations if is_pause(t))
    dut._log.info("longest pause-time access: %d cycles to the response", worst)


@cocotb.test()
async def test_link_discards(dut):
    """Frames discarded by host link drop mode count as watchdog drops of their queues,
    together with admission's watchdog drops, on every host at once."""
    tb = Tb(dut, seed=29)
    await tb.start()
    await tb.wait_init()
    b = tb.b
    rng = random.Random(30)
    by_host = [[h * b["funcs_per_host"] * b["classes"] + rng.randrange(b["funcs_per_host"]
                                                                         * b["classes"])
                for _ in range(3)] for h in range(b["hosts"])]
    pool = [q for qs in by_host for q in qs]

    def discards(rate):
        def gen(_cycle):
            ev = {"link": {h: rng.choice(qs) for h, qs in enumerate(by_host)
                           if rng.random() < rate}}
            if rng.random() < rate:
                f, c = tb.split(rng.choice(pool))
                ev["adm"] = (EV_DROP_WDOG, 1, f, c)
            return ev
        return gen

    # Every host discards in every cycle, and reads wait for the burst to end.
    tb.gen = discards(1.0)
    await tb.wait_cycles(50)
    tb.gen = None
    await tb.wait_cycles(4)
    for q in pool:
        await tb.check_queue(q)

    # Reads and writes while discards come at lower rates.
    for rate in (0.5, 0.2):
        tb.gen = discards(rate)
        for _ in range(30):
            await tb.set_index(rng.choice(pool))
            await tb.read64(stat_low(K_WDOG))
        tb.gen = None
        await tb.wait_cycles(4)
        for q in pool:
            await tb.check_queue(q)

    # A write sets the admission copy and clears the link copy.
    q = by_host[-1][0]
    await tb.set_index(q)
    await tb.access(stat_low(K_WDOG), True, 0xFFFFFFFF)
    await tb.access(stat_low(K_WDOG) + 4, True, 0x5)
    h = len(by_host) - 1
    tb.gen = lambda cycle, start=tb.cycle: {"link": {h: q}} if cycle == start + 2 else {}
    await tb.wait_cycles(6)
    tb.gen = None
    value = await tb.read64(stat_low(K_WDOG))
    assert value == 6 << 32, f"STAT[4] 0x{value:x} after a carry from a link discard"
    await tb.check_queue(q)
