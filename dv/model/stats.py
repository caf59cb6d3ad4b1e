"""Per-crystal singles counters and the statistics dump"""

from collections import Counter

COUNTER_MASK = (1 << 32) - 1
LINK_COUNTERS = 16
STAGE_COUNTERS = 32


def per_crystal(inside, crystals_per_link):
    """Counts of the in-frame singles by (link, local crystal)."""
    counts = Counter()
    for single in inside:
        counts[(single.link, single.crystal & (crystals_per_link - 1))] += 1
    return counts


def dump_beats(links, crystals_per_link):
    return links * crystals_per_link // 8 + 2 * links + 4


def crystal_address(base, links, crystals_per_link, link, local):
    return base + 4 * (link * crystals_per_link + local)


def link_counter_address(base, links, crystals_per_link, link, index):
    return base + 4 * links * crystals_per_link + 64 * link + 4 * index


def stage_counter_address(base, links, crystals_per_link, index):
    return base + 4 * links * crystals_per_link + 64 * links + 4 * index


class Dump:
    """The dump region read back from memory."""

    def __init__(self, read, base, links, crystals_per_link):
        size = 4 * dump_beats(links, crystals_per_link) * 8
        raw = read(base, size)
        words = [int.from_bytes(raw[i:i + 4], "little") for i in range(0, size, 4)]
        n = links * crystals_per_link
        self.crystals = {}
        for index, value in enumerate(words[:n]):
            if value:
                self.crystals[(index // crystals_per_link, index % crystals_per_link)] = value
        self.links = [words[n + LINK_COUNTERS * l:n + LINK_COUNTERS * (l + 1)] for l in range(links)]
        self.stage = words[n + LINK_COUNTERS * links:n + LINK_COUNTERS * links + STAGE_COUNTERS]
