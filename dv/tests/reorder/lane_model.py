"""Lane item packing and the reorder reference model."""

import bisect

TIME_W = 48
TIME_MASK = (1 << TIME_W) - 1
ERA_W = 16
ERA_MASK = (1 << ERA_W) - 1
LONG_MASK = (1 << (TIME_W + ERA_W)) - 1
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


def era(t):
    """Era of a long time, as the era ports carry it."""
    return (t >> TIME_W) & ERA_MASK


def precedes(a, b):
    """Serial-number order: a precedes b."""
    diff = (b - a) & TIME_MASK
    return diff != 0 and diff < HALF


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
    """The lane rule on long times, with every release due as soon as the threshold passes it.

    Times are exact Python integers, so the model needs no serial order. Every item the lane places on its output lies
    less than 2^47 LSB past the item placed before it. While the newest time lies STEP_LAG or more past the last item
    placed, the floor moves to STEP past that item and a single is placed only while it lies less than STEP past it.
    Otherwise the floor follows the threshold. No item is taken that would move the newest time LAG_LIMIT or more past
    the last item placed. While such an item waits and the newest time lies less than HALF past the last item placed,
    the newest time steps STEP toward it, also while the output is held. With a free output every item is placed at
    once, so the floor reaches the threshold in moves below 2^47.
    """

    def __init__(self, start_time, horizon):
        self.horizon = horizon
        self.newest = start_time
        self.floor = start_time - horizon
        self.cut = self.floor  # floor of a lane whose output is never held, which judges a single late
        self.sent = self.floor  # last item placed on the output
        self.held = []  # (time, order, tag)
        self.order = 0
        self.released = []
        self.unsent = []  # released singles not yet placed
        self.waiting = []  # items the lag hold keeps out
        self.markers = []  # markers placed after the initial floor
        self.late = []
        self.overflows = 0
        self.steps = 0  # steps of the newest time toward a waiting item
        self.output_held = False
        self.slot = False  # a held output that is empty takes one more item

    def hold_output(self, empty=True):
        """Hold the output, which with empty takes one more item and keeps it on offer."""
        self.output_held = True
        self.slot = empty

    def free_output(self):
        """Let the output take every item again."""
        self.output_held = False
        self._settle()

    def single(self, t, tag):
        if self.waiting or self._lag_hold(t):
            self.waiting.append((ITEM_SINGLE, t, tag))
            self._settle()
            return "waiting"
        return self._single(t, tag)

    def beat(self, h):
        if self.waiting or self._lag_hold(h):
            self.waiting.append((ITEM_MARKER, h, 0))
            self._settle()
            return
        self._beat(h)

    def threshold(self):
        return self.newest - self.horizon

    def _lag_hold(self, t):
        return t > self.newest and t - self.sent >= LAG_LIMIT

    def _single(self, t, tag):
        if t < self.cut:
            self.late.append(tag)
            return "late"
        bisect.insort(self.held, (t, self.order, tag))
        self.order += 1
        outcome = "held"
        if len(self.held) > DEPTH:
            oldest, _, oldest_tag = self.held.pop(0)
            self.released.append((oldest, oldest_tag))
            self.unsent.append(oldest)
            self.overflows += 1
            self.cut = max(self.cut, oldest)
            outcome = "overflow"
        self.newest = max(self.newest, t)
        self._release()
        self._settle()
        return outcome

    def _beat(self, h):
        self.newest = max(self.newest, h)
        self._release()
        self._settle()

    def _release(self):
        threshold = self.threshold()
        while self.held and self.held[0][0] < threshold:
            t, _, tag = self.held.pop(0)
            self.released.append((t, tag))
            self.unsent.append(t)
        self.cut = max(self.cut, threshold)

    def _place(self):
        if self.output_held and not self.slot:
            return False
        self.slot = False
        return True

    def _catch_up(self):
        """Step the newest time toward an item that the lag hold keeps out."""
        if not self.waiting or not self._lag_hold(self.waiting[0][1]) or self.newest - self.sent >= HALF:
            return False
        self.newest += STEP
        self.steps += 1
        self._release()
        return True

    def _settle(self):
        """Place what the output takes, take the items the lag hold kept out and move the floor."""
        while True:
            stepping = self.newest - self.sent >= STEP_LAG
            if self.unsent and (not stepping or self.unsent[0] - self.sent < STEP):
                if not self._place():
                    break
                self.sent = self.unsent.pop(0)
                self.floor = max(self.floor, self.sent)
                continue
            if self.waiting and not self._lag_hold(self.waiting[0][1]):
                kind, t, tag = self.waiting.pop(0)
                if kind == ITEM_SINGLE:
                    self._single(t, tag)
                else:
                    self._beat(t)
                continue
            target = self.sent + STEP if stepping else self.threshold()
            if self.unsent:
                target = min(self.unsent[0], target)
            self.floor = max(self.floor, target)
            if self.floor != self.sent:
                if not self._place():
                    break
                self.sent = self.floor
                self.markers.append(self.floor)
                continue
            if not self._catch_up():
                return

        # Step on behind the held output, which keeps the last item placed
        while self._catch_up():
            pass
