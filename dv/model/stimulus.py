"""Detector module model and phantoms"""

from dataclasses import dataclass, field

import numpy as np

from . import link as lk
from .stream import LATE_MARGIN
from .timebase import STAMP_BITS, STAMP_MASK, TIME_MASK

SPEED_MM_PER_LSB = 0.299792458 * 8  # light travels 2.398 mm per 8 ps
DISORDER = 8000


@dataclass
class Scanner:
    """Toy ring scanner: modules of transaxial columns and rings, one module per link."""

    links: int = 4
    columns: int = 16          # transaxial crystals per module
    rings: int = 4
    radius_mm: float = 400.0
    crystals_per_link: int = 8192

    @property
    def transaxial_count(self):
        return self.links * self.columns

    def crystal(self, ta, ring):
        link = ta // self.columns
        local = ring * self.columns + ta % self.columns
        return link * self.crystals_per_link + local

    def locals(self):
        return list(range(self.rings * self.columns))

    def map_entry(self, local):
        return local // self.columns, local % self.columns

    def module_base(self, link):
        return link * self.columns


@dataclass
class Event:
    time: int      # unbounded scanner time of the stamp
    crystal: int
    energy: int


def photopeak(rng, n):
    return np.clip(np.rint(rng.normal(420, 25, n)), 0, 1023).astype(int)


def singles(rng, scanner, rate_per_link, begin, end, link_list=None):
    """Uncorrelated singles with Poisson arrivals per link (rate in singles per second)."""
    out = []
    span_s = (end - begin) * 8e-12
    for link in (link_list if link_list is not None else range(scanner.links)):
        n = rng.poisson(rate_per_link * span_s)
        times = np.sort(rng.integers(begin, end, n))
        locals_ = rng.integers(0, scanner.rings * scanner.columns, n)
        energies = np.clip(np.rint(rng.normal(380, 90, n)), 0, 1023).astype(int)
        for t, k, e in zip(times, locals_, energies):
            out.append(Event(int(t), link * scanner.crystals_per_link + int(k), int(e)))
    return out


def _hit(scanner, x, y, theta):
    """Return the two (angle, distance) hits of the line through (x, y) along theta on the ring."""
    dx, dy = np.cos(theta), np.sin(theta)
    b = x * dx + y * dy
    c = x * x + y * y - scanner.radius_mm ** 2
    root = np.sqrt(b * b - c)
    d1, d2 = -b + root, -b - root
    p1 = (x + d1 * dx, y + d1 * dy)
    p2 = (x + d2 * dx, y + d2 * dy)
    return (np.arctan2(p1[1], p1[0]), abs(d1)), (np.arctan2(p2[1], p2[0]), abs(d2))


def pairs(rng, scanner, rate, begin, end, points):
    """Back-to-back pairs from the given source points (x_mm, y_mm, ring) with rate pairs per second.

    Returns (events, truth) where truth holds (t_a, crystal_a, t_b, crystal_b) per pair.
    """
    n = rng.poisson(rate * (end - begin) * 8e-12)
    times = np.sort(rng.integers(begin, end, n))
    which = rng.integers(0, len(points), n)
    thetas = rng.uniform(0, np.pi, n)
    energies = photopeak(rng, 2 * n)
    n_ta = scanner.transaxial_count
    events, truth = [], []
    for i in range(n):
        x, y, ring = points[which[i]]
        (a1, d1), (a2, d2) = _hit(scanner, x, y, thetas[i])
        ta1 = int(np.rint(a1 / (2 * np.pi) * n_ta)) % n_ta
        ta2 = int(np.rint(a2 / (2 * np.pi) * n_ta)) % n_ta
        ring2 = min(max(ring + int(rng.integers(-1, 2)), 0), scanner.rings - 1)
        c1, c2 = scanner.crystal(ta1, ring), scanner.crystal(ta2, ring2)
        t1 = int(times[i] + round(d1 / SPEED_MM_PER_LSB))
        t2 = int(times[i] + round(d2 / SPEED_MM_PER_LSB))
        events.append(Event(t1, c1, int(energies[2 * i])))
        events.append(Event(t2, c2, int(energies[2 * i + 1])))
        truth.append((t1, c1, t2, c2))
    return events, truth


def line_points(x0, y0, x1, y1, ring, count):
    return [(x0 + (x1 - x0) * f, y0 + (y1 - y0) * f, ring) for f in np.linspace(0, 1, count)]


@dataclass
class LinkPlan:
    """Packets of one link, each with the earliest cycle it may start."""

    cycles: list = field(default_factory=list)
    packets: list = field(default_factory=list)

    def add(self, cycle, words):
        self.cycles.append(cycle)
        self.packets.append(words)


class ModuleModel:
    """Turn the events of each link into packets.

    Every single gets a delivery time up to DISORDER after its stamp. Every cut_cycles the module sends the
    singles delivered since the last cut in delivery order (up to 30 per packet), or a heartbeat at the cut time
    when there are none, and an epoch packet first when the cut crosses a 2^36 boundary. epochs, when given, is an
    EpochTraffic whose packets go out at a cut after that epoch packet and before the singles.
    """

    def __init__(self, scanner, rng, cut_cycles=48, disorder=DISORDER, epochs=None):
        self.scanner = scanner
        self.rng = rng
        self.cut_cycles = cut_cycles
        self.disorder = disorder
        self.epochs = epochs
        self.sequence = [int(rng.integers(0, 1 << 16)) for _ in range(scanner.links)]

    def next_sequence(self, link):
        value = self.sequence[link]
        self.sequence[link] = (value + 1) & 0xFFFF
        return value

    def plan(self, events, timebase_of_cycle, first_cycle, last_cycle, link_list=None, corrupt=None, forced=None):
        """Return {link: LinkPlan} covering cycles first_cycle..last_cycle.

        timebase_of_cycle(c) gives the unbounded time base in cycle c. corrupt(link, packet_words, kind) may
        return a replacement word list (for error injection). forced is a list of (delivery time, Event) sent at
        that delivery time whatever their stamp (for singles out of the module's time order).
        """
        links = list(link_list if link_list is not None else range(self.scanner.links))
        per_link = {l: [] for l in links}
        for ev in events:
            link = ev.crystal // self.scanner.crystals_per_link
            if link in per_link:
                per_link[link].append(ev)
        plans = {}
        for link in links:
            evs = per_link[link]
            delays = self.rng.integers(0, self.disorder, len(evs)) if evs else []
            delivered = [(ev.time + int(d), i, ev) for i, (ev, d) in enumerate(zip(evs, delays))]
            for when, ev in forced or ():
                if ev.crystal // self.scanner.crystals_per_link == link:
                    delivered.append((when, len(delivered), ev))
            delivered.sort(key=lambda x: (x[0], x[1]))
            plan = LinkPlan()
            pos = 0
            prev_tb = timebase_of_cycle(first_cycle)
            for cycle in range(first_cycle + self.cut_cycles, last_cycle + 1, self.cut_cycles):
                tb = timebase_of_cycle(cycle)
                if (tb >> STAMP_BITS) != (prev_tb >> STAMP_BITS):
                    words = lk.epoch_packet(self.next_sequence(link), (tb >> STAMP_BITS) & 0xFFF)
                    plan.add(cycle, self._maybe(corrupt, link, words, "epoch"))
                if self.epochs is not None:
                    for words in self.epochs.packets(link, cycle, tb, prev_tb, lambda: self.next_sequence(link)):
                        plan.add(cycle, words)
                batch = []
                while pos < len(delivered) and delivered[pos][0] <= tb:
                    batch.append(delivered[pos][2])
                    pos += 1
                if batch:
                    for i in range(0, len(batch), lk.MAX_PAYLOAD):
                        chunk = [(ev.crystal, ev.energy, ev.time) for ev in batch[i:i + lk.MAX_PAYLOAD]]
                        words = lk.singles_packet(self.next_sequence(link), chunk)
                        plan.add(cycle, self._maybe(corrupt, link, words, "singles"))
                else:
                    words = lk.heartbeat_packet(self.next_sequence(link), tb)
                    plan.add(cycle, self._maybe(corrupt, link, words, "heartbeat"))
                prev_tb = tb
            plans[link] = plan
        return plans

    @staticmethod
    def _maybe(corrupt, link, words, kind):
        if corrupt is None:
            return words
        replaced = corrupt(link, words, kind)
        return words if replaced is None else replaced


# Offsets of the epochs an inserted epoch packet names, from the epoch of the time base at its cut
EPOCH_NAMES = {"current": 0, "next": 1, "previous": -1}
# LSB kept between an inserted single and the time check limit. The receiver judges payload word i up to 32
# cycles after the trailer, while the model uses the trailer's time base, and a packet can leave some cycles after
# its cut.
CHECK_MARGIN = 40000
# LSB by which a near single stays above the newest single less HORIZON: two time offsets of 1,024 and some spare
NEAR_SLACK = 3100
# LSB by which a near single stays behind the time base
NEAR_LEAD = 1000
# Chance that a cut next to a 2^36 boundary carries an epoch packet
BOUNDARY_RATE = 0.8
# Cuts on one link between two inserts, and cuts of a plan before the first, so the lane has traffic of its own
# behind every insert
INSERT_SPACING = 3


@dataclass
class EpochInsert:
    link: int
    cycle: int
    timebase: int      # unbounded time base of the cut
    name: str
    epoch: int
    header: int        # header word of the epoch packet
    singles: list      # (kind, stamp) in payload order


class EpochTraffic:
    """Epoch packets at random cuts of a plan, each followed by a singles packet and a heartbeat.

    An insert names the current, next or previous epoch of the time base at its cut. Its singles lie on both sides
    of the time base up to the time check limit: near ones within HORIZON behind it, far ones between HORIZON plus
    the reorder's late margin and the limit (the reorder drops them as late), and misses past the limit on either
    side, which fail the time check. The heartbeat carries the previous cut's time base, so it sets R again before
    the cut's own singles and keeps the promise to them. Cuts from earliest on and outside the avoided time base
    ranges are used, and the inserts of each link stay INSERT_SPACING cuts apart.
    """

    def __init__(self, rng, scanner, horizon, watchdog_limit, rate, earliest=0, avoid=()):
        self.rng = rng
        self.scanner = scanner
        self.horizon = horizon
        self.watchdog_limit = watchdog_limit
        self.rate = rate
        self.earliest = earliest
        self.avoid = list(avoid)
        self.inserts = []
        self.cuts = {}
        self.last_insert = {}

    def bands(self, timebase, cut):
        """Stamp ranges (low, high) of each kind of single around the time base of a cut, None when empty."""
        limit, horizon = self.watchdog_limit, self.horizon
        near = (timebase - min(horizon - NEAR_SLACK, limit - CHECK_MARGIN), timebase - NEAR_LEAD)

        # Keep far singles late even when the lane's newest time is four cuts old
        far = (timebase - limit + CHECK_MARGIN, timebase - horizon - LATE_MARGIN - 4 * cut - 12000)
        behind = (timebase - limit - 60000, timebase - limit - 14000)
        ahead = (timebase + limit + 60000, timebase + limit + 120000)
        return {kind: band if band[0] <= band[1] else None
                for kind, band in (("near", near), ("far", far), ("behind", behind), ("ahead", ahead))}

    def packets(self, link, cycle, timebase, previous, sequence):
        """Return the packets to send on link at the cut of cycle, each numbered by sequence()."""
        count = self.cuts[link] = self.cuts.get(link, 0) + 1
        if count <= INSERT_SPACING or count - self.last_insert.get(link, 0) < INSERT_SPACING:
            return []
        if timebase < self.earliest or any(low <= timebase <= high for low, high in self.avoid):
            return []
        cut = timebase - previous
        beside = (previous >> STAMP_BITS) != ((timebase + cut) >> STAMP_BITS)
        if self.rng.random() >= (BOUNDARY_RATE if beside else self.rate):
            return []
        self.last_insert[link] = count

        # Name an epoch next to that of the time base
        name = self.rng.choice(sorted(EPOCH_NAMES))
        epoch = ((timebase >> STAMP_BITS) + EPOCH_NAMES[name]) & lk.EPOCH_MASK

        # Draw the singles, far ones first so that a near one sets N last
        bands = self.bands(timebase, cut)
        kinds = [kind for kind, weight in (("near", 3), ("far", 2), ("behind", 1), ("ahead", 1)) if bands[kind]
                 for _ in range(weight)]
        drawn = [self.rng.choice(kinds) for _ in range(self.rng.randrange(1, 7))]
        drawn = sorted(drawn, key=lambda kind: kind != "far")
        locals_ = self.scanner.rings * self.scanner.columns
        singles, entries = [], []
        for kind in drawn:
            stamp = self.rng.randint(*bands[kind])
            crystal = link * self.scanner.crystals_per_link + self.rng.randrange(locals_)
            singles.append((kind, stamp))
            entries.append((crystal, self.rng.randrange(380, 460), stamp & STAMP_MASK))

        epoch_words = lk.epoch_packet(sequence(), epoch)
        self.inserts.append(EpochInsert(link, cycle, timebase, name, epoch, epoch_words[0][0], singles))
        return [epoch_words, lk.singles_packet(sequence(), entries), lk.heartbeat_packet(sequence(), previous)]
