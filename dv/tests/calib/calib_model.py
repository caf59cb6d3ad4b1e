"""Reference model of the calibration unit, written from the calibration and bank selection rules."""

MASK48 = (1 << 48) - 1
HALF48 = 1 << 47
MASK64 = (1 << 64) - 1
HALF64 = 1 << 63
ERA_MASK = (1 << 16) - 1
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


def long_precedes(a, b):
    """Serial order of long times, era * 2^48 + time on 64 bits."""
    difference = (b - a) & MASK64
    return difference != 0 and difference < HALF64


def long_time(time, era):
    return ((era & ERA_MASK) << 48) | (time & MASK48)


def long_near(time, reference):
    """The long time of a 48-bit time that lies less than 2^47 LSB from a long reference."""
    return (reference + sext(time - reference, 48)) & MASK64


def era_of(long_value):
    return (long_value >> 48) & ERA_MASK


def pack_entry(time_offset, gain, energy_offset, window_low, window_high):
    return ((time_offset & 0x7FF) | ((gain & 0xFFF) << 11) | ((energy_offset & 0x7FF) << 23)
            | ((window_low & 0x3FF) << 34) | ((window_high & 0x3FF) << 44))


def unpack_entry(entry):
    return (sext(entry, 11), (entry >> 11) & 0xFFF, sext(entry >> 23, 11), (entry >> 34) & 0x3FF,
            (entry >> 44) & 0x3FF)


class Item:
    __slots__ = ("kind", "time", "link", "crystal", "energy", "era")

    def __init__(self, kind, time, link, crystal=0, energy=0, era=0):
        self.kind, self.time, self.link, self.crystal, self.energy = kind, time, link, crystal, energy
        self.era = era

    def key(self):
        return (self.kind, self.time, self.link, self.crystal, self.energy, self.era)

    def long(self):
        return long_time(self.time, self.era)

    def __eq__(self, other):
        return self.key() == other.key()

    def __repr__(self):
        name = "S" if self.kind == ITEM_SINGLE else "M"
        return (f"{name}(t={self.time:#x}, era={self.era:#x}, link={self.link}, crystal={self.crystal:#x}, "
                f"e={self.energy})")


class CalibModel:
    """Bank state, two table banks and the arithmetic of one lane.

    Times are long times: a 48-bit time with its era. The model follows the time base as a long time from the sample
    of the last reset cycle, which has era 0, through forward steps that each lie below 2^48.
    """

    def __init__(self, local_bits):
        self.local_bits = local_bits
        self.reset(0)

    def reset(self, timebase):
        """Clear the state; timebase is the sample of the last reset cycle."""
        self.banks = [{}, {}]
        self.active = 0
        self.pending = False
        self.swap_time = 0
        self.late_check = False
        self.counters = [0, 0]
        self.items = []
        self.timebase_long = timebase & MASK48
        self.timebase_last = timebase & MASK48

    # Host side

    def write(self, index, entry):
        self.banks[1 - self.active][index] = entry

    def read(self, index):
        return self.banks[1 - self.active].get(index)

    # Swap state

    def arm(self, swap_long):
        """Arm at S, a long time with the era the frame arm gave it."""
        self.swap_time = swap_long & MASK64
        self.pending = True
        self.late_check = True

    def floor(self, floor_long):
        if self.pending and not long_precedes(floor_long, self.swap_time):
            self.pending = False
            self.active ^= 1

    def timebase(self, timebase, limit):
        """Take this cycle's time base sample; the check expires, also while pending, at S + 2 limit."""
        timebase &= MASK48
        self.timebase_long = (self.timebase_long + ((timebase - self.timebase_last) & MASK48)) & MASK64
        self.timebase_last = timebase
        if self.late_check and not long_precedes(self.timebase_long, (self.swap_time + 2 * limit) & MASK64):
            self.late_check = False

    # Singles

    def before_swap(self, item):
        return long_precedes(item.long(), self.swap_time)

    def bank_of(self, item):
        return self.active ^ int(self.pending and not self.before_swap(item))

    def item(self, item):
        if item.kind != ITEM_SINGLE:
            self.items.append(item)
            return
        if self.late_check and not self.pending and self.before_swap(item):
            self.counters[CALIB_LATE] += 1
            return
        index = item.crystal & ((1 << self.local_bits) - 1)
        entry = self.banks[self.bank_of(item)][index]
        time_offset, gain, energy_offset, window_low, window_high = unpack_entry(entry)
        calibrated = (item.long() + time_offset) & MASK64
        energy_sum = ((item.energy * gain) >> 10) + energy_offset
        energy = min(max(energy_sum, 0), ENERGY_MAX)
        if not window_low <= energy <= window_high:
            self.counters[ENERGY_REJECTS] += 1
            return
        self.items.append(Item(ITEM_SINGLE, calibrated & MASK48, item.link, item.crystal, energy,
                               era_of(calibrated)))
