"""Cell buffer tests: random traffic, near-full, bank conflicts and copy counts."""

import itertools
import os

import cocotb
from cocotb.triggers import FallingEdge, Timer

from cb_bench import Bench, Frame, Item, Reader, Writer, raise_errors, seed_of

CELLS = int(os.environ.get("HUM_CB_CELLS", "256"))
BANKS = int(os.environ.get("HUM_CB_BANKS", "8"))
CYCLES = int(os.environ.get("HUM_CB_CYCLES", "20000"))
MAX_CELLS = int(os.environ.get("HUM_CB_MAX_CELLS", "8"))
SMALL = CELLS <= 1024


class Hook:
    """Calls a function at the start of every cycle."""

    def __init__(self, func):
        self.func = func

    def busy(self):
        return False

    def drive(self):
        self.func()


async def write_frames(bench, sizes):
    """Reserve and write whole frames, returning them once every cell is written."""
    frames = []
    for ncells in sizes:
        while bench.get("cb_avail") < ncells:
            await bench.step()
        frame = Frame(ncells, ncells, 1, "held")
        bench.pulse("rsv", ncells)
        frame.items = [bench.wr.push(bench.write_item(bench.rng.getrandbits(1024), int(i == 0),
                                                      frame)) for i in range(ncells)]
        frames.append(frame)
        await bench.step()
    while bench.wr.busy():
        await bench.step()
    return frames


async def free_cells_by_read(bench, cells):
    for cell in cells:
        bench.rd.push(bench.read_item(cell, 0, 1, 1))
    await bench.drain()


@cocotb.test()
async def random_traffic(dut):
    """Random frames with every fate, conservation checked during and after the run."""
    bench = Bench(dut, CELLS, BANKS, seed_of(1))
    await bench.start()
    reader = Reader(bench)
    writer = Writer(bench, reader, MAX_CELLS)
    bench.agents = [writer, reader]
    low_water = CELLS
    full_cycles = 0
    phase = 1000
    done = 0
    while done < CYCLES:
        writer.start_rate = bench.rng.choice([0.3, 0.7, 1.0])
        reader.load_rate = bench.rng.choice([0.05, 0.3, 1.0])
        for port in bench.ports:
            port.rate = bench.rng.choice([0.5, 0.9, 1.0])
        for _ in range(phase):
            await bench.step()
            low_water = min(low_water, bench.get("free_cells"))
            full_cycles += int(bench.get("cb_avail") == 0)
        done += phase
        writer.active = False
        reader.active = False
        await bench.drain()
        bench.quiet_check()
        writer.active = True
        reader.active = True
    writer.active = False
    for port in bench.ports:
        port.rate = 1.0
    reader.load_rate = 1.0
    await bench.drain(limit=200000)
    bench.quiet_check()
    if bench.get("free_cells") != CELLS or bench.get("reserved_cells") != 0:
        bench.fail(f"{bench.get('free_cells')} free and {bench.get('reserved_cells')} reserved "
                   "after all traffic")
    wr_rate = bench.wr.fires / max(1, bench.wr.offer_cycles)
    walk_rate = bench.walk.fires / max(1, bench.walk.offer_cycles)
    dut._log.info(
        "random: %d cycles, %d writes, %d reads, %d walks, %d checks, lowest free %d, %d cycles "
        "with nothing available, write accepted in %.4f and walk in %.4f of offered cycles, "
        "init %d cycles", bench.cycle, bench.wr_fires, bench.rd_fires, bench.walk.fires,
        bench.checks, low_water, full_cycles, wr_rate, walk_rate, bench.init_cycles)
    if SMALL and low_water > 8:
        bench.fail(f"the buffer never came near full (lowest free {low_water})")
    assert bench.checks > 1000, "too few responses checked"
    raise_errors(bench)


@cocotb.test(skip=not SMALL)
async def last_free_cell(dut):
    """Run down to one free cell, release and claim in adjacent cycles."""
    bench = Bench(dut, CELLS, BANKS, seed_of(2))
    await bench.start()
    rest = (CELLS - 1) % 5
    await write_frames(bench, [5] * ((CELLS - 1) // 5) + ([rest] if rest else []))
    await bench.run(4)
    model = bench.model
    if len(model.free) != 1 or bench.get("cb_avail") != 1:
        bench.fail(f"expected one free cell, have {len(model.free)}")
        raise_errors(bench)
    last_free = next(iter(model.free))
    marks = {}

    def mark():
        marks["rd"] = bench.cycle

    # The write claims the last free cell while a read releases Y in another bank.
    victim = next(c for c in model.data if c % BANKS != last_free % BANKS)
    bench.pulse("rsv", 1)
    await bench.step()
    bench.rd.push(bench.read_item(victim, 1, 1, 1, after=mark))
    await bench.step()
    first = bench.wr.push(bench.write_item(5, 1, Frame(1, 1, 1, "held")))
    first.ready_when = lambda: bench.cycle >= marks["rd"] + 2
    await bench.run(2)
    if not first.fired or bench.wr_log[-1] != (marks["rd"] + 2, last_free):
        bench.fail(f"last free cell {last_free} not claimed beside the release: "
                   f"{bench.wr_log[-1:]}, read at {marks['rd']}")

    # Y is claimed in the cycle after its release.
    bench.pulse("rsv", 1)
    second = bench.wr.push(bench.write_item(6, 1, Frame(1, 1, 1, "held")))
    await bench.step()
    if not second.fired or bench.wr_log[-1] != (marks["rd"] + 3, victim):
        bench.fail(f"released cell {victim} not claimed at once: {bench.wr_log[-1:]}")
    await bench.step()
    if bench.get("free_cells") != 0 or bench.get("cb_avail") != 0:
        bench.fail("buffer should be full")

    # Same bank: the write waits one cycle for the read to leave the only bank.
    other = next(iter(model.data))
    bench.rd.push(bench.read_item(other, 2, 1, 1))
    await bench.drain()
    spare = next(iter(model.free))
    bench.pulse("rsv", 1)
    await bench.step()
    target = next(c for c in model.data if c % BANKS == spare % BANKS)
    marks.clear()
    bench.rd.push(bench.read_item(target, 3, 1, 1, after=mark))
    await bench.step()
    third = bench.wr.push(bench.write_item(7, 1, Frame(1, 1, 1, "held")))
    third.ready_when = lambda: bench.cycle >= marks["rd"] + 2
    await bench.run(2)
    if third.fired or bench.wr.offered is not third:
        bench.fail("write accepted while the read held the only bank with a free cell")
    await bench.step()
    if not third.fired or bench.wr_log[-1][0] != marks["rd"] + 3:
        bench.fail(f"write did not follow the read: {bench.wr_log[-1:]}, read {marks['rd']}")
    elif bench.wr_log[-1][1] not in (spare, target):
        bench.fail("write took an unexpected cell")
    bench.pulse("rsv", 1)
    bench.wr.push(bench.write_item(8, 1, Frame(1, 1, 1, "held")))
    await bench.run(2)
    if bench.get("free_cells") != 0:
        bench.fail("buffer should be full again")

    await free_cells_by_read(bench, list(model.data))
    bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    raise_errors(bench)


@cocotb.test()
async def bank_conflicts(dut):
    """Reads aimed at the bank the allocator would pick next."""
    bench = Bench(dut, CELLS, BANKS, seed_of(3))
    await bench.start()
    frames = await write_frames(bench, [8] * 4)
    held = {}
    for frame in frames:
        for cell in frame.cells:
            held.setdefault(cell % BANKS, []).append(cell)
    if len(held) != BANKS:
        bench.fail("the first frames do not cover every bank")
        raise_errors(bench)

    reader = Reader(bench)
    writer = Writer(bench, reader, 8, start_rate=1.0, mix={"drop": 1})
    state = {"on": True}

    def aim():
        if not state["on"] or bench.rd.busy():
            return
        last = bench.last_wr_ptr if bench.last_wr_ptr is not None else BANKS - 1
        bank = (last + 3) % BANKS
        cell = bench.rng.choice(held[bank])
        bench.rd.push(bench.read_item(cell, 0, 0, 0))

    bench.agents = [writer, Hook(aim)]
    await bench.run(3000)
    state["on"] = False
    writer.active = False
    await bench.drain()

    reads = dict(bench.rd_log)
    hits = 0
    previous = None
    for cycle, cell in bench.wr_log:
        read = reads.get(cycle - 2)
        if read is not None:
            if read % BANKS == cell % BANKS:
                bench.fail(f"cycle {cycle}: write and read in bank {cell % BANKS}")
            if previous is not None and read % BANKS == (previous + 1) % BANKS:
                hits += 1
        previous = cell
    dut._log.info("bank conflicts: %d writes, %d reads, %d reads on the preferred bank",
                  bench.wr_fires, bench.rd_fires, hits)
    if hits < 500:
        bench.fail(f"only {hits} reads hit the preferred write bank")
    await free_cells_by_read(bench, [c for f in frames for c in f.cells])
    bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    raise_errors(bench)


@cocotb.test()
async def copy_orders(dut):
    """Copies of replicated frames ending in every order, read or discarded."""
    bench = Bench(dut, CELLS, BANKS, seed_of(4))
    await bench.start()
    reader = Reader(bench)
    bench.agents = [reader]
    cases = 0
    for order in itertools.permutations(range(3)):
        for kinds in itertools.product(["read", "skip"], repeat=3):
            frames = await write_frames(bench, [bench.rng.randint(1, 6)])
            frame = frames[0]
            frame.copies = 3
            for copy in order:
                reader.add((kinds[copy], frame, False))
            await bench.drain()
            bench.quiet_check()
            cases += 1

    # back to back on one head, and interleaved heads
    for copies in range(2, 6):
        frames = await write_frames(bench, [3, 2])
        for frame in frames:
            frame.copies = copies
        for _ in range(copies):
            bench.copy.push(bench.copy_item(frames[0]))
        for _ in range(copies):
            for frame in frames[1:]:
                bench.copy.push(bench.copy_item(frame))
        await bench.drain()
        bench.quiet_check()
        frames = await write_frames(bench, [1, 4, 2])
        for frame in frames:
            frame.copies = copies
        for _ in range(copies):
            for frame in frames:
                bench.copy.push(bench.copy_item(frame))
        await bench.drain()
        bench.quiet_check()
        cases += 2

    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    dut._log.info("copy orders: %d cases, %d checks", cases, bench.checks)
    raise_errors(bench)


@cocotb.test()
async def copy_groups(dut):
    """Several copy ends counted at once, and the headroom flag kept until the last end."""
    bench = Bench(dut, CELLS, BANKS, seed_of(7))
    await bench.start()
    reader = Reader(bench)
    bench.agents = [reader]

    # every copy refused at once, then groups around single ends in every order
    cases = [(3, [(3, 0)]), (3, [(3, 1)]), (4, [(2, 1), (1, 0), (1, 0)]),
             (4, [(1, 0), (1, 0), (2, 0)]), (5, [(1, 0), (3, 0), (1, 1)]),
             (2, [(1, 1), (1, 0)])]
    for copies, ends in cases:
        for order in itertools.permutations(range(len(ends))):
            frame = (await write_frames(bench, [bench.rng.randint(1, 4)]))[0]
            frame.copies = copies
            for index in order:
                count, hr = ends[index]
                bench.copy.push(bench.copy_item(frame, count=count, hr=hr))
            await bench.drain()
            bench.quiet_check()

    # random traffic whose replicated frames report refused copies in one end
    writer = Writer(bench, reader, MAX_CELLS)
    writer.group_refused = True
    writer.mix = {"unicast": 2, "replicated": 6, "discard": 1}
    bench.agents = [writer, reader]
    for _ in range(CYCLES // 4):
        await bench.step()
    writer.active = False
    await bench.drain(limit=200000)
    bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    dut._log.info("copy groups: %d frames, %d checks", writer.started, bench.checks)
    raise_errors(bench)


@cocotb.test()
async def held_last_chains(dut):
    """A copy end marked held that completes its frame's count sends the chain to the walker
    as held: its cells count in reclaim_held, and rcl_last_held_done pulses as the walker
    frees the last cell, once per such frame and in count order. A held end that does not
    complete the count, and a last end that is not held, report nothing."""
    bench = Bench(dut, CELLS, BANKS, seed_of(8))
    await bench.start()
    reader = Reader(bench)
    bench.agents = [reader]
    # (copies, [(count, held)]) in the order the ends are counted
    cases = [(2, [(1, 0), (1, 1)]), (2, [(1, 1), (1, 0)]), (3, [(1, 1), (2, 1)]),
             (3, [(3, 1)]), (2, [(1, 1), (1, 1)]), (4, [(1, 0), (1, 0), (1, 0), (1, 0)])]
    want = 0
    for copies, ends in cases:
        frame = (await write_frames(bench, [bench.rng.randint(2, MAX_CELLS)]))[0]
        frame.copies = copies
        for count, held in ends:
            bench.copy.push(bench.copy_item(frame, count=count, held=held))
        want += ends[-1][1]
        pulses = 0
        idle = 0
        for _ in range(200):
            await bench.step()
            held_cells = bench.get("reclaim_held")
            if held_cells > bench.get("reclaim_backlog"):
                bench.fail(f"reclaim_held {held_cells} above the backlog")
            if not ends[-1][1] and held_cells:
                bench.fail(f"reclaim_held {held_cells} with no held chain")
            if bench.get("rcl_last_held_done"):
                pulses += 1
                if bench.get("reclaim_backlog") != 1 or held_cells != 1:
                    bench.fail(f"rcl_last_held_done with {bench.get('reclaim_backlog')} cells "
                               f"of the chain left, {held_cells} of them held")
            busy = bench.copy.busy() or bench.expect_copy or bench.get("reclaim_backlog")
            idle = 0 if busy else idle + 1
            if idle == 4:
                break
        if pulses != ends[-1][1]:
            bench.fail(f"{pulses} held last chains reported for ends {ends}")
        bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    dut._log.info("held last chains: %d cases, %d reported", len(cases), want)
    raise_errors(bench)


@cocotb.test()
async def throughput(dut):
    """Writes and reads offered every cycle with unicast frames."""
    bench = Bench(dut, CELLS, BANKS, seed_of(5))
    await bench.start()
    reader = Reader(bench)
    writer = Writer(bench, reader, MAX_CELLS, start_rate=1.0, mix={"unicast": 1})
    bench.agents = [writer, reader]
    await bench.run(500)
    wr0, rd0, off0, cyc0 = bench.wr.fires, bench.rd.fires, bench.wr.offer_cycles, bench.cycle
    await bench.run(5000)
    cycles = bench.cycle - cyc0
    writes = (bench.wr.fires - wr0) / cycles
    reads = (bench.rd.fires - rd0) / cycles
    offered = (bench.wr.fires - wr0) / max(1, bench.wr.offer_cycles - off0)
    dut._log.info("throughput: %.4f writes and %.4f reads per cycle over %d cycles, write "
                  "accepted in %.4f of offered cycles", writes, reads, cycles, offered)
    writer.active = False
    await bench.drain()
    bench.quiet_check()
    if writes < 0.95 or reads < 0.95:
        bench.fail(f"throughput {writes:.3f} writes and {reads:.3f} reads per cycle")
    raise_errors(bench)


__all__ = ["Item"]


@cocotb.test()
async def reclaim_rate(dut):
    """Dropped chains returned while reads free cells, in cells per cycle."""
    bench = Bench(dut, CELLS, BANKS, seed_of(6))
    await bench.start()
    sizes = []
    while sum(sizes) < CELLS // 2:
        sizes.append(bench.rng.randint(1, MAX_CELLS))
    frames = await write_frames(bench, sizes)
    await bench.run(8)
    dropped = frames[0::2]
    kept = frames[1::2]
    for frame in dropped:
        port = bench.rcl_in if bench.rng.random() < 0.5 else bench.rcl_rd
        port.push(bench.chain_item(frame))
    for frame in kept:
        for cell in frame.cells:
            bench.rd.push(bench.read_item(cell, 0, 0, 1))
    start = bench.cycle
    cells = sum(len(f.cells) for f in dropped)
    while bench.rcl_in.busy() or bench.rcl_rd.busy() or bench.get("reclaim_backlog"):
        await bench.step()
        if bench.cycle - start > 20 * cells:
            bench.fail("reclaim does not finish")
            break
    cycles = bench.cycle - start
    dut._log.info("reclaim: %d cells of %d chains in %d cycles (%.3f per cycle) beside %d "
                  "freeing reads", cells, len(dropped), cycles, cells / cycles, bench.rd_fires)
    await bench.drain()
    bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost")
    if cells / cycles < 0.8:
        bench.fail(f"reclaim ran at {cells / cycles:.3f} cells per cycle")
    raise_errors(bench)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under random traffic, ports held off in the sweep, access in its first cycle."""
    first = Bench(dut, CELLS, BANKS, seed_of(7))
    await first.start()
    reader = Reader(first)
    first.agents = [Writer(first, reader, MAX_CELLS, start_rate=1.0), reader]
    await first.run(1500)

    bench = Bench(dut, CELLS, BANKS, seed_of(8))
    bench.current = dict(first.current)
    dut.rst_n.value = 0
    await Timer(3, unit="ns")
    for name, val in [("rd_valid", 1), ("rd_ptr", 0), ("rd_tag", 2), ("rd_last", 1),
                      ("rd_free", 0), ("walk_valid", 1), ("walk_ptr", 0), ("walk_tag", 3),
                      ("wr_valid", 0), ("copy_valid", 0), ("rcl_in_valid", 0), ("rcl_rd_valid", 0),
                      ("rsv_valid", 0), ("rsv_ret_valid", 0)]:
        bench.set(name, val)
    for _ in range(3):
        await FallingEdge(dut.clk)
        bench.check_idle_in_init()
    dut.rst_n.value = 1
    sweep = 0
    while True:
        await FallingEdge(dut.clk)
        if bench.get("init_done"):
            break
        bench.check_idle_in_init()
        sweep += 1
        if sweep > CELLS:
            bench.fail("init_done never rose after the reset")
            raise_errors(bench)

    # first cycle after the sweep: reserve and write, read and walk
    bench.set("rsv_valid", 1)
    bench.set("rsv_cells", 1)
    bench.set("wr_valid", 1)
    bench.set("wr_sop", 1)
    bench.set("wr_data", 0x5A5A)
    bench.model.reserve(1)
    await Timer(1, unit="ns")
    for name in ["wr_ready", "rd_ready", "walk_ready", "copy_ready"]:
        if not bench.get(name):
            bench.fail(f"{name} low in the first cycle after init_done")
    cell = bench.get("wr_ptr")
    bench.model.write(cell, 0x5A5A, 1)
    await FallingEdge(dut.clk)
    for name in ["rsv_valid", "wr_valid", "rd_valid", "walk_valid"]:
        bench.set(name, 0)
    if not bench.get("walk_rsp_valid") or bench.get("walk_rsp_tag") != 3:
        bench.fail("walk response missing after the first-cycle walk")
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    if not bench.get("rd_rsp_valid") or bench.get("rd_rsp_tag") != 2:
        bench.fail("read response missing after the first-cycle read")
    if bench.get("reserved_cells") != 0 or bench.get("free_cells") != CELLS - 1:
        bench.fail("counts wrong after the first-cycle write")

    # traffic again on a fresh model
    reader = Reader(bench)
    writer = Writer(bench, reader, MAX_CELLS)
    bench.agents = [writer, reader]
    await bench.run(3000)
    writer.active = False
    await bench.drain(limit=100000)
    await free_cells_by_read(bench, [cell])
    bench.quiet_check()
    if bench.get("free_cells") != CELLS:
        bench.fail("cells lost after the reset")
    dut._log.info("reset: sweep of %d cycles, %d checks after it", sweep + 1, bench.checks)
    raise_errors(bench)
