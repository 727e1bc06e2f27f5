"""Line-rate runs: frames at the wire rate of every port into the queues of chosen hosts."""

from dataclasses import dataclass, field
from fractions import Fraction

from hum_env import HeldProbe, LinkPartner, TestFailure, WireMac, line_rate, wire_cycles

RATE_64 = Fraction(8267, 10000)  # 64-byte frames of both ports, per cycle
BEATS_129 = Fraction(932, 1000)  # 129-byte frames of both ports, beats per cycle
LINE_RATE_FRAMES = 20000
INGRESS_LAG = 0  # cycles the ingress may fall behind one that is always ready


@dataclass
class RateRun:
    hosts: list
    frames: int = 0
    offered: Fraction = Fraction(0)  # frames per cycle
    accepted: Fraction = Fraction(0)  # frames per cycle, first to last accepted beat
    accepted_beats: Fraction = Fraction(0)
    worst_lag: int = 0  # cycles behind an ingress that is always ready
    delivered: Fraction = Fraction(0)  # frames per cycle over the second half
    delivered_host: dict = field(default_factory=dict)
    held_3q: dict = field(default_factory=dict)  # mean held copies per host
    held_end: dict = field(default_factory=dict)
    cycles: int = 0

    def text(self):
        held = ", ".join(f"host {h} {float(self.held_3q[h]):.1f} -> {float(self.held_end[h]):.1f}"
                         for h in self.hosts)
        return (f"{self.frames} frames offered at {float(self.offered):.5f} per cycle, accepted "
                f"at {float(self.accepted):.5f} ({float(self.accepted_beats):.4f} beats), worst "
                f"lag {self.worst_lag} cycles, delivered at {float(self.delivered):.5f} per cycle "
                f"over the second half, held {held}, {self.cycles} cycles")


def start_mac(tb, probe=True):
    """A wire MAC driving the ingress, with a probe of the held copies."""
    import cocotb
    mac = WireMac(tb)
    tb.wire_mac = mac
    tb.wire_task = cocotb.start_soon(mac.run())
    tb.held = HeldProbe(tb, mac)
    if probe:
        cocotb.start_soon(tb.held.run())
    return mac


async def wire_run(tb, hosts, count, length, pick):
    """Send COUNT frames of LENGTH bytes from the partners of every port back to back at wire
    rate, each to the queue PICK() returns. Waits until every copy has been delivered."""
    b = tb.b
    mac = tb.wire_mac
    per_port = [count // b.ports + (p < count % b.ports) for p in range(b.ports)]
    fids = []

    def source(port):
        for _ in range(per_port[port]):
            func, tclass = pick()
            frame = tb.make_frame([func], tclass, length, port=port)
            fids.append(frame.fid)
            yield frame

    period = wire_cycles(length)
    start = mac.now + 2
    mac.partners = [LinkPartner(p, b.classes, start=start + period * p / b.ports,
                                source=source(p), honor=False) for p in range(b.ports)]
    mac.worst_lag = 0
    mac.first_accept = None
    seen = len(tb.sb.delivered)
    begin = tb.cycle
    await tb.wait_for(mac.idle, int(count * period) + 40000,
                      lambda: "the MAC to offer every frame" + tb._progress())
    await tb.drain(200000)
    run = RateRun(hosts=list(hosts), frames=count, cycles=tb.cycle - begin)
    run.offered = line_rate(length, b.ports)
    arrivals = sorted(mac.accepted[fid][0] for fid in fids)
    firsts = [mac.accepted[fid][1] for fid in fids]
    span = max(firsts) - min(firsts) + 1
    run.accepted = Fraction(count, span)
    run.accepted_beats = Fraction(count * b.cells(length), span)
    run.worst_lag = mac.worst_lag
    t_mid = arrivals[count // 2]
    t_3q = arrivals[(3 * count) // 4]
    t_end = arrivals[-1]
    mine = [entry for entry in tb.sb.delivered[seen:] if entry[1] in hosts]
    late = [entry[0] for entry in mine if entry[0] >= t_mid]
    if late:
        run.delivered = Fraction(len(late), max(late) - t_mid + 1)
    for h in hosts:
        times = [entry[0] for entry in mine if entry[1] == h and entry[0] >= t_mid]
        run.delivered_host[h] = Fraction(len(times), max(times) - t_mid + 1) if times else 0
        run.held_3q[h] = (tb.held.at(t_3q) or [0] * b.hosts)[h]
        run.held_end[h] = (tb.held.at(t_end) or [0] * b.hosts)[h]
    return run


def level_problems(tb, run):
    """The held copies of each host may grow by at most one per function of the host over
    the last quarter of the offered run."""
    out = []
    for h in run.hosts:
        growth = run.held_end[h] - run.held_3q[h]
        if growth > tb.b.funcs_per_host:
            out.append(f"host {h}: held copies grew from {float(run.held_3q[h]):.1f} at 3/4 of "
                       f"the run to {float(run.held_end[h]):.1f} at its end")
    return out


def expect(cond, text):
    if not cond:
        raise TestFailure(text)
