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


@dataclass
class LaneDisable:
    """Link disable between two arrivals."""

    time: int          # time base at the disable, unbounded


@dataclass
class LaneEnable:
    """Link enable between two arrivals."""

    time: int          # time base loaded into T, unbounded
    spread: int = 0    # LSB by which the enable may come later than time


@dataclass
class LaneResult:
    late: list
    overflows: int
    at_risk: list
    # singles held at a disable, discarded before RELEASED counts them
    discarded: list
    # singles released shortly before a disable, which the flush of the lane FIFO may or may not catch
    flushed: list
    # singles after an enable that are late or not depending on the cycle of the enable
    enable_risk: list


def lane(arrivals, horizon, depth=32, margin=LATE_MARGIN):
    """Reorder outcome of one lane.

    arrivals holds the lane's singles (Single), heartbeat times (unbounded int), LaneDisable and LaneEnable in
    arrival order. A single is late when it precedes T - HORIZON by more than margin, or precedes a floor raised
    by an overflow, or precedes the T - HORIZON loaded at the last enable. It is also late when it precedes
    T - HORIZON and every single the lane took since its last enable is later, because the lane floor then lies
    after it however far the merge has drained the lane. A single that meets a full buffer
    releases the older of itself and the oldest held single, which raises the floor. Singles whose outcome
    depends on timing go to at_risk: those behind the newest single's time - HORIZON by up to margin, and those
    that meet a buffer whose count depends on releases still under way. Test stimulus keeps this list empty so
    that the merged stream does not depend on timing.
    """
    late, at_risk, discarded, flushed, enable_risk = [], [], [], [], []
    overflows = 0
    newest = newest_single = raised = lowest = None
    enable_floor, enable_spread = None, 0
    recent = deque(maxlen=RELEASE_ARRIVALS)
    held = []
    accepted = []
    for item in arrivals:
        # Flush the reorder buffer and the lane FIFO at a disable
        if isinstance(item, LaneDisable):
            if newest is not None:
                surely = [s for s in held if s.time >= newest - horizon]
                gone = {id(s) for s in surely}
                discarded += surely
                flushed += [s for s in accepted if id(s) not in gone and s.time >= newest - horizon - margin]
            newest = newest_single = raised = enable_floor = lowest = None
            recent.clear()
            held, accepted = [], []
            continue

        # Start again from the time base at an enable
        if isinstance(item, LaneEnable):
            newest = item.time
            enable_floor, enable_spread = item.time - horizon, item.spread
            newest_single = raised = lowest = None
            recent.clear()
            held, accepted = [], []
            continue

        recent.append(newest)
        if not isinstance(item, Single):
            newest = item if newest is None else max(newest, item)
            continue
        time = item.time
        if enable_floor is not None and time < enable_floor:
            late.append(item)
            continue
        if (newest is not None and time < newest - horizon - margin) or (raised is not None and time < raised):
            late.append(item)
            continue
        if newest is not None and time < newest - horizon and (lowest is None or time < lowest):
            late.append(item)
            continue
        if enable_floor is not None and time < enable_floor + enable_spread:
            enable_risk.append(item)
        if newest_single is not None and time < newest_single - horizon:
            at_risk.append(item)
        newest = time if newest is None else max(newest, time)
        newest_single = time if newest_single is None else max(newest_single, time)
        lowest = time if lowest is None else min(lowest, time)
        accepted.append(item)

        # Keep the singles that may still be held, and count those surely held
        earlier = recent[0] if recent[0] is not None else newest
        held = [s for s in held if s.time >= max(earlier, newest - RELEASE_LSB) - horizon]
        surely = [s for s in held if s.time >= newest - horizon]
        if len(held) >= depth and len(surely) != len(held):
            at_risk.append(item)
        if len(surely) < depth:
            held.append(item)
            continue

        # Release the older of the new single and the oldest held one
        overflows += 1
        oldest = min(surely, key=lambda s: s.time)
        held = surely
        if time < oldest.time:
            released = time
        else:
            held.remove(oldest)
            held.append(item)
            released = oldest.time
        raised = released if raised is None else max(raised, released)
    return LaneResult(late, overflows, at_risk, discarded, flushed, enable_risk)


def reorder(arrivals, horizon, depth=32, margin=LATE_MARGIN):
    """Return (late, overflows, at_risk) of one lane, as lane() gives them."""
    result = lane(arrivals, horizon, depth, margin)
    return result.late, result.overflows, result.at_risk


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


@dataclass
class Floor:
    """Merge floor as an item of the frame gate; time None is the infinite floor of a merge with no lane. A raised
    floor is the limit a lane head is raised to while its next item lies further past the gate's last item."""

    time: int = None
    raised: bool = False


# Farthest a lane head's next item may lie past the last single or floor the gate took
HEAD_STEP = 1 << 46


def raise_floors(items, previous=None):
    """Put raised floors among the gate items, so that no item lies more than HEAD_STEP past the one before.

    previous is the gate's last item before items, None or NO_ITEM when it has none. The first item after an
    infinite floor is not limited, because the gate then starts again from one item per lane head.
    """
    out = []
    last = previous if isinstance(previous, int) else None
    for item in items:
        if item.time is None:
            out.append(item)
            last = None
            continue

        # Step the floor up to the item, one head limit at a time
        while last is not None and item.time - last > HEAD_STEP:
            last += HEAD_STEP
            out.append(Floor(last, raised=True))
        out.append(item)
        last = item.time
    return out


def passes_frame(time, previous, frame):
    """True when an item past the stop has passed the whole frame since the previous item."""
    elapsed, before = frame.elapsed(time), frame.elapsed(previous)
    wrapped = elapsed < before and elapsed < TIME_MOD // 2
    return wrapped or (before < frame.length and not precedes(time, previous))


# Previous item of a gate that has taken no item since reset
NO_ITEM = "none"


def frame_gate(items, frame, previous=None):
    """Return (passed, counters, opened, closed) of one armed frame.

    items are the singles (Single) and merge floors (Floor) after the arm in merge order, previous the time of
    the last item taken before the arm. Without it the previous item is taken just before the start, where the
    merge floor is when it lags the time base. With NO_ITEM the first item opens the frame only when it is inside.
    """
    counters = [0] * 4
    passed = []
    state = "armed"
    opened = False
    previous = frame.start - 1 if previous is None else previous
    for item in items:
        # Close at once on a merge with no lane
        if isinstance(item, Floor) and item.time is None:
            opened = opened or state == "armed"
            state = "closed"
            continue

        time = item.time
        elapsed = frame.elapsed(time)
        if state == "armed":
            # A raised floor inside the frame counts only as the previous item
            if elapsed < frame.length:
                if not (isinstance(item, Floor) and item.raised):
                    state, opened = "open", True
            elif previous is not NO_ITEM and passes_frame(time, previous, frame):
                state, opened = "closed", True
        elif state == "open" and elapsed >= frame.length:
            state = "closed"
        previous = time
        if not isinstance(item, Single):
            continue

        # Count the single by the gate state
        if state == "open":
            counters[MERGED] += 1
            passed.append(item)
        elif state == "armed":
            counters[BEFORE_START] += 1
        else:
            counters[AFTER_STOP] += 1
    return passed, counters, opened, state == "closed"


def gate(merged, frame):
    """Split a merged stream of singles all merged after the arm into (inside, counters)."""
    passed, counters, _, _ = frame_gate(merged, frame)
    return passed, counters


def frame_gate_long(items, frame, previous=None):
    """frame_gate on long times: the frame start and every item time are unbounded.

    An item is inside when it lies from the start up to the stop on that time line, however far it lags the start,
    and an armed frame passes whole at the first item at or past the stop. A raised floor inside the frame does not
    open it. As in frame_gate, with NO_ITEM the first item opens the frame only when it is inside.
    """
    counters = [0] * 4
    passed = []
    state = "armed"
    opened = False
    for item in items:
        # Close at once on a merge with no lane
        if isinstance(item, Floor) and item.time is None:
            opened = opened or state == "armed"
            state = "closed"
            continue

        offset = item.time - frame.start
        inside_now = 0 <= offset < frame.length
        if state == "armed":
            if inside_now and not getattr(item, "raised", False):
                state, opened = "open", True
            elif offset >= frame.length and previous is not NO_ITEM:
                state, opened = "closed", True
        elif state == "open" and not inside_now:
            state = "closed"
        previous = item.time
        if not isinstance(item, Single):
            continue

        # Count the single by the gate state
        if state == "open":
            counters[MERGED] += 1
            passed.append(item)
        elif state == "armed":
            counters[BEFORE_START] += 1
        else:
            counters[AFTER_STOP] += 1
    return passed, counters, opened, state == "closed"
