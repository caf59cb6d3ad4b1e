"""Modular time arithmetic"""

TIME_BITS = 48
STAMP_BITS = 36
TIME_MOD = 1 << TIME_BITS
TIME_MASK = TIME_MOD - 1
STAMP_MOD = 1 << STAMP_BITS
STAMP_MASK = STAMP_MOD - 1

# LSB per clock doubled, so the accumulator stays an integer
TICKS_PER_CLOCK_X2 = 651
LSB_PS = 8


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def extend(stamp, reference):
    """Return the 48-bit time congruent to stamp modulo 2^36 nearest to reference."""
    diff = (stamp - reference) & STAMP_MASK
    if diff >= STAMP_MOD // 2:
        diff -= STAMP_MOD
    return (reference + diff) & TIME_MASK


def precedes(a, b):
    """True when a precedes b in serial-number order."""
    diff = (b - a) & TIME_MASK
    return diff != 0 and diff < TIME_MOD // 2


def distance(a, b):
    """Return |sext48(a - b)|."""
    return abs(sext(a - b, TIME_BITS))


def unwrap(t, reference):
    """Return the unbounded time congruent to t modulo 2^48 nearest to the unbounded reference."""
    return reference + sext(t - reference, TIME_BITS)


class TimeBase:
    """Scanner time base advancing 325.5 LSB per clock."""

    def __init__(self, start=0):
        self.doubled = 2 * start

    @property
    def now(self):
        return self.doubled >> 1

    def tick(self, clocks=1):
        self.doubled += TICKS_PER_CLOCK_X2 * clocks
        return self.doubled >> 1

    def jump(self, lsb):
        self.doubled += 2 * lsb
