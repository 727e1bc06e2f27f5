"""Reference model of the cell buffer as seen at its ports."""


class CellBufferModel:
    """Cells, reservations, chain links and copy counts.

    A cell freed by a read handshake in cycle t is released in t + 2 and can be
    claimed from t + 3. Cells handed to the reclaim walker are released at a time
    the ports do not show, so they are kept apart until the backlog is empty.
    """

    READ_RELEASE = 3

    def __init__(self, cells, banks):
        self.cells = cells
        self.banks = banks
        self.free = set(range(cells))
        self.reclaiming = set()
        self.reserved = 0
        self.data = {}
        self.link = {}
        self.prev = None
        self.copy_done = {}
        self.pending = []  # (cycle the cell can be claimed, cell)
        self.errors = []

    def bank(self, cell):
        return cell % self.banks

    def error(self, text):
        self.errors.append(text)

    def tick(self, cycle):
        keep = []
        for due, cell in self.pending:
            if due <= cycle:
                self.free.add(cell)
            else:
                keep.append((due, cell))
        self.pending = keep

    def reserve(self, cells):
        # Reclaimed cells may already be back, so the bound includes them.
        room = len(self.free) + len(self.reclaiming) - self.reserved
        if cells > room:
            self.error(f"reserved {cells} with at most {room} available")
        self.reserved += cells

    def unreserve(self, cells):
        if cells > self.reserved:
            self.error(f"returned {cells} of {self.reserved} reserved")
        self.reserved -= cells

    def write(self, cell, data, sop):
        if cell in self.free:
            self.free.remove(cell)
        elif cell in self.reclaiming:
            self.reclaiming.remove(cell)
        else:
            self.error(f"write to cell {cell}, which is not free")
        if self.reserved == 0:
            self.error("write without a reservation")
        self.reserved -= 1
        self.data[cell] = data
        self.link.pop(cell, None)
        if not sop and self.prev is not None:
            self.link[self.prev] = cell
        self.prev = cell

    def read(self, cell, free, cycle):
        if cell not in self.data:
            self.error(f"read of cell {cell}, which holds no frame")
            return None
        data = self.data[cell]
        if free:
            del self.data[cell]
            self.link.pop(cell, None)
            self.pending.append((cycle + self.READ_RELEASE, cell))
        return data

    def next_of(self, cell):
        return self.link.get(cell)

    def reclaim(self, chain):
        for cell in chain:
            if cell not in self.data:
                self.error(f"reclaim of cell {cell}, which holds no frame")
            self.data.pop(cell, None)
            self.link.pop(cell, None)
            self.reclaiming.add(cell)

    def copy_end(self, head, copies, count=1, hr=False):
        """COUNT ends of the frame at HEAD. Returns whether the count is complete, and
        whether any end of the frame held headroom."""
        done, hr_any = self.copy_done.get(head, (0, False))
        done += count
        hr_any = hr_any or bool(hr)
        if done > copies:
            self.error(f"head {head}: {done} ends of {copies} copies")
        if done >= copies:
            self.copy_done.pop(head, None)
            return True, hr_any
        self.copy_done[head] = (done, hr_any)
        return False, hr_any

    def settle_reclaim(self):
        self.free |= self.reclaiming
        self.reclaiming.clear()

    def held(self):
        return len(self.data)
