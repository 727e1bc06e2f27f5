"""Register block testbench, checked against a model of the register map."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

# BUILD FIGURES
BUILDS = {
    "large": dict(hosts=4, ports=2, classes=8, functions=260, rx_cells=32768, tx_cells=8192,
                  rep_entries=1024),
    "small": dict(hosts=2, ports=1, classes=4, functions=34, rx_cells=4096, tx_cells=2048,
                  rep_entries=512),
}
MAX_FUNCS = 260
MAX_HOSTS = 4
MAX_PORTS = 2
MAX_CLASSES = 8
DEFAULT_HEADROOM = 416
COMMIT_ACKS = 8

# ADDRESS MAP
ID = 0x0000
VERSION = 0x0004
BUILD = 0x0008
STATUS = 0x0010
INT_STATUS = 0x0014
INT_ENABLE = 0x0018
COMMIT = 0x001C
SHARED_SIZE = 0x0020
WDOG_TICK = 0x0040
WDOG_LIMIT = 0x0044
WDOG_RECOVERY = 0x0048
WDOG_STATUS = 0x004C
FLR_CTRL = 0x0050
FLR_STATUS = 0x0054
REP_LIMIT = 0x0058
REP_CELLS = 0x005C
TX_TOKEN_PERIOD = 0x0060
CNT_BASE = 0x0100
COUNTERS = ["admit", "drop_lossy", "drop_lossless", "mark", "error", "wdog_drop", "tx_error"]


def host_quota(h):
    return 0x0030 + 4 * h


def class_reg(c):
    return 0x0200 + 4 * c


def pc_headroom(p, c):
    return 0x0400 + 0x40 * p + 8 * c


def pc_thresh(p, c):
    return 0x0404 + 0x40 * p + 8 * c


def func_reg(f):
    return 0x1000 + 4 * f


def tx_class(c):
    return 0x0300 + 4 * c


def tx_pc_cap(p, c):
    return 0x0480 + 0x20 * p + 4 * c


def tx_func(f):
    return 0x2000 + 8 * f


def tx_rate(f):
    return 0x2004 + 8 * f


def cnt_low(k):
    return CNT_BASE + 8 * k


STAT_INDEX = 0x0600
STAT_COUNTERS = ["rx_packets", "rx_bytes", "rx_lossy_drops", "rx_lossless_drops", "rx_wdog_drops",
                 "rx_marks", "tx_packets", "tx_bytes", "tx_drops", "rx_pause_time",
                 "tx_pause_time"]


def stat(k):
    return 0x0640 + 8 * k


def xoff_time(p, c):
    return 0x0700 + 0x80 * p + 0x10 * c


def pause_time(p, c):
    return 0x0708 + 0x80 * p + 0x10 * c


# Addresses that the specification lists but the current build leaves out, and
# holes in the map. All of them must fail.
NOT_BUILT = []
HOLES = [0x000C, 0x0024, 0x0028, 0x004C + 0x04, 0x0064, 0x0080, 0x00FC, 0x0138, 0x0220,
         0x0320, 0x04C0, 0x0500, 0x0800, 0x0F00, 0x3000, 0x8000, 0xFFFC]

INT_MASK = 0xF13D

# STATISTICS WINDOW
# The statistics unit is replaced by a responder whose answer depends only on the
# offset, so that the forwarding of every field can be checked.
STAT_FIRST = 0x0600
STAT_LAST = 0x07FF
STAT_WINDOW = [0x0600, 0x0640, 0x0644, 0x0680, 0x0700, 0x070C, 0x07FC, 0x0604, 0x07F0]


def in_window(addr):
    return STAT_FIRST <= (addr & 0xFFFC) <= STAT_LAST


def window_answer(offset, write):
    """(rdata, err) of the responder for an offset inside the window."""
    err = offset >= 0x180
    return (0 if write else 0x5A000000 | offset << 4 | 0x9), err

(EV_ADMIT, EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_MARK, EV_ERROR, EV_DELIVER,
 EV_DROP_WDOG) = range(7)


def event_word(kind, count=1, low=0):
    """rx_event_t with its copy count, kind and the fields below them."""
    return (count << 30) | (kind << 27) | low


class RegModel:
    """Shadow and active register copies, built from the register tables."""

    def __init__(self, build):
        self.b = build
        self.regs = {}  # addr -> [value, write mask, kind]
        self.reset()

    def reset(self):
        b = self.b
        r = {}
        r[SHARED_SIZE] = [b["rx_cells"], 0xFFFF, "shadow"]
        for h in range(b["hosts"]):
            r[host_quota(h)] = [b["rx_cells"], 0xFFFF, "shadow"]
        for c in range(b["classes"]):
            r[class_reg(c)] = [(1 << 16) | 0xFFFF, 0x03FFFFFF, "class"]
        for p in range(b["ports"]):
            for c in range(b["classes"]):
                r[pc_headroom(p, c)] = [DEFAULT_HEADROOM, 0x8000FFFF, "shadow"]
                r[pc_thresh(p, c)] = [0xFFFFFFFF, 0xFFFFFFFF, "shadow"]
        for f in range(b["functions"]):
            r[func_reg(f)] = [(1 << 31) | (6 << 24) | (1 << 16), 0x8FFFFFFF, "func"]
        r[WDOG_TICK] = [0x10000, 0xFFFFFF, "shadow"]
        r[WDOG_LIMIT] = [0, 0xFF, "shadow"]
        r[WDOG_RECOVERY] = [16, 0xFF, "shadow"]
        r[REP_LIMIT] = [(b["rep_entries"] // 2) << 16 | b["rep_entries"] // 4, 0xFFFFFFFF,
                        "shadow"]
        r[REP_CELLS] = [b["rx_cells"] // 8, 0xFFFF, "shadow"]
        r[TX_TOKEN_PERIOD] = [1024, 0xFFFF, "shadow"]
        for c in range(b["classes"]):
            r[tx_class(c)] = [1, 0x000F01FF, "tx_class"]
        cap = b["tx_cells"] // (b["ports"] * b["classes"])
        for p in range(b["ports"]):
            for c in range(b["classes"]):
                r[tx_pc_cap(p, c)] = [cap, 0xFFFF, "shadow"]
        for f in range(b["functions"]):
            r[tx_func(f)] = [(1 << 16) | 144, 0x01FFFFFF, "tx_func"]
            r[tx_rate(f)] = [0xFFFF0000, 0xFFFFFFFF, "shadow"]
        self.regs = r
        self.active = {a: v[0] for a, v in r.items()}
        self.int_status = 0
        self.int_enable = 0
        self.commit_req = 0
        self.commit_done = 0
        self.counts = [0] * len(COUNTERS)
        self.count_high = [0] * len(COUNTERS)
        self.wdog_status = 0
        self.flr_func = 0
        self.flr_active = set()  # driven by the testbench
        self.flr_done = set()
        self.flr_last = 0
        self.flr_starts = []

    def flr_status(self):
        f = self.flr_func
        return ((self.flr_last << 16) | (int(bool(self.flr_active)) << 2)
                | (int(f in self.flr_done) << 1) | int(f in self.flr_active))

    def build_word(self):
        b = self.b
        return (b["functions"] << 16) | (b["classes"] << 8) | (b["ports"] << 4) | b["hosts"]

    @staticmethod
    def merge(old, data, strb):
        mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                mask |= 0xFF << (8 * lane)
        return (old & ~mask) | (data & mask)

    def valid(self, kind, value):
        if kind == "func":
            return (value >> 16) & 0xFF != 0 and (value >> 24) & 0xF <= 9
        if kind == "class":
            return (value >> 16) & 0xFF != 0
        if kind == "tx_class":
            return value & 0xFF != 0
        if kind == "tx_func":
            return (value >> 16) & 0xFF != 0 and (value >> 24) & 1 < self.b["ports"]
        return True

    def read(self, addr, init_done=1):
        """(data, error) of a read, with its side effects."""
        addr &= 0xFFFC
        if in_window(addr):
            data, err = window_answer(addr - STAT_FIRST, False)
            return (0 if err else data), err
        if addr in self.regs:
            return self.regs[addr][0], False
        fixed = {ID: 0x48554D54, VERSION: 0x00010000, BUILD: self.build_word()}
        if addr in fixed:
            return fixed[addr], False
        if addr == STATUS:
            return self.status(init_done), False
        if addr == INT_STATUS:
            return self.int_status, False
        if addr == INT_ENABLE:
            return self.int_enable, False
        if addr == COMMIT:
            return self.commit_req, False
        if addr == WDOG_STATUS:
            return self.wdog_status, False
        if addr == FLR_CTRL:
            return self.flr_func, False
        if addr == FLR_STATUS:
            return self.flr_status(), False
        if CNT_BASE <= addr < CNT_BASE + 8 * len(COUNTERS):
            k = (addr - CNT_BASE) // 8
            if addr & 4:
                return self.count_high[k], False
            self.count_high[k] = self.counts[k] >> 32
            return self.counts[k] & 0xFFFFFFFF, False
        return 0, True

    def write(self, addr, data, strb):
        """Error flag of a write, with its effect."""
        addr &= 0xFFFC
        if in_window(addr):
            return window_answer(addr - STAT_FIRST, True)[1]
        if addr in self.regs:
            old, mask, kind = self.regs[addr]
            new = self.merge(old, data, strb) & mask
            if not self.valid(kind, new):
                return True
            self.regs[addr][0] = new
            return False
        if addr == INT_STATUS:
            self.int_status &= ~self.merge(0, data, strb & 0x3)
            return False
        if addr == INT_ENABLE:
            self.int_enable = self.merge(self.int_enable, data, strb & 0x3) & INT_MASK
            return False
        if addr == COMMIT:
            if strb & 1 and data & 1 and not self.commit_req:
                self.commit_req = 1
                self.commit_done = 0
            return False
        if addr == FLR_CTRL:
            func = self.merge(self.flr_func, data, strb & 0x3) & 0x1FF
            start = bool(strb & 0x8 and data >> 31 & 1)
            if func >= self.b["functions"] or (start and func in self.flr_active):
                return True
            self.flr_func = func
            if start:
                self.flr_starts.append(func)
                self.flr_done.discard(func)
            return False
        return True

    def commit(self):
        self.active = {a: v[0] for a, v in self.regs.items()}
        self.commit_req = 0
        self.commit_done = 1
        self.int_status |= 1

    def status(self, init_done):
        ovf = self.int_status & 0xF100
        return ovf | (self.commit_done << 2) | (self.commit_req << 1) | init_done

    def addresses(self):
        return sorted(self.regs)


# CFG RECORD LAYOUT
# Field order and widths of the packed active configuration record, most
# significant field first.
CFG_FIELDS = [
    ("func_enable", MAX_FUNCS, 1),
    ("func_weight", MAX_FUNCS, 8),
    ("func_min", MAX_FUNCS, 16),
    ("func_alpha", MAX_FUNCS, 4),
    ("shared_size", 1, 16),
    ("host_quota", MAX_HOSTS, 16),
    ("lossless", MAX_PORTS * MAX_CLASSES, 1),
    ("headroom", MAX_PORTS * MAX_CLASSES, 16),
    ("xoff_thr", MAX_PORTS * MAX_CLASSES, 16),
    ("xon_thr", MAX_PORTS * MAX_CLASSES, 16),
    ("ecn_enable", MAX_CLASSES, 1),
    ("ecn_thr", MAX_CLASSES, 16),
    ("class_strict", MAX_CLASSES, 1),
    ("class_weight", MAX_CLASSES, 8),
    ("wdog_tick", 1, 24),
    ("wdog_limit", 1, 8),
    ("wdog_recovery", 1, 8),
    ("rep_lossy", 1, 16),
    ("rep_xoff", 1, 16),
    ("rep_cells", 1, 16),
]

TX_FIELDS = [
    ("func_port", MAX_FUNCS, 1),
    ("func_weight", MAX_FUNCS, 8),
    ("func_quota", MAX_FUNCS, 16),
    ("func_rate", MAX_FUNCS, 16),
    ("func_burst", MAX_FUNCS, 16),
    ("class_weight", MAX_CLASSES, 8),
    ("class_strict", MAX_CLASSES, 1),
    ("cap_shift", MAX_CLASSES, 4),
    ("pc_cap", MAX_PORTS * MAX_CLASSES, 16),
    ("token_period", 1, 16),
]


def decode_cfg(value, layout=None):
    layout = CFG_FIELDS if layout is None else layout
    fields = {}
    pos = sum(n * w for _, n, w in layout)
    for name, n, w in layout:
        pos -= n * w
        chunk = value >> pos
        fields[name] = [(chunk >> (i * w)) & ((1 << w) - 1) for i in range(n)]
    return fields


def cfg_as_registers(fields, tx, build):
    """Active records rearranged into register words of the build."""
    regs = {SHARED_SIZE: fields["shared_size"][0]}
    regs[WDOG_TICK] = fields["wdog_tick"][0]
    regs[WDOG_LIMIT] = fields["wdog_limit"][0]
    regs[WDOG_RECOVERY] = fields["wdog_recovery"][0]
    regs[REP_LIMIT] = fields["rep_lossy"][0] | fields["rep_xoff"][0] << 16
    regs[REP_CELLS] = fields["rep_cells"][0]
    regs[TX_TOKEN_PERIOD] = tx["token_period"][0]
    for c in range(build["classes"]):
        regs[tx_class(c)] = (tx["class_weight"][c] | tx["class_strict"][c] << 8
                             | tx["cap_shift"][c] << 16)
    for p in range(build["ports"]):
        for c in range(build["classes"]):
            regs[tx_pc_cap(p, c)] = tx["pc_cap"][p * MAX_CLASSES + c]
    for f in range(build["functions"]):
        regs[tx_func(f)] = (tx["func_quota"][f] | tx["func_weight"][f] << 16
                            | tx["func_port"][f] << 24)
        regs[tx_rate(f)] = tx["func_rate"][f] | tx["func_burst"][f] << 16
    for h in range(build["hosts"]):
        regs[host_quota(h)] = fields["host_quota"][h]
    for c in range(build["classes"]):
        regs[class_reg(c)] = (fields["ecn_thr"][c] | fields["class_weight"][c] << 16
                              | fields["ecn_enable"][c] << 24
                              | fields["class_strict"][c] << 25)
    for p in range(build["ports"]):
        for c in range(build["classes"]):
            i = p * MAX_CLASSES + c
            regs[pc_headroom(p, c)] = fields["headroom"][i] | fields["lossless"][i] << 31
            regs[pc_thresh(p, c)] = fields["xoff_thr"][i] | fields["xon_thr"][i] << 16
    for f in range(build["functions"]):
        regs[func_reg(f)] = (fields["func_min"][f] | fields["func_weight"][f] << 16
                             | fields["func_alpha"][f] << 24
                             | fields["func_enable"][f] << 31)
    return regs


def default_tail(fields, build):
    """Entries beyond the build keep their reset values."""
    for f in range(build["functions"], MAX_FUNCS):
        assert fields["func_enable"][f] == 1 and fields["func_weight"][f] == 1
        assert fields["func_min"][f] == 0 and fields["func_alpha"][f] == 6
    for c in range(build["classes"], MAX_CLASSES):
        assert fields["class_weight"][c] == 1 and fields["ecn_thr"][c] == 0xFFFF


def default_tx_tail(tx, build):
    for f in range(build["functions"], MAX_FUNCS):
        assert tx["func_weight"][f] == 1 and tx["func_quota"][f] == 144
        assert tx["func_port"][f] == 0 and tx["func_burst"][f] == 0xFFFF
    for c in range(build["classes"], MAX_CLASSES):
        assert tx["class_weight"][c] == 1


# TESTBENCH
class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.build = BUILDS[os.environ.get("HUM_BUILD", "large")]
        self.model = RegModel(self.build)
        self.core = dut.u_csr if os.environ.get("HUM_BUILD") == "small" else dut
        self.waits = []
        self.protocol_errors = []
        self.init_done = 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.commit_ack.value = (1 << COMMIT_ACKS) - 1
        dut.rx_ev_valid.value = 0
        dut.rx_ev.value = 0
        dut.err_valid.value = 0
        dut.tx_err_valid.value = 0
        dut.db_ovf.value = 0
        dut.wdog_enter.value = 0
        dut.wdog_end.value = 0
        dut.wdog_last_qid.value = 0
        dut.wdog_drop_count.value = 0
        dut.wdog_link_drop.value = 0
        dut.init_done.value = self.init_done
        dut.credit_ovf.value = 0
        dut.stat_rsp_valid.value = 0
        dut.stat_rsp.value = 0
        dut.flr_active.value = 0
        dut.flr_done_valid.value = 0
        dut.flr_done_func.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.stat_responder())

    async def stat_responder(self):
        """Answer window requests after zero to three cycles, checking what was forwarded."""
        dut = self.dut
        rng = random.Random(17)
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value) or not int(dut.stat_req_valid.value):
                continue
            req = int(dut.stat_req.value)
            paddr = int(dut.paddr.value)
            write = bool(int(dut.pwrite.value))
            assert in_window(paddr), f"request forwarded for 0x{paddr:04x}"
            assert (req >> 36) & 0x1FF == paddr & 0x1FF
            assert bool(req >> 45 & 1) == write
            if write:
                assert (req >> 4) & 0xFFFFFFFF == int(dut.pwdata.value)
                assert req & 0xF == int(dut.pstrb.value)
            for _ in range(rng.randrange(4)):
                await RisingEdge(dut.clk)
                await ReadOnly()
                assert int(dut.stat_req_valid.value) and int(dut.stat_req.value) == req
                assert not int(dut.pready.value)
            await FallingEdge(dut.clk)
            data, err = window_answer(paddr & 0x1FC, write)
            dut.stat_rsp.value = data << 1 | int(err)
            dut.stat_rsp_valid.value = 1
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.stat_rsp_valid.value = 0
            dut.stat_rsp.value = 0

    async def monitor(self):
        """Record the wait states of every access and check pready placement."""
        dut = self.dut
        cycles = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                cycles = 0
                continue
            in_access = int(dut.psel.value) and int(dut.penable.value)
            ready = int(dut.pready.value)
            if ready and not in_access:
                self.protocol_errors.append("pready outside an access phase")
            if in_access:
                cycles += 1
                if ready:
                    # Window accesses wait for the statistics unit.
                    if not in_window(int(dut.paddr.value)):
                        self.waits.append(cycles - 1)
                    cycles = 0
            else:
                cycles = 0

    def check_protocol(self):
        assert not self.protocol_errors, self.protocol_errors[:3]
        assert self.waits, "no access was seen"
        assert set(self.waits) == {1}, f"wait states seen: {sorted(set(self.waits))}"

    async def access(self, addr, write, data=0, strb=0xF):
        """One APB4 transfer driven cycle by cycle. Returns (rdata, error)."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        dut.pprot.value = random.randrange(8)
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        while True:
            await ReadOnly()
            if int(dut.pready.value):
                rdata = int(dut.prdata.value)
                error = bool(int(dut.pslverr.value))
                break
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return rdata, error

    async def check_read(self, addr):
        rdata, error = await self.access(addr, False)
        exp, exp_error = self.model.read(addr, self.init_done)
        assert error == exp_error, f"read 0x{addr:04x}: pslverr {error}, expected {exp_error}"
        assert rdata == exp, f"read 0x{addr:04x}: 0x{rdata:08x}, expected 0x{exp:08x}"
        return rdata

    async def check_write(self, addr, data, strb=0xF):
        _, error = await self.access(addr, True, data, strb)
        exp_error = self.model.write(addr, data, strb)
        assert error == exp_error, (
            f"write 0x{addr:04x} <= 0x{data:08x}/{strb:x}: pslverr {error}, "
            f"expected {exp_error}")

    def compare_active(self):
        """Compare the active record with the model. Call in a read-only phase."""
        fields = decode_cfg(int(self.dut.cfg.value))
        tx = decode_cfg(int(self.dut.tx_cfg.value), TX_FIELDS)
        got = cfg_as_registers(fields, tx, self.build)
        for addr, exp in self.model.active.items():
            assert got[addr] == exp, f"active 0x{addr:04x}: 0x{got[addr]:08x}, expected 0x{exp:08x}"
        default_tail(fields, self.build)
        default_tx_tail(tx, self.build)
        shadow = cfg_as_registers(decode_cfg(int(self.dut.cfg_shadow.value)),
                                  decode_cfg(int(self.dut.tx_cfg_shadow.value), TX_FIELDS),
                                  self.build)
        for addr, (exp, _, _) in self.model.regs.items():
            assert shadow[addr] == exp, (
                f"shadow 0x{addr:04x}: 0x{shadow[addr]:08x}, expected 0x{exp:08x}")

    async def check_active(self):
        await ReadOnly()
        self.compare_active()
        await RisingEdge(self.dut.clk)

    async def check_all_registers(self):
        for addr in [ID, VERSION, BUILD, STATUS, INT_STATUS, INT_ENABLE, COMMIT, WDOG_STATUS]:
            await self.check_read(addr)
        for addr in self.model.addresses():
            await self.check_read(addr)

    async def commit(self):
        """Request a commit with every consumer ready and check its pulse."""
        dut = self.dut
        await self.check_write(COMMIT, 1)
        await ReadOnly()
        assert int(dut.cfg_commit.value) == 1, "cfg_commit did not pulse"
        assert int(dut.commit_req.value) == 0
        self.model.commit()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.cfg_commit.value) == 0, "cfg_commit longer than one cycle"
        await RisingEdge(dut.clk)


def random_value(rng):
    return rng.choice([0, 0xFFFFFFFF, rng.getrandbits(32), rng.getrandbits(8) << 16,
                       rng.getrandbits(32) & 0x0FFFFFFF, (rng.randrange(16) << 24) | 0x10000])


@cocotb.test()
async def test_reset_values(dut):
    """Identification, build word and every reset value, in shadow and active copies."""
    tb = Tb(dut)
    await tb.start()
    await tb.check_all_registers()
    await tb.check_active()
    assert int(dut.commit_req.value) == 0 and int(dut.irq.value) == 0
    tb.check_protocol()


@cocotb.test()
async def test_errors(dut):
    """PSLVERR on holes, registers not built, read-only writes and bad values."""
    tb = Tb(dut)
    await tb.start()
    b = tb.build
    undefined = NOT_BUILT + HOLES + [func_reg(b["functions"]), func_reg(MAX_FUNCS),
                                     class_reg(b["classes"]), host_quota(b["hosts"]),
                                     cnt_low(len(COUNTERS))]
    if b["ports"] < MAX_PORTS:
        undefined.append(pc_headroom(b["ports"], 0))
    if b["classes"] < MAX_CLASSES:
        undefined += [pc_thresh(0, b["classes"]), class_reg(MAX_CLASSES - 1)]
    for addr in undefined:
        await tb.check_read(addr)
        await tb.check_write(addr, 0xFFFFFFFF)
    for addr in STAT_WINDOW:
        await tb.check_read(addr)
        await tb.check_write(addr, 0x12345678, strb=0x5)
    if b["classes"] < MAX_CLASSES:
        undefined += [tx_class(b["classes"]), tx_pc_cap(0, b["classes"])]
    if b["ports"] < MAX_PORTS:
        undefined.append(tx_pc_cap(b["ports"], 0))
    undefined += [tx_func(b["functions"]), tx_rate(b["functions"]), tx_func(511)]
    for addr in [ID, VERSION, BUILD, STATUS, WDOG_STATUS, FLR_STATUS, cnt_low(0),
                 cnt_low(2) + 4, cnt_low(6)]:
        await tb.check_write(addr, 0x12345678)
        await tb.check_write(addr, 0, strb=0)

    # Bad values leave the register as it was.
    f = b["functions"] - 1
    await tb.check_write(func_reg(f), 0x8600_0000 | 40, strb=0xF)
    await tb.check_write(func_reg(f), 0x0A00_0000, strb=0x8)
    await tb.check_write(func_reg(f), 0x0000_0000, strb=0x4)
    await tb.check_write(func_reg(f), 0x0009_0000 | (15 << 24), strb=0xC)
    await tb.check_write(func_reg(f), 0x0009_0000, strb=0x4)
    await tb.check_write(class_reg(0), 0x0000_0000, strb=0x4)
    await tb.check_write(class_reg(0), 0x0100_0000, strb=0x8)
    await tb.check_write(tx_class(1), 0x000F_0100, strb=0x1)
    await tb.check_write(tx_class(1), 0x000F_0100, strb=0x6)
    await tb.check_write(tx_func(f), 0x0100_0000 | 300, strb=0xF)
    await tb.check_write(tx_func(f), 0x0105_0000, strb=0xC)
    await tb.check_write(tx_func(f), 0x0000_0000, strb=0x4)
    await tb.check_write(WDOG_TICK, 0xAB12_3456, strb=0xF)
    await tb.check_write(REP_LIMIT, 0x1234_5678, strb=0x9)
    # Unaligned addresses select the same word.
    await tb.check_write(func_reg(1) | 3, 0x0000_1234, strb=0x3)
    await tb.check_read(func_reg(1) | 2)
    await tb.check_all_registers()
    tb.check_protocol()


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes with random strobes through cocotbext-apb."""
    tb = Tb(dut)
    await tb.start()
    apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
    apb.return_int = True
    rng = random.Random(11)
    addrs = (tb.model.addresses() + [INT_ENABLE, ID, STATUS, WDOG_STATUS] + NOT_BUILT + HOLES
             + STAT_WINDOW)
    for _ in range(1500):
        addr = rng.choice(addrs)
        if rng.random() < 0.5:
            data = random_value(rng)
            strb = rng.choice([0xF, 0xF, rng.randrange(16)])
            exp_error = tb.model.write(addr, data, strb)
            await apb.write(addr, data, strb=strb, error_expected=exp_error)
        else:
            exp, exp_error = tb.model.read(addr)
            got = await apb.read(addr, error_expected=exp_error)
            assert got == exp, f"read 0x{addr:04x}: 0x{got:08x}, expected 0x{exp:08x}"
    # The driver reports idle before it releases the bus at the next edge.
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await tb.check_all_registers()
    await tb.check_active()
    tb.check_protocol()


@cocotb.test()
async def test_shadow_commit(dut):
    """Writes stay in the shadow until every consumer acknowledges a commit."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(5)
    b = tb.build
    await tb.check_write(INT_ENABLE, 1)
    for _ in range(200):
        addr = rng.choice(tb.model.addresses())
        await tb.check_write(addr, random_value(rng), rng.choice([0xF, rng.randrange(16)]))
    await tb.check_active()

    # Hold one consumer back.
    for held in range(COMMIT_ACKS):
        dut.commit_ack.value = ((1 << COMMIT_ACKS) - 1) & ~(1 << held)
        await tb.check_write(COMMIT, 1)
        await tb.check_read(STATUS)
        await tb.check_read(COMMIT)
        for _ in range(5):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.commit_req.value) == 1
            assert int(dut.cfg_commit.value) == 0
        await RisingEdge(dut.clk)
        await tb.check_active()
        await tb.check_write(func_reg(rng.randrange(b["functions"])), random_value(rng))

        await RisingEdge(dut.clk)
        dut.commit_ack.value = (1 << COMMIT_ACKS) - 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.cfg_commit.value) == 1 and int(dut.commit_req.value) == 0
        tb.model.commit()
        tb.compare_active()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.cfg_commit.value) == 0
        await RisingEdge(dut.clk)
        await tb.check_read(STATUS)
        await tb.check_read(INT_STATUS)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.irq.value) == 1
        await RisingEdge(dut.clk)
        await tb.check_write(INT_STATUS, 1)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.irq.value) == 0
        await RisingEdge(dut.clk)
        await tb.check_read(INT_STATUS)

    # A shadow write that completes at the edge of the copy misses it.
    dut.commit_ack.value = 0
    await tb.check_write(COMMIT, 1)
    addr = func_reg(0)
    value = (1 << 31) | (3 << 24) | (77 << 16) | 1234
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = addr
    dut.pwrite.value = 1
    dut.pwdata.value = value
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.commit_ack.value = (1 << COMMIT_ACKS) - 1
    tb.model.commit()
    assert not tb.model.write(addr, value, 0xF)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0
    assert int(dut.cfg_commit.value) == 1
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await tb.check_active()
    await tb.check_read(addr)
    await tb.commit()
    await tb.check_active()

    # A second request while one is pending changes nothing.
    dut.commit_ack.value = 0
    await tb.check_write(COMMIT, 1)
    await tb.check_write(COMMIT, 1)
    await tb.check_read(STATUS)
    dut.commit_ack.value = (1 << COMMIT_ACKS) - 1
    await RisingEdge(dut.clk)
    tb.model.commit()
    await RisingEdge(dut.clk)
    await tb.check_read(STATUS)
    await tb.check_active()
    tb.check_protocol()


@cocotb.test()
async def test_interrupts(dut):
    """Sticky overflow flags, write-1-to-clear and an event meeting a clear."""
    tb = Tb(dut)
    await tb.start()
    m = tb.model
    for bit in range(MAX_HOSTS + 1):
        dut.credit_ovf.value = 1 << bit
        await RisingEdge(dut.clk)
        dut.credit_ovf.value = 0
        m.int_status |= (1 << 8) if bit == 0 else (1 << (12 + bit - 1))
        await RisingEdge(dut.clk)
        await tb.check_read(INT_STATUS)
        await tb.check_read(STATUS)
        await ReadOnly()
        assert int(dut.irq.value) == 0
        await RisingEdge(dut.clk)
    for signal, bit in [(dut.db_ovf, 2), (dut.wdog_enter, 3), (dut.wdog_end, 5)]:
        signal.value = 1
        await RisingEdge(dut.clk)
        signal.value = 0
        m.int_status |= 1 << bit
        await tb.check_read(INT_STATUS)
    await tb.check_write(INT_ENABLE, 0xFFFFFFFF)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await RisingEdge(dut.clk)
    await tb.check_read(INT_ENABLE)

    # Clear everything except the descriptor flag, whose event lands in the
    # same cycle as the clear.
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = INT_STATUS
    dut.pwrite.value = 1
    dut.pwdata.value = 0xFFFFFFFF
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.credit_ovf.value = 1
    await RisingEdge(dut.clk)
    dut.credit_ovf.value = 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    m.int_status = 1 << 8
    await tb.check_read(INT_STATUS)
    await tb.check_write(INT_STATUS, 0x100, strb=0x2)
    await tb.check_read(INT_STATUS)
    await tb.check_read(STATUS)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0
    await RisingEdge(dut.clk)
    tb.check_protocol()


async def drive_events(dut, model, cycles, rng, start_counts=None):
    for _ in range(cycles):
        valid = rng.random() < 0.7
        kind = rng.randrange(8)
        count = rng.choice([1, 1, 2, rng.randrange(512)])
        err = rng.random() < 0.3
        tx_err = rng.randrange(4)
        dut.rx_ev_valid.value = int(valid)
        dut.rx_ev.value = event_word(kind, count, rng.getrandbits(27))
        dut.err_valid.value = int(err)
        dut.tx_err_valid.value = tx_err
        if valid:
            if kind in (EV_ADMIT, EV_MARK):
                model.counts[0] += count
            if kind in (EV_DROP_LOSSY, EV_DROP_WDOG):
                model.counts[1] += count
            if kind == EV_DROP_LOSSLESS:
                model.counts[2] += count
            if kind == EV_MARK:
                model.counts[3] += count
            if kind == EV_DROP_WDOG:
                model.counts[5] += count
        if err:
            model.counts[4] += 1
        model.counts[6] += bin(tx_err).count("1")
        await RisingEdge(dut.clk)
    dut.rx_ev_valid.value = 0
    dut.err_valid.value = 0
    dut.tx_err_valid.value = 0
    for k in range(len(COUNTERS)):
        model.counts[k] &= (1 << 64) - 1


@cocotb.test()
async def test_counters(dut):
    """Event counts, the latched high word and the carry into it."""
    tb = Tb(dut)
    await tb.start()
    m = tb.model
    rng = random.Random(3)
    await drive_events(dut, m, 2000, rng)
    for k in range(len(COUNTERS)):
        await tb.check_read(cnt_low(k))
        await tb.check_read(cnt_low(k) + 4)
        await tb.check_write(cnt_low(k), 0)

    # Start each counter just below a carry into the high word, and near the
    # 64-bit wrap for the last one.
    await RisingEdge(dut.clk)
    for k in range(len(COUNTERS)):
        start = (0xFFFFFFFF_FFFFFFC0 if k == len(COUNTERS) - 1
                 else ((k + 1) << 32) | 0xFFFFFFC0)
        tb.core.u_events.count_q[k].value = start
        m.counts[k] = start
    await drive_events(dut, m, 300, rng)
    await RisingEdge(dut.clk)
    for k in range(len(COUNTERS)):
        await tb.check_read(cnt_low(k))
        await tb.check_read(cnt_low(k) + 4)

    # The high word stays latched while the count moves on, and an event in the
    # first access cycle of a low word read is not in the value read.
    await tb.check_read(cnt_low(0))
    tb.core.u_events.count_q[0].value = 0x00000005_FFFFFFFF
    m.counts[0] = 0x00000005_FFFFFFFF
    await RisingEdge(dut.clk)
    dut.rx_ev_valid.value = 1
    dut.rx_ev.value = event_word(EV_ADMIT)
    await RisingEdge(dut.clk)
    dut.rx_ev_valid.value = 0
    m.counts[0] += 1
    await tb.check_read(cnt_low(0) + 4)
    dut.rx_ev_valid.value = 1
    m.counts[0] += 1  # event in the setup cycle
    exp_low = m.counts[0] & 0xFFFFFFFF
    m.count_high[0] = m.counts[0] >> 32
    rdata, error = await tb.access(cnt_low(0), False)
    dut.rx_ev_valid.value = 0
    m.counts[0] += 2  # events in the two access cycles
    assert not error
    assert rdata == exp_low, f"low word 0x{rdata:08x}, expected 0x{exp_low:08x}"
    await tb.check_read(cnt_low(0) + 4)
    await RisingEdge(dut.clk)
    await tb.check_read(cnt_low(0))
    await tb.check_read(cnt_low(0) + 4)
    tb.check_protocol()


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic restores every default, and the first cycle after it works."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(9)
    for _ in range(60):
        addr = rng.choice(tb.model.addresses())
        await tb.check_write(addr, random_value(rng))
    await tb.check_write(INT_ENABLE, 0xFFFF)
    dut.commit_ack.value = 0
    await tb.check_write(COMMIT, 1)
    dut.commit_ack.value = (1 << COMMIT_ACKS) - 1
    await RisingEdge(dut.clk)
    tb.model.commit()
    await drive_events(dut, tb.model, 50, rng)

    # Reset in the first access cycle of a write, with events still arriving.
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = func_reg(2)
    dut.pwrite.value = 1
    dut.pwdata.value = 0x81050000
    dut.pstrb.value = 0xF
    dut.rx_ev_valid.value = 1
    dut.err_valid.value = 1
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.pready.value) == 0
    assert int(dut.cfg_commit.value) == 0 and int(dut.commit_req.value) == 0
    assert int(dut.irq.value) == 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready high during reset"
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rx_ev_valid.value = 0
    dut.err_valid.value = 0
    tb.model.reset()
    await RisingEdge(dut.clk)

    # The first cycle after reset is the setup cycle of a write.
    dut.rst_n.value = 1
    await tb.check_write(func_reg(1), 0x8107_0003)
    await tb.check_read(func_reg(1))
    await tb.check_read(func_reg(2))
    await tb.check_all_registers()
    for k in range(len(COUNTERS)):
        await tb.check_read(cnt_low(k))
    await tb.check_active()
    tb.check_protocol()


@cocotb.test()
async def test_init_done(dut):
    """STATUS follows the initialization sweep, and APB does not wait for it."""
    tb = Tb(dut)
    tb.init_done = 0
    await tb.start()
    await tb.check_read(STATUS)
    await tb.check_write(func_reg(0), 0x8001_0010)
    await tb.check_read(func_reg(0))
    dut.init_done.value = 1
    tb.init_done = 1
    await RisingEdge(dut.clk)
    await tb.check_read(STATUS)
    tb.check_protocol()


@cocotb.test()
async def test_wdog_status(dut):
    """WDOG_STATUS shows the watchdog's last queue, drop-mode count and host links in drop
    mode as they stand."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(13)
    queues = 2080 if tb.build["functions"] == MAX_FUNCS else 136
    for _ in range(20):
        last = rng.randrange(queues)
        count = rng.randrange(queues + 1)
        links = rng.getrandbits(tb.build["hosts"])
        dut.wdog_last_qid.value = last
        dut.wdog_drop_count.value = count
        dut.wdog_link_drop.value = links
        tb.model.wdog_status = links << 28 | count << 16 | last
        await tb.check_read(WDOG_STATUS)
    await tb.check_write(WDOG_STATUS, 0)
    tb.check_protocol()


async def watch_flr_starts(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst_n.value) and int(dut.flr_start_valid.value):
            seen.append(int(dut.flr_start_func.value))


@cocotb.test()
async def test_flr_registers(dut):
    """FLR_CTRL starts, refusals, FLR_STATUS per function, LAST and INT_STATUS.FLR."""
    tb = Tb(dut)
    await tb.start()
    m = tb.model
    nf = tb.build["functions"]
    seen = []
    cocotb.start_soon(watch_flr_starts(dut, seen))

    async def set_active():
        dut.flr_active.value = sum(1 << f for f in m.flr_active)
        await RisingEdge(dut.clk)

    async def done(func):
        m.flr_active.discard(func)
        dut.flr_active.value = sum(1 << f for f in m.flr_active)
        dut.flr_done_valid.value = 1
        dut.flr_done_func.value = func
        await RisingEdge(dut.clk)
        dut.flr_done_valid.value = 0
        m.flr_done.add(func)
        m.flr_last = func
        m.int_status |= 1 << 4

    await tb.check_read(FLR_CTRL)
    await tb.check_read(FLR_STATUS)

    # Start two functions, one of them with the function byte left as it was
    first, second = 5, nf - 1
    await tb.check_write(FLR_CTRL, (1 << 31) | first)
    m.flr_active.add(first)
    await set_active()
    await tb.check_write(FLR_CTRL, second, strb=0x3)
    await tb.check_write(FLR_CTRL, 1 << 31, strb=0x8)
    m.flr_active.add(second)
    await set_active()
    await tb.check_read(FLR_STATUS)

    # Refusals: a function in FLR, and numbers that name no function
    await tb.check_write(FLR_CTRL, (1 << 31) | first)
    await tb.check_write(FLR_CTRL, (1 << 31) | nf)
    await tb.check_write(FLR_CTRL, 0x1FF)
    await tb.check_write(FLR_CTRL, 0x100, strb=0x2)
    await tb.check_read(FLR_CTRL)
    await tb.check_write(FLR_STATUS, 0xFFFFFFFF)

    # Completion of the first: DONE for it, LAST and the interrupt
    await done(first)
    await tb.check_read(FLR_STATUS)
    await tb.check_write(FLR_CTRL, first)
    await tb.check_read(FLR_STATUS)
    await tb.check_read(INT_STATUS)
    await tb.check_write(INT_ENABLE, 1 << 4)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1, "FLR completion raised no interrupt"
    await RisingEdge(dut.clk)

    # A new start clears DONE, and the other function still shows BUSY
    await tb.check_write(FLR_CTRL, (1 << 31) | first)
    m.flr_active.add(first)
    await set_active()
    await tb.check_read(FLR_STATUS)
    await tb.check_write(FLR_CTRL, second)
    await tb.check_read(FLR_STATUS)
    await done(second)
    await done(first)
    await tb.check_read(FLR_STATUS)
    await tb.check_write(INT_STATUS, 1 << 4)
    await tb.check_read(INT_STATUS)

    await RisingEdge(dut.clk)
    assert seen == m.flr_starts, f"start pulses {seen}, expected {m.flr_starts}"
    tb.check_protocol()
