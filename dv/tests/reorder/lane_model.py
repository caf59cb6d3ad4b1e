"""Lane item packing and the reorder reference model."""

import bisect

TIME_W = 48
TIME_MASK = (1 << TIME_W) - 1
HALF = 1 << (TIME_W - 1)
DEPTH = 32

ITEM_SINGLE = 0
ITEM_MARKER = 1
ITEM_OPEN = 2
ITEM_CLOSE = 3
KIND_NAMES = {ITEM_SINGLE: "single", ITEM_MARKER: "marker", ITEM_OPEN: "open", ITEM_CLOSE: "close"}

ENERGY_W = 10
CRYSTAL_W = 18
LINK_W = 5
ITEM_W = 2 + TIME_W + LINK_W + CRYSTAL_W + ENERGY_W


def wrap(t):
    return t & TIME_MASK


def precedes(a, b):
    """Serial-number order: a precedes b."""
    diff = (b - a) & TIME_MASK
    return diff != 0 and diff < HALF


def later(a, b):
    return b if precedes(a, b) else a


def pack(kind, time, link=0, crystal=0, energy=0):
    value = kind
    value = (value << TIME_W) | wrap(time)
    value = (value << LINK_W) | link
    value = (value << CRYSTAL_W) | crystal
    value = (value << ENERGY_W) | energy
    return value


def unpack(value):
    energy = value & ((1 << ENERGY_W) - 1)
    value >>= ENERGY_W
    crystal = value & ((1 << CRYSTAL_W) - 1)
    value >>= CRYSTAL_W
    link = value & ((1 << LINK_W) - 1)
    value >>= LINK_W
    time = value & TIME_MASK
    kind = value >> TIME_W
    return kind, time, link, crystal, energy


class ReorderModel:
    """The lane rule with every release taken as soon as it is due."""

    def __init__(self, start_time, horizon):
        self.horizon = horizon
        self.newest = wrap(start_time)
        self.floor = wrap(start_time - horizon)
        self.held = []  # (elapsed key, order, time, tag)
        self.order = 0
        self.released = []
        self.late = []
        self.overflows = 0

    def _key(self, t):
        # Held times and an arriving single lie within 2^47 of the newest time, so the signed offset from it sorts them
        offset = (t - self.newest) & TIME_MASK
        return offset - (1 << TIME_W) if offset >= HALF else offset

    def single(self, t, tag):
        t = wrap(t)
        # A single that leads the newest time is a forward step, never late even 2^47 LSB or more past the floor
        if precedes(t, self.floor) and not precedes(self.newest, t):
            self.late.append(tag)
            return "late"
        entry = (self._key(t), self.order, t, tag)
        self.order += 1
        bisect.insort(self.held, entry)
        outcome = "held"
        if len(self.held) > DEPTH:
            _, _, oldest, oldest_tag = self.held.pop(0)
            self.released.append((oldest, oldest_tag))
            self.overflows += 1
            self.floor = later(self.floor, oldest)
            outcome = "overflow"
        self.newest = later(self.newest, t)
        self._release()
        return outcome

    def beat(self, h):
        self.newest = later(self.newest, wrap(h))
        self._release()

    def threshold(self):
        return wrap(self.newest - self.horizon)

    def _release(self):
        threshold = self.threshold()
        while self.held and precedes(self.held[0][2], threshold):
            _, _, t, tag = self.held.pop(0)
            self.released.append((t, tag))
        self.floor = later(self.floor, threshold)
        # Re-key the held entries against the new newest time
        self.held = sorted((self._key(t), order, t, tag) for _, order, t, tag in self.held)
