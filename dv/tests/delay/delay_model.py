"""Reference model of the delayed coincidence engine, from the interface specification."""

import sys
from bisect import bisect_left, bisect_right
from collections import deque
from dataclasses import dataclass
from pathlib import Path

# Take the frame placement shared with the prompt engine's model
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "coinc"))

from coinc_model import FrameLine  # noqa: E402

TIME_MOD = 1 << 48
TIME_MASK = TIME_MOD - 1
HALF_RANGE = 1 << 47

ITEM_SINGLE = 0
ITEM_MARKER = 1
ITEM_OPEN = 2
ITEM_CLOSE = 3

POLICY_DISCARD = 0
POLICY_TAKE_ALL = 1
POLICY_HIGHEST = 2

CLASS_DELAYED = 1

COUNTER_NAMES = ("GROUPS", "PAIRS", "MULTIPLES", "REJECTS", "OVERFLOWS", "DELAY_LINE_DROPS")
MAX_LINKS = 24


@dataclass(frozen=True)
class Single:
    time: int
    link: int
    crystal: int
    energy: int


@dataclass(frozen=True)
class Item:
    kind: int
    single: Single


@dataclass(frozen=True)
class Pause:
    """Idle cycles for the driver; the model ignores them."""
    cycles: int


def beyond(opener, later, window):
    """True when later lies after the window [opener, opener + window]."""
    difference = (later - opener) & TIME_MASK
    return window < difference < HALF_RANGE


def default_acceptance():
    """Every bit above the diagonal set: any two different sectors."""
    return [sum(1 << b for b in range(a + 1, MAX_LINKS)) for a in range(MAX_LINKS)]


def sectors_accepted(table, a, b):
    low, high = min(a, b), max(a, b)
    return bool((table[low] >> high) & 1)


def delayed_copy(single, delay):
    return Single((single.time + delay) & TIME_MASK, single.link, single.crystal, single.energy)


def decide(copy, partners, policy, table, depth, counts):
    """Pairs of one group under the grouping rule, counting its outcome."""
    k = len(partners)
    if k == 0:
        return []
    counts["GROUPS"] += 1
    if k >= depth:
        counts["OVERFLOWS"] += 1
        return []
    accepted = [p for p in partners if sectors_accepted(table, copy.link, p.link)]
    if k == 1:
        counts["REJECTS"] += 1 - len(accepted)
        return [(copy, p) for p in accepted]
    counts["MULTIPLES"] += 1
    if policy == POLICY_DISCARD:
        return []
    counts["REJECTS"] += k - len(accepted)
    if policy == POLICY_TAKE_ALL:
        return [(copy, p) for p in accepted]
    if not accepted:
        return []
    best = accepted[0]
    for partner in accepted[1:]:
        if copy.energy + partner.energy > copy.energy + best.energy:
            best = partner
    return [(copy, best)]


class Frame:
    """Originals and kept copies of one frame, with their positions on the frame's line."""

    def __init__(self, start):
        self.line = FrameLine(start)
        self.originals = []
        self.positions = []
        self.copies = []

    def add(self, single):
        self.originals.append(single)
        self.positions.append(self.line.place(single.time))

    def received(self, copy_position, window):
        """Number of originals so far with 0 <= u - t' <= window."""
        return len(self.partners(copy_position, window))

    def partners(self, copy_position, window):
        """Originals u with 0 <= u - t' <= window, in stream order."""
        low = bisect_left(self.positions, copy_position)
        high = bisect_right(self.positions, copy_position + window)
        return self.originals[low:high]


class Line:
    """Count of the delay line, with copies leaving in write order at most one a cycle."""

    def __init__(self, depth):
        self.depth = depth
        self.copies = deque()
        self.decided = deque()
        self.last_leave = None

    def clear(self):
        self.copies.clear()
        self.decided.clear()
        self.last_leave = None

    def decide(self, cycle, closed):
        """Mark the oldest copies that closed(copy) accepts as decided in cycle."""
        while len(self.decided) < len(self.copies) and closed(self.copies[len(self.decided)]):
            self.decided.append(cycle)

    def leave_before(self, cycle):
        """Let decided copies leave in the cycles before cycle."""
        while self.decided:
            earliest = self.decided[0] + 1
            if self.last_leave is not None:
                earliest = max(earliest, self.last_leave + 1)
            if earliest >= cycle:
                break
            self.decided.popleft()
            self.copies.popleft()
            self.last_leave = earliest

    def full(self):
        return len(self.copies) == self.depth


def take_cycles(items):
    """Cycles of an input that takes every item at once, with Pause items as idle cycles."""
    cycles = []
    cycle = 0
    for item in items:
        if isinstance(item, Pause):
            cycle += item.cycles
        else:
            cycles.append(cycle)
            cycle += 1
    return cycles


def reference(items, window, delay, policy, table, depth, line_depth, cycles=None):
    """Return (events, counts) for an item stream.

    Events are ("open", time), ("pair", copy, partner) and ("close", time) in output order.
    cycles holds the cycle in which the engine takes each item other than a Pause, by default
    one item a cycle. A copy is decided once the input floor passes t' + window, once it has
    depth partners (the full original buffer then holds the input until the copy is decided),
    or at frame close. Decided copies leave the line's count in write order, at most one a
    cycle, from the cycle after the item that decided them.

    The model does not limit leaving to the line's output buffer, so its drop counts hold while
    the engine compares decided copies as they come, or while a held output keeps fewer decided
    copies waiting than that buffer holds. Input handshake cycles serve as take cycles, which
    is exact except for an item that waits in the input register through a stall.
    """
    if cycles is None:
        cycles = take_cycles(items)
    taken = [item for item in items if not isinstance(item, Pause)]
    assert len(cycles) == len(taken), f"{len(cycles)} cycles for {len(taken)} items"
    events = []
    counts = dict.fromkeys(COUNTER_NAMES, 0)
    frame = None
    line = Line(line_depth)
    floor = None
    for item, cycle in zip(taken, cycles):
        kind, single = item.kind, item.single
        if kind == ITEM_OPEN:
            events.append(("open", single.time))
            frame = Frame(single.time)
            line.clear()
            floor = None
        elif kind == ITEM_CLOSE:
            if frame is not None:
                for copy, position in frame.copies:
                    partners = frame.partners(position, window)
                    for pair in decide(copy, partners, policy, table, depth, counts):
                        events.append(("pair",) + pair)
            events.append(("close", single.time))
            frame = None
            line.clear()
        elif kind == ITEM_MARKER and frame is not None:
            floor = frame.line.place(single.time)
        elif kind == ITEM_SINGLE and frame is not None:
            line.leave_before(cycle)
            frame.add(single)
            if line.full():
                counts["DELAY_LINE_DROPS"] += 1
            else:
                copy = (delayed_copy(single, delay), frame.positions[-1] + delay)
                line.copies.append(copy)
                frame.copies.append(copy)
            floor = frame.positions[-1]
        if frame is not None and floor is not None:
            line.decide(cycle, lambda copy: floor - copy[1] > window or frame.received(copy[1], window) >= depth)
    counts["PAIRS"] = sum(1 for event in events if event[0] == "pair")
    return events, counts
