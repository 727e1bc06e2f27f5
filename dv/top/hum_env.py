"""Top-level testbench: MAC source, host sinks, DMA credit model, APB and checks."""

import logging
import math
import random
import sys
from collections import deque
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_steps, get_sim_time
from cocotbext.apb import ApbHost
from cocotbext.apb.apb_bus import Apb4Bus
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Copy, Frame, RxAdmission, RxConfig, load  # noqa: E402

import hum_coverage as cover  # noqa: E402
from hum_regs import Regs, reset_config  # noqa: E402
from hum_scoreboard import HEADER, RxScoreboard  # noqa: E402
from hum_stats import StatsChecker, int_reader  # noqa: E402

INIT_LIMIT = 4096  # cycles, the specification's hang limit for the initialization sweep

CLOCK_NS = 10
CREDIT_CHUNK = 255  # largest count of one credit pulse
COUNT_MAX = 65535  # descriptor and PCIe credit counts saturate here
SETTLE_CYCLES = 16  # admission latency allowed after a replicated frame's last beat

CLOCK_MHZ = 360
PORT_GBPS = 100
WIRE_OVERHEAD = 20  # preamble and inter-frame gap, bytes
PFC_RESPONSE = 540  # cycles, 1.5 us at 360 MHz
XOFF_STRIDE = 8  # bits per port in the harness's xoff_req


def wire_cycles(length, gbps=PORT_GBPS):
    """Cycles one frame of LENGTH bytes takes on a network wire of GBPS."""
    return Fraction((length + WIRE_OVERHEAD) * 8 * CLOCK_MHZ, 1000) / Fraction(gbps)


def line_rate(length, ports, gbps=PORT_GBPS):
    """Frames per cycle that PORTS wires carry back to back."""
    return ports / wire_cycles(length, gbps)


class TestFailure(AssertionError):
    pass


# HOST SINK
class HostSink(AxiStreamSink):
    """AxiStreamSink that reads each 1024-bit beat once instead of once per byte lane, and
    flags a tkeep that is not contiguous or a short beat before the last."""

    async def _run(self):
        frame = None
        beats = 0
        self.active = False
        lanes = self.byte_lanes
        full = (1 << lanes) - 1
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()
        bus = self.bus
        tready, tvalid = int_reader(bus.tready), int_reader(bus.tvalid)
        tdata, tkeep = int_reader(bus.tdata), int_reader(bus.tkeep)
        tlast, tuser = int_reader(bus.tlast), int_reader(bus.tuser)

        while True:
            pause_sample = bool(self.pause)
            await clock_edge_event
            tready_sample = tready()
            tvalid_sample = tvalid()

            if tready_sample and tvalid_sample:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    frame.user_beats = []
                    frame.keep_fault = False
                    beats = 0
                    self.active = True
                data = tdata().to_bytes(lanes, "little")
                keep = tkeep()
                last = bool(tlast())
                user = tuser()
                count = keep.bit_length()
                if keep != (1 << count) - 1 or count == 0 or (not last and keep != full):
                    frame.keep_fault = True
                frame.tdata.extend(data[:count])
                frame.tkeep.extend([1] * count)
                frame.tuser.extend([user] * count)
                frame.user_beats.append(user)
                func = user & 0x1FF
                if func < len(self.func_beats):
                    self.func_beats[func] += 1
                beats += 1
                if last:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)

            paused = self.full() or pause_sample
            self.bus.tready.value = not paused
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


# MAC SOURCE
class MacSource(AxiStreamSource):
    """AxiStreamSource that builds each 1024-bit beat from the frame's bytes at once instead
    of lane by lane. The beats are the same: tdata, a tkeep bit per byte, tlast on the last
    beat, and the tuser of the beat's last byte."""

    async def _run(self):
        frame = None
        offset = 0
        self.active = False
        bus = self.bus
        lanes = self.byte_lanes
        tready = int_reader(bus.tready)
        tvalid = int_reader(bus.tvalid)
        clock_edge_event = RisingEdge(self.clock)

        while True:
            await clock_edge_event

            tvalid_sample = tvalid()
            if not tvalid_sample or tready():
                if not frame and not self.queue.empty():
                    frame = self.queue.get_nowait()
                    self.dequeue_event.set()
                    self.queue_occupancy_bytes -= len(frame)
                    self.queue_occupancy_frames -= 1
                    self.current_frame = frame
                    frame.sim_time_start = get_sim_time()
                    frame.sim_time_end = None
                    self.log.info("TX frame: %s", frame)
                    frame.normalize()
                    self.active = True
                    offset = 0
                    data = bytes(frame.tdata)
                    keep = frame.tkeep
                    user = frame.tuser
                    size = len(data)

                if frame and not self.pause:
                    end = min(offset + lanes, size)
                    tdata_val = int.from_bytes(data[offset:end], "little")
                    bits = keep[offset:end]
                    if bits.count(1) == len(bits):
                        tkeep_val = (1 << len(bits)) - 1
                    else:
                        tkeep_val = 0
                        for k, bit in enumerate(bits):
                            tkeep_val |= (bit & 1) << k
                    tuser_val = user[end - 1]
                    tlast_val = 0
                    offset = end
                    if offset >= size:
                        tlast_val = 1
                        frame.sim_time_end = get_sim_time()
                        frame.handle_tx_complete()
                        frame = None
                        self.current_frame = None

                    bus.tdata.value = tdata_val
                    bus.tvalid.value = 1
                    bus.tlast.value = tlast_val
                    bus.tkeep.value = tkeep_val
                    bus.tuser.value = tuser_val
                else:
                    bus.tvalid.value = 0
                    bus.tlast.value = 0
                    self.active = bool(frame)
                    if not frame and self.queue.empty():
                        self.idle_event.set()
                        self.active_event.clear()

                        await self.active_event.wait()


def random_pause(rng, ready_fraction):
    while True:
        yield rng.random() >= ready_fraction


def pause_forever():
    while True:
        yield True


# DMA ENGINE MODEL
class DmaModel:
    """Returns RX descriptor credits and PCIe posted-write credits, and checks that no host
    or function receives more than it was granted."""

    def __init__(self, tb, pcie_delay=16, desc_delay=16):
        self.tb = tb
        self.b = tb.b
        self.pcie_delay = pcie_delay
        self.desc_delay = desc_delay
        self._desc_valid = None  # values last written to the credit inputs, None before any
        self._pcie_valid = None
        self._pcie_cells = None
        self.reset()

    def reset(self):
        """Counts are zero after a reset of the block."""
        self.desc_queue = deque()  # (func, count)
        self.pcie_queue = [deque() for _ in range(self.b.hosts)]
        self.pcie_later = deque()  # (cycle, host, cells)
        self.desc_later = deque()  # (cycle, func)
        self.desc_granted = [0] * self.b.functions
        self.desc_balance = [0] * self.b.functions  # saturating, as the block counts
        self.pcie_granted = [0] * self.b.hosts
        self.pcie_balance = [0] * self.b.hosts
        self.pcie_hold = [False] * self.b.hosts
        self.desc_auto = [True] * self.b.functions
        self.errors = []

    def grant_desc(self, func, count):
        while count > 0:
            step = min(count, CREDIT_CHUNK)
            self.desc_queue.append((func, step))
            count -= step

    def grant_pcie(self, host, cells):
        while cells > 0:
            step = min(cells, CREDIT_CHUNK)
            self.pcie_queue[host].append(step)
            cells -= step

    def delivered(self, host, func, length):
        cells = self.b.cells(length)
        self.desc_balance[func] -= 1
        self.pcie_balance[host] -= cells
        if self.desc_balance[func] < 0:
            self.errors.append(f"function {func} got a frame beyond its "
                               f"{self.desc_granted[func]} descriptors granted")
        if self.pcie_balance[host] < 0:
            self.errors.append(f"host {host} got {-self.pcie_balance[host]} cells beyond its "
                               f"PCIe credit ({self.pcie_granted[host]} granted)")
        self.pcie_later.append((self.tb.cycle + self.pcie_delay, host, cells))
        if self.desc_auto[func]:
            self.desc_later.append((self.tb.cycle + self.desc_delay, func))

    def idle(self):
        return (not self.desc_queue and not any(self.pcie_queue) and not self.pcie_later
                and not self.desc_later)

    def step(self):
        """One cycle of the engine, run by the testbench at each rising edge. The credit
        inputs are written only when they change, because every write costs the simulator
        another evaluation of the design."""
        now = self.tb.cycle
        while self.pcie_later and self.pcie_later[0][0] <= now:
            _, host, cells = self.pcie_later[0]
            if self.pcie_hold[host]:
                break
            self.pcie_later.popleft()
            self.grant_pcie(host, cells)
        while self.desc_later and self.desc_later[0][0] <= now:
            _, func = self.desc_later.popleft()
            self.grant_desc(func, 1)
        dut = self.tb.dut
        if self.desc_queue and self.tb.in_reset is False:
            func, count = self.desc_queue.popleft()
            dut.rx_desc_valid.value = 1
            dut.rx_desc_func.value = func
            dut.rx_desc_count.value = count
            self._desc_valid = 1
            # returns beyond the build credit no function
            if func < self.b.functions:
                self.desc_granted[func] += count
                self.desc_balance[func] = min(COUNT_MAX, self.desc_balance[func] + count)
        elif self._desc_valid != 0:
            dut.rx_desc_valid.value = 0
            self._desc_valid = 0
        valid = 0
        cells = 0
        if self.tb.in_reset is False and any(self.pcie_queue):
            for h in range(self.b.hosts):
                if self.pcie_queue[h] and not self.pcie_hold[h]:
                    step = self.pcie_queue[h].popleft()
                    valid |= 1 << h
                    cells |= step << (8 * h)
                    self.pcie_granted[h] += step
                    self.pcie_balance[h] = min(COUNT_MAX, self.pcie_balance[h] + step)
        if valid != self._pcie_valid:
            dut.pcie_cred_valid.value = valid
            self._pcie_valid = valid
        if cells != self._pcie_cells:
            dut.pcie_cred_cells.value = cells
            self._pcie_cells = cells


# TESTBENCH
class Tb:
    def __init__(self, dut, build_name, seed, exact=True, cfg=None):
        self.dut = dut
        self.b = load(build_name)
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.in_reset = True
        self.next_fid = 1
        self.frames = {}
        self.reset_count = 0

        for name in ("cocotb.hum_tb_top", "cocotb.apb_host"):
            logging.getLogger(name).setLevel(logging.WARNING)

        self._idle_inputs()
        dut.rst_n.value = 1
        cocotb.start_soon(self._power_on())
        self.mac = MacSource(AxiStreamBus.from_prefix(dut, "s_rx"), dut.clk, dut.rst_n,
                                   reset_active_level=False)
        self.mac.log.setLevel(logging.ERROR)  # a frame cut by reset is expected
        self.sinks = []
        for h in range(self.b.hosts):
            sink = HostSink(AxiStreamBus.from_prefix(dut, f"m_host{h}"), dut.clk, dut.rst_n,
                            reset_active_level=False)
            sink.log.setLevel(logging.WARNING)
            sink.func_beats = [0] * self.b.functions
            self.sinks.append(sink)
        for h in range(self.b.hosts, 4):
            getattr(dut, f"m_host{h}_tready").value = 0
        self.apb = ApbHost(Apb4Bus.from_entity(dut), dut.clk, timeout_max=2000,
                           seednum=seed)
        self.apb.log.setLevel(logging.WARNING)
        self.cfg = cfg or reset_config(RxConfig(self.b))
        self.exact = exact
        self.model = RxAdmission(self.cfg)
        self.sb = RxScoreboard(self.b, self.model, self.log, exact=exact)
        self.dma = DmaModel(self)
        self.regs = Regs(self)
        self.edge_steps = []  # functions that subclasses run at every rising edge
        self.stats = StatsChecker(self)
        self.expected_errors = 0
        self.ready_cycles = [0] * self.b.hosts
        self.port_faults = []
        self.ingress_frames = 0
        self.ingress_beats = 0
        self.ingress_first = None
        self.ingress_last = None
        cocotb.start_soon(self._cycles())
        cocotb.start_soon(self._watch_ports())
        for h in range(self.b.hosts):
            cocotb.start_soon(self._collect(h))

    def _idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name, value in (("s_rx_tvalid", 0), ("rx_desc_valid", 0), ("pcie_cred_valid", 0),
                            ("s_db_valid", 0), ("m_fetch_ready", 0), ("s_txd_tvalid", 0),
                            ("s_txd_tdata", 0), ("s_txd_tkeep", 0), ("s_txd_tlast", 0),
                            ("s_txd_tuser", 0), ("s_db_func", 0), ("s_db_class", 0),
                            ("s_db_len", 0), ("s_db_handle", 0), ("m_port0_tready", 1),
                            ("m_port1_tready", 1), ("pause_rx", 0), ("rx_desc_func", 0),
                            ("rx_desc_count", 0), ("pcie_cred_cells", 0)):
            getattr(dut, name).value = value

    async def _cycles(self):
        """The testbench's work at every rising edge, in one task rather than a task each,
        in the order those tasks had: the statistics monitor, the cycle count, the DMA engine,
        the cycles each host link was ready, the beats and frames the ingress took, one
        waiting replicated copy decided as admission does in its free cycles, and then the
        steps that subclasses add to edge_steps. The ingress handshake is read only when
        tvalid is high, since it cannot fire otherwise."""
        dut = self.dut
        edge = RisingEdge(dut.clk)
        dma = self.dma
        stats = self.stats
        ready = [int_reader(getattr(dut, f"m_host{h}_tready")) for h in range(self.b.hosts)]
        counts = self.ready_cycles
        tvalid = int_reader(dut.s_rx_tvalid)
        tready = int_reader(dut.s_rx_tready)
        tlast = int_reader(dut.s_rx_tlast)
        steps = self.edge_steps
        while True:
            await edge
            stats.tick()
            self.cycle += 1
            dma.step()
            for h, sig in enumerate(ready):
                if sig():
                    counts[h] += 1
            if tvalid() and tready():
                self.ingress_beats += 1
                if self.ingress_first is None:
                    self.ingress_first = self.cycle
                self.ingress_last = self.cycle
                if tlast():
                    self.ingress_frames += 1
            if self.model.rep_queue and not self.in_reset:
                for cp in self.model.step(self.cycle):
                    cover.sample_copy(cp, self.cfg.alpha[cp.func])
                    self.sb.decided(cp)
            for step in steps:
                step()

    # RESET AND INITIALIZATION
    async def _power_on(self):
        """Give rst_n a falling edge before the first clock edge, so that every flop is reset
        before any assertion samples it."""
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        # The clock is written at once in its time step, so that the model is evaluated once
        # per edge: a deposited clock is applied only after a first evaluation of the step,
        # which changes nothing. The rising edge still wakes the testbench before the
        # evaluation, so it samples the values the design samples, as before.
        clock = Clock(self.dut.clk, CLOCK_NS, unit="ns", impl="gpi", set_action=Immediate)
        self.clock_period = get_sim_steps(CLOCK_NS, "ns")
        self.clock_start = get_sim_time(unit="step")  # low for half a period, then rising
        cocotb.start_soon(clock.start(start_high=False))

    async def reset(self, cycles=8):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_count += 1
        self.reset_end = self.cycle

    async def wait_ready(self, limit=INIT_LIMIT):
        """Initialization is done when the ingress first raises tready."""
        await self.wait_for(lambda: int(self.dut.s_rx_tready.value) == 1, limit,
                            "s_rx_tready after reset (initialization never finished)")
        self.ready_cycle = self.cycle

    async def start(self, configure=True):
        await self.reset()
        await self.wait_ready()
        if configure:
            await self.regs.apply(self.cfg)

    async def _watch_ports(self):
        """No port takes a transfer while its logic is in reset or initializing, and no
        output is valid then. The ports are read after every rising edge while rst_n is low
        and in the first cycle after it rises. Between resets the task sleeps until rst_n
        falls."""
        dut = self.dut
        inputs = ("s_rx_tready", "s_db_ready", "s_txd_tready")
        outputs = ["m_dbc_valid", "m_fetch_valid"] + [f"m_host{h}_tvalid" for h in range(self.b.hosts)]
        outputs += [f"m_port{p}_tvalid" for p in range(self.b.ports)]
        edge = RisingEdge(dut.clk)
        settled = ReadOnly()
        fall = FallingEdge(dut.rst_n)
        await edge
        while True:
            await settled
            in_reset = int(dut.rst_n.value) == 0
            if in_reset or self.cycle == getattr(self, "reset_end", -1) + 1:
                names = inputs + tuple(outputs) + (("pready", "irq") if in_reset else ())
                for name in names:
                    if int(getattr(dut, name).value):
                        self.port_faults.append(f"{name} high at cycle {self.cycle} in reset")
                if in_reset and int(dut.xoff_req.value):
                    self.port_faults.append(f"xoff_req high at cycle {self.cycle} in reset")
            if not in_reset and self.cycle > getattr(self, "reset_end", -1):
                await fall
                if self._rising_step():
                    continue  # rst_n fell in the step of a rising edge, which is read now
            await edge

    def _rising_step(self):
        """Whether the simulator is in the time step of a rising edge of the clock."""
        start = getattr(self, "clock_start", None)
        if start is None:
            return False
        phase = (get_sim_time(unit="step") - start) % self.clock_period
        return phase == self.clock_period // 2

    # MAC
    def make_frame(self, funcs, tclass, length, port=0, data=None):
        fid = self.next_fid
        self.next_fid += 1
        if data is None:
            body = self.rng.randbytes(max(0, length - HEADER))
            data = fid.to_bytes(4, "little") + length.to_bytes(4, "little") + body
            data = data[:length]
        bitmap = 0
        for f in funcs:
            bitmap |= 1 << f
        return Frame(fid, port, bitmap, tclass, length, data)

    def sideband(self, frame, error=False, length=None):
        w = self.b.widths
        length = frame.length if length is None else length
        bitmap_lsb = 1 + w["PORT_W"]
        class_lsb = bitmap_lsb + w["MAX_FUNCS"]
        len_lsb = class_lsb + w["CLASS_W"]
        value = int(error)
        value |= frame.port << 1
        value |= frame.bitmap << bitmap_lsb
        value |= frame.tclass << class_lsb
        value |= (length & ((1 << w["LEN_W"]) - 1)) << len_lsb
        return value

    def garbage_user(self):
        w = self.b.widths
        width = 1 + w["PORT_W"] + w["MAX_FUNCS"] + w["CLASS_W"] + w["LEN_W"]
        return self.rng.getrandbits(width) & ~1

    def faulty(self, frame, fault):
        """Wire bytes, tkeep and error flag of FRAME sent with one ingress data fault."""
        data = frame.data
        n = self.b.cells(frame.length)
        tkeep = None
        error = False
        if fault == "error":
            error = True
        elif fault == "long":
            data = data + self.rng.randbytes(128 * self.rng.randint(1, 3))
        elif fault == "unterminated":
            data = data + self.rng.randbytes(128 * (80 + self.rng.randint(0, 40)))
        elif fault == "short":
            assert n >= 2
            data = data[:128 * self.rng.randint(1, n - 1)]
        elif fault == "length":
            tail = frame.length - 128 * (n - 1)
            data = data[:-1] if tail > 1 else data + b"\x5a"
        elif fault == "keep":
            assert n >= 2
            tkeep = [1] * len(data)
            tkeep[128 * self.rng.randint(0, n - 2) + self.rng.randint(0, 127)] = 0
        elif fault == "keep_last":
            tkeep = [1] * len(data)
            tkeep[128 * (n - 1)] = 0
            if len(data) - 128 * (n - 1) < 2:
                data = data + b"\x00"
                tkeep.append(1)
        else:
            raise ValueError(fault)
        return data, tkeep, error

    async def send_fault(self, frame, fault):
        """Send FRAME with a data fault. Its copies are decided and then dropped whole."""
        data, tkeep, error = self.faulty(frame, fault)
        replicated = len(frame.funcs()) > 1
        # a replicated frame with a data error is dropped whole at its end, undecided
        copies = self.model.admit(frame, data_error=replicated, now=self.cycle)
        self._sample(frame, copies)
        cover.sample_fault(fault if self._descriptor_ok(frame) else "descriptor")
        if self._descriptor_ok(frame):
            if not replicated:
                self.model.drop_frame(copies)
            self.expected_errors += 1
        await self._put(frame, data, tkeep, error, side_len=None)
        if replicated:
            await self.settle_copies(frame)

    async def settle_copies(self, frame):
        """Wait until the ingress has taken FRAME and admission has had a free cycle for each
        of its copies. The model decides a replicated frame's copies before the next frame,
        and the design decides them in cycles that no unicast frame needs, so the next frame
        waits for them."""
        await self.wait_for(lambda: self.mac.empty() and not self.mac.active, 40000,
                            lambda: "the MAC to send a replicated frame" + self._progress())
        for _ in range(len(frame.funcs()) + SETTLE_CYCLES):
            await RisingEdge(self.dut.clk)

    def _sample(self, frame, copies):
        cover.sample_frame(frame.length, len(copies))
        for cp in copies:
            if cp.reason not in ("wait", "queued"):
                cover.sample_copy(cp, self.cfg.alpha[cp.func])

    def _descriptor_ok(self, frame):
        b = self.b
        funcs = frame.funcs()
        return (bool(funcs) and frame.tclass < b.classes and frame.port < b.ports
                and all(f < b.functions for f in funcs)
                and b.min_frame <= frame.length <= b.max_frame)

    async def _put(self, frame, wire, tkeep, error, side_len):
        beats = max(1, (len(wire) + 127) // 128)
        users = [self.garbage_user() for _ in range(beats)]
        users[0] = self.sideband(frame, length=side_len)
        users[-1] = (users[-1] & ~1) | int(error)
        axis = AxiStreamFrame(wire, tkeep=tkeep, tuser=[])
        axis.tuser = [users[i // 128] for i in range(len(wire))]
        await self.mac.send(axis)

    async def send(self, frame, optional=False):
        """Queue a well-formed FRAME on the MAC. The model decides its copies now, in send
        order, which is the order the design admits them. OPTIONAL copies may be admitted or
        dropped, for a test whose limits the model cannot time."""
        copies = self.model.admit(frame, now=self.cycle)
        self._sample(frame, copies)
        if not self._descriptor_ok(frame):
            self.expected_errors += 1
            cover.sample_fault("descriptor")
        self.frames[frame.fid] = (frame, copies)
        self.sb.offer(frame, copies, optional=optional)
        await self._put(frame, frame.data, None, False, None)
        return copies

    async def feed(self, frames, depth=4, faults=None, optional=None):
        """Send FRAMES while keeping at most DEPTH queued in the source, so the model decides
        each frame close to the cycle the design does. Frames for which OPTIONAL returns true
        are sent as optional."""
        for k, frame in enumerate(frames):
            beats = self.ingress_beats
            since = self.cycle
            while self.mac.count() >= depth:
                await RisingEdge(self.dut.clk)
                if self.ingress_beats != beats:
                    beats = self.ingress_beats
                    since = self.cycle
                elif self.cycle - since > 8000:
                    raise TestFailure("ingress took no beat for 8000 cycles" + self._progress())
            fault = faults[k] if faults else None
            if fault:
                await self.send_fault(frame, fault)
            else:
                await self.send(frame, optional=bool(optional and optional(frame)))
                if len(frame.funcs()) > 1:
                    await self.settle_copies(frame)

    def offer_rate(self, beats_per_cycle):
        """Limit the MAC to a fixed share of cycles."""
        def pattern():
            acc = 0.0
            while True:
                acc += beats_per_cycle
                if acc >= 1.0:
                    acc -= 1.0
                    yield False
                else:
                    yield True
        if beats_per_cycle >= 1:
            # Clearing the generator leaves its last value, which can be a pause.
            self.mac.clear_pause_generator()
            self.mac.pause = False
        else:
            self.mac.set_pause_generator(pattern())

    async def ingress_idle(self, limit):
        await self.wait_for(lambda: self.mac.empty() and not self.mac.active, limit,
                            lambda: "the MAC to send every queued frame" + self._progress())
        for _ in range(8):
            await RisingEdge(self.dut.clk)

    # HOSTS
    async def _collect(self, host):
        sink = self.sinks[host]
        while True:
            axis = await sink.recv(compact=False)
            user = axis.user_beats[0]
            w = self.b.widths
            func = user & ((1 << w["FUNC_W"]) - 1)
            user_class = user >> w["FUNC_W"]
            tclass = user_class & ((1 << w["CLASS_W"]) - 1)
            user_len = user_class >> w["CLASS_W"]
            length = user_len & ((1 << w["LEN_W"]) - 1)
            ecn = (user_len >> w["LEN_W"]) & 1
            if axis.keep_fault:
                self.sb.fail(f"host {host}: frame with a broken tkeep at cycle {self.cycle}")
            if any(u != user for u in axis.user_beats):
                self.sb.fail(f"host {host}: sideband changed inside a frame at cycle {self.cycle}")
            self.stats.host_frame(func, tclass, length)
            self.dma.delivered(host, func, len(axis.tdata))
            cover.sample_delivery(host, self.sinks[host]._pause_generator is not None)
            self.sb.receive(self.cycle, host, axis.tdata, (func, tclass, length, ecn))

    def set_host_ready(self, host, fraction):
        if fraction >= 1:
            self.sinks[host].clear_pause_generator()
            self.sinks[host].pause = False
        elif fraction <= 0:
            self.sinks[host].set_pause_generator(pause_forever())
        else:
            self.sinks[host].set_pause_generator(random_pause(self.rng, fraction))

    # CREDITS
    def open_credits(self, funcs, desc=64, pcie=512):
        for f in funcs:
            self.dma.grant_desc(f, desc)
        for h in range(self.b.hosts):
            self.dma.grant_pcie(h, pcie)

    # WAITING
    async def wait_for(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        if cond():
            return
        what = what() if callable(what) else what
        raise TestFailure(f"timeout after {limit} cycles waiting for {what}")

    async def drain(self, limit, what="every admitted copy to reach its host", stall=8000):
        """Wait until every expected copy has arrived. Fails after LIMIT cycles, or after STALL
        cycles in which nothing arrived while copies were outstanding."""
        seen = len(self.sb.delivered)
        last = self.cycle
        start = self.cycle
        while self.sb.outstanding() and not self.sb.errors:
            await RisingEdge(self.dut.clk)
            if len(self.sb.delivered) != seen:
                seen = len(self.sb.delivered)
                last = self.cycle
            if self.cycle - last > stall:
                raise TestFailure(f"nothing delivered for {stall} cycles waiting for {what}"
                                  + self._progress() + await self._detail())
            if self.cycle - start > limit:
                raise TestFailure(f"timeout after {limit} cycles waiting for {what}"
                                  + self._progress() + await self._detail())
        await self.wait_for(lambda: self.mac.empty() and not self.mac.active, limit,
                            "the MAC queue to empty")
        for _ in range(64):
            await RisingEdge(self.dut.clk)

    async def _detail(self):
        """Counters and the oldest missing copies, for the failure message."""
        left = self.sb.outstanding()
        by_host = {}
        for q, fid in left:
            f = q // self.b.classes
            by_host.setdefault(self.b.host_of(f), []).append(f"{fid}->({f},{q % self.b.classes})")
        hosts = "; ".join(f"host {h}: {len(v)} missing, first {' '.join(v[:3])}"
                          for h, v in sorted(by_host.items()))
        try:
            got = await self.regs.counters()
        except Exception as err:  # the APB port may be what hangs
            got = f"unreadable ({err})"
        want = self.model.totals()
        want["error"] = self.expected_errors
        return f". {hosts}. Counters {got}, model {want}"

    def _progress(self):
        left = self.sb.outstanding()
        return (f" ({self.ingress_frames} frames taken by ingress, {len(self.sb.delivered)} "
                f"delivered, {len(left)} outstanding, s_rx_tready={int(self.dut.s_rx_tready.value)})")

    def check(self):
        """End-of-test checks common to every test."""
        problems = list(self.port_faults[:4]) + self.dma.errors[:4]
        self.sb.check_done()
        if problems:
            raise TestFailure("; ".join(problems))

    async def check_counters(self, stats=True):
        """Event counters against the model, in exact mode only, and then the statistics
        window unless STATS is false."""
        got = await self.regs.counters()
        want = self.model.totals()
        want["error"] = self.expected_errors
        bad = [f"{k} {got[k]} (model {want[k]})" for k in want if got[k] != want[k]]
        if bad:
            raise TestFailure("counters differ: " + ", ".join(bad))
        if stats:
            await self.check_stats()
        return got

    async def check_stats(self):
        """Every counter of the statistics window and every pause time against what the
        testbench drove and saw."""
        await self.stats.check()

    def check_model_idle(self):
        if not self.model.idle():
            raise TestFailure("model accounts not empty after drain, so a copy was never released")


# LINK PARTNER
class LinkPartner:
    """The far end of one network port. It sends frames back to back at wire rate, the
    oldest first among the classes it may send. Once xoff_req of a class has been high for
    RESPONSE cycles it starts no frame of that class until xoff_req falls, and a frame
    already started is finished. With honor=False it ignores PFC. SOURCE, if given, is an
    iterator that keeps the partner backlogged, so it sends for as long as it is allowed."""

    def __init__(self, port, classes, gbps=PORT_GBPS, response=PFC_RESPONSE, start=0,
                 honor=True, source=None, depth=64):
        self.port = port
        self.gbps = gbps
        self.response = response
        self.honor = honor
        self.source = source
        self.depth = depth
        self.queues = [deque() for _ in range(classes)]
        self.xoff_since = [None] * classes
        self.next_start = Fraction(start)
        self.seq = 0
        self.sent = 0
        self.sent_class = [0] * classes
        self.xoff_events = [0] * classes
        self.xoff_cycles = [0] * classes
        self.edges = []  # (cycle, class, level) of every xoff_req change seen
        self.idle_cycles = 0
        self.starved = False

    def offer(self, frame):
        self.queues[frame.tclass].append((self.seq, frame))
        self.seq += 1

    def pending(self):
        return sum(len(q) for q in self.queues)

    def _fill(self):
        """Pull frames from the source. A source yields None while it has nothing to send
        yet, and ends when it is done."""
        self.starved = False
        while self.source is not None and self.pending() < self.depth:
            frame = next(self.source, self)
            if frame is self:
                self.source = None
                break
            if frame is None:
                self.starved = True
                break
            self.offer(frame)

    def sees(self, now, xoff_bits):
        for c, since in enumerate(self.xoff_since):
            if (xoff_bits >> c) & 1:
                self.xoff_cycles[c] += 1
                if since is None:
                    self.xoff_since[c] = now
                    self.xoff_events[c] += 1
                    self.edges.append((now, c, 1))
            elif since is not None:
                self.xoff_since[c] = None
                self.edges.append((now, c, 0))

    def paused(self, c, t):
        since = self.xoff_since[c]
        return self.honor and since is not None and t >= since + self.response

    def step(self, now):
        """Frames whose last byte has arrived by the end of cycle NOW's wire time, as
        (arrival cycle, frame)."""
        out = []
        while self.next_start <= now:
            self._fill()
            best = None
            for c, q in enumerate(self.queues):
                if q and not self.paused(c, self.next_start):
                    if best is None or q[0][0] < best[0][0]:
                        best = q
            if best is None:
                self.next_start = Fraction(now + 1)
                self.idle_cycles += 1
                break
            _, frame = best.popleft()
            end = self.next_start + wire_cycles(frame.length, self.gbps)
            self.next_start = end
            frame.wire_end = end
            self.sent += 1
            self.sent_class[frame.tclass] += 1
            out.append((math.ceil(end), frame))
        return out

    def done(self):
        """Nothing queued, and the source has ended or has nothing to send now."""
        self._fill()
        return not self.pending() and (self.source is None or self.starved)


# WIRE MAC
class WireMac:
    """The MAC between the link partners and the ingress stream. Frames arrive from the
    partners at wire timing into a FIFO per port, and the MAC offers the oldest frame
    waiting to the ingress, one beat per cycle. With FIFO_BYTES a frame arriving at a full
    FIFO is lost and counted, as at a port that cannot stop its wire. Frames can also be
    handed in directly with arrive(). For every frame the MAC records its arrival and the
    cycle its first beat was accepted, and it tracks an ingress that is always ready, so
    that the lag the design adds can be measured."""

    def __init__(self, tb, fifo_bytes=None, partners=None):
        self.tb = tb
        self.fifo_bytes = fifo_bytes
        ports = tb.b.ports
        self.partners = partners or []
        self.fifos = [deque() for _ in range(ports)]
        self.level = [0] * ports
        self.lost = [[] for _ in range(ports)]
        self.arrived = [0] * ports
        self.now = tb.cycle
        self.wait_cycles = 0
        self.longest_wait = 0
        self.xoff_seen = 0
        self.busy = False
        self.accepted = {}  # fid -> (arrival, first beat accepted, last beat accepted)
        self.ideal_free = 0  # first cycle an always-ready ingress is free
        self.ideal_start = {}  # fid -> cycle an always-ready ingress takes the first beat
        self.worst_lag = 0  # cycles behind the always-ready ingress
        self.frames_done = 0
        self.done_host = [0] * tb.b.hosts  # copies whose frame was taken whole
        self.first_accept = None
        self.last_accept = None
        self.current = None
        self.crossings = []  # (fid, port, class, length) of frames the model put first in headroom
        self.optional = None  # frames whose copies the model leaves to the design
        self.xoff_now = 0
        self.xoff_edges = []  # (cycle, port, class, level) of every xoff_req change

    def arrive(self, frame, when=None):
        when = self.now if when is None else when
        p = frame.port
        self.arrived[p] += 1
        if self.fifo_bytes is not None and self.level[p] + frame.length > self.fifo_bytes:
            self.lost[p].append(frame)
            return
        beats = self.tb.b.cells(frame.length)
        start = max(when, self.ideal_free)
        self.ideal_free = start + beats
        self.ideal_start[frame.fid] = start + 1  # a beat driven after edge t is taken at t + 1
        self.fifos[p].append((when, frame))
        self.level[p] += frame.length

    def idle(self):
        return (not self.busy and not any(self.fifos)
                and all(partner.done() for partner in self.partners))

    def queued(self):
        return sum(len(fifo) for fifo in self.fifos)

    def _next(self):
        best = None
        for fifo in self.fifos:
            if fifo and fifo[0][0] <= self.now and (best is None or fifo[0][0] < best[0][0]):
                best = fifo
        return best.popleft() if best else None

    async def run(self):
        tb = self.tb
        dut = tb.dut
        b = tb.b
        beats = []
        index = 0
        frame = None
        arrival = 0
        stretch = 0
        while True:
            await RisingEdge(dut.clk)
            self.now += 1
            xoff = int(dut.xoff_req.value)
            self.xoff_seen |= xoff
            if xoff != self.xoff_now:
                changed = xoff ^ self.xoff_now
                for bit in range(changed.bit_length()):
                    if (changed >> bit) & 1:
                        self.xoff_edges.append((self.now, bit // XOFF_STRIDE, bit % XOFF_STRIDE,
                                                (xoff >> bit) & 1))
                self.xoff_now = xoff
            for partner in self.partners:
                partner.sees(self.now, xoff >> (partner.port * XOFF_STRIDE))
                for when, fr in partner.step(self.now):
                    self.arrive(fr, when)
            if frame is not None:
                if int(dut.s_rx_tready.value):
                    if index == 0:
                        first = self.now
                        lag = self.now - self.ideal_start[frame.fid]
                        self.worst_lag = max(self.worst_lag, lag)
                        if self.first_accept is None:
                            self.first_accept = self.now
                        self.last_accept = self.now
                    self.level[frame.port] -= min(128, frame.length - 128 * index)
                    index += 1
                    stretch = 0
                    if index == len(beats):
                        self.accepted[frame.fid] = (arrival, first, self.now)
                        self.frames_done += 1
                        for f in frame.funcs():
                            if f < b.functions:
                                self.done_host[b.host_of(f)] += 1
                        frame = None
                else:
                    self.wait_cycles += 1
                    stretch += 1
                    self.longest_wait = max(self.longest_wait, stretch)
            if frame is None:
                item = self._next()
                if item is not None:
                    arrival, frame = item
                    if self.optional is not None and self.optional(frame):
                        n = b.cells(frame.length)
                        copies = [Copy(frame.fid, f, frame.tclass, frame.port, frame.length, n)
                                  for f in frame.funcs()]
                        tb.frames[frame.fid] = (frame, copies)
                        tb.sb.offer(frame, copies, optional=True)
                    else:
                        p, c = frame.port, frame.tclass
                        charged = p < b.ports and c < b.classes
                        before = tb.model.port_hr[p][c] if charged else 0
                        copies = tb.model.admit(frame, now=tb.cycle)
                        if charged and before == 0 and tb.model.port_hr[p][c] > 0:
                            self.crossings.append((frame.fid, p, c, frame.length))
                        tb._sample(frame, copies)
                        tb.frames[frame.fid] = (frame, copies)
                        tb.sb.offer(frame, copies)
                    beats = self._beats(frame)
                    index = 0
            self.busy = frame is not None
            self.current = frame
            if frame is None:
                dut.s_rx_tvalid.value = 0
                continue
            data, keep, lastbeat = beats[index]
            dut.s_rx_tdata.value = data
            dut.s_rx_tkeep.value = keep
            dut.s_rx_tlast.value = lastbeat
            dut.s_rx_tuser.value = tb.sideband(frame)
            dut.s_rx_tvalid.value = 1

    @staticmethod
    def _beats(frame):
        out = []
        data = frame.data
        for k in range(0, len(data), 128):
            chunk = data[k:k + 128]
            out.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1,
                        int(k + 128 >= len(data))))
        return out


# HELD BUFFER
class HeldProbe:
    """Copies taken whole by the ingress less copies delivered, per host, averaged over
    windows of WINDOW cycles."""

    def __init__(self, tb, mac, window=512):
        self.tb = tb
        self.mac = mac
        self.window = window
        self.samples = []  # (cycle at the window end, [mean held per host])

    async def run(self):
        tb = self.tb
        hosts = tb.b.hosts
        sums = [0] * hosts
        count = 0
        while True:
            await RisingEdge(tb.dut.clk)
            count += 1
            for h in range(hosts):
                sums[h] += self.mac.done_host[h] - tb.sb.per_host[h]
            if count == self.window:
                self.samples.append((tb.cycle, [Fraction(s, count) for s in sums]))
                sums = [0] * hosts
                count = 0

    def at(self, cycle, span=None):
        """Mean held copies per host over the windows that end by CYCLE and within SPAN
        cycles of it, or over the last such window."""
        span = span or self.window
        picked = [held for when, held in self.samples if cycle - span < when <= cycle]
        if not picked:
            return None
        hosts = len(picked[0])
        return [sum(held[h] for held in picked) / len(picked) for h in range(hosts)]


# HELD BUFFER BY QUARTERS
def held_quarters(tb, fids, hosts):
    """Mean held copies per host over the third and over the last quarter of an offered run,
    the quarters cut at the arrivals of the frames FIDS. Needs the running HeldProbe."""
    arrivals = sorted(tb.wire_mac.accepted[fid][0] for fid in fids)
    count = len(arrivals)
    cuts = (arrivals[count // 2], arrivals[(3 * count) // 4], arrivals[-1])
    out = {}
    for h in hosts:
        means = []
        for low, high in zip(cuts, cuts[1:]):
            picked = [held[h] for when, held in tb.held.samples if low < when <= high]
            means.append(sum(picked) / len(picked) if picked else None)
        out[h] = tuple(means)
    return out


def levelling_problems(quarters):
    """The held copies level off when their mean over the last quarter is no higher than
    over the third quarter."""
    out = []
    for h, (third, last) in sorted(quarters.items()):
        if third is None or last is None:
            out.append(f"host {h}: no held-copy samples in a quarter of the run")
        elif last > third:
            out.append(f"host {h}: held copies averaged {float(third):.2f} over the third "
                       f"quarter and {float(last):.2f} over the last")
    return out
