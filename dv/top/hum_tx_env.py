"""Transmit testbench: DMA engine with doorbell credits and fetch answers, port MACs, pause."""

import random
import sys
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_section

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from model import tx as txm  # noqa: E402

import hum_coverage as cover  # noqa: E402
import hum_regs as R  # noqa: E402
from hum_env import INIT_LIMIT, Tb, TestFailure  # noqa: E402
from hum_stats import int_reader  # noqa: E402

def tx_func_word(cfg, f):
    return (cfg.quota[f] & 0xFFFF) | (cfg.weight[f] & 0xFF) << 16 | (cfg.port[f] & 1) << 24


def tx_rate_word(cfg, f):
    return (cfg.rate[f] & 0xFFFF) | (cfg.burst[f] & 0xFFFF) << 16


def tx_class_word(cfg, c):
    return ((cfg.class_weight[c] & 0xFF) | int(bool(cfg.class_strict[c])) << 8
            | (cfg.cap_shift[c] & 0xF) << 16)


HEADER = 8  # fid and length at the start of every payload


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


# COVER POINTS
SIZES = [(60, 64), (65, 128), (129, 129), (130, 1518), (1519, 9215), (9216, 9216)]
FAULTS = ["none", "error", "long", "unterminated", "short", "length", "keep", "keep_last"]


def _size_bin(length):
    return next(((low, high) for low, high in SIZES if low <= length <= high), None)


@coverage_section(CoverPoint("tx.doorbell.outcome", xf=lambda outcome: outcome,
                             bins=[txm.QUEUED, txm.ERROR, txm.DISABLED, txm.OVERFLOW]))
def _cover_doorbell(outcome):
    pass


@coverage_section(CoverPoint("tx.fetch.fault", xf=lambda fault: fault or "none", bins=FAULTS))
def _cover_fetch(fault):
    pass


@coverage_section(
    CoverPoint("tx.frame.size", xf=lambda length, mode: _size_bin(length), bins=SIZES),
    CoverPoint("tx.port.mode", xf=lambda length, mode: mode,
               bins=["always", "random", "line"]),
)
def _cover_frame(length, mode):
    pass


@coverage_section(CoverPoint("tx.pause.rise", xf=lambda busy: busy, bins=[True, False]))
def _cover_pause(busy):
    pass


def export_coverage(path):
    cover.export(path)
HANDLES = 1 << 16


@dataclass(eq=False)
class Doorbell:
    fid: int
    func: int
    tclass: int
    length: int
    data: bytes
    fault: str = None  # data fault of the fetched frame
    credit: bool = True  # sent with a credit of its queue
    outcome: str = txm.QUEUED
    handle: int = None
    port: int = None
    ncells: int = 0
    t_ring: int = None  # accepted on s_db
    t_fetch: int = None
    t_answer: int = None  # last beat of the fetched data accepted
    t_start: int = None  # first beat on the port
    t_end: int = None
    extra: dict = field(default_factory=dict)


class PortMac:
    """Beat assembly and readiness of one network port."""

    def __init__(self, port):
        self.port = port
        self.mode = "always"
        self.fraction = 1.0
        self.credit = Fraction(0)
        self.ready = 1
        self.data = bytearray()
        self.user = None
        self.t_start = None
        self.fault = None
        self.busy = False  # inside a frame

    def reset(self):
        self.data = bytearray()
        self.user = None
        self.t_start = None
        self.fault = None
        self.busy = False
        self.credit = Fraction(0)


class Tally:
    """Items held by a family of CountedDeques."""

    __slots__ = ("count",)

    def __init__(self):
        self.count = 0


class CountedDeque(deque):
    """A deque that keeps its family's Tally up to date, so that the items of every queue's
    deque are counted without visiting them all. pending() runs at every edge of a drain,
    and on the large build summing the lengths of 2 x 2,080 deques there took over half of
    the testbench's time."""

    def __init__(self, tally):
        super().__init__()
        self.tally = tally

    def append(self, item):
        super().append(item)
        self.tally.count += 1

    def appendleft(self, item):
        super().appendleft(item)
        self.tally.count += 1

    def extend(self, items):
        before = len(self)
        super().extend(items)
        self.tally.count += len(self) - before

    def extendleft(self, items):
        before = len(self)
        super().extendleft(items)
        self.tally.count += len(self) - before

    def insert(self, index, item):
        super().insert(index, item)
        self.tally.count += 1

    def pop(self):
        item = super().pop()
        self.tally.count -= 1
        return item

    def popleft(self):
        item = super().popleft()
        self.tally.count -= 1
        return item

    def remove(self, item):
        super().remove(item)
        self.tally.count -= 1

    def clear(self):
        self.tally.count -= len(self)
        super().clear()

    def __delitem__(self, index):
        super().__delitem__(index)
        self.tally.count -= 1

    def __iadd__(self, items):
        self.extend(items)
        return self


def counted(queues):
    """A CountedDeque per queue, and their Tally."""
    tally = Tally()
    return {q: CountedDeque(tally) for q in range(queues)}, tally


# TESTBENCH
class TxTb(Tb):
    """The receive testbench with a DMA engine model and MACs for the transmit side. Every
    TX time is counted in the edges seen by the TX loop (now)."""

    def __init__(self, dut, build_name, seed, txcfg=None, **kw):
        super().__init__(dut, build_name, seed, **kw)
        b = self.b
        self.tx = txcfg or txm.TxConfig(b)
        self.tx.enable = self.cfg.enable
        self.trng = random.Random(seed * 7919 + 1)
        self.now = 0
        self.frozen = False
        self.fetch_ready = 1.0  # share of cycles with m_fetch_ready high
        self.fetch_latency = 24  # fetch to first data beat, cycles
        self.txd_gaps = 0.0  # share of idle cycles between fetched-data beats
        self.db_gaps = 0.0  # share of idle cycles between doorbells
        self.check_caps = True  # each fetch must fit the model's accounts
        self.macs = [PortMac(p) for p in range(b.ports)]
        self.pause_bits = 0
        self.pause_log = []  # (edge, port, class, level)
        self._pause_request = None
        self.sig = {}
        self.tx_errors = []
        self.order_per_port = set()  # queues rebound to another port with frames in flight
        self._tx_state()
        self._tx_handles()
        self.edge_steps.append(self._tx_step)

    def _tx_state(self):
        b = self.b
        self.credits = [txm.DOORBELL_CREDITS] * b.queues
        self.to_ring = []
        self.db_cur = None
        self.unfetched, self._unfetched_tally = counted(b.queues)
        self.by_handle = {}
        self.answers = deque()  # fetched, waiting for their data
        self.txd_cur = None  # (doorbell, beats, index)
        self.expect_port, self._unsent_tally = counted(b.queues)
        self.by_fid = {}
        self.acct = txm.TxAccounts(self.tx)
        self.fetch_log = []  # doorbells in fetch order
        self.port_log = [[] for _ in range(b.ports)]  # doorbells in start order
        self.rung = []  # doorbells accepted on s_db
        self.returns = 0
        self.bad_returns = {}  # queue number -> credit returns due for doorbells naming no queue
        self.expected_tx_errors = 0
        self.overflows = 0
        self.void = set()  # fids cut off by a reset
        self._in_reset_seen = False
        self._txd_valid = 0
        self._fetch_ready_drv = 0
        for mac in self.macs:
            mac.reset()

    def _tx_handles(self):
        dut = self.dut
        names = ["s_db_valid", "s_db_ready", "s_db_func", "s_db_class", "s_db_len",
                 "s_db_handle", "m_dbc_valid", "m_dbc_queue", "m_fetch_valid", "m_fetch_ready",
                 "m_fetch_func", "m_fetch_class", "m_fetch_len", "m_fetch_handle",
                 "s_txd_tdata", "s_txd_tkeep", "s_txd_tlast", "s_txd_tuser", "s_txd_tvalid",
                 "s_txd_tready", "pause_rx"]
        for p in range(self.b.ports):
            names += [f"m_port{p}_{s}" for s in ("tdata", "tkeep", "tlast", "tuser", "tvalid",
                                                    "tready")]
        self.sig = {n: getattr(dut, n) for n in names}
        self.rd = {n: int_reader(h) for n, h in self.sig.items()}  # read as integers
        self._driven = {}

    def _drive(self, name, value):
        if self._driven.get(name) != value:
            self.sig[name].value = value
            self._driven[name] = value

    def tx_fail(self, text):
        self.tx_errors.append(text)
        self.log.error(text)

    # CONFIGURATION
    async def tx_apply(self, rx=True):
        """Write the TX registers that differ from their reset values, and the RX function
        words when RX is set, then commit. Returns the edge of the commit request."""
        cfg = self.tx
        b = self.b
        reset = txm.TxConfig(b)
        broken = cfg.check_rules()
        if broken:
            raise TestFailure("test setup breaks the register rules: " + "; ".join(broken[:3]))
        if rx:
            await self.regs.apply(self.cfg, commit=False)
        if cfg.token_period != reset.token_period:
            await self.regs.write(R.TX_TOKEN_PERIOD, cfg.token_period)
        for c in range(b.classes):
            if tx_class_word(cfg, c) != tx_class_word(reset, c):
                await self.regs.write(R.TX_CLASS(c), tx_class_word(cfg, c))
        for p in range(b.ports):
            for c in range(b.classes):
                if cfg.pc_cap[p][c] != reset.pc_cap[p][c]:
                    await self.regs.write(R.TX_PC_CAP(p, c), cfg.pc_cap[p][c])
        for f in range(b.functions):
            if tx_func_word(cfg, f) != tx_func_word(reset, f):
                await self.regs.write(R.TX_FUNC(f), tx_func_word(cfg, f))
            if tx_rate_word(cfg, f) != tx_rate_word(reset, f):
                await self.regs.write(R.TX_RATE(f), tx_rate_word(cfg, f))
        t_commit = self.now
        await self.regs.commit()
        return t_commit

    async def tx_start(self, apply=True):
        """Reset, wait for the initialization sweep, check that doorbells are taken, and
        write the configuration."""
        await self.reset()
        await self.wait_ready()
        limit = INIT_LIMIT
        for _ in range(limit):
            if int(self.dut.s_db_ready.value):
                break
            await RisingEdge(self.dut.clk)
        else:
            raise KnownIssue(f"Known issue: the TX path is not in the build, s_db_ready is still "
                             f"low {limit} cycles after the RX ingress became ready")
        self.t_ready = self.now
        if apply:
            return await self.tx_apply()
        return None

    # DOORBELLS
    def doorbell(self, func, tclass, length, fault=None, credit=True, data=None):
        fid = self.next_fid
        self.next_fid += 1
        if data is None:
            body = self.trng.randbytes(max(0, length - HEADER))
            data = (fid.to_bytes(4, "little") + length.to_bytes(4, "little") + body)[:length]
        db = Doorbell(fid, func, tclass, length, data, fault=fault, credit=credit)
        if not credit:
            db.outcome = txm.OVERFLOW
        else:
            db.outcome = txm.doorbell_outcome(self.tx, func, tclass, length)
        db.ncells = self.b.cells(length) if db.outcome == txm.QUEUED else 0
        self.by_fid[fid] = db
        return db

    def queue_of(self, db):
        """Queue whose credit the doorbell spends, or None when it names no queue. Such a
        doorbell spends no credit and gets none back, because f * classes + c could name a
        real queue."""
        b = self.b
        if db.func >= b.functions or db.tclass >= b.classes:
            return None
        return b.queue(db.func, db.tclass)

    def ring(self, doorbells):
        self.to_ring.extend(doorbells)

    def _next_doorbell(self):
        # Each queue rings on its own credits, so a queue without credit holds back no other.
        for k, db in enumerate(self.to_ring):
            q = self.queue_of(db)
            if not db.credit:
                if q is None or self.credits[q] == 0:
                    return self.to_ring.pop(k)
                continue
            if q is None or self.credits[q] > 0:
                return self.to_ring.pop(k)
        return None

    def _doorbell_taken(self, db):
        db.t_ring = self.now
        _cover_doorbell(db.outcome)
        self.rung.append(db)
        q = self.queue_of(db)
        if db.credit and q is not None:
            self.credits[q] -= 1
        if db.outcome == txm.OVERFLOW:
            self.overflows += 1
            return
        if db.outcome == txm.ERROR:
            self.expected_tx_errors += 1
            return
        if db.outcome == txm.DISABLED:
            return
        self.by_handle[db.handle] = db
        self.unfetched[q].append(db)

    def _handle(self):
        while True:
            self.next_handle = (getattr(self, "next_handle", 0) + 1) % HANDLES
            if self.next_handle not in self.by_handle:
                return self.next_handle

    def _credit_return(self, q):
        self.returns += 1
        if self.bad_returns.get(q):
            self.bad_returns[q] -= 1
            return
        if q >= self.b.queues:
            self.tx_fail(f"credit returned for queue {q}, beyond the build's queues, at edge "
                         f"{self.now}")
            return
        if self.credits[q] >= txm.DOORBELL_CREDITS:
            self.tx_fail(f"credit returned for queue {q} that holds all "
                         f"{txm.DOORBELL_CREDITS} credits, at edge {self.now}")
            return
        self.credits[q] += 1

    # FETCHES
    def _fetch(self, func, tclass, length, handle):
        db = self.by_handle.pop(handle, None)
        if db is None:
            self.tx_fail(f"fetch of function {func} class {tclass} length {length} with handle "
                         f"{handle} that no waiting doorbell carries, at edge {self.now}")
            return
        if (func, tclass, length) != (db.func, db.tclass, db.length):
            self.tx_fail(f"fetch with handle {handle} names function {func} class {tclass} "
                         f"length {length}, the doorbell had {db.func} {db.tclass} {db.length}")
        q = self.b.queue(db.func, db.tclass)
        fifo = self.unfetched[q]
        if not fifo or fifo[0] is not db:
            older = [d.handle for d in fifo if d is not db][:3]
            self.tx_fail(f"queue ({db.func},{db.tclass}): handle {handle} fetched ahead of "
                         f"older doorbells {older}, at edge {self.now}")
        if db in fifo:
            fifo.remove(db)
        db.t_fetch = self.now
        db.port = self.tx.port[db.func]
        if self.check_caps:
            caps = self.acct.blocking(db.func, db.tclass, db.ncells, db.port)
            if caps:
                self.tx_fail(f"fetch of {db.ncells} cells for queue ({db.func},{db.tclass}) at "
                             f"edge {self.now} passes the {', '.join(caps)}: "
                             f"{self._acct_text(db)}")
        self.acct.reserve(db.func, db.tclass, db.port, db.ncells)
        self.fetch_log.append(db)
        _cover_fetch(db.fault)
        db.extra["beats"] = self._beats(db)
        self.answers.append((self.now + self.fetch_latency, db))

    def _acct_text(self, db):
        a = self.acct
        return (f"function {a.func[db.func]} of {self.tx.quota[db.func]}, class "
                f"{a.func_class.get((db.func, db.tclass), 0)} of "
                f"{self.tx.class_cap(db.func, db.tclass)}, port-class "
                f"{a.port_class[db.port][db.tclass]} of {self.tx.pc_cap[db.port][db.tclass]}, "
                f"buffer {a.total} of {self.b.tx_cells}")

    def _beats(self, db):
        if db.fault:
            wire, tkeep, error = self.faulty(db, db.fault)
        else:
            wire, tkeep, error = db.data, None, False
        beats = []
        count = max(1, (len(wire) + 127) // 128)
        for k in range(count):
            chunk = wire[128 * k:128 * (k + 1)]
            if tkeep is None:
                keep = (1 << len(chunk)) - 1
            else:
                keep = 0
                for i, bit in enumerate(tkeep[128 * k:128 * (k + 1)]):
                    keep |= bit << i
            last = k == count - 1
            beats.append((int.from_bytes(chunk, "little"), keep, int(last), int(error and last)))
        return beats

    def _answered(self, db):
        db.t_answer = self.now
        if db.fault:
            self.expected_tx_errors += 1
            self.stats.tx_drop(db.func, db.tclass)
            return
        self.expect_port[self.b.queue(db.func, db.tclass)].append(db)

    # PORTS
    def port_mode(self, port, mode, fraction=1.0):
        """always, random (ready in FRACTION of cycles), line (100 Gb/s pacing) or hold."""
        mac = self.macs[port]
        mac.mode = mode
        mac.fraction = fraction
        mac.credit = Fraction(0)

    def _port_beat(self, mac, data, keep, last, user):
        w = self.b.widths
        lanes = 128
        count = keep.bit_length()
        if not mac.busy:
            mac.busy = True
            mac.data = bytearray()
            mac.user = user
            mac.t_start = self.now
            mac.fault = None
        if keep != (1 << count) - 1 or count == 0 or (not last and count != lanes):
            mac.fault = mac.fault or f"tkeep {keep:#x} on a {'last' if last else 'middle'} beat"
        if user != mac.user:
            mac.fault = mac.fault or "sideband changed inside the frame"
        mac.data.extend(data.to_bytes(lanes, "little")[:count])
        if mac.mode == "line":
            mac.credit -= count + (txm.WIRE_OVERHEAD if last else 0)
        if not last:
            return
        mac.busy = False
        func = mac.user & ((1 << w["FUNC_W"]) - 1)
        tclass = (mac.user >> w["FUNC_W"]) & ((1 << w["CLASS_W"]) - 1)
        length = (mac.user >> (w["FUNC_W"] + w["CLASS_W"])) & ((1 << w["LEN_W"]) - 1)
        self.stats.port_frame(func, tclass, length)
        self._port_frame(mac.port, bytes(mac.data), func, tclass, length, mac.t_start, mac.fault)

    def _port_frame(self, port, data, func, tclass, length, t_start, fault):
        where = f"port {port} at edge {self.now}"
        if fault:
            self.tx_fail(f"{where}: {fault}")
        if len(data) < HEADER:
            self.tx_fail(f"{where}: {len(data)}-byte frame, too short to name")
            return
        fid = int.from_bytes(data[:4], "little")
        db = self.by_fid.get(fid)
        if fid in self.void:
            self.tx_fail(f"{where}: frame {fid} from before the reset")
            return
        if db is None or db.t_answer is None or db.fault:
            self.tx_fail(f"{where}: frame {fid} (function {func} class {tclass}) was never "
                         "fetched and answered good")
            return
        q = self.b.queue(db.func, db.tclass)
        fifo = self.expect_port[q]
        if db not in fifo:
            self.tx_fail(f"{where}: frame {fid} of queue ({db.func},{db.tclass}) sent twice")
            return
        older = list(fifo)[:fifo.index(db)]
        if q in self.order_per_port:
            older = [d for d in older if d.port == db.port]
        if older:
            self.tx_fail(f"{where}: frame {fid} of queue ({db.func},{db.tclass}) overtook "
                         f"{[d.fid for d in older][:4]}")
        fifo.remove(db)
        if port != db.port:
            self.tx_fail(f"{where}: frame {fid} of function {db.func} bound to port {db.port}")
        if (func, tclass, length) != (db.func, db.tclass, db.length):
            self.tx_fail(f"{where}: frame {fid} sideband function {func} class {tclass} length "
                         f"{length}, expected {db.func} {db.tclass} {db.length}")
        if data != db.data:
            diff = next((i for i in range(min(len(data), len(db.data)))
                         if data[i] != db.data[i]), min(len(data), len(db.data)))
            self.tx_fail(f"{where}: frame {fid} data differs at byte {diff} ({len(data)} bytes, "
                         f"expected {len(db.data)})")
        if t_start <= db.t_answer:
            self.tx_fail(f"{where}: frame {fid} started at edge {t_start}, before its fetched "
                         f"data ended at edge {db.t_answer}")
        db.t_start = t_start
        db.t_end = self.now
        self.port_log[port].append(db)
        _cover_frame(db.length, self.macs[port].mode)
        self.acct.release(db.func, db.tclass, db.port, db.ncells)

    def _mac_ready(self, mac):
        if mac.mode == "always":
            return 1
        if mac.mode == "hold":
            return 0
        if mac.mode == "random":
            return int(self.trng.random() < mac.fraction)
        # line: a beat may go while the wire credit is not negative, one beat of lead
        mac.credit = min(mac.credit + txm.WIRE_BYTES_PER_CYCLE, Fraction(128 + txm.WIRE_OVERHEAD))
        return int(mac.credit >= 0)

    # PAUSE
    def set_pause(self, port, tclass, level):
        """Applied by the TX loop at its next drive, and logged with the first edge that
        samples it."""
        bit = 1 << (port * self.b.widths["MAX_CLASSES"] + tclass)
        base = self.pause_bits if self._pause_request is None else self._pause_request
        bits = base | bit if level else base & ~bit
        self._pause_request = bits

    def _apply_pause(self):
        bits = self._pause_request
        self._pause_request = None
        stride = self.b.widths["MAX_CLASSES"]
        for p in range(self.b.ports):
            for c in range(self.b.classes):
                bit = 1 << (p * stride + c)
                if (bits ^ self.pause_bits) & bit:
                    self.pause_log.append((self.now + 1, p, c, int(bool(bits & bit))))
                    if bits & bit:
                        _cover_pause(self.macs[p].busy)
        self.pause_bits = bits
        self._drive("pause_rx", bits)

    # RESET
    def _tx_reset(self):
        """Everything in flight is abandoned, and the DMA engine holds 4 credits per queue."""
        void = self.void | {db.fid for db in self.by_fid.values() if db.t_end is None}
        self._tx_state()
        self.void = void

    # MAIN LOOP
    def _tx_step(self):
        """One rising edge of the transmit side, run by the testbench after the receive
        side's work of the edge."""
        rd = self.rd
        self.now += 1
        if self.in_reset:
            if not self._in_reset_seen:
                self._in_reset_seen = True
                self._tx_reset()
            if not self.frozen:
                self._idle_tx()
            return
        self._in_reset_seen = False
        if self.frozen:
            return

        # HANDSHAKES AT THIS EDGE
        if self.db_cur is not None and rd["s_db_ready"]():
            self._doorbell_taken(self.db_cur)
            self.db_cur = None
        if rd["m_dbc_valid"]():
            self._credit_return(rd["m_dbc_queue"]())
        if self._fetch_ready_drv and rd["m_fetch_valid"]():
            self._fetch(rd["m_fetch_func"](), rd["m_fetch_class"](),
                        rd["m_fetch_len"](), rd["m_fetch_handle"]())
        if self._txd_valid and rd["s_txd_tready"]():
            db, beats, index = self.txd_cur
            if index == 0 and db.fault:
                # the block may drop it at any beat, so the model lets go at the first
                self.acct.release(db.func, db.tclass, db.port, db.ncells)
            if index + 1 == len(beats):
                self._answered(db)
                self.txd_cur = None
            else:
                self.txd_cur = (db, beats, index + 1)
            self._txd_valid = 0
        for mac in self.macs:
            p = mac.port
            if mac.ready and rd[f"m_port{p}_tvalid"]():
                self._port_beat(mac, rd[f"m_port{p}_tdata"](),
                                rd[f"m_port{p}_tkeep"](),
                                rd[f"m_port{p}_tlast"](),
                                rd[f"m_port{p}_tuser"]())

        # NEXT DRIVES
        if self._pause_request is not None:
            self._apply_pause()
        if self.db_cur is None and (not self.db_gaps or self.trng.random() >= self.db_gaps):
            self.db_cur = self._next_doorbell()
            if self.db_cur is not None:
                db = self.db_cur
                self._drive("s_db_func", db.func)
                self._drive("s_db_class", db.tclass)
                self._drive("s_db_len", db.length & 0x3FFF)
                db.handle = self._handle()
                self._drive("s_db_handle", db.handle)
        self._drive("s_db_valid", int(self.db_cur is not None))

        ready = int(self.fetch_ready >= 1 or self.trng.random() < self.fetch_ready)
        self._fetch_ready_drv = ready
        self._drive("m_fetch_ready", ready)

        if self.txd_cur is None and self.answers and self.answers[0][0] <= self.now:
            _, db = self.answers.popleft()
            self.txd_cur = (db, db.extra.pop("beats"), 0)
        if self.txd_cur is not None and not self._txd_valid:
            if not self.txd_gaps or self.trng.random() >= self.txd_gaps:
                _, beats, index = self.txd_cur
                data, keep, last, user = beats[index]
                self._drive("s_txd_tdata", data)
                self._drive("s_txd_tkeep", keep)
                self._drive("s_txd_tlast", last)
                self._drive("s_txd_tuser", user)
                self._txd_valid = 1
        self._drive("s_txd_tvalid", self._txd_valid)

        for mac in self.macs:
            mac.ready = self._mac_ready(mac)
            self._drive(f"m_port{mac.port}_tready", mac.ready)

    def _idle_tx(self):
        self.db_cur = None
        self._txd_valid = 0
        self._fetch_ready_drv = 0
        self._drive("s_db_valid", 0)
        self._drive("s_txd_tvalid", 0)
        self._drive("m_fetch_ready", 0)
        for p in range(self.b.ports):
            self.macs[p].ready = 0
            self._drive(f"m_port{p}_tready", 0)

    def freeze(self, frozen):
        """Hand the TX inputs to the test, or take them back."""
        self.frozen = frozen
        self._driven = {}
        if not frozen:
            self._idle_tx()
            self._drive("pause_rx", self.pause_bits)

    # WAITING AND CHECKS
    async def edges(self, n):
        end = self.now + n
        while self.now < end:
            await RisingEdge(self.dut.clk)

    async def until(self, cond, limit, what):
        start = self.now
        while not cond():
            if self.tx_errors:
                raise TestFailure(f"{len(self.tx_errors)} TX errors: " + "; ".join(self.tx_errors[:3]))
            if self.now - start > limit:
                what = what() if callable(what) else what
                raise TestFailure(f"timeout after {limit} cycles waiting for {what}"
                                  + self.tx_progress())
            await RisingEdge(self.dut.clk)

    def pending(self):
        """Doorbells not yet resolved: to ring, waiting for a fetch, for data or for a port."""
        return (len(self.to_ring) + int(self.db_cur is not None)
                + self._unfetched_tally.count + len(self.answers)
                + int(self.txd_cur is not None) + self._unsent_tally.count)

    def tx_progress(self):
        unfetched = sum(len(d) for d in self.unfetched.values())
        unsent = sum(len(d) for d in self.expect_port.values())
        sent = sum(len(log) for log in self.port_log)
        return (f" (edge {self.now}: {len(self.rung)} doorbells taken, {len(self.to_ring)} to "
                f"ring, {unfetched} waiting for a fetch, {len(self.fetch_log)} fetched, "
                f"{len(self.answers) + int(self.txd_cur is not None)} waiting for data, "
                f"{unsent} waiting for a port, {sent} sent, s_db_ready="
                f"{int(self.dut.s_db_ready.value)}, model buffer {self.acct.total} cells)")

    async def tx_drain(self, limit, stall=8000):
        """Wait until every doorbell is resolved. Fails after LIMIT cycles, or after STALL
        cycles in which no doorbell, fetch, data or frame moved."""
        start = self.now
        last_change = self.now
        mark = None
        while self.pending():
            if self.tx_errors:
                raise TestFailure(f"{len(self.tx_errors)} TX errors: " + "; ".join(self.tx_errors[:3]))
            progress = (len(self.rung), len(self.fetch_log), sum(len(x) for x in self.port_log),
                        self.returns, len(self.answers))
            if progress != mark:
                mark = progress
                last_change = self.now
            if self.now - last_change > stall:
                raise TestFailure(f"nothing moved for {stall} cycles" + self.tx_progress()
                                  + self._stuck())
            if self.now - start > limit:
                raise TestFailure(f"TX drain took over {limit} cycles" + self.tx_progress()
                                  + self._stuck())
            await RisingEdge(self.dut.clk)
        await self.edges(64)

    def _stuck(self):
        waiting = [(q, d[0]) for q, d in self.unfetched.items() if d][:3]
        unsent = [(q, d[0]) for q, d in self.expect_port.items() if d][:3]
        text = "".join(f"; queue {q} head fid {db.fid} ({db.ncells} cells) not fetched"
                       for q, db in waiting)
        text += "".join(f"; queue {q} head fid {db.fid} answered at {db.t_answer} not sent"
                        for q, db in unsent)
        return text

    async def tx_check(self, ovf=None):
        """End-of-test checks: every doorbell resolved, credits back, counters."""
        problems = list(self.tx_errors[:4])
        if self.pending():
            problems.append(f"{self.pending()} doorbells unresolved" + self.tx_progress())
        short = [q for q in range(self.b.queues) if self.credits[q] != txm.DOORBELL_CREDITS]
        if short:
            problems.append(f"{len(short)} queues short of doorbell credits, first queue "
                            f"{short[0]} holds {self.credits[short[0]]}")
        if any(self.bad_returns.values()):
            problems.append(f"credits never returned for bad doorbells: {self.bad_returns}")
        if not self.acct.idle():
            problems.append(f"model TX accounts not empty: {self.acct.total} cells")
        errors = await self.regs.counter(R.CNT_TX_ERROR)
        if errors != self.expected_tx_errors:
            problems.append(f"CNT_TX_ERROR {errors}, expected {self.expected_tx_errors}")
        status = await self.regs.read(R.INT_STATUS)
        want = self.overflows > 0 if ovf is None else ovf
        if bool(status & R.INT_DB_OVF) != want:
            problems.append(f"INT_STATUS.DB_OVF {int(bool(status & R.INT_DB_OVF))}, expected "
                            f"{int(want)} after {self.overflows} doorbells without a credit")
        problems += self.port_faults[:4]
        if problems:
            raise TestFailure("; ".join(problems))
        await self.check_stats()

    # MEASURES
    def sent(self, port, start=0, end=None, tclass=None, func=None):
        """Frames whose first beat on PORT fell in [START, END)."""
        out = []
        for db in self.port_log[port]:
            if db.t_start < start or (end is not None and db.t_start >= end):
                continue
            if tclass is not None and db.tclass != tclass:
                continue
            if func is not None and db.func != func:
                continue
            out.append(db)
        return out

    def unsent_bytes(self, func):
        """Bytes of FUNC fetched and answered good whose frame has not started on a port."""
        return sum(db.length for db in self.fetch_log
                   if db.func == func and not db.fault and db.t_start is None)
