"""Register map and access rules"""

from dataclasses import dataclass

OKAY = 0
SLVERR = 2

ID_VALUE = 0xB0AC0100

ID = 0x0000
BUILD = 0x0004
STATUS = 0x0008
INT_STATUS = 0x000C
INT_ENABLE = 0x0010
CONTROL = 0x0014
ARM_ERROR = 0x0018
FRAME_START_LO = 0x0020
FRAME_START_HI = 0x0024
FRAME_STOP_LO = 0x0028
FRAME_STOP_HI = 0x002C
FRAME_NUMBER = 0x0030
TIMEBASE_LO = 0x0038
TIMEBASE_HI = 0x003C
LINK_ENABLE = 0x0040
HORIZON = 0x0044
WATCHDOG_LIMIT = 0x0048
PROMPT_WINDOW = 0x004C
DELAY = 0x0050
POLICY = 0x0054
TRANSAXIAL_COUNT = 0x0058
RADIAL_BINS = 0x005C
TOF_WIDTH = 0x0060
TOF_BINS = 0x0064
HIST_BASE_P_LO = 0x0068
HIST_BASE_P_HI = 0x006C
HIST_BASE_D_LO = 0x0070
HIST_BASE_D_HI = 0x0074
RING_BASE_LO = 0x0078
RING_BASE_HI = 0x007C
RING_SIZE = 0x0080
RING_CONSUMER = 0x0084
RING_PRODUCER = 0x0088
PRODUCER_ADDR_LO = 0x008C
PRODUCER_ADDR_HI = 0x0090
IDLE_TIMEOUT = 0x0094
STATS_BASE_LO = 0x0098
STATS_BASE_HI = 0x009C
LOST_PROMPT = 0x00A0
LOST_DELAYED = 0x00A4
LOST_OTHER = 0x00A8
LINK_STALLED = 0x00C0

# STATUS bits
ST_INIT_DONE = 1 << 0
ST_ARMED = 1 << 1
ST_OPEN = 1 << 2
ST_CLOSING = 1 << 3
ST_SWAP_PENDING = 1 << 4

# CONTROL bits
CTRL_ARM = 1 << 0
CTRL_SWAP = 1 << 1

# Interrupt sources
IRQ_FRAME_DONE = 1 << 0
IRQ_ARM_REFUSED = 1 << 1
IRQ_SWAP_DONE = 1 << 2
IRQ_LINK_WATCHDOG = 1 << 3
IRQ_LINK_ERROR = 1 << 4
IRQ_HIST_ERROR = 1 << 5
IRQ_LMODE_LOSS = 1 << 6
IRQ_LMODE_ERROR = 1 << 7
IRQ_INIT_DONE = 1 << 8
IRQ_BUFFER_DONE = 1 << 9
IRQ_ALL = (1 << 10) - 1

# ARM_ERROR bits
ARM_ERR_BUSY = 1 << 0
ARM_ERR_INIT = 1 << 1
ARM_ERR_TIMES = 1 << 2
ARM_ERR_SWAP = 1 << 3

# An accepted arm clears the per-stage counters and LOST_* this many cycles after its write handshake
ARM_CLEAR_LAG = 3

# Frame arm time limits, in LSB
ARM_MARGIN = 1 << 24
ARM_LEAD_MIN = 1 << 10
SWAP_LEAD_LIMIT = (1 << 47) - ARM_MARGIN
_TIME_MOD = 1 << 48


def arm_times_refused(start, stop, timebase, swap=False):
    """Whether an arm with these frame registers is refused with ARM_ERROR bit 2, timebase being the time base of
    its write handshake."""
    lead = (start - timebase) % _TIME_MOD
    length = (stop - start) % _TIME_MOD
    if lead < ARM_LEAD_MIN or length == 0 or lead + length >= _TIME_MOD - ARM_MARGIN:
        return True
    return swap and lead >= SWAP_LEAD_LIMIT


def survives_arm_clear(event_cycle, arm_handshake):
    """Whether a stage counter event stays counted after an accepted arm, by the cycles of both."""
    return event_cycle > arm_handshake + ARM_CLEAR_LAG


def module_base(link):
    return 0x0100 + 4 * link


def sector_accept(row):
    return 0x0200 + 4 * row


def stage_counter(index):
    return 0x0400 + 4 * index


def link_counter(link, index):
    return 0x1000 + 64 * link + 4 * index


def ring_diff(delta_index):
    return 0x4000 + 4 * delta_index


def crystal_map(local):
    return 0x8000 + 4 * local


def calib(link, local, high=False):
    return 0x100000 + 0x10000 * link + 8 * local + (4 if high else 0)


def _power_of_two(v):
    return v > 0 and v & (v - 1) == 0


@dataclass
class Reg:
    name: str
    access: str          # RO, RW, WO, W1C
    reset: int
    locked: bool = False
    valid: object = None  # (value, current) -> bool for writes, current maps offsets to held values
    read_mask: int = 0xFFFFFFFF
    field: int = 0xFFFFFFFF  # a write that sets a bit outside it is refused

    def accepts(self, value, current):
        """Whether a full-strobe write of value is in range while the registers hold current."""
        if value & ~self.field:
            return False
        return self.valid is None or bool(self.valid(value, current))


def register_table(links=4, crystals=8192, window_depth=32, tof_bins_max=41):
    """Return {offset: Reg} for the fixed registers (tables excluded)."""
    build = links | (crystals.bit_length() - 1) << 8 | window_depth << 16 | tof_bins_max << 24
    all_links = (1 << links) - 1

    def policy_ok(v, current):
        return (v & 3) != 3 and ((v >> 8) & 3) != 3

    # R is checked against the N held when R is written, and a later N write does not check R again
    def radial_ok(v, current):
        return v % 2 == 1 and 1 <= v <= current[TRANSAXIAL_COUNT] - 1

    table = {
        ID: Reg("ID", "RO", ID_VALUE),
        BUILD: Reg("BUILD", "RO", build),
        STATUS: Reg("STATUS", "RO", 0),
        INT_STATUS: Reg("INT_STATUS", "W1C", 0, read_mask=IRQ_ALL),
        INT_ENABLE: Reg("INT_ENABLE", "RW", 0, read_mask=IRQ_ALL),
        CONTROL: Reg("CONTROL", "WO", 0, read_mask=0),
        ARM_ERROR: Reg("ARM_ERROR", "RO", 0),
        FRAME_START_LO: Reg("FRAME_START_LO", "RW", 0, True),
        FRAME_START_HI: Reg("FRAME_START_HI", "RW", 0, True, read_mask=0xFFFF, field=0xFFFF),
        FRAME_STOP_LO: Reg("FRAME_STOP_LO", "RW", 0, True),
        FRAME_STOP_HI: Reg("FRAME_STOP_HI", "RW", 0, True, read_mask=0xFFFF, field=0xFFFF),
        FRAME_NUMBER: Reg("FRAME_NUMBER", "RW", 0, True, read_mask=0xFFFF, field=0xFFFF),
        TIMEBASE_LO: Reg("TIMEBASE_LO", "RO", None),
        TIMEBASE_HI: Reg("TIMEBASE_HI", "RO", 0, read_mask=0xFFFF),
        LINK_ENABLE: Reg("LINK_ENABLE", "RW", all_links, True, read_mask=all_links),
        HORIZON: Reg("HORIZON", "RW", 10240, True, lambda v, current: 1 <= v < 1 << 20),
        WATCHDOG_LIMIT: Reg("WATCHDOG_LIMIT", "RW", 250000, True, lambda v, current: 1 <= v <= 500000),
        PROMPT_WINDOW: Reg("PROMPT_WINDOW", "RW", 500, True, lambda v, current: 62 <= v <= 1000),
        DELAY: Reg("DELAY", "RW", 12500, True, lambda v, current: 2500 <= v <= 125000),
        POLICY: Reg("POLICY", "RW", 0x101, True, policy_ok, read_mask=0x303),
        TRANSAXIAL_COUNT: Reg("TRANSAXIAL_COUNT", "RW", 1024, True,
                              lambda v, current: 2 <= v <= 4096 and v % 2 == 0),
        RADIAL_BINS: Reg("RADIAL_BINS", "RW", 511, True, radial_ok),
        TOF_WIDTH: Reg("TOF_WIDTH", "RW", 40, True, lambda v, current: 1 <= v <= 1023),
        TOF_BINS: Reg("TOF_BINS", "RW", 13, True, lambda v, current: 1 <= v <= tof_bins_max),
        HIST_BASE_P_LO: Reg("HIST_BASE_P_LO", "RW", 0, True, read_mask=0xFFFFFFE0),
        HIST_BASE_P_HI: Reg("HIST_BASE_P_HI", "RW", 0, True, read_mask=0xFF, field=0xFF),
        HIST_BASE_D_LO: Reg("HIST_BASE_D_LO", "RW", 0, True, read_mask=0xFFFFFFE0),
        HIST_BASE_D_HI: Reg("HIST_BASE_D_HI", "RW", 0, True, read_mask=0xFF, field=0xFF),
        RING_BASE_LO: Reg("RING_BASE_LO", "RW", 0, True, read_mask=0xFFFFFFE0),
        RING_BASE_HI: Reg("RING_BASE_HI", "RW", 0, True, read_mask=0xFF, field=0xFF),
        RING_SIZE: Reg("RING_SIZE", "RW", 2, True, lambda v, current: 2 <= v <= 4096 and _power_of_two(v)),
        RING_CONSUMER: Reg("RING_CONSUMER", "RW", 0),
        RING_PRODUCER: Reg("RING_PRODUCER", "RO", 0),
        PRODUCER_ADDR_LO: Reg("PRODUCER_ADDR_LO", "RW", 0, True, read_mask=0xFFFFFFFC),
        PRODUCER_ADDR_HI: Reg("PRODUCER_ADDR_HI", "RW", 0, True, read_mask=0xFF, field=0xFF),
        IDLE_TIMEOUT: Reg("IDLE_TIMEOUT", "RW", 0, True, field=0xFFFFFF),
        STATS_BASE_LO: Reg("STATS_BASE_LO", "RW", 0, True, read_mask=0xFFFFFFE0),
        STATS_BASE_HI: Reg("STATS_BASE_HI", "RW", 0, True, read_mask=0xFF, field=0xFF),
        LOST_PROMPT: Reg("LOST_PROMPT", "RO", 0),
        LOST_DELAYED: Reg("LOST_DELAYED", "RO", 0),
        LOST_OTHER: Reg("LOST_OTHER", "RO", 0),
        LINK_STALLED: Reg("LINK_STALLED", "RO", 0, read_mask=all_links),
    }

    # Map all 24 array entries
    # Entries at or above L read zero and drop an accepted write, but an out-of-range value is still refused.
    for link in range(24):
        table[module_base(link)] = Reg(f"MODULE_BASE[{link}]", "RW", 0, True, lambda v, current: v <= 4095,
                                       read_mask=0xFFFFFFFF if link < links else 0)
    for row in range(24):
        reset = all_links & ~((1 << (row + 1)) - 1) if row < links else 0
        table[sector_accept(row)] = Reg(f"SECTOR_ACCEPT[{row}]", "RW", reset, True,
                                        read_mask=all_links if row < links else 0)

    # Add the counters
    for index in range(32):
        table[stage_counter(index)] = Reg(f"STAGE_COUNTER[{index}]", "RO", 0, read_mask=0xFFFFFFFF if index < 26 else 0)
    for link in range(links):
        for index in range(16):
            table[link_counter(link, index)] = Reg(f"LINK_COUNTER[{link}][{index}]", "RO", 0)
    return table


def unmapped_offsets():
    """Offsets that no register or table decodes."""
    return [0x001C, 0x0034, 0x00AC, 0x00B0, 0x00FC, 0x0180, 0x0300, 0x0480, 0x0800, 0x4800, 0x7FFC,
            0x00BC, 0x00C4, 0x0160, 0x0260]
