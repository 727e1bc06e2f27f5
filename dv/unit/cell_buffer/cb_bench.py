"""Cycle driver, port queues and traffic agents for the cell buffer testbench."""

import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cb_model import CellBufferModel

PERIOD_NS = 10
RD_LAT = 3  # CB_RD_LAT in the package
DATA_BITS = 1024


class Item:
    """One transfer on a handshake port, offered once its condition holds."""

    def __init__(self, payload, on_fire=None, ready_when=None):
        self.payload = payload
        self.on_fire = on_fire
        self.ready_when = ready_when
        self.fired = False


class Port:
    """Holds valid and payload from the first offer until the handshake."""

    def __init__(self, bench, name, fields, rate=1.0):
        self.bench = bench
        self.name = name
        self.fields = fields
        self.rate = rate
        self.queue = deque()
        self.offered = None
        self.fires = 0
        self.offer_cycles = 0

    def busy(self):
        return bool(self.queue) or self.offered is not None

    def push(self, item):
        self.queue.append(item)
        return item

    def drive(self):
        bench = self.bench
        if self.offered is None and self.queue:
            head = self.queue[0]
            ok = head.ready_when is None or head.ready_when()
            if ok and bench.rng.random() < self.rate:
                self.offered = self.queue.popleft()
        if self.offered is None:
            bench.set(f"{self.name}_valid", 0)
        else:
            bench.set(f"{self.name}_valid", 1)
            for field, val in zip(self.fields, self.offered.payload):
                bench.set(f"{self.name}_{field}", val)

    def sample(self):
        if self.offered is None:
            return
        self.offer_cycles += 1
        if int(getattr(self.bench.dut, f"{self.name}_ready").value):
            item = self.offered
            self.offered = None
            item.fired = True
            self.fires += 1
            if item.on_fire:
                item.on_fire(item)


class Bench:
    def __init__(self, dut, cells, banks, seed):
        self.dut = dut
        self.cells = cells
        self.banks = banks
        self.rng = random.Random(seed)
        self.model = CellBufferModel(cells, banks)
        self.cycle = 0
        self.current = {}
        self.expect_rd = {}
        self.expect_walk = {}
        self.expect_copy = {}
        self.pulses = {}
        self.checks = 0
        self.wr_fires = 0
        self.rd_fires = 0
        self.last_wr_ptr = None
        self.wr_log = []  # (cycle, cell)
        self.rd_log = []  # (cycle, cell)
        self.wr = Port(self, "wr", ["data", "sop"])
        self.walk = Port(self, "walk", ["ptr", "tag"])
        self.rd = Port(self, "rd", ["ptr", "tag", "last", "free"])
        self.copy = Port(self, "copy", ["head", "ncells", "copies", "count", "hr", "held"])
        self.rcl_in = Port(self, "rcl_in", ["head", "ncells"])
        self.rcl_rd = Port(self, "rcl_rd", ["head", "ncells"])
        self.ports = [self.wr, self.walk, self.rd, self.copy, self.rcl_in, self.rcl_rd]
        self.agents = []
        self.held_last = []  # frames whose last copy end was held, in count order

    # SIGNALS
    def set(self, name, val):
        if self.current.get(name) != val:
            getattr(self.dut, name).value = val
            self.current[name] = val

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def fail(self, text):
        self.model.error(f"cycle {self.cycle}: {text}")

    def pulse(self, name, cells):
        self.pulses[name] = cells

    async def start(self):
        Clock(self.dut.clk, PERIOD_NS, unit="ns").start()
        for name in ["rsv_valid", "rsv_ret_valid", "wr_valid", "walk_valid", "rd_valid",
                     "copy_valid", "rcl_in_valid", "rcl_rd_valid"]:
            self.set(name, 0)
        for name in ["rsv_cells", "rsv_ret_cells", "wr_data", "wr_sop", "walk_ptr", "walk_tag",
                     "rd_ptr", "rd_tag", "rd_last", "rd_free", "copy_head", "copy_ncells",
                     "copy_copies", "copy_count", "copy_hr", "copy_held", "rcl_in_head", "rcl_in_ncells", "rcl_rd_head",
                     "rcl_rd_ncells"]:
            self.set(name, 0)
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        waited = 0
        while True:
            await FallingEdge(self.dut.clk)
            waited += 1
            if self.get("init_done"):
                break
            self.check_idle_in_init()
            if waited > self.cells:
                self.fail("init_done never rose")
                break
        self.init_cycles = waited
        self.check_counts(exact=True)

    READIES = ["wr_ready", "walk_ready", "rd_ready", "copy_ready", "rcl_in_ready",
               "rcl_rd_ready"]
    RESPONSES = ["walk_rsp_valid", "rd_rsp_valid", "copy_rsp_valid"]

    def check_idle_in_init(self):
        for name in self.READIES + self.RESPONSES:
            if self.get(name):
                self.fail(f"{name} high before init_done")
        if (self.get("free_cells") != self.cells or self.get("reserved_cells") != 0
                or self.get("reclaim_backlog") != 0):
            self.fail("counts not at their reset values during init")

    # CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.model.tick(self.cycle)
        self.check_responses()
        self.check_counts(exact=False)
        self.avail = self.get("cb_avail")
        for agent in self.agents:
            agent.drive()
        for port in self.ports:
            port.drive()
        rsv = self.pulses.pop("rsv", 0)
        ret = self.pulses.pop("rsv_ret", 0)
        self.set("rsv_valid", int(rsv > 0))
        self.set("rsv_cells", rsv)
        self.set("rsv_ret_valid", int(ret > 0))
        self.set("rsv_ret_cells", ret)
        if rsv:
            self.model.reserve(rsv)
        await Timer(1, unit="ns")
        if self.wr.offered is not None and self.get("wr_ready"):
            self.wr.offered.cell = self.get("wr_ptr")
        for port in self.ports:
            port.sample()
        if ret:
            self.model.unreserve(ret)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Run until the ports, the responses and the reclaim backlog stay idle."""
        idle = 0
        for _ in range(limit):
            await self.step()
            busy = (any(p.busy() for p in self.ports) or any(a.busy() for a in self.agents)
                    or self.expect_rd or self.expect_walk or self.expect_copy
                    or self.get("reclaim_backlog") != 0)
            idle = 0 if busy else idle + 1
            if idle == 4:
                break
        else:
            self.fail("traffic did not drain")

    # CHECKS
    def check_responses(self):
        cyc = self.cycle
        exp = self.expect_rd.pop(cyc, None)
        if self.get("rd_rsp_valid"):
            if exp is None:
                self.fail("unexpected rd_rsp")
            else:
                data, tag, last, cell = exp
                got = int(self.dut.rd_rsp_data.value)
                if got != data:
                    self.fail(f"rd_rsp data of cell {cell} differs")
                if self.get("rd_rsp_tag") != tag or self.get("rd_rsp_last") != last:
                    self.fail(f"rd_rsp tag or last of cell {cell} differs")
                self.checks += 1
        elif exp is not None:
            self.fail(f"rd_rsp missing for cell {exp[3]}")
        exp = self.expect_walk.pop(cyc, None)
        if self.get("walk_rsp_valid"):
            if exp is None:
                self.fail("unexpected walk_rsp")
            else:
                nxt, tag, cell = exp
                if self.get("walk_rsp_next") != nxt or self.get("walk_rsp_tag") != tag:
                    self.fail(f"walk of cell {cell}: next {self.get('walk_rsp_next')}, "
                              f"expected {nxt}")
                self.checks += 1
        elif exp is not None:
            self.fail("walk_rsp missing")
        exp = self.expect_copy.pop(cyc, None)
        if self.get("copy_rsp_valid"):
            if exp is None:
                self.fail("unexpected copy_rsp")
            elif self.get("copy_rsp_last") != exp[0]:
                self.fail(f"copy_rsp_last {self.get('copy_rsp_last')}, expected {exp[0]}")
            elif exp[0] and self.get("copy_rsp_hr") != exp[1]:
                self.fail(f"copy_rsp_hr {self.get('copy_rsp_hr')}, expected {exp[1]}")
            else:
                self.checks += 1
        elif exp is not None:
            self.fail("copy_rsp missing")

    def check_counts(self, exact):
        m = self.model
        free = self.get("free_cells")
        reserved = self.get("reserved_cells")
        backlog = self.get("reclaim_backlog")
        avail = self.get("cb_avail")
        if reserved != m.reserved:
            self.fail(f"reserved_cells {reserved}, model {m.reserved}")
        if avail != free - reserved:
            self.fail(f"cb_avail {avail} is not free {free} minus reserved {reserved}")
        low = len(m.free)
        high = len(m.free) + len(m.reclaiming)
        if exact:
            if free != high or backlog != 0:
                self.fail(f"free_cells {free} backlog {backlog}, model free {high}")
        elif not (low <= free and free + backlog <= high):
            self.fail(f"free_cells {free} backlog {backlog} outside model {low}..{high}")

    def quiet_check(self):
        """Exact conservation once the backlog is empty."""
        self.check_counts(exact=True)
        self.model.settle_reclaim()
        held = self.cells - self.get("free_cells")
        if held != self.model.held():
            self.fail(f"{held} cells held, model {self.model.held()}")

    # TRANSFER HELPERS
    def write_item(self, data, sop, frame):
        def fired(item):
            cell = item.cell
            self.model.write(cell, data, sop)
            frame.cells.append(cell)
            self.wr_fires += 1
            self.last_wr_ptr = cell
            self.wr_log.append((self.cycle, cell))
        return Item([data, sop], fired)

    def walk_item(self, cell, tag, ready_when=None):
        def fired(item):
            nxt = self.model.next_of(cell)
            if nxt is None:
                self.fail(f"walk of cell {cell}, which has no link")
                nxt = 0
            self.expect_walk[self.cycle + 1] = (nxt, tag, cell)
        return Item([cell, tag], fired, ready_when)

    def read_item(self, cell, tag, last, free, ready_when=None, after=None):
        def fired(item):
            data = self.model.read(cell, free, self.cycle)
            self.expect_rd[self.cycle + RD_LAT] = (data if data is not None else -1, tag,
                                                   last, cell)
            self.rd_fires += 1
            self.rd_log.append((self.cycle, cell))
            if after:
                after()
        return Item([cell, tag, last, free], fired, ready_when)

    def copy_item(self, frame, ready_when=None, count=1, hr=0, held=0):
        def fired(item):
            last, hr_any = self.model.copy_end(frame.cells[0], frame.copies, count, hr)
            self.expect_copy[self.cycle + 1] = (int(last), int(hr_any))
            if last:
                self.model.reclaim(frame.cells)
                if held:
                    self.held_last.append(frame)
        return Item([frame.cells[0], len(frame.cells), frame.copies, count, hr, held], fired,
                    ready_when)

    def chain_item(self, frame):
        def fired(item):
            self.model.reclaim(frame.cells)
        return Item([frame.cells[0], len(frame.cells)], fired)


class Frame:
    def __init__(self, ncells, written, copies, fate):
        self.ncells = ncells  # reserved
        self.written = written
        self.copies = copies
        self.fate = fate  # unicast, discard, drop, replicated
        self.cells = []


class Writer:
    """Reserves and writes frames, then hands each one to its fate."""

    def __init__(self, bench, reader, max_cells, start_rate=0.5, mix=None):
        self.bench = bench
        self.reader = reader
        self.max_cells = max_cells
        self.start_rate = start_rate
        self.mix = mix or {"unicast": 6, "discard": 1, "drop": 1, "replicated": 2, "short": 1}
        self.active = True
        self.frames = deque()  # written in order
        self.started = 0
        self.group_refused = False

    def busy(self):
        return bool(self.frames)

    def drive(self):
        b = self.bench
        while self.frames and all(i.fired for i in self.frames[0].items):
            self.finish(self.frames.popleft())
        if not self.active or len(self.frames) >= 2 or b.rng.random() >= self.start_rate:
            return
        ncells = b.rng.randint(1, self.max_cells)
        if b.avail < ncells:
            return
        fates = list(self.mix)
        fate = b.rng.choices(fates, weights=[self.mix[f] for f in fates])[0]
        written = ncells
        copies = 1
        if fate == "short":
            if ncells == 1:
                fate = "drop"
            else:
                written = b.rng.randint(1, ncells - 1)
        if fate == "replicated":
            copies = b.rng.randint(2, 5)
        frame = Frame(ncells, written, copies, fate)
        b.pulse("rsv", ncells)
        frame.items = []
        for i in range(written):
            data = b.rng.getrandbits(DATA_BITS)
            frame.items.append(b.wr.push(b.write_item(data, int(i == 0), frame)))
        self.frames.append(frame)
        self.started += 1

    def finish(self, frame):
        b = self.bench
        if frame.written < frame.ncells:
            b.pulse("rsv_ret", frame.ncells - frame.written)
        if frame.fate in ("drop", "short"):
            b.rcl_in.push(b.chain_item(frame))
        elif frame.fate == "discard":
            b.rcl_rd.push(b.chain_item(frame))
        elif frame.fate == "unicast":
            self.reader.add(("read", frame, True))
        else:
            # Admission reports the copies it refused in one end, and one end of a
            # frame may carry its headroom.
            refused = b.rng.randint(0, frame.copies - 1) if self.group_refused else 0
            ends = frame.copies - refused
            hr_end = b.rng.randrange(ends + 1) if self.group_refused else ends + 1
            if refused:
                self.reader.add(("refused", frame, False, refused, int(hr_end == ends)),
                                spread=True)
            for i in range(ends):
                kind = "read" if b.rng.random() < 0.7 else "skip"
                self.reader.add((kind, frame, False, 1, int(i == hr_end)), spread=True)


class Reader:
    """One read context: walks and reads each cell, then ends the copy."""

    def __init__(self, bench, load_rate=1.0):
        self.bench = bench
        self.tasks = []
        self.load_rate = load_rate
        self.active = True

    def busy(self):
        return self.active and bool(self.tasks)

    def add(self, task, spread=False):
        if len(task) == 3:
            task = task + (1, 0)
        if spread and self.tasks:
            self.tasks.insert(self.bench.rng.randint(0, len(self.tasks)), task)
        else:
            self.tasks.append(task)

    def drive(self):
        b = self.bench
        if not self.active or not self.tasks or len(b.rd.queue) > 2:
            return
        if b.rng.random() >= self.load_rate:
            return
        kind, frame, unicast, count, hr = self.tasks.pop(0)
        if kind in ("skip", "refused"):
            b.copy.push(b.copy_item(frame, count=count, hr=hr))
            return
        tag = b.rng.randrange(4)
        cells = frame.cells
        last_item = None
        for i, cell in enumerate(cells):
            walked = None
            if i + 1 < len(cells):
                walked = b.walk.push(b.walk_item(cell, tag))
            cond = (lambda w=walked: w.fired) if walked else None
            last_item = b.rd.push(b.read_item(cell, tag, int(i == len(cells) - 1), int(unicast),
                                              ready_when=cond))
        if not unicast:
            b.copy.push(b.copy_item(frame, ready_when=lambda it=last_item: it.fired, hr=hr))


def seed_of(default=1):
    return int(os.environ.get("HUM_CB_SEED", default))


def raise_errors(bench):
    errors = bench.model.errors
    assert not errors, f"{len(errors)} errors, first: " + "; ".join(errors[:5])
