"""Reorder, merge and frame gate"""

from collections import deque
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


# Lag of a lane floor behind T - HORIZON while the lane's singles wait for the merge, in LSB. A single further
# behind than this is late whatever the timing.
LATE_MARGIN = 60000
# Arrivals, and advance of T in LSB, within which a single that T - HORIZON has passed may still be held
RELEASE_ARRIVALS = 4
RELEASE_LSB = 4000


def reorder(arrivals, horizon, depth=32, margin=LATE_MARGIN):
    """Return (late, overflows, at_risk) of one lane.

    arrivals holds the lane's singles (Single) and heartbeat times (unbounded int) in arrival order. A single is
    late when it precedes T - HORIZON by more than margin, or precedes a floor raised by an overflow. A single
    that meets a full buffer releases the older of itself and the oldest held single, which raises the floor.
    Singles whose outcome depends on timing go to at_risk: those behind the newest single's time - HORIZON by up
    to margin, and those that meet a buffer whose count depends on releases still under way. Test stimulus keeps
    this list empty so that the merged stream does not depend on timing.
    """
    late, at_risk = [], []
    overflows = 0
    newest = newest_single = raised = None
    recent = deque(maxlen=RELEASE_ARRIVALS)
    held = []
    for item in arrivals:
        recent.append(newest)
        if not isinstance(item, Single):
            newest = item if newest is None else max(newest, item)
            continue
        time = item.time
        if (newest is not None and time < newest - horizon - margin) or (raised is not None and time < raised):
            late.append(item)
            continue
        if newest_single is not None and time < newest_single - horizon:
            at_risk.append(item)
        newest = time if newest is None else max(newest, time)
        newest_single = time if newest_single is None else max(newest_single, time)

        # Keep the singles that may still be held, and count those surely held
        earlier = recent[0] if recent[0] is not None else newest
        held = [t for t in held if t >= max(earlier, newest - RELEASE_LSB) - horizon]
        surely = [t for t in held if t >= newest - horizon]
        if len(held) >= depth and len(surely) != len(held):
            at_risk.append(item)
        if len(surely) < depth:
            held.append(time)
            continue

        # Release the older of the new single and the oldest held one
        overflows += 1
        oldest = min(surely)
        held = surely
        if time < oldest:
            released = time
        else:
            held.remove(oldest)
            held.append(time)
            released = oldest
        raised = released if raised is None else max(raised, released)
    return late, overflows, at_risk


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
