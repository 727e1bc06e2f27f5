"""Register map of the interface specification, Registers section, and the APB access layer."""

from cocotb.triggers import RisingEdge

ID = 0x0000
ID_VALUE = 0x48554D54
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
REP_LIMIT = 0x0058
REP_CELLS = 0x005C
TX_TOKEN_PERIOD = 0x0060


def HOST_QUOTA(h):
    return 0x0030 + 4 * h


CNT_ADMIT = 0x0100
CNT_DROP_LOSSY = 0x0108
CNT_DROP_LOSSLESS = 0x0110
CNT_MARK = 0x0118
CNT_ERROR = 0x0120
CNT_WDOG_DROP = 0x0128
CNT_TX_ERROR = 0x0130
COUNTERS = {"admit": CNT_ADMIT, "drop_lossy": CNT_DROP_LOSSY,
            "drop_lossless": CNT_DROP_LOSSLESS, "mark": CNT_MARK, "error": CNT_ERROR}
# Watchdog and transmit counters, kept apart from the receive totals
WDOG_TX_COUNTERS = {"wdog_drop": CNT_WDOG_DROP, "tx_error": CNT_TX_ERROR}


def CLASS(c):
    return 0x0200 + 4 * c


def PC_HEADROOM(p, c):
    return 0x0400 + 0x40 * p + 8 * c


def PC_THRESH(p, c):
    return 0x0404 + 0x40 * p + 8 * c


STAT_INDEX = 0x0600
STAT_WINDOW = (0x0600, 0x07FF)  # byte addresses served by the statistics block


def STAT(k):
    return 0x0640 + 8 * k


def XOFF_TIME(p, c):
    return 0x0700 + 0x80 * p + 0x10 * c


def PAUSE_TIME(p, c):
    return 0x0708 + 0x80 * p + 0x10 * c


def FUNC(f):
    return 0x1000 + 4 * f


def TX_CLASS(c):
    return 0x0300 + 4 * c


def TX_PC_CAP(p, c):
    return 0x0480 + 0x20 * p + 4 * c


def TX_FUNC(f):
    return 0x2000 + 8 * f


def TX_RATE(f):
    return 0x2004 + 8 * f


STATUS_INIT_DONE = 1 << 0
STATUS_COMMIT_PENDING = 1 << 1
STATUS_COMMIT_DONE = 1 << 2
INT_COMMIT = 1 << 0
INT_DB_OVF = 1 << 2
INT_WDOG = 1 << 3
INT_FLR = 1 << 4
INT_WDOG_END = 1 << 5
INT_DESC_OVF = 1 << 8


def PCIE_OVF(h):
    return 1 << (12 + h)


def wdog_status(word):
    """(last queue to enter drop mode, queues in drop mode) of a WDOG_STATUS word."""
    return word & 0xFFF, (word >> 16) & 0xFFF


def func_word(cfg, f):
    return ((cfg.min[f] & 0xFFFF) | (cfg.weight[f] & 0xFF) << 16 | (cfg.alpha[f] & 0xF) << 24
            | int(bool(cfg.enable[f])) << 31)


def class_word(cfg, c):
    return ((cfg.ecn_thr[c] & 0xFFFF) | (cfg.class_weight[c] & 0xFF) << 16
            | int(bool(cfg.ecn_enable[c])) << 24 | int(bool(cfg.class_strict[c])) << 25)


def headroom_word(cfg, p, c):
    return (cfg.headroom[p][c] & 0xFFFF) | int(bool(cfg.lossless[p][c])) << 31


def reset_config(cfg):
    """Reset values of the register tables, into a model configuration."""
    b = cfg.build
    cfg.enable = [True] * b.functions
    cfg.weight = [1] * b.functions
    cfg.min = [0] * b.functions
    cfg.alpha = [6] * b.functions
    cfg.shared_size = b.rx_cells
    cfg.host_quota = [b.rx_cells] * b.hosts
    cfg.lossless = [[False] * b.classes for _ in range(b.ports)]
    cfg.headroom = [[b.default_headroom] * b.classes for _ in range(b.ports)]
    cfg.xoff_thr = [[0xFFFF] * b.classes for _ in range(b.ports)]
    cfg.xon_thr = [[0xFFFF] * b.classes for _ in range(b.ports)]
    cfg.ecn_enable = [False] * b.classes
    cfg.ecn_thr = [0xFFFF] * b.classes
    cfg.class_strict = [False] * b.classes
    cfg.class_weight = [1] * b.classes
    return cfg


class Regs:
    """Configuration and counters over APB. Every access is checked for PSLVERR by the
    APB host, which fails the test on an unexpected error."""

    def __init__(self, tb):
        self.tb = tb
        self.apb = tb.apb
        self.shadow = {}

    async def read(self, addr, error=False):
        data = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, addr, value, error=False, strb=-1):
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strb, error_expected=error)

    async def counter(self, addr):
        low = await self.read(addr)
        high = await self.read(addr + 4)
        return high << 32 | low

    async def counters(self):
        return {name: await self.counter(addr) for name, addr in COUNTERS.items()}

    async def commit(self, limit=4000):
        await self.write(COMMIT, 1)
        for _ in range(limit):
            status = await self.read(STATUS)
            if status & STATUS_COMMIT_DONE and not status & STATUS_COMMIT_PENDING:
                return
        raise AssertionError(f"commit not applied after {limit} status reads")

    async def apply(self, cfg, funcs=None, commit=True):
        """Write every field of CFG that differs from what was last written (reset values at
        first), then commit."""
        b = cfg.build
        want = {SHARED_SIZE: cfg.shared_size & 0xFFFF}
        for h in range(b.hosts):
            want[HOST_QUOTA(h)] = cfg.host_quota[h] & 0xFFFF
        for c in range(b.classes):
            want[CLASS(c)] = class_word(cfg, c)
        for p in range(b.ports):
            for c in range(b.classes):
                want[PC_HEADROOM(p, c)] = headroom_word(cfg, p, c)
                want[PC_THRESH(p, c)] = ((cfg.xoff_thr[p][c] & 0xFFFF)
                                         | (cfg.xon_thr[p][c] & 0xFFFF) << 16)
        for f in (range(b.functions) if funcs is None else funcs):
            want[FUNC(f)] = func_word(cfg, f)
        if not self.shadow:
            self.shadow = self._reset_words(b)
        for addr, value in want.items():
            if self.shadow.get(addr) != value:
                await self.write(addr, value)
                self.shadow[addr] = value
        if commit:
            await self.commit()

    def _reset_words(self, b):
        from model import RxConfig
        cfg = reset_config(RxConfig(b))
        words = {SHARED_SIZE: cfg.shared_size}
        for h in range(b.hosts):
            words[HOST_QUOTA(h)] = cfg.host_quota[h]
        for c in range(b.classes):
            words[CLASS(c)] = class_word(cfg, c)
        for p in range(b.ports):
            for c in range(b.classes):
                words[PC_HEADROOM(p, c)] = headroom_word(cfg, p, c)
                words[PC_THRESH(p, c)] = 0xFFFFFFFF
        for f in range(b.functions):
            words[FUNC(f)] = func_word(cfg, f)
        return words

    def forget(self):
        """After a reset the registers hold their reset values again."""
        self.shadow = {}


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


def wdog_link_mode(word, host):
    """Whether a WDOG_STATUS word shows host link HOST in drop mode."""
    return bool((word >> (28 + host)) & 1)
