"""Doorbell, cap and account rules of the transmit fetch path, from the specification."""

from collections import deque

MIN_FRAME = 60
MAX_FRAME = 9216
DB_ENTRIES = 4


def cells(length):
    return (length + 127) // 128


class TxConfig:
    def __init__(self, functions, classes, ports, tx_cells):
        self.functions = functions
        self.classes = classes
        self.ports = ports
        self.tx_cells = tx_cells
        self.port = [0] * functions
        self.quota = [0] * functions
        self.cap_shift = [0] * classes
        self.pc_cap = [[0] * classes for _ in range(ports)]

    def queue(self, func, tclass):
        return func * self.classes + tclass

    def class_cap(self, func, tclass):
        return self.quota[func] >> self.cap_shift[tclass]


class Accounts:
    """Cells reserved per function, queue, (port, class) and in the pool."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.func = [0] * cfg.functions
        self.queue = [0] * (cfg.functions * cfg.classes)
        self.pc = [[0] * cfg.classes for _ in range(cfg.ports)]
        self.pool = 0

    def move(self, func, tclass, port, n):
        self.func[func] += n
        self.queue[self.cfg.queue(func, tclass)] += n
        self.pc[port][tclass] += n
        self.pool += n
        assert min(self.func[func], self.queue[self.cfg.queue(func, tclass)],
                   self.pc[port][tclass], self.pool) >= 0, "account released below zero"

    def misfits(self, func, tclass, port, n):
        """Caps that a frame of n cells would cross, empty when it fits them all."""
        cfg = self.cfg
        out = []
        if self.func[func] + n > cfg.quota[func]:
            out.append(f"quota {self.func[func]}+{n}>{cfg.quota[func]}")
        q = cfg.queue(func, tclass)
        if self.queue[q] + n > cfg.class_cap(func, tclass):
            out.append(f"class cap {self.queue[q]}+{n}>{cfg.class_cap(func, tclass)}")
        if self.pc[port][tclass] + n > cfg.pc_cap[port][tclass]:
            out.append(f"(port, class) cap {self.pc[port][tclass]}+{n}>{cfg.pc_cap[port][tclass]}")
        if self.pool + n > cfg.tx_cells:
            out.append(f"pool {self.pool}+{n}>{cfg.tx_cells}")
        return out


class Doorbells:
    """Per-queue doorbell FIFOs and the outcome of each doorbell."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.fifo = [deque() for _ in range(cfg.functions * cfg.classes)]

    def classify(self, func, tclass, length, live):
        cfg = self.cfg
        if not MIN_FRAME <= length <= MAX_FRAME or tclass >= cfg.classes or func >= cfg.functions:
            return "bad"
        if not live:
            return "off"
        if len(self.fifo[cfg.queue(func, tclass)]) >= DB_ENTRIES:
            return "full"
        return "queued"

    def push(self, func, tclass, length, handle):
        self.fifo[self.cfg.queue(func, tclass)].append((length, handle))

    def pop(self, func, tclass):
        return self.fifo[self.cfg.queue(func, tclass)].popleft()

    def pending(self, func):
        c = self.cfg.classes
        return sum(len(self.fifo[func * c + k]) for k in range(c))
