"""Lane item packing and the reorder reference model."""

import bisect

TIME_W = 48
TIME_MASK = (1 << TIME_W) - 1
HALF = 1 << (TIME_W - 1)
STEP = 1 << (TIME_W - 2)
LAG_LIMIT = 3 * STEP
STEP_LAG = STEP + (1 << 20)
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
    """The lane rule with every release due as soon as the threshold passes it.

    Every item the lane places on its output lies less than 2^47 LSB past the item placed before it. While the newest
    time lies STEP_LAG or more past the last item placed, the floor moves to STEP past that item and a single is
    placed only while it lies less than STEP past it. Otherwise the floor follows the threshold. No item is taken
    that would move the newest time LAG_LIMIT or more past the last item placed. With a free output every item is
    placed at once, so the floor reaches the threshold in moves below 2^47.
    """

    def __init__(self, start_time, horizon):
        self.horizon = horizon
        self.newest = wrap(start_time)
        self.floor = wrap(start_time - horizon)
        self.cut = self.floor  # floor of a lane whose output is never held, which judges a single late
        self.sent = self.floor  # last item placed on the output
        self.held = []  # (elapsed key, order, time, tag)
        self.order = 0
        self.released = []
        self.unsent = []  # released singles not yet placed
        self.waiting = []  # items the lag hold keeps out
        self.markers = []  # markers placed after the initial floor
        self.late = []
        self.overflows = 0
        self.output_held = False
        self.slot = False  # a held output that is empty takes one more item

    def _key(self, t):
        # Held times and an arriving single lie within 2^47 of the newest time, so the signed offset from it sorts them
        offset = (t - self.newest) & TIME_MASK
        return offset - (1 << TIME_W) if offset >= HALF else offset

    def hold_output(self, empty=True):
        """Hold the output, which with empty takes one more item and keeps it on offer."""
        self.output_held = True
        self.slot = empty

    def free_output(self):
        """Let the output take every item again."""
        self.output_held = False
        self._settle()

    def single(self, t, tag):
        t = wrap(t)
        if self.waiting or self._lag_hold(t):
            self.waiting.append((ITEM_SINGLE, t, tag))
            return "waiting"
        return self._single(t, tag)

    def beat(self, h):
        h = wrap(h)
        if self.waiting or self._lag_hold(h):
            self.waiting.append((ITEM_MARKER, h, 0))
            return
        self._beat(h)

    def threshold(self):
        return wrap(self.newest - self.horizon)

    def _lag_hold(self, t):
        return precedes(self.newest, t) and ((t - self.sent) & TIME_MASK) >= LAG_LIMIT

    def _single(self, t, tag):
        # A single that leads the newest time is a forward step, never late even 2^47 LSB or more past the floor
        if precedes(t, self.cut) and not precedes(self.newest, t):
            self.late.append(tag)
            return "late"
        entry = (self._key(t), self.order, t, tag)
        self.order += 1
        bisect.insort(self.held, entry)
        outcome = "held"
        if len(self.held) > DEPTH:
            _, _, oldest, oldest_tag = self.held.pop(0)
            self.released.append((oldest, oldest_tag))
            self.unsent.append(oldest)
            self.overflows += 1
            self.cut = later(self.cut, oldest)
            outcome = "overflow"
        self.newest = later(self.newest, t)
        self._release()
        return outcome

    def _beat(self, h):
        self.newest = later(self.newest, h)
        self._release()

    def _release(self):
        threshold = self.threshold()
        while self.held and precedes(self.held[0][2], threshold):
            _, _, t, tag = self.held.pop(0)
            self.released.append((t, tag))
            self.unsent.append(t)
        self.cut = later(self.cut, threshold)
        # Re-key the held entries against the new newest time
        self.held = sorted((self._key(t), order, t, tag) for _, order, t, tag in self.held)
        self._settle()

    def _place(self):
        if self.output_held and not self.slot:
            return False
        self.slot = False
        return True

    def _settle(self):
        """Place what the output takes, take the items the lag hold kept out and move the floor."""
        while True:
            stepping = ((self.newest - self.sent) & TIME_MASK) >= STEP_LAG
            if self.unsent and (not stepping or ((self.unsent[0] - self.sent) & TIME_MASK) < STEP):
                if not self._place():
                    return
                self.sent = self.unsent.pop(0)
                self.floor = later(self.floor, self.sent)
                continue
            if self.waiting and not self._lag_hold(self.waiting[0][1]):
                kind, t, tag = self.waiting.pop(0)
                if kind == ITEM_SINGLE:
                    self._single(t, tag)
                else:
                    self._beat(t)
                continue
            target = wrap(self.sent + STEP) if stepping else self.threshold()
            if self.unsent:
                target = self.unsent[0] if precedes(self.unsent[0], target) else target
            self.floor = later(self.floor, target)
            if self.floor != self.sent:
                if not self._place():
                    return
                self.sent = self.floor
                self.markers.append(self.floor)
                continue
            return
