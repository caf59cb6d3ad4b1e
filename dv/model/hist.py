"""Histogram counters in memory"""

from .lor import address

SATURATION = 0xFFFF


class Histogram:
    """16-bit saturating counters of one class, keyed by byte address."""

    def __init__(self, base, initial=None):
        self.base = base
        self.counts = dict(initial or {})
        self.saturated = 0
        self.increments = 0

    def add(self, index):
        addr = address(self.base, index)
        value = self.counts.get(addr, 0)
        self.increments += 1
        if value >= SATURATION:
            self.saturated += 1
            return
        self.counts[addr] = value + 1

    def total(self):
        return sum(self.counts.values())


def read_counters(memory_read, addresses):
    """Return {address: counter} read through memory_read(addr, length)."""
    return {a: int.from_bytes(memory_read(a, 2), "little") for a in addresses}
