"""Reference model of the prompt coincidence grouping, from the interface specification."""

from dataclasses import dataclass

TIME_MASK = (1 << 48) - 1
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


def time_before(a, b):
    """True when a precedes b in serial-number order."""
    difference = (b - a) & TIME_MASK
    return difference != 0 and difference < HALF_RANGE


def default_acceptance():
    """Every bit above the diagonal set: any two different sectors."""
    return [sum(1 << b for b in range(a + 1, MAX_LINKS)) for a in range(MAX_LINKS)]


def sectors_accepted(table, a, b):
    low, high = min(a, b), max(a, b)
    return bool((table[low] >> high) & 1)


def group_singles(singles, window, policy, table, depth):
    """Return (pairs, counters) for the singles of one frame in stream order."""
    pairs = []
    counts = dict.fromkeys(COUNTER_NAMES, 0)
    for index, opener in enumerate(singles):
        partners = [later for later in singles[index + 1:]
                    if ((later.time - opener.time) & TIME_MASK) <= window]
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
    last_time = None

    def flush():
        pairs, frame_counts = group_singles(singles, window, policy, table, depth)
        events.extend(("pair", opener, partner) for opener, partner in pairs)
        for name in COUNTER_NAMES:
            counts[name] += frame_counts[name]
        singles.clear()

    for item in items:
        if item.kind in (ITEM_SINGLE, ITEM_MARKER):
            if last_time is not None:
                assert not time_before(item.single.time, last_time), "stimulus out of order"
            last_time = item.single.time
        if item.kind == ITEM_SINGLE:
            singles.append(item.single)
        elif item.kind == ITEM_OPEN:
            flush()
            events.append(("open", item))
            last_time = None
        elif item.kind == ITEM_CLOSE:
            flush()
            events.append(("close", item))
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
    floor = None
    held = []
    last_sent = None

    def send():
        nonlocal last_sent
        output_floor = held[0].time if held else floor
        if markers is None or output_floor is None:
            return
        if not markers or output_floor != last_sent:
            markers.append(output_floor)
            last_sent = output_floor

    for item in items:
        if item.kind in (ITEM_SINGLE, ITEM_MARKER):
            floor = item.single.time
            held[:] = [s for s in held if not window < ((floor - s.time) & TIME_MASK) < HALF_RANGE]
            if item.kind == ITEM_SINGLE:
                held.append(item.single)
                assert len(held) < depth, "settled floors do not model an overflow"
            send()
        elif item.kind == ITEM_OPEN:
            held.clear()
            floor = None
            markers = []
            frames.append(markers)
            send()
        elif item.kind == ITEM_CLOSE:
            held.clear()
            send()
            markers = None
    return frames
