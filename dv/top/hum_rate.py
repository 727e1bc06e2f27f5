"""Line-rate runs: frames at the wire rate of every port into the queues of chosen hosts."""

from dataclasses import dataclass, field
from fractions import Fraction

from hum_env import HeldProbe, LinkPartner, TestFailure, WireMac, line_rate, wire_cycles

RATE_64 = Fraction(2976, 3600)  # 297.6 Mpps at 360 MHz, 0.8267 frames per cycle
BEATS_129 = Fraction(932, 1000)  # 129-byte frames of both ports, beats per cycle
# 9,216-byte frames of both ports: 9,236 wire bytes each at 100 Gb/s, per cycle at 360 MHz
RATE_JUMBO = Fraction(2 * 100_000_000_000, 8 * 9236 * 360_000_000)
LINE_RATE_FRAMES = 20000
SMOOTHING = 2048  # cycles of held copies averaged at each end of the measured half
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
    exact = sorted(tb.frames[fid][0].wire_end for fid in fids)
    firsts = [mac.accepted[fid][1] for fid in fids]
    span = max(firsts) - min(firsts) + 1
    run.accepted = Fraction(count, span)
    run.accepted_beats = Fraction(count * b.cells(length), span)
    run.worst_lag = mac.worst_lag
    t_mid = arrivals[count // 2]
    t_3q = arrivals[(3 * count) // 4]
    t_end = arrivals[-1]
    # copies taken over the second half less the growth of those held, over its exact span
    zero = [Fraction(0)] * b.hosts
    held_mid = tb.held.at(t_mid, SMOOTHING) or zero
    held_end = tb.held.at(t_end, SMOOTHING) or zero
    growth = sum(held_end[h] - held_mid[h] for h in hosts)
    run.delivered = (count - 1 - count // 2 - growth) / (exact[-1] - exact[count // 2])
    for h in hosts:
        run.held_3q[h] = (tb.held.at(t_3q) or zero)[h]
        run.held_end[h] = (tb.held.at(t_end) or zero)[h]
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
