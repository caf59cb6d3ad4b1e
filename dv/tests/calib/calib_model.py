"""Reference model of the calibration unit, written from the calibration and bank selection rules."""

MASK48 = (1 << 48) - 1
HALF48 = 1 << 47
ENERGY_MAX = 1023

ITEM_SINGLE = 0
ITEM_MARKER = 1

COUNTER_NAMES = ["ENERGY_REJECTS", "CALIB_LATE"]
ENERGY_REJECTS, CALIB_LATE = range(2)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def precedes(a, b):
    difference = (b - a) & MASK48
    return difference != 0 and difference < HALF48


def pack_entry(time_offset, gain, energy_offset, window_low, window_high):
    return ((time_offset & 0x7FF) | ((gain & 0xFFF) << 11) | ((energy_offset & 0x7FF) << 23)
            | ((window_low & 0x3FF) << 34) | ((window_high & 0x3FF) << 44))


def unpack_entry(entry):
    return (sext(entry, 11), (entry >> 11) & 0xFFF, sext(entry >> 23, 11), (entry >> 34) & 0x3FF,
            (entry >> 44) & 0x3FF)


class Item:
    __slots__ = ("kind", "time", "link", "crystal", "energy")

    def __init__(self, kind, time, link, crystal=0, energy=0):
        self.kind, self.time, self.link, self.crystal, self.energy = kind, time, link, crystal, energy

    def key(self):
        return (self.kind, self.time, self.link, self.crystal, self.energy)

    def __eq__(self, other):
        return self.key() == other.key()

    def __repr__(self):
        name = "S" if self.kind == ITEM_SINGLE else "M"
        return f"{name}(t={self.time:#x}, link={self.link}, crystal={self.crystal:#x}, e={self.energy})"


class CalibModel:
    """Bank state, two table banks and the arithmetic of one lane.

    The model orders times by their true distance. It follows the time base through its forward steps, each below
    2^47, and places S, the lane floor and every single at the value nearest to the time base of that moment.
    """

    def __init__(self, local_bits):
        self.local_bits = local_bits
        self.reset()

    def reset(self):
        self.banks = [{}, {}]
        self.active = 0
        self.pending = False
        self.swap_time = 0
        self.late_check = False
        self.expired = False
        self.counters = [0, 0]
        self.items = []
        self.timebase_true = None
        self.timebase_last = 0

    # Host side

    def write(self, index, entry):
        self.banks[1 - self.active][index] = entry

    def read(self, index):
        return self.banks[1 - self.active].get(index)

    # True time

    def true_time(self, time):
        """Place a 48-bit time at the value nearest to the time base."""
        return self.timebase_true + sext(time - self.timebase_last, 48)

    # Swap state

    def arm(self, swap_time):
        self.swap_time = self.true_time(swap_time)
        self.pending = True
        self.late_check = False
        self.expired = False

    def floor(self, lane_floor):
        # A check that expired while the swap was pending stays off
        if self.pending and self.true_time(lane_floor) >= self.swap_time:
            self.pending = False
            self.active ^= 1
            self.late_check = not self.expired

    def timebase(self, timebase, limit):
        timebase &= MASK48
        if self.timebase_true is None:
            self.timebase_true = timebase
        else:
            self.timebase_true += (timebase - self.timebase_last) & MASK48
        self.timebase_last = timebase
        # A time base still before S is not past it
        elapsed = self.timebase_true - self.swap_time
        if (self.pending or self.late_check) and elapsed >= 2 * limit:
            self.expired = True
            self.late_check = False

    # Singles

    def bank_of(self, time):
        before = self.true_time(time) < self.swap_time
        return self.active ^ int(self.pending and not before)

    def item(self, item):
        if item.kind != ITEM_SINGLE:
            self.items.append(item)
            return
        before = self.true_time(item.time) < self.swap_time
        if self.late_check and before:
            self.counters[CALIB_LATE] += 1
            return
        index = item.crystal & ((1 << self.local_bits) - 1)
        entry = self.banks[self.bank_of(item.time)][index]
        time_offset, gain, energy_offset, window_low, window_high = unpack_entry(entry)
        time = (item.time + time_offset) & MASK48
        energy_sum = ((item.energy * gain) >> 10) + energy_offset
        energy = min(max(energy_sum, 0), ENERGY_MAX)
        if not window_low <= energy <= window_high:
            self.counters[ENERGY_REJECTS] += 1
            return
        self.items.append(Item(ITEM_SINGLE, time, item.link, item.crystal, energy))
