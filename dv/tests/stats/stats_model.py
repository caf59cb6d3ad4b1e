"""Reference model of the statistics counters and their dump, from the specification."""

TIME_MASK = (1 << 48) - 1
COUNTER_MASK = (1 << 32) - 1
LINK_COUNTERS = 16
STAGE_COUNTERS = 32

ITEM_SINGLE = 0
ITEM_MARKER = 1
ITEM_OPEN = 2
ITEM_CLOSE = 3

ERA_W = 16
ERA_MASK = (1 << ERA_W) - 1

# Lane item layout (bx_single_item_t): kind 82:81, time 80:33, link 32:28, crystal 27:10, energy 9:0
ITEM_W = 83


def pack_item(kind, time, link, crystal, energy=0):
    return (kind << 81) | ((time & TIME_MASK) << 33) | (link << 28) | (crystal << 10) | energy


def pack_era(time, lane):
    """The era of a true time, placed on the lane's slice of the era port."""
    return ((time >> 48) & ERA_MASK) << (ERA_W * lane)


def inside(time, start, stop):
    """A true time is inside the frame when it is at or after the start and its elapsed time is below the frame
    length. Times are whole numbers that never wrap, so a lane 2^48 past the start is not inside again."""
    return 0 <= time - start < ((stop - start) & TIME_MASK)


class StatsModel:
    """Per-crystal counters counted inside the armed frame and cleared by the dump. The bench gives true times, which
    it masks to 48 bits only on the lane ports."""

    def __init__(self, links, crystals):
        self.links = links
        self.crystals = crystals
        self.counts = [[0] * crystals for _ in range(links)]
        self.start = 0
        self.stop = 0
        self.counting = False

    def arm(self, start, stop):
        self.start = start
        self.stop = stop
        self.counting = True

    def close(self):
        self.counting = False

    def single(self, lane, time, crystal):
        if self.counting and inside(time, self.start, self.stop):
            local = crystal & (self.crystals - 1)
            self.counts[lane][local] = (self.counts[lane][local] + 1) & COUNTER_MASK

    def dump_beats(self):
        return self.links * self.crystals // 8 + 2 * self.links + 4

    def dump_words(self, link_counters, stage_counters):
        """32-bit words of the dump region in address order; clears the per-crystal counters."""
        words = []
        for lane in range(self.links):
            words.extend(self.counts[lane])
        for lane in range(self.links):
            words.extend(link_counters[lane])
        words.extend(stage_counters)
        self.counts = [[0] * self.crystals for _ in range(self.links)]
        return words
