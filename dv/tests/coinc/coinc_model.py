"""Reference model of the prompt coincidence grouping, from the interface specification."""

from dataclasses import dataclass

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

COUNTER_NAMES = ("GROUPS", "PAIRS", "MULTIPLES", "REJECTS", "OVERFLOWS")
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


def sext48(value):
    value &= TIME_MASK
    return value - TIME_MOD if value >> 47 else value


# Place each item of a frame by its serial distance from the item before it, and never compare two stored times
# directly. A frame can run far past 2^47 LSB, while neighbours in the time-ordered stream stay within 2^47 LSB.
class FrameLine:
    """Positions of a frame's items on one unbounded line, from the frame start at 0."""

    def __init__(self, start):
        self.time = start
        self.position = 0

    def place(self, time):
        self.position += sext48(time - self.time)
        self.time = time
        return self.position


def default_acceptance():
    """Every bit above the diagonal set: any two different sectors."""
    return [sum(1 << b for b in range(a + 1, MAX_LINKS)) for a in range(MAX_LINKS)]


def sectors_accepted(table, a, b):
    low, high = min(a, b), max(a, b)
    return bool((table[low] >> high) & 1)


def group_singles(singles, window, policy, table, depth, positions=None):
    """Return (pairs, counters) for the singles of one frame in stream order.

    positions holds the singles' places on the frame's line, by default on a line from the first single.
    """
    pairs = []
    counts = dict.fromkeys(COUNTER_NAMES, 0)
    if positions is None:
        line = FrameLine(singles[0].time if singles else 0)
        positions = [line.place(single.time) for single in singles]
    for index, opener in enumerate(singles):
        partners = [later for later, position in zip(singles[index + 1:], positions[index + 1:])
                    if position - positions[index] <= window]
        k = len(partners)
        if k == 0:
            continue
        counts["GROUPS"] += 1
        if k >= depth:
            counts["OVERFLOWS"] += 1
            continue
        accepted = [p for p in partners if sectors_accepted(table, opener.link, p.link)]
        if k == 1:
            counts["REJECTS"] += 1 - len(accepted)
            chosen = accepted
        else:
            counts["MULTIPLES"] += 1
            if policy == POLICY_DISCARD:
                chosen = []
            else:
                counts["REJECTS"] += k - len(accepted)
                if policy == POLICY_TAKE_ALL:
                    chosen = accepted
                else:
                    chosen = []
                    for partner in accepted:
                        if not chosen or partner.energy > chosen[0].energy:
                            chosen = [partner]
        for partner in chosen:
            pairs.append((opener, partner))
    counts["PAIRS"] = len(pairs)
    return pairs, counts


def reference(items, window, policy, table, depth):
    """Return the expected non-marker output events and counters for an item stream.

    Events are ("open", item), ("pair", opener, partner) and ("close", item).
    """
    events = []
    counts = dict.fromkeys(COUNTER_NAMES, 0)
    singles = []
    positions = []
    line = None
    last = None

    def flush():
        pairs, frame_counts = group_singles(singles, window, policy, table, depth, positions)
        events.extend(("pair", opener, partner) for opener, partner in pairs)
        for name in COUNTER_NAMES:
            counts[name] += frame_counts[name]
        singles.clear()
        positions.clear()

    for item in items:
        if item.kind in (ITEM_SINGLE, ITEM_MARKER):
            if line is None:
                line = FrameLine(item.single.time)
            position = line.place(item.single.time)
            assert last is None or position >= last, "stimulus out of order"
            last = position
        if item.kind == ITEM_SINGLE:
            singles.append(item.single)
            positions.append(position)
        elif item.kind == ITEM_OPEN:
            flush()
            events.append(("open", item))
            line = FrameLine(item.single.time)
            last = None
        elif item.kind == ITEM_CLOSE:
            flush()
            events.append(("close", item))
            line = None
            last = None
    flush()
    return events, counts


def settled_markers(items, window, depth):
    """Return the marker times of each frame for a stream fed one item at a time.

    The engine must have gone idle before each item arrives, so every floor step is seen.
    An opener is held until the input floor passes opener + window or a frame item arrives.
    A frame open forgets the input floor, so a frame sends no marker before its first single or marker.
    """
    frames = []
    markers = None
    line = None
    floor = None
    held = []
    last_sent = None

    def send():
        nonlocal last_sent
        output_floor = held[0][0].time if held else floor
        if markers is None or output_floor is None:
            return
        if not markers or output_floor != last_sent:
            markers.append(output_floor)
            last_sent = output_floor

    for item in items:
        if item.kind in (ITEM_SINGLE, ITEM_MARKER):
            if line is None:
                line = FrameLine(item.single.time)
            floor = item.single.time
            position = line.place(floor)
            held[:] = [(s, p) for s, p in held if position - p <= window]
            if item.kind == ITEM_SINGLE:
                held.append((item.single, position))
                assert len(held) < depth, "settled floors do not model an overflow"
            send()
        elif item.kind == ITEM_OPEN:
            held.clear()
            line = FrameLine(item.single.time)
            floor = None
            markers = []
            frames.append(markers)
            send()
        elif item.kind == ITEM_CLOSE:
            held.clear()
            send()
            line = None
            markers = None
    return frames
