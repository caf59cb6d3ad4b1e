"""Link packets and receive checks"""

import zlib
from dataclasses import dataclass, field

from .timebase import STAMP_BITS, STAMP_MASK, STAMP_MOD, TIME_MASK, distance, extend

SYNC = 0xB0C5
TYPE_SINGLES = 1
TYPE_EPOCH = 2
TYPE_HEARTBEAT = 3
MAX_PAYLOAD = 30
EPOCH_MASK = 0xFFF
EPOCH_HALF = 1 << 11

# Per-link counter indices
PACKETS = 0
SINGLES = 1
CRC_ERRORS = 2
FRAMING_ERRORS = 3
SEQUENCE_GAPS = 4
LOST_PACKETS = 5
LOST_SINGLES = 6
RANGE_ERRORS = 7
TIME_ERRORS = 8
WATCHDOG = 9
TREADY_LOW = 10
ENERGY_REJECTS = 11
CALIB_LATE = 12
LATE_SINGLES = 13
OVERFLOWS = 14
RELEASED = 15
LINK_COUNTER_NAMES = [
    "PACKETS", "SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "LOST_PACKETS",
    "LOST_SINGLES", "RANGE_ERRORS", "TIME_ERRORS", "WATCHDOG", "TREADY_LOW", "ENERGY_REJECTS",
    "CALIB_LATE", "LATE_SINGLES", "OVERFLOWS", "RELEASED",
]


def epoch_reference(epoch, reference):
    """Return R after an epoch packet: the time nearest to reference whose bits 47:36 equal epoch."""
    ahead = (epoch - (reference >> STAMP_BITS)) & EPOCH_MASK
    if ahead == 0:
        return reference
    if ahead < EPOCH_HALF:
        return epoch << STAMP_BITS
    return (epoch << STAMP_BITS) + STAMP_MOD - 1


def crc32_words(words):
    return zlib.crc32(b"".join((w & (2**64 - 1)).to_bytes(8, "little") for w in words))


def header(ptype, sequence, count, sync=SYNC, reserved=0):
    return ((sync & 0xFFFF) << 48 | (ptype & 0xFF) << 40 | (sequence & 0xFFFF) << 24
            | (reserved & 0xFFFF) << 8 | (count & 0xFF))


def single_word(crystal, energy, stamp):
    return (crystal & 0x3FFFF) << 46 | (energy & 0x3FF) << 36 | (stamp & STAMP_MASK)


def decode_single(word):
    return (word >> 46) & 0x3FFFF, (word >> 36) & 0x3FF, word & STAMP_MASK


def packet(ptype, sequence, payload, crc_xor=0, count=None, sync=SYNC, trailer_high=0):
    """Return the (word, tlast) list of one packet."""
    head = header(ptype, sequence, len(payload) if count is None else count, sync)
    crc = crc32_words([head] + list(payload)) ^ crc_xor
    words = [(head, 0)] + [(w, 0) for w in payload] + [((trailer_high & 0xFFFFFFFF) << 32 | crc, 1)]
    return words


def singles_packet(sequence, singles, **kwargs):
    return packet(TYPE_SINGLES, sequence, [single_word(*s) for s in singles], **kwargs)


def epoch_packet(sequence, epoch, **kwargs):
    return packet(TYPE_EPOCH, sequence, [epoch & EPOCH_MASK], **kwargs)


def heartbeat_packet(sequence, time, **kwargs):
    return packet(TYPE_HEARTBEAT, sequence, [time & TIME_MASK], **kwargs)


# Payload words of the receive buffer, all of them waiting to be judged whenever tready is low
RX_BUFFER_WORDS = 64
# Time base a cycle, rounded up, and the cycles by which a word's time check can come before its buffer slot is
# taken again or after it
CYCLE_LSB = 326
WAIT_EARLY_CYCLES = 2
WAIT_LATE_CYCLES = 10


@dataclass
class Wait:
    """Time base of the time check of a word that waited in the receive buffer, with the earliest and latest time
    base that check can take."""

    timebase: int
    earliest: int
    latest: int


def buffered_words(words, taken):
    """Indices of the payload words that the receive buffer holds when the link has taken taken words and the buffer
    is full, oldest first, and the number of its slots that the open packet fills.

    Only payload words take slots, those of the open packet included, so a full buffer can hold far more packets than
    RX_BUFFER_WORDS / (count + 2).
    """
    open_words = 0
    index = taken - 1
    while index >= 0 and not words[index][1]:
        open_words += 1
        index -= 1
    # Leave out the open packet's header, which takes no slot
    room = RX_BUFFER_WORDS - max(open_words - 1, 0)
    held = []
    while index >= 0 and room > 0:
        # Walk back over one whole packet, ending at its trailer
        trailer = index
        index -= 1
        while index >= 0 and not words[index][1]:
            index -= 1
        payload = list(range(index + 2, trailer))
        take = payload[-room:] if room < len(payload) else payload
        held[:0] = take
        room -= len(take)
    return held, open_words


def buffer_waits(stretches, words):
    """Map the payload words of a link whose time checks a stretch of tready low delays to the Wait of their check.

    stretches list the link's stretches of tready low, each as (words taken before it, unbounded time base of the
    cycle in which the link takes a word again), and words are the link's (word, tlast, time base, ...) in order.
    The buffer is full when a stretch starts and holds the payload words of buffered_words. Payload word p of the
    buffer leaves it at the earliest p cycles after the end of the stretch, and before the link takes word p after
    the stretch, whose handshake is taken as the time base of its check. The payload words of the open packet and of
    the packets after it follow one a cycle from the end of the stretch, until a word's own trailer handshake comes
    later.
    """
    handshakes = [w[2] for w in words]

    def wait(timebase, end, position):
        return Wait(timebase, end + (position - WAIT_EARLY_CYCLES) * CYCLE_LSB, timebase + WAIT_LATE_CYCLES * CYCLE_LSB)

    waited = {}
    for taken, end in stretches:
        held, open_words = buffered_words(words, taken)
        for position, index in enumerate(held):
            follower = taken + position
            timebase = handshakes[follower] if follower < len(handshakes) else end + position * CYCLE_LSB
            waited[index] = wait(timebase, end, position)

        # Queue the payload words taken later behind the buffer until a check is due at its own trailer
        position = len(held)
        index = taken - open_words
        while index < len(words):
            trailer = index
            while trailer < len(words) and not words[trailer][1]:
                trailer += 1
            if trailer >= len(words):
                break
            behind = False
            for payload in range(index + 1, trailer):
                queued = end + position * CYCLE_LSB
                if queued > handshakes[trailer]:
                    waited[payload] = wait(queued, end, position)
                    behind = True
                position += 1
            if not behind and trailer + 1 > taken:
                break
            index = trailer + 1
    return waited


@dataclass
class RxSingle:
    time: int
    crystal: int
    energy: int
    link: int
    arrival: int
    cycle: int = None      # acceptance cycle, when the words carry cycles
    waited: Wait = None    # time check of a word that waited in the receive buffer


@dataclass
class RxHeartbeat:
    time: int
    cycle: int = None
    waited: Wait = None


# Cycles from a trailer handshake to the acceptance of payload word 0
ACCEPT_DELAY = 5
# Cycles from a LINK_ENABLE write handshake to the links
ENABLE_DELAY = 2


class LinkRx:
    """Receive checks, time extension and time check of one link.

    feed() takes words in link order with the time base at which each word was sent; it returns the accepted
    items (RxSingle and RxHeartbeat) of each completed good packet. disable() and enable() take effect between
    two words.

    A payload word fed with waited (a Wait) takes its time check at its time base instead of its packet's, because it
    waited in the receive buffer while its lane held its input. A lane stalled over the wait loads R from that time
    base before the word is extended. A waited word whose outcome differs at the earliest or latest time base of its
    check is listed in at_risk.

    When feed() is given the cycle of each word, every payload word gets its acceptance cycle, and cut, when set,
    is the last cycle in which a payload word is still accepted before a disable. A later payload word of a good
    packet is discarded without counting. hold delays every acceptance by that many cycles.

    The stall rule is applied at every word fed, with the time base that word was sent with, and while the lane is
    stalled R follows that time base. An epoch packet taken while stalled moves R only until the next word. The ports
    do not show the cycle of a stall entry inside a packet, nor when a word waiting in a full receive buffer is
    judged, so there R can differ from the lane's by WATCHDOG_LIMIT plus the time base's advance over the wait. That
    changes the extension only of a stamp within this distance of half the stamp range from R.
    """

    def __init__(self, link, crystals_per_link, watchdog_limit, timebase):
        self.link = link
        self.local_bits = crystals_per_link.bit_length() - 1
        self.watchdog_limit = watchdog_limit
        self.reference = timebase & TIME_MASK
        self.newest = timebase & TIME_MASK
        self.stalled = False
        self.expected = None
        self.counters = [0] * 16
        self.words = []
        self.waits = []
        self.discarding = False
        self.arrival = 0
        self.error_events = 0
        self.at_risk = []
        self.enabled = True
        self.seen_while_disabled = False
        self.last_while_disabled = False
        self.cut = None
        self.hold = 0
        self.last_accept = None
        self.cut_words = 0

    def _count(self, index, amount=1):
        self.counters[index] = (self.counters[index] + amount) & 0xFFFFFFFF

    def _framing(self, through_last):
        self._count(FRAMING_ERRORS)
        self.error_events += 1
        self.words = []
        self.waits = []
        self.discarding = not through_last

    def disable(self):
        """Drop the open packet without counting, as a link disable does."""
        self.enabled = False
        self.stalled = False
        self.words = []
        self.waits = []
        self.last_accept = None
        self.seen_while_disabled = False
        self.last_while_disabled = False

    def enable(self, timebase):
        """Enable the link, reloading R and N from the time base."""
        self.enabled = True
        self.stalled = False
        self.reference = self.newest = timebase & TIME_MASK
        self.expected = None

        # Resync on the tlast seen while disabled, or keep skipping when no word came
        if self.seen_while_disabled:
            self.discarding = not self.last_while_disabled

    def watch(self, timebase):
        """Apply the stall rule at one time base, and load R from it while the lane is stalled."""
        timebase &= TIME_MASK
        if not self.stalled and distance(timebase, self.newest) > self.watchdog_limit:
            self.stalled = True
        if self.stalled:
            self.reference = timebase

    def feed(self, word, last, timebase, cycle=None, waited=None):
        if not self.enabled:
            self.seen_while_disabled = True
            self.last_while_disabled = bool(last)
            return []
        self.watch(timebase)
        if self.discarding:
            if last:
                self.discarding = False
            return []
        self.words.append(word)
        self.waits.append(waited)
        head = self.words[0]
        sync, ptype, count = head >> 48, (head >> 40) & 0xFF, head & 0xFF
        if len(self.words) == 1:
            bad = (sync != SYNC or ptype not in (1, 2, 3) or count > MAX_PAYLOAD
                   or (ptype in (TYPE_EPOCH, TYPE_HEARTBEAT) and count != 1))
            if bad:
                self._framing(last)
                return []
        total = count + 2
        if len(self.words) < total:
            if last:
                self._framing(True)
            return []
        if not last:
            self._framing(False)
            return []
        words, self.words = self.words, []
        waits, self.waits = self.waits, []
        return self._packet(words, timebase, cycle, waits)

    def _accept_cycles(self, count, cycle):
        """Acceptance cycles of the payload words of a good packet whose trailer handshake is in cycle."""
        if cycle is None:
            return [None] * count
        out = []
        for i in range(count):
            accept = cycle + ACCEPT_DELAY + i + self.hold
            if self.last_accept is not None:
                accept = max(accept, self.last_accept + 1)
            self.last_accept = accept
            out.append(accept)
        return out

    def _kept(self, accept):
        # Discard the payload words that a disable overtakes before their acceptance
        if self.cut is None or accept is None or accept <= self.cut:
            return True
        self.cut_words += 1
        return False

    def _judged_at(self, timebase, waited):
        """Time base of a payload word's time check, with the stall rule applied when the word waited."""
        if waited is None:
            return timebase
        self.watch(waited.timebase)
        return waited.timebase & TIME_MASK

    def _packet(self, words, timebase, cycle=None, waits=None):
        head = words[0]
        ptype, sequence, count = (head >> 40) & 0xFF, (head >> 24) & 0xFFFF, head & 0xFF
        if crc32_words(words[:-1]) != words[-1] & 0xFFFFFFFF:
            self._count(CRC_ERRORS)
            self._count(LOST_SINGLES, count)
            self.error_events += 1
            return []
        self._count(PACKETS)
        if self.expected is not None and sequence != self.expected:
            self._count(SEQUENCE_GAPS)
            self._count(LOST_PACKETS, (sequence - self.expected) & 0xFFFF)
            self.error_events += 1
        self.expected = (sequence + 1) & 0xFFFF
        accepts = self._accept_cycles(count, cycle)
        waits = waits[1:-1] if waits else [None] * count
        out = []
        if ptype == TYPE_EPOCH:
            if self._kept(accepts[0]):
                self._judged_at(timebase, waits[0])
                self.reference = epoch_reference(words[1] & EPOCH_MASK, self.reference)
        elif ptype == TYPE_HEARTBEAT:
            time = words[1] & TIME_MASK
            if self._kept(accepts[0]) and self._time_ok(time, self._judged_at(timebase, waits[0]), waits[0]):
                self._accept(time)
                out.append(RxHeartbeat(time, accepts[0], waits[0]))
        else:
            self._count(SINGLES, count)
            for word, accept, waited in zip(words[1:-1], accepts, waits):
                if not self._kept(accept):
                    continue
                crystal, energy, stamp = decode_single(word)
                if crystal >> self.local_bits != self.link:
                    self._count(RANGE_ERRORS)
                    self.error_events += 1
                    continue
                judged = self._judged_at(timebase, waited)
                time = extend(stamp, self.reference)
                if not self._time_ok(time, judged, waited):
                    continue
                self._accept(time)
                out.append(RxSingle(time, crystal, energy, self.link, self.arrival, accept, waited))
                self.arrival += 1
        return out

    def _accept(self, time):
        self.reference = self.newest = time
        self.stalled = False

    def _time_ok(self, time, timebase, waited=None):
        failed = distance(time, timebase) > self.watchdog_limit

        # Note a waited word whose outcome depends on the exact cycle of its check
        if waited and any(failed != (distance(time, bound & TIME_MASK) > self.watchdog_limit)
                          for bound in (waited.earliest, waited.latest)):
            self.at_risk.append((self.link, time, timebase))
        if failed:
            self._count(TIME_ERRORS)
            self.error_events += 1
            return False
        return True
