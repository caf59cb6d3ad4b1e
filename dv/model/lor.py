"""Canonical order, geometry, TOF bin and sinogram address"""

from dataclasses import dataclass, field

from .timebase import sext

ADDRESS_MASK = (1 << 40) - 1

# Drop counters
RING_DROPS = 0
RADIAL_DROPS = 1


@dataclass
class Geometry:
    transaxial_count: int = 1024
    radial_bins: int = 511
    tof_width: int = 40
    tof_bins: int = 13
    module_base: list = field(default_factory=lambda: [0] * 24)
    crystal_map: dict = field(default_factory=dict)   # local index -> (ring, transaxial)
    ring_diff: dict = field(default_factory=dict)     # delta + 256 -> 32-bit entry
    local_bits: int = 13

    @property
    def views(self):
        return self.transaxial_count // 2


def ring_entry(valid, plane_offset):
    return (int(bool(valid)) << 31) | (plane_offset & 0x3FFFF)


def map_entry(ring, transaxial):
    return (ring & 0x7F) << 9 | (transaxial & 0x1FF)


@dataclass
class Binned:
    pair_class: int
    event_time: int
    crystal_a: int
    crystal_b: int
    energy_a: int
    energy_b: int
    tof: int
    tof_bin: int
    index: int
    plane: int
    view: int
    radial: int


def canonical(pair):
    """Return (a, b) of a pair: lower crystal first, the opener when equal."""
    if pair.second.crystal < pair.first.crystal:
        return pair.second, pair.first
    return pair.first, pair.second


def tof_bin(tof, width, bins):
    n = 2 * tof + bins * width
    if n < 0:
        return 0
    return min(n // (2 * width), bins - 1)


def locate(geometry, crystal):
    link = crystal >> geometry.local_bits
    local = crystal & ((1 << geometry.local_bits) - 1)
    ring, transaxial = geometry.crystal_map[local]
    ta = geometry.module_base[link] + transaxial
    if ta >= geometry.transaxial_count:
        ta -= geometry.transaxial_count
    return ring, ta


def bin_pair(geometry, pair, counters):
    """Return the Binned pair, or None when it is dropped (counted in counters)."""
    a, b = canonical(pair)
    ring_a, ta = locate(geometry, a.crystal)
    ring_b, tb = locate(geometry, b.crystal)
    entry = geometry.ring_diff[ring_b - ring_a + 256]
    if not entry >> 31:
        counters[RING_DROPS] += 1
        return None
    plane = (sext(entry, 18) + ring_a + ring_b) & 0x3FFFF
    n = geometry.transaxial_count
    s = ta + tb
    q = geometry.views - abs(ta - tb)
    if s >= n:
        s -= n
        q = -q
    h = (geometry.radial_bins - 1) // 2
    if abs(q) > h:
        counters[RADIAL_DROPS] += 1
        return None
    view = s >> 1
    radial = q + h
    tof = b.time - a.time
    bin_ = tof_bin(tof, geometry.tof_width, geometry.tof_bins)
    index = ((plane * geometry.views + view) * geometry.radial_bins + radial) * geometry.tof_bins + bin_
    return Binned(pair.pair_class, pair.event_time, a.crystal, b.crystal, a.energy, b.energy, tof, bin_,
                  index, plane, view, radial)


def address(base, index):
    return (base + 2 * index) & ADDRESS_MASK
