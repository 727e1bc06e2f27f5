"""Function-level reset in the testbench: the FLR registers, and what an FLR changes in the
receive model, the scoreboard, the DMA engine and the transmit checks."""

import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from model import tx as txm  # noqa: E402

import hum_regs as R  # noqa: E402
from hum_env import TestFailure  # noqa: E402
from hum_tx_env import KnownIssue, TxTb  # noqa: E402

FLR_STATUS = 0x0054
FLR_START = 1 << 31
FLR_BUSY = 1 << 0
FLR_DONE = 1 << 1
FLR_ANY = 1 << 2
# A fetch decided in the cycle the FLR write completes can still be offered.
FETCH_SLACK = 4
FLR_WRITE = 8  # cycles an APB write of FLR_CTRL can take from its request


def flr_last(word):
    return (word >> 16) & 0x1FF


@dataclass
class FlrRun:
    func: int
    start: int  # cycle in which the FLR_CTRL write completed
    edge: int  # TX loop edge of the same cycle
    done: int = None  # cycle of the FLR_STATUS read that first showed DONE
    busy_last: int = None  # cycle of the last FLR_STATUS read that showed BUSY
    irq: int = None  # first rise of irq after the start, when INT_ENABLE.FLR is set


class FlrTb(TxTb):
    """The transmit testbench with function-level resets. An FLR makes every copy and frame
    of its function that is still held optional from its start, and at its completion the
    ones that did not arrive are given up for good, so any later arrival fails."""

    def __init__(self, dut, build_name, seed, **kw):
        super().__init__(dut, build_name, seed, **kw)
        self.flr_runs = {}  # func -> FlrRun of the FLR in progress
        self.flr_done_runs = []
        self.tx_flr = set()  # functions whose doorbells the TX model discards
        self.flr_offered = set()  # fetch handles on offer as an FLR took effect
        self.known = []  # breaks of listed known issues, raised once every other check passed
        self.irq_rises = []
        self._status_lock = cocotb.triggers.Lock()
        self._irq_level = 0
        self._irq = self.dut.irq
        self.edge_steps.append(self._irq_step)

    def _irq_step(self):
        """Note the cycle of each rise of irq, run by the testbench at every rising edge."""
        now = int(self._irq.value)
        if now and not self._irq_level:
            self.irq_rises.append(self.cycle)
        self._irq_level = now

    # REGISTERS
    async def apb_probe(self, addr):
        """One APB read driven directly, with the APB host's timing, so that a PSLVERR does
        not stop the APB host. Returns (prdata, pslverr)."""
        await self.apb.wait()
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.paddr.value = addr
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
            raise TestFailure(f"pready never rose for a read of {addr:#06x}")
        result = (int(dut.prdata.value), int(dut.pslverr.value))
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.paddr.value = 0
        return result

    async def flr_check_built(self):
        _, error = await self.apb_probe(FLR_STATUS)
        if error:
            raise KnownIssue("Known issue: the function-level reset is not in the build, "
                             "FLR_STATUS ends with PSLVERR")

    async def flr_status(self, func):
        """FLR_STATUS of FUNC, selected by a write of FLR_CTRL.FUNC without START."""
        async with self._status_lock:
            await self.regs.write(R.FLR_CTRL, func)
            return await self.regs.read(FLR_STATUS)

    async def irq_on_flr(self):
        await self.regs.write(R.INT_STATUS, 0xFFFFFFFF)
        await self.regs.write(R.INT_ENABLE, R.INT_FLR)

    # START
    async def flr_start(self, func):
        """Start an FLR of FUNC. The model refuses FUNC's copies and doorbells from now on,
        and what FUNC still holds may be delivered or discarded until the FLR completes."""
        b = self.b
        self.cfg.flr.add(func)
        self.tx_flr.add(func)
        queues = [b.queue(func, c) for c in range(b.classes)]
        self.sb.make_optional(queues)
        dma = self.dma
        dma.desc_auto[func] = False
        dma.desc_queue = type(dma.desc_queue)(x for x in dma.desc_queue if x[0] != func)
        dma.desc_later = type(dma.desc_later)(x for x in dma.desc_later if x[1] != func)
        async with self._status_lock:
            await self.regs.write(R.FLR_CTRL, FLR_START | func)
        run = FlrRun(func, self.cycle, self.now)
        self.flr_runs[func] = run
        self._tx_flr_start(func)
        cocotb.start_soon(self._record_offers())
        return run

    async def _record_offers(self):
        """A fetch already offered when the FLR takes effect must be held until it is taken,
        so the handles on m_fetch until then are allowed."""
        dut = self.dut
        for _ in range(FETCH_SLACK + 1):
            if int(dut.m_fetch_valid.value):
                self.flr_offered.add(int(dut.m_fetch_handle.value))
            await RisingEdge(dut.clk)

    def _tx_flr_start(self, func):
        """Doorbells not yet fetched are discarded, fetched frames may still be sent, and the
        model lets go of their reservations now, which is no later than the block."""
        for q in range(func * self.b.classes, (func + 1) * self.b.classes):
            for db in self.unfetched[q]:
                db.extra["flr"] = self.now
            self.unfetched[q].clear()
            for db in self.expect_port[q]:
                db.extra["flr"] = self.now
            self.expect_port[q].clear()
        for db in self.fetch_log:
            if db.func == func and "flr" not in db.extra and db.t_end is None:
                db.extra["flr"] = self.now
        for db in self.by_fid.values():
            if (db.func == func and db.t_fetch is not None and not db.extra.get("released")
                    and db.t_end is None and not (db.fault and db.t_answer is not None)):
                self.acct.release(db.func, db.tclass, db.port, db.ncells)
                db.extra["released"] = True

    # COMPLETION
    async def flr_wait(self, func, limit, what=None):
        """Poll FLR_STATUS of FUNC until DONE. Fails after LIMIT cycles."""
        run = self.flr_runs[func]
        start = self.cycle
        while True:
            word = await self.flr_status(func)
            if word & FLR_DONE and not word & FLR_BUSY:
                break
            if not word & FLR_BUSY:
                raise TestFailure(f"FLR_STATUS {word:#x} of function {func}: neither BUSY nor "
                                  "DONE after its start")
            run.busy_last = self.cycle
            if self.cycle - start > limit:
                raise TestFailure(f"FLR of function {func} not done {limit} cycles after "
                                  f"cycle {start}" + (f" ({what})" if what else "")
                                  + self._progress())
            await RisingEdge(self.dut.clk)
        run.done = self.cycle
        self.flr_complete(func)
        return run

    def flr_complete(self, func):
        """What FUNC still held when the FLR completed was discarded, so the model releases
        it and the scoreboard expects none of it."""
        b = self.b
        run = self.flr_runs.pop(func)
        rises = [c for c in self.irq_rises if c > run.start]
        run.irq = rises[0] if rises else None
        end = run.done if run.irq is None else min(run.done, run.irq)
        late = [(cyc, fid) for cyc, h, f, _, n, fid, _ in self.sb.delivered
                if f == func and cyc >= end and cyc > run.start]
        if late:
            raise TestFailure(f"function {func}: frames {late[:3]} of before the FLR ended on "
                              f"the host link at or after its completion at cycle {end}")
        for c in range(b.classes):
            q = b.queue(func, c)
            pending = self.sb.expect.get(q)
            while pending:
                self.sb._forget(pending.popleft())
            self.sb.loose_queues.discard(q)
        self.cfg.flr.discard(func)
        self.tx_flr.discard(func)
        self.dma.desc_balance[func] = 0
        for db in self.by_fid.values():
            if db.func == func and db.extra.get("flr") is not None and db.t_start is None:
                self.void.add(db.fid)
        self.flr_done_runs.append(run)

    def flr_forget_desc(self, func):
        """Descriptors granted to FUNC in the FLR are cleared at its completion."""
        self.dma.desc_balance[func] = 0

    def uncount(self, cp):
        """A copy cleared from the replication queue by an FLR sweep is never decided and is
        not an event, so the model takes back the decision it made at arrival."""
        stats = self.model.stats
        qstats = self.model.qstats
        f = cp.func
        q = self.b.queue(f, cp.tclass)
        if cp.admitted:
            self.model.release(cp)
            cp.admitted = False
            stats["admit"][f] -= 1
            stats["bytes"][f] -= cp.length
            if cp.ecn:
                stats["mark"][f] -= 1
                qstats["mark"][q] -= 1
        elif cp.reason == "disabled":
            stats["drop_lossy"][f] -= 1
            qstats["drop_lossy"][q] -= 1
        cp.reason = "swept"

    # TRANSMIT HOOKS
    def _doorbell_taken(self, db):
        if db.outcome != txm.QUEUED or db.func not in self.tx_flr:
            super()._doorbell_taken(db)
            return
        db.outcome = txm.DISABLED
        db.ncells = 0
        super()._doorbell_taken(db)
        # Taken while the FLR write is still in progress, it may be queued and fetched.
        run = self.flr_runs.get(db.func)
        db.extra["flr"] = run.edge if run else self.now + FLR_WRITE
        self.by_handle[db.handle] = db

    def _fetch(self, func, tclass, length, handle):
        db = self.by_handle.get(handle)
        if db is None or db.extra.get("flr") is None:
            super()._fetch(func, tclass, length, handle)
            return
        self.by_handle.pop(handle)
        if self.now > db.extra["flr"] + FETCH_SLACK and handle not in self.flr_offered:
            self.known.append(f"Known issue: a doorbell of function {func} in FLR is fetched "
                              f"(handle {handle}) {self.now - db.extra['flr']} edges after "
                              "the FLR_CTRL write, not on offer when the FLR took effect")
        self.flr_offered.discard(handle)
        db.t_fetch = self.now
        db.port = self.tx.port[db.func]
        db.extra["released"] = True
        self.fetch_log.append(db)
        db.extra["beats"] = self._beats(db)
        self.answers.append((self.now + self.fetch_latency, db))

    def _answered(self, db):
        if db.extra.get("flr") is not None:
            # answered in the FLR and dropped by the block, and counted only with an error
            db.t_answer = self.now
            if db.fault:
                self.expected_tx_errors += 1
            return
        super()._answered(db)

    def _port_frame(self, port, data, func, tclass, length, t_start, fault):
        fid = int.from_bytes(data[:4], "little") if len(data) >= 4 else None
        db = self.by_fid.get(fid)
        if db is None or db.extra.get("flr") is None or fid in self.void:
            super()._port_frame(port, data, func, tclass, length, t_start, fault)
            return
        # a frame held in the port output may still leave until the FLR completes
        where = f"port {port} at edge {self.now}"
        if fault:
            self.tx_fail(f"{where}: {fault}")
        if data != db.data or (func, tclass, length) != (db.func, db.tclass, db.length):
            self.tx_fail(f"{where}: frame {fid} of function {db.func} in FLR arrived damaged")
        db.t_start = t_start
        db.t_end = self.now
        self.port_log[port].append(db)
