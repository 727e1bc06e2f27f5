"""Transmit path: doorbell checks, TX accounting, token buckets and the port scheduler."""

from collections import deque
from dataclasses import dataclass
from fractions import Fraction

FIXED_CHARGE = 2048  # bytes charged to a tag per decision
MAX_FRAME = 9216
GRANULE = FIXED_CHARGE + MAX_FRAME  # G of the fairness bound
PAUSE_ALLOWANCE = 2 * MAX_FRAME  # bytes of a paused class that may still start
DOORBELL_CREDITS = 4  # per TX queue after reset

# LINE RATE
CLOCK_HZ = 360_000_000
PORT_BPS = 100_000_000_000
WIRE_OVERHEAD = 20  # preamble, delimiter and inter-frame gap, bytes
WIRE_BYTES_PER_CYCLE = Fraction(PORT_BPS, 8 * CLOCK_HZ)
# 297.6 Mpps of 64-byte frames over both ports, at 360 MHz
REQUIRED_64_BOTH = Fraction(2976, 3600)
REQUIRED_64_PER_PORT = REQUIRED_64_BOTH / 2


def wire_cycles(length):
    """Cycles one frame of LENGTH bytes takes on a 100 Gb/s wire."""
    return Fraction(length + WIRE_OVERHEAD) / WIRE_BYTES_PER_CYCLE


def line_rate(length):
    """Frames per cycle of back-to-back LENGTH-byte frames on one port."""
    return 1 / wire_cycles(length)


def cells(length, cell_bytes=128):
    return (length + cell_bytes - 1) // cell_bytes


# CONFIGURATION
@dataclass
class TxConfig:
    """Active transmit configuration, with the register reset values unless given."""

    build: object
    enable: list = None  # FUNC.ENABLE
    quota: list = None  # TX_FUNC.QUOTA, cells
    weight: list = None  # TX_FUNC.WEIGHT
    port: list = None  # TX_FUNC.PORT
    rate: list = None  # TX_RATE.RATE, bytes per refill, 0 for no limit
    burst: list = None  # TX_RATE.BURST, bytes
    class_weight: list = None  # TX_CLASS.WEIGHT
    class_strict: list = None  # TX_CLASS.STRICT
    cap_shift: list = None  # TX_CLASS.CAP_SHIFT
    pc_cap: list = None  # TX_PC_CAP[port][class], cells
    token_period: int = 1024

    def __post_init__(self):
        b = self.build
        n = b.functions
        self.enable = self.enable or [True] * n
        self.quota = self.quota or [144] * n
        self.weight = self.weight or [1] * n
        self.port = self.port or [0] * n
        self.rate = self.rate or [0] * n
        self.burst = self.burst or [0xFFFF] * n
        self.class_weight = self.class_weight or [1] * b.classes
        self.class_strict = self.class_strict or [False] * b.classes
        self.cap_shift = self.cap_shift or [0] * b.classes
        if self.pc_cap is None:
            share = b.tx_cells // (b.ports * b.classes)
            self.pc_cap = [[share] * b.classes for _ in range(b.ports)]

    def class_cap(self, func, tclass):
        return self.quota[func] >> self.cap_shift[tclass]

    def period(self):
        """Refill period in cycles. Values below the number of functions act as that number."""
        return max(self.token_period, self.build.functions)

    def check_rules(self):
        """The register rules that software must keep, as a list of broken ones."""
        b = self.build
        broken = []
        if sum(sum(row) for row in self.pc_cap) > b.tx_cells:
            broken.append("sum of TX_PC_CAP above the TX buffer")
        for p in range(b.ports):
            for c in range(b.classes):
                if self.pc_cap[p][c] < cells(MAX_FRAME):
                    broken.append(f"TX_PC_CAP[{p}][{c}] below a maximum frame")
        for f in range(b.functions):
            for c in range(b.classes):
                if self.class_cap(f, c) < cells(MAX_FRAME):
                    broken.append(f"class cap of function {f} class {c} below a maximum frame")
            if self.rate[f] and self.burst[f] < MAX_FRAME:
                broken.append(f"TX_RATE.BURST of function {f} below a maximum frame")
        return broken


# DOORBELLS
QUEUED = "queued"
ERROR = "error"
DISABLED = "disabled"
OVERFLOW = "overflow"


def doorbell_outcome(cfg, func, tclass, length):
    """What the block does with a doorbell that arrives with a credit."""
    b = cfg.build
    if not b.min_frame <= length <= b.max_frame or tclass >= b.classes or func >= b.functions:
        return ERROR
    if not cfg.enable[func]:
        return DISABLED
    return QUEUED


# ACCOUNTS
class TxAccounts:
    """Reserved and held cells per function, function and class, port and class, and pool."""

    def __init__(self, cfg):
        self.cfg = cfg
        b = cfg.build
        self.func = [0] * b.functions
        self.func_class = {}
        self.port_class = [[0] * b.classes for _ in range(b.ports)]
        self.total = 0

    def blocking(self, func, tclass, ncells, port=None):
        """The caps that a reservation of NCELLS would pass, in the specification's order."""
        cfg = self.cfg
        port = cfg.port[func] if port is None else port
        out = []
        if self.func[func] + ncells > cfg.quota[func]:
            out.append("quota")
        if self.func_class.get((func, tclass), 0) + ncells > cfg.class_cap(func, tclass):
            out.append("class cap")
        if self.port_class[port][tclass] + ncells > cfg.pc_cap[port][tclass]:
            out.append("port-class cap")
        if self.total + ncells > cfg.build.tx_cells:
            out.append("buffer")
        return out

    def _move(self, func, tclass, port, ncells):
        self.func[func] += ncells
        key = (func, tclass)
        self.func_class[key] = self.func_class.get(key, 0) + ncells
        self.port_class[port][tclass] += ncells
        self.total += ncells
        if min(self.func[func], self.func_class[key], self.port_class[port][tclass],
               self.total) < 0:
            raise AssertionError(f"TX accounts of function {func} class {tclass} below zero")

    def reserve(self, func, tclass, port, ncells):
        self._move(func, tclass, port, ncells)

    def release(self, func, tclass, port, ncells):
        self._move(func, tclass, port, -ncells)

    def idle(self):
        return self.total == 0 and not any(self.func) and not any(self.func_class.values())


# TOKEN BUCKETS
def refills(cycles, period):
    """Most refill sweeps that can fall in a span of CYCLES, whatever the sweep's phase."""
    return cycles // period + 1


def fetch_allowance(rate, period, cycles):
    """Bytes a limited function can have fetched, not counting drops, CYCLES after its
    limit took effect from empty tokens. A fetch is issued only while tokens less the
    fetched but unsent bytes are not negative, and the tokens are at most the refills."""
    return rate * refills(cycles, period)


def send_allowance(rate, period, cycles):
    """Bytes a limited function can have dequeued in the same span. A frame is dequeued
    only while the tokens are not negative, so one frame can overdraw them."""
    return rate * refills(cycles, period) + MAX_FRAME


# PORT SCHEDULER
class PortScheduler:
    """One network port: strict classes in descending order, then weighted classes by WFQ on
    class tags, then WFQ among the functions of the chosen class, with a byte credit per
    queue. Both WFQ levels select on finish tags: a tag is the start tag of the next
    decision, raised to virtual time when its queue or class becomes backlogged, and the
    smallest tag plus charge wins. Virtual times and tags are exact fractions."""

    def __init__(self, cfg, port):
        b = cfg.build
        self.b = b
        self.cfg = cfg
        self.port = port
        self.funcs = [f for f in range(b.functions) if cfg.port[f] == port]
        self.queues = {(f, c): deque() for f in self.funcs for c in range(b.classes)}
        self.tag = {key: Fraction(0) for key in self.queues}
        self.vtime = [Fraction(0)] * b.classes
        self.credit = {key: 0 for key in self.queues}
        self.class_tag = [Fraction(0)] * b.classes
        self.class_vtime = Fraction(0)
        self.class_pointer = 0
        self.func_pointer = [0] * b.classes
        self.paused = [False] * b.classes
        self.decisions = 0

    def push(self, func, tclass, fid, length):
        key = (func, tclass)
        if not self.queues[key]:
            self.tag[key] = max(self.tag[key], self.vtime[tclass])
            if not self._class_backlogged(tclass):
                self.class_tag[tclass] = max(self.class_tag[tclass], self.class_vtime)
        self.queues[key].append((fid, length))

    def _class_backlogged(self, c):
        return any(self.queues[(f, c)] for f in self.funcs)

    def _pick_class(self):
        classes = range(self.b.classes)
        ready = [c for c in classes if not self.paused[c] and self._class_backlogged(c)]
        strict = [c for c in ready if self.cfg.class_strict[c]]
        if strict:
            return max(strict)
        weighted = [c for c in ready if not self.cfg.class_strict[c]]
        if not weighted:
            return None
        best = None
        n = self.b.classes
        for k in range(n):
            c = (self.class_pointer + k) % n
            if c not in weighted:
                continue
            key = self.class_tag[c] + Fraction(FIXED_CHARGE, self.cfg.class_weight[c])
            if best is None or key < best[0]:
                best = (key, c)
        c = best[1]
        self.class_pointer = (c + 1) % n
        self.class_vtime = max(self.class_vtime, self.class_tag[c])
        self.class_tag[c] += Fraction(FIXED_CHARGE, self.cfg.class_weight[c])
        return c

    def _pick_func(self, c):
        best = None
        n = len(self.funcs)
        for k in range(n):
            local = (self.func_pointer[c] + k) % n
            f = self.funcs[local]
            if not self.queues[(f, c)]:
                continue
            key = self.tag[(f, c)] + Fraction(FIXED_CHARGE, self.cfg.weight[f])
            if best is None or key < best[0]:
                best = (key, local)
        local = best[1]
        f = self.funcs[local]
        self.func_pointer[c] = (local + 1) % n
        self.vtime[c] = max(self.vtime[c], self.tag[(f, c)])
        self.tag[(f, c)] += Fraction(FIXED_CHARGE, self.cfg.weight[f])
        return f

    def decide(self):
        """One decision. Returns the frames it sends as (func, class, fid, length), or None
        when nothing is eligible."""
        c = self._pick_class()
        if c is None:
            return None
        f = self._pick_func(c)
        key = (f, c)
        self.credit[key] += FIXED_CHARGE
        self.decisions += 1
        sent = []
        q = self.queues[key]
        while self.credit[key] > 0 and q:
            fid, length = q.popleft()
            self.credit[key] -= length
            sent.append((f, c, fid, length))
        if not q and self.credit[key] > 0:
            self.credit[key] = 0
        return sent

    def run(self, limit=None):
        order = []
        while limit is None or self.decisions < limit:
            sent = self.decide()
            if sent is None:
                break
            order.extend(sent)
        return order


# FAIRNESS
def spread(sequence, key_i, key_j, w_i, w_j):
    """Largest |S_i/w_i - S_j/w_j| over every interval bounded by frame ends, for a
    SEQUENCE of (key, bytes)."""
    d = Fraction(0)
    low = high = d
    for key, length in sequence:
        if key == key_i:
            d += Fraction(length, w_i)
        elif key == key_j:
            d -= Fraction(length, w_j)
        else:
            continue
        low = min(low, d)
        high = max(high, d)
    return high - low


def bound(w_i, w_j, granule=GRANULE):
    return Fraction(granule, w_i) + Fraction(granule, w_j)


def violations(sequence, weights, granule=GRANULE):
    """Pairs of WEIGHTS' keys whose spread passes the bound, as (i, j, spread, bound), and
    the worst spread over bound among all pairs."""
    keys = sorted(weights)
    bad = []
    worst = Fraction(0)
    for a, i in enumerate(keys):
        for j in keys[a + 1:]:
            s = spread(sequence, i, j, weights[i], weights[j])
            limit = bound(weights[i], weights[j], granule)
            worst = max(worst, s / limit)
            if s > limit:
                bad.append((i, j, s, limit))
    return bad, worst


def backlogged_prefix(sequence, last):
    """SEQUENCE of (key, bytes, fid) cut after the first frame that is the last one of its
    key, where LAST maps a key to the fid of its last frame."""
    out = []
    for entry in sequence:
        out.append(entry)
        if last.get(entry[0]) == entry[2]:
            break
    return out
