"""Reorder, merge and frame gate"""

from dataclasses import dataclass

from .timebase import TIME_MASK, TIME_MOD, precedes

# Per-stage counter indices
BEFORE_START = 0
AFTER_STOP = 1
BETWEEN_FRAMES = 2
MERGED = 3


@dataclass
class Single:
    time: int          # calibrated time, unbounded (the model's own time line)
    link: int
    crystal: int
    energy: int        # calibrated energy
    arrival: int       # arrival index within the lane
    raw_time: int = 0
    raw_energy: int = 0

    @property
    def time48(self):
        return self.time & TIME_MASK

    def key(self):
        return (self.time, self.link, self.arrival)


def lane_order_check(singles, horizon, depth=32):
    """Return the singles of one lane that could be late or stuck behind a full buffer.

    A single is at risk when its calibrated time is more than the horizon before the newest time seen, because
    the lane may already have sent a floor past it, or when it arrives with depth singles still held (within the
    horizon of the newest time), because the buffer may overflow. Test stimulus keeps this list empty so that the
    merged stream does not depend on timing.
    """
    at_risk = []
    newest = None
    held = []
    for single in singles:
        if newest is not None and single.time < newest - horizon:
            at_risk.append(single)
        newest = single.time if newest is None else max(newest, single.time)
        held = [t for t in held if t >= newest - horizon]
        if len(held) >= depth:
            at_risk.append(single)
        held.append(single.time)
    return at_risk


def merge(lanes):
    """Merge lanes (lists of Single in arrival order) by (time, link, arrival)."""
    merged = []
    for lane in lanes:
        ordered = sorted(lane, key=lambda s: (s.time, s.arrival))
        merged.extend(ordered)
    merged.sort(key=Single.key)
    return merged


def inside(time, start, length):
    return ((time - start) & TIME_MASK) < length


@dataclass
class Frame:
    start: int
    stop: int
    number: int = 0

    @property
    def length(self):
        return (self.stop - self.start) & TIME_MASK

    def contains(self, time):
        return inside(time, self.start, self.length)

    def elapsed(self, time):
        return (time - self.start) & TIME_MASK


def gate(merged, frame):
    """Split a merged stream of singles all merged after the arm into (inside, counters)."""
    counters = [0] * 4
    passed = []
    state = "armed"
    for single in merged:
        t = single.time48
        if state == "armed":
            if precedes(t, frame.start & TIME_MASK):
                counters[BEFORE_START] += 1
                continue
            state = "open"
        if state == "open":
            if frame.elapsed(t) < frame.length:
                counters[MERGED] += 1
                passed.append(single)
                continue
            state = "closed"
        counters[AFTER_STOP] += 1
    return passed, counters
