"""Reference model of one link receiver, written from the link format and receive rules."""

import zlib

MASK16 = (1 << 16) - 1
MASK36 = (1 << 36) - 1
MASK48 = (1 << 48) - 1
HALF48 = 1 << 47
MASK64 = (1 << 64) - 1
ERA_MASK = (1 << 16) - 1
EPOCH_MASK = (1 << 12) - 1
HALF_EPOCHS = 1 << 11
SYNC = 0xB0C5
MAX_PAYLOAD = 30

TYPE_SINGLES = 1
TYPE_EPOCH = 2
TYPE_HEARTBEAT = 3

ITEM_SINGLE = 0
ITEM_MARKER = 1

COUNTER_NAMES = ["PACKETS", "SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS",
                 "LOST_PACKETS", "LOST_SINGLES", "RANGE_ERRORS", "TIME_ERRORS", "WATCHDOG",
                 "TREADY_LOW"]
(PACKETS, SINGLES, CRC_ERRORS, FRAMING_ERRORS, SEQUENCE_GAPS, LOST_PACKETS, LOST_SINGLES,
 RANGE_ERRORS, TIME_ERRORS, WATCHDOG, TREADY_LOW) = range(len(COUNTER_NAMES))


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Times below are long times, era * 2^48 + time modulo 2^64, unless named otherwise

def extend(stamp, reference):
    """Long time congruent to stamp modulo 2^36 nearest the reference, ties downwards."""
    return (reference + sext(stamp - reference, 36)) & MASK64


def near(time, reference):
    """Long time of a 48-bit time, in the era that puts it within 2^47 of the reference."""
    return (reference + sext(time - reference, 48)) & MASK64


def epoch_reference(epoch, reference):
    """Nearest time to the reference whose bits 47:36 equal the epoch, carrying the era along."""
    ahead = (epoch - (reference >> 36)) & EPOCH_MASK
    if ahead == 0:
        return reference
    if ahead < HALF_EPOCHS:
        moved = (epoch & EPOCH_MASK) << 36
    else:
        moved = ((epoch & EPOCH_MASK) << 36) | MASK36
    # Take a move of exactly 2^47 as one back, because only a move to the end of an epoch reaches it
    return near(moved, reference)


def too_far(time, timebase, limit):
    return abs(sext(time - timebase, 64)) > limit


def era_of(time):
    return (time >> 48) & ERA_MASK


def precedes(a, b):
    difference = (b - a) & MASK48
    return difference != 0 and difference < HALF48


# Packet construction

def header_word(packet_type, sequence, count, sync=SYNC, reserved=0):
    return ((sync & 0xFFFF) << 48) | ((packet_type & 0xFF) << 40) | ((sequence & MASK16) << 24) | \
        ((reserved & 0xFFFF) << 8) | (count & 0xFF)


def single_word(crystal, energy, stamp):
    return ((crystal & 0x3FFFF) << 46) | ((energy & 0x3FF) << 36) | (stamp & MASK36)


def crc_of(words):
    return zlib.crc32(b"".join(word.to_bytes(8, "little") for word in words))


def build_packet(packet_type, sequence, payload, count=None, sync=SYNC, reserved=0,
                 crc_error=False, trailer_high=0, last_early=False, last_missing=False):
    """Return the packet as (data, last) words, with the given defects."""
    count = len(payload) if count is None else count
    words = [header_word(packet_type, sequence, count, sync, reserved)] + list(payload)
    crc = crc_of(words) ^ (0x0100_0000 if crc_error else 0)
    words.append(((trailer_high & 0xFFFF_FFFF) << 32) | crc)
    lasts = [False] * len(words)
    if last_early:
        lasts[-2] = True
    if not last_missing:
        lasts[-1] = True
    return list(zip(words, lasts))


class Item:
    """Output item: a single with extended raw time, or a heartbeat marker, with the era of its time."""

    __slots__ = ("kind", "time", "link", "crystal", "energy", "era")

    def __init__(self, kind, time, link, crystal=0, energy=0, era=0):
        self.kind, self.time, self.link, self.crystal, self.energy, self.era = kind, time, link, crystal, energy, era

    @classmethod
    def at(cls, kind, long_time, link, crystal=0, energy=0):
        return cls(kind, long_time & MASK48, link, crystal, energy, era_of(long_time))

    def long(self):
        return (self.era << 48) | self.time

    def key(self):
        return (self.kind, self.time, self.era, self.link, self.crystal, self.energy)

    def __eq__(self, other):
        return self.key() == other.key()

    def __repr__(self):
        name = "S" if self.kind == ITEM_SINGLE else "M"
        return (f"{name}(t={self.time:#x}, era={self.era:#x}, link={self.link}, crystal={self.crystal:#x}, "
                f"e={self.energy})")


class LinkRxModel:
    """Processes the words accepted on the link in order and keeps counters and output items."""

    def __init__(self, link_index, local_bits, limit, timebase):
        self.link_index = link_index
        self.local_bits = local_bits
        self.limit = limit
        self.reset(timebase)

    def reset(self, timebase):
        """Start over from a time base sample in era 0."""
        self.counters = [0] * len(COUNTER_NAMES)
        self.state = "header"
        self.packet = None
        self.reference = timebase & MASK48
        self.newest = timebase & MASK48
        self.expected = None
        self.stalled = False
        self.items = []
        self.errors = 0
        self.held = None
        self.waiting = []

    # Link enable

    def disable(self):
        """Drop the unchecked packet and forget the expected sequence number."""
        if self.state == "body":
            self.state = "header"
        self.packet = None
        self.expected = None

    def disabled_word(self, last):
        """Drop a word without counting, keeping track of the packet end."""
        self.state = "header" if last else "skip"

    def load_timebase(self, timebase):
        """Follow the time base while the link is disabled."""
        self.reference = timebase & MASK64
        self.newest = timebase & MASK64
        self.stalled = False

    # Framing

    def word(self, data, last, timebase):
        if self.state == "header":
            packet_type = (data >> 40) & 0xFF
            count = data & 0xFF
            good = ((data >> 48) == SYNC and packet_type in (TYPE_SINGLES, TYPE_EPOCH, TYPE_HEARTBEAT)
                    and count <= MAX_PAYLOAD and (packet_type == TYPE_SINGLES or count == 1)
                    and not last)
            if good:
                self.packet = {"type": packet_type, "sequence": (data >> 24) & MASK16,
                               "count": count, "words": [data]}
                self.state = "body"
            else:
                self.framing_error(last)
        elif self.state == "body":
            packet = self.packet
            if len(packet["words"]) - 1 < packet["count"]:
                if last:
                    self.framing_error(True)
                else:
                    packet["words"].append(data)
            elif not last:
                self.framing_error(False)
            else:
                self.state = "header"
                if crc_of(packet["words"]) == data & 0xFFFF_FFFF:
                    self.good_packet(packet, timebase)
                else:
                    self.counters[CRC_ERRORS] += 1
                    self.counters[LOST_SINGLES] += packet["count"]
                    self.errors += 1
        elif last:
            self.state = "header"

    def framing_error(self, last):
        self.counters[FRAMING_ERRORS] += 1
        self.errors += 1
        self.state = "header" if last else "skip"

    # Payload

    def good_packet(self, packet, timebase):
        self.counters[PACKETS] += 1
        if packet["type"] == TYPE_SINGLES:
            self.counters[SINGLES] += packet["count"]
        if self.expected is not None and packet["sequence"] != self.expected:
            self.counters[SEQUENCE_GAPS] += 1
            self.counters[LOST_PACKETS] += (packet["sequence"] - self.expected) & MASK16
            self.errors += 1
        self.expected = (packet["sequence"] + 1) & MASK16
        for data in packet["words"][1:]:
            self.payload(packet["type"], data, timebase)

    def payload(self, packet_type, data, timebase):
        """Judge a payload word now, or keep it waiting behind a held output."""
        held = self.held
        if held is None or held["slots"] > 0:
            self.judge(packet_type, data, timebase, timebase)
            return
        sample = None
        if held["checked"] > 0:
            held["checked"] -= 1
            sample = timebase
        self.waiting.append((packet_type, data, sample))

    def judge(self, packet_type, data, sample, now):
        """Check a word against its time base sample and extend it from R as it stands now."""
        if self.stalled:
            self.reference = now
        if packet_type == TYPE_EPOCH:
            self.reference = epoch_reference(data & EPOCH_MASK, self.reference)
        elif packet_type == TYPE_HEARTBEAT:
            time = near(data & MASK48, sample)
            if too_far(time, sample, self.limit):
                self.time_error()
            else:
                self.accept(time, ITEM_MARKER)
        else:
            crystal = (data >> 46) & 0x3FFFF
            if crystal >> self.local_bits != self.link_index:
                self.counters[RANGE_ERRORS] += 1
                self.errors += 1
                return
            candidate = extend(data & MASK36, sample)
            if too_far(candidate, sample, self.limit) or extend(data & MASK36, self.reference) != candidate:
                self.time_error()
            else:
                self.accept(candidate, ITEM_SINGLE, crystal, (data >> 36) & 0x3FF)

    def time_error(self):
        self.counters[TIME_ERRORS] += 1
        self.errors += 1

    def accept(self, time, kind, crystal=0, energy=0):
        self.reference = time
        self.newest = time
        self.stalled = False
        self.items.append(Item.at(kind, time, self.link_index, crystal, energy))
        if self.held is not None:
            self.held["slots"] -= 1

    # Held output

    def hold_output(self, slots, checked):
        """Hold the output: it still takes slots items, the next checked payload words take their time check and
        wait, and later words wait unchecked in the receive buffer."""
        self.held = {"slots": slots, "checked": checked}
        self.waiting = []

    def release_output(self, timebase):
        """Judge the waiting words in order when the hold ends, each unchecked one against this time base."""
        self.held = None
        waiting, self.waiting = self.waiting, []
        for packet_type, data, sample in waiting:
            self.judge(packet_type, data, timebase if sample is None else sample, timebase)

    # Watchdog

    def watchdog(self, timebase):
        """Apply the stall rule to the long distance from N, and load R from the time base while stalled."""
        if not self.stalled and too_far(self.newest, timebase, self.limit):
            self.stalled = True
            self.counters[WATCHDOG] += 1
        if self.stalled:
            self.reference = timebase
