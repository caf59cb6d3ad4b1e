"""Reference model of the binning stage, written from the Binning section of the specification."""

from dataclasses import dataclass, field

TIME_MOD = 1 << 48
ADDR_MOD = 1 << 40

KIND_SINGLE, KIND_MARKER, KIND_OPEN, KIND_CLOSE = 0, 1, 2, 3
PROMPT, DELAYED = 0, 1

# Packed layouts, most significant field first
SINGLE_FIELDS = [("timestamp", 48), ("link", 5), ("crystal", 18), ("energy", 10)]
PAIR_FIELDS = [("kind", 2), ("pair_class", 1), ("event_time", 48), ("first", 81), ("second", 81)]
RECORD_FIELDS = [("kind", 2), ("pair_class", 1), ("event_time", 48), ("crystal_a", 18), ("crystal_b", 18),
                 ("energy_a", 10), ("energy_b", 10), ("tof", 16), ("tof_bin", 6)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Single:
    time: int
    crystal: int
    energy: int
    link: int = 0

    def packed(self):
        return pack(SINGLE_FIELDS, {"timestamp": self.time, "link": self.link, "crystal": self.crystal,
                                    "energy": self.energy})


@dataclass
class Item:
    """One item of a pair stream: a pair, a marker (floor in time), an open or a close."""
    kind: int
    time: int
    first: Single = None
    second: Single = None

    def packed(self, pair_class):
        values = {"kind": self.kind, "pair_class": pair_class, "event_time": self.time}
        if self.kind == KIND_SINGLE:
            values["first"] = self.first.packed()
            values["second"] = self.second.packed()
        return pack(PAIR_FIELDS, values)


@dataclass
class Geometry:
    """Build sizes and the binning registers and tables."""
    crystals: int
    links: int
    transaxial_count: int
    radial_bins: int
    module_base: list
    crystal_map: list
    ring_diff: list
    tof_width: int
    tof_bins: int
    hist_base: list = field(default_factory=lambda: [0, 0])


def crystal_position(geo, crystal):
    """Ring and transaxial index of a global crystal index."""
    local_bits = geo.crystals.bit_length() - 1
    link = crystal >> local_bits
    entry = geo.crystal_map[crystal & (geo.crystals - 1)]
    ring = (entry >> 9) & 0x7F
    ta = geo.module_base[link] + (entry & 0x1FF)
    if ta >= geo.transaxial_count:
        ta -= geo.transaxial_count
    return ring, ta


def tof_bin(geo, tof):
    w, t = geo.tof_width, geo.tof_bins
    n = 2 * tof + t * w
    if n < 0:
        return 0
    return min(n // (2 * w), t - 1)


def bin_pair(geo, item, pair_class):
    """Return ('ring' | 'radial', None) for a dropped pair, or (None, (record dict, address))."""
    first, second = item.first, item.second
    if second.crystal < first.crystal:
        a, b = second, first
    else:
        a, b = first, second
    tof = signed(b.time - a.time, 48)

    ra, ta = crystal_position(geo, a.crystal)
    rb, tb = crystal_position(geo, b.crystal)
    n_views = geo.transaxial_count // 2
    half = (geo.radial_bins - 1) // 2

    entry = geo.ring_diff[rb - ra + 256]
    if not (entry >> 31) & 1:
        return "ring", None
    plane = (signed(entry & 0x3FFFF, 18) + ra + rb) % (1 << 18)

    s = ta + tb
    q = n_views - abs(ta - tb)
    if s >= geo.transaxial_count:
        s -= geo.transaxial_count
        q = -q
    if abs(q) > half:
        return "radial", None
    view = s >> 1
    radial = q + half

    tbin = tof_bin(geo, tof)
    index = ((plane * n_views + view) * geo.radial_bins + radial) * geo.tof_bins + tbin
    address = (geo.hist_base[pair_class] + 2 * index) % ADDR_MOD
    record = {"kind": KIND_SINGLE, "pair_class": pair_class, "event_time": item.time,
              "crystal_a": a.crystal, "crystal_b": b.crystal, "energy_a": a.energy, "energy_b": b.energy,
              "tof": tof & 0xFFFF, "tof_bin": tbin}
    return None, (record, address)


def merge_order(prompt_items, delayed_items, origin):
    """Pairs of both streams in output order: event time, then prompt first, then stream order."""
    keyed = []
    for pair_class, items in ((PROMPT, prompt_items), (DELAYED, delayed_items)):
        for position, item in enumerate(items):
            if item.kind == KIND_SINGLE:
                keyed.append(((item.time - origin) % TIME_MOD, pair_class, position, item))
    keyed.sort(key=lambda k: k[:3])
    return [(k[1], k[3]) for k in keyed]


def expected_frame(geo, prompt_items, delayed_items, origin):
    """Expected pair records, bin addresses and drop counts of one frame."""
    records, bins = [], []
    drops = {"ring": 0, "radial": 0}
    for pair_class, item in merge_order(prompt_items, delayed_items, origin):
        reason, result = bin_pair(geo, item, pair_class)
        if reason:
            drops[reason] += 1
            continue
        record, address = result
        records.append(record)
        bins.append((pair_class, address))
    return records, bins, drops


def span_table(rings, span, max_difference, rng=None):
    """Ring-difference table for a span and maximum ring difference, segments ordered 0, +1, -1, +2, ..."""
    table = [rng.getrandbits(31) & ~(1 << 31) if rng else 0 for _ in range(512)]
    half_span = (span - 1) // 2
    segments = {}
    for delta in range(-min(max_difference, rings - 1), min(max_difference, rings - 1) + 1):
        segment = (abs(delta) + half_span) // span * (1 if delta >= 0 else -1)
        segments.setdefault(segment, []).append(delta)
    order = sorted(segments, key=lambda s: (abs(s), -s))
    base = 0
    for segment in order:
        deltas = segments[segment]
        smallest = min(abs(d) for d in deltas)
        for delta in deltas:
            table[delta + 256] = (1 << 31) | ((base - smallest) & 0x3FFFF)
        base += 2 * rings - 1 - 2 * smallest
    return table
