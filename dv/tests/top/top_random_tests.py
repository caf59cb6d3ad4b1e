"""Borax-CP constrained-random top-level tests"""

import math
import random
import time
from dataclasses import asdict, dataclass, field

import numpy as np

import cocotb

import invariants
import scenario as sc
import top_support
from env import Env, watchdog
from model import build, coinc, lmode, lor, pipeline, regs, stats, stimulus, stream
from model import link as lk
from model.calib import CalibEntry
from model.checks import CRYSTALS_PER_LINK, delayed_by_crystal, histogram_counters, watchdog_bounds
from model.timebase import STAMP_BITS, TIME_MASK
from top_support import corruptor, frame_records, full_check

IDX = pipeline.STAGE
LINKS = 4
TOF_BINS_MAX = 41
LINK_ERROR_SEED = 41
# Seeds that draw HORIZON and WATCHDOG_LIMIT over their whole register ranges, fixed before their first run. The
# last two were picked by their draws, a HORIZON below the module disorder and a WATCHDOG_LIMIT above the link lag,
# because none of the first four makes singles late.
FULL_RANGE_SEEDS = (7, 64, 93, 121, 133, 152)
HORIZON_MAX = (1 << 20) - 1
WATCHDOG_LIMIT_MAX = 500000
# Full-range seeds that also draw the settings of one stress regime, fixed before their first run
STRESS_SEEDS = {211: "loss", 223: "saturation", 227: "drops"}
# Stage counters of which at least one must move in a frame of each regime
REGIME_COUNTERS = {"loss": ("LOST_PROMPT", "LOST_DELAYED"), "saturation": ("SATURATED_PROMPT", "SATURATED_DELAYED"),
                   "drops": ("DELAY_LINE_DROPS",)}
# Settings each regime redraws, beyond HORIZON and WATCHDOG_LIMIT
REGIME_FIELDS = {
    "loss": {"ring_size", "buffer_lengths", "producer_address", "host_period", "pair_rate"},
    "saturation": {"points", "sector_accept", "tof_bins", "pair_rate", "single_rate", "preload"},
    "drops": {"delay", "window", "pair_rate", "burst", "sector_accept", "hist_latency"},
}
# Seeds that also draw two to four frames with host writes, link enables, ring, table and calibration changes
# between them, and wider memory timing, gate edges and link errors, fixed before their first run
WIDE_SEEDS = (305, 311, 318, 322, 337, 343, 356, 361, 374, 389, 392, 408, 415, 427, 433, 446, 452, 469, 471, 488,
              494, 503, 517, 529)
# Wide seeds at higher rates over longer frames that also change link enables while heartbeats flow, fixed before
# their first run. The long ones run outside CI.
DENSE_SEEDS = (702, 715, 723, 731, 746, 758, 764, 779, 781, 797, 806, 812)
LONG_SEEDS = (601, 613, 627, 638)
# Dense seeds that also write LINK_ENABLE just before the arm, place gate edges on the frame's start and stop
# cycles and give histogram and list-mode write error responses, fixed before their first run
EDGE_SEEDS = (902, 915, 921, 934, 947, 953, 968, 976, 983, 991, 1004, 1019)
# Edge seeds whose host also reads the status, time base and interrupt line between frames, writes CONTROL.SWAP
# alone and interrupt enables, and arms again inside a frame, fixed before their first run
HOST_SEEDS = (1103, 1117, 1122, 1138, 1141, 1156, 1169, 1173, 1188, 1194, 1207, 1212)
# Host seeds with one frame armed while every link is disabled, which opens and closes at once, fixed before their
# first run
IDLE_SEEDS = (1301, 1318, 1325, 1342, 1359, 1366)
# Plain seeds that also send epoch packets at random cuts, with singles up to the time check limit behind them,
# picked by their draws before their first run so that together they place the time base in each half of an epoch,
# across a boundary and through a jump into a second half
EPOCH_SEEDS = (1404, 1409, 1413, 1425)
EPOCH_PLACES = ("first half", "second half", "boundary", "jump")
WIDE_FRAMES = (2, 4)
LONG_FRAMES = (5, 8)
# Memory slots of 4 GiB that the wide seeds move the histograms, the dump, the ring and the buffers into
HIGH_HIST_SLOTS = (0x10, 0x80)
HIGH_STATS_SLOTS = (0x80, 0xC0)
HIGH_RING_SLOTS = (0xC0, 0xE0)
HIGH_BUFFER_SLOTS = (0xE0, 0xFF)
ADDRESS_SPACE = 1 << 40
# Gate edges a frame of a wide seed plans. Edges after a stop can wait in the 16-entry FIFO until the next frame
# opens, so two frames together stay below its depth.
GATE_EDGES_MAX = 7
# Shortest lead of a wide seed's frame, above the six writes that arm it
LEAD_CYCLES_MIN = 120
DELAY_DEPTH = build.SMALL.delay_depth
# Largest count below saturation that a preloaded counter starts from
PRELOAD_GAP = 2

# List-mode memory below the prompt histogram
RING_REGION = 0x0040_0000
BUFFER_REGION = 0x0080_0000
BUFFER_SPACE = sc.HIST_BASE_PROMPT - BUFFER_REGION

# Singles a lane may hold within the horizon on average, well short of the 32-entry reorder buffer
HELD_MEAN = 10
# Module disorder plus the packet cut, beyond which a single may reach its lane after the floor
ARRIVAL_SPREAD = stimulus.DISORDER + 200
# Lag of an accepted single behind the time base: disorder, a 48-cycle packet cut and the largest time offset
LINK_LAG = stimulus.DISORDER + 48 * 326 + 1024
# Time base advance from reset to the first frame start, about 7,000 cycles
BRING_UP_LSB = 2_300_000


@dataclass
class Draw:
    """Every run-time setting of one seed."""

    seed: int
    timebase: int
    columns: int
    rings: int
    frames: int
    frame_cycles: list
    pair_rate: float
    single_rate: float
    points: list
    window: list
    delay: list
    prompt_policy: list
    delayed_policy: list
    sector_accept: list
    tof_width: list
    tof_bins: int
    horizon: int
    watchdog_limit: int
    transaxial_count: int
    radial_bins: int
    module_base: list
    crystal_map: dict
    ring_diff: dict
    calib: list
    swap_calib: list
    ring_size: int
    buffer_lengths: list
    ring_base: int
    producer_address: int
    idle_timeout: list
    host_period: int
    hist_latency: int
    hist_write_latency: int
    lmode_latency: int
    lmode_write_latency: int
    ready_busy: int
    hist_busy: int
    lmode_busy: int
    link_gap: int
    stalls: list
    gate_edges: list
    link_errors: bool
    notes: list = field(default_factory=list)
    full_range: bool = False
    regime: str = ""
    planes: int = 0
    preload: int = -1
    burst: list = field(default_factory=list)
    wide: bool = False
    lead_cycles: list = field(default_factory=list)
    frame_gates: list = field(default_factory=list)
    swaps: list = field(default_factory=list)
    link_enable: list = field(default_factory=list)
    quiet_enables: list = field(default_factory=list)
    late_enables: list = field(default_factory=list)
    boundary_gates: list = field(default_factory=list)
    error_rates: list = field(default_factory=list)
    host_checks: bool = False
    interrupt_enables: list = field(default_factory=list)
    geometry_plan: list = field(default_factory=list)
    hist_bases: list = field(default_factory=list)
    stats_bases: list = field(default_factory=list)
    ring_plan: list = field(default_factory=list)
    bad_writes: list = field(default_factory=list)
    locked_writes: list = field(default_factory=list)
    epochs: bool = False
    epoch_place: str = ""
    epoch_rate: float = 0.0
    jump_frame: int = -1
    jump_offset: int = 0
    epoch_boundary: int = 0
    boundary_lead: int = 0


def log_uniform(rng, low, high):
    return int(round(math.exp(rng.uniform(math.log(low), math.log(high)))))


def full_range(rng, high):
    """Draw 1 to high, taking the ends and the low decades often enough to reach them in a few seeds."""
    roll = rng.random()
    if roll < 0.1:
        return 1
    if roll < 0.2:
        return high
    if roll < 0.55:
        return rng.randint(1, high)
    return log_uniform(rng, 1, high)


def draw_calib(rng, locals_):
    """One bank per link: full-range time offsets, gains and windows, a few wild entries."""
    tables = []
    for _ in range(LINKS):
        entries = {}
        for k in locals_:
            roll = rng.random()
            if roll < 0.05:
                gain, offset = rng.randrange(4096), rng.randrange(-1024, 1024)
            else:
                gain, offset = rng.randrange(900, 1150), rng.randrange(-40, 41)
            if roll > 0.9:
                low = rng.randrange(0, 1024)
                high = rng.randrange(low, 1024)
            else:
                low, high = rng.randrange(0, 390), rng.randrange(450, 1024)
            if rng.random() < 0.03:
                low, high = high + 1, low
            entries[k] = CalibEntry(time_offset=rng.randrange(-1024, 1024), energy_gain=gain, energy_offset=offset,
                                    window_low=min(low, 1023), window_high=high)
        tables.append(entries)
    return tables


def draw_settings(seed):
    """Draw every run-time setting of one seed within the specification's ranges and the bench's constraints."""
    rng = random.Random(seed)
    columns = rng.randrange(6, 17)
    rings = rng.randrange(2, 6)
    locals_ = list(range(rings * columns))
    frames = rng.choice((1, 2))

    # Draw the phantom rates, low on some seeds so the horizon can reach the top of its range
    scale = math.exp(rng.uniform(math.log(0.15), 0)) if rng.random() < 0.5 else rng.uniform(0.4, 1.0)
    pair_rate = 16e6 * scale
    single_rate = rng.uniform(0.3, 4.0) * 1e6 * scale
    points = [(rng.uniform(-250, 250), rng.uniform(-250, 250), rng.randrange(rings))
              for _ in range(rng.randrange(1, 4))]
    line = stimulus.line_points(rng.uniform(-200, 0), rng.uniform(-200, 200), rng.uniform(0, 200),
                                rng.uniform(-200, 200), rng.randrange(rings), rng.randrange(3, 12))
    points += [(float(x), float(y), ring) for x, y, ring in line]

    # Draw the calibration tables first, because their time offsets set the lowest horizon
    tables = draw_calib(rng, locals_)
    swap_calib = draw_calib(rng, locals_) if frames == 2 and rng.random() < 0.5 else None
    offsets = [e.time_offset for t in tables + (swap_calib or []) for e in t.values()]
    lowest = ARRIVAL_SPREAD + max(offsets) - min(offsets) + 200
    # A lane holds about rate * horizon singles, and both singles of a pair can land on one link
    highest = int(HELD_MEAN / ((pair_rate + single_rate) * 8e-12))
    horizon = log_uniform(rng, lowest, max(lowest, min(highest, (1 << 20) - 1)))

    # Draw the sinogram shape, and redraw until each histogram fits its span, because the two must not overlap
    n = LINKS * columns
    map_rings = rings + rng.randrange(0, 3)
    while True:
        tof_bins = rng.randrange(1, TOF_BINS_MAX + 1)
        # Favour wide radial ranges, because a narrow one drops most pairs of an off-centre source
        radial_bins = rng.randrange(n // 2 + 1, n, 2) if rng.random() < 0.7 else rng.randrange(1, n, 2)
        offsets_span = rng.randrange(0, 4 * map_rings)
        planes = offsets_span + 2 * (map_rings - 1) + 1
        if 2 * histogram_counters(n, radial_bins, tof_bins, planes) <= sc.HIST_SPAN:
            break
    # Rotate the module bases together, and move one module on some seeds to drop its pairs
    rotation = rng.randrange(n)
    module_base = [(l * columns + rotation) % n for l in range(LINKS)]
    if rng.random() < 0.3:
        module_base[rng.randrange(LINKS)] = rng.randrange(n)
    crystal_map = {}
    for k in locals_:
        if rng.random() < 0.15:
            crystal_map[k] = (rng.randrange(map_rings), rng.randrange(min(512, n)))
        else:
            crystal_map[k] = (k // columns, k % columns)
    ring_diff = {}
    for delta in range(-(map_rings - 1), map_rings):
        valid = rng.random() < 0.8 or delta == 0
        ring_diff[delta + 256] = lor.ring_entry(valid, rng.randrange(offsets_span + 1))

    # Draw the per-frame engine settings
    window = [rng.randrange(62, 1001) for _ in range(frames)]
    delay = [log_uniform(rng, 2500, 125000) for _ in range(frames)]
    prompt_policy = [rng.randrange(3) for _ in range(frames)]
    delayed_policy = [rng.randrange(3) for _ in range(frames)]
    sector_accept = [[rng.randrange(1 << 24) | (rng.randrange(1 << 24) if rng.random() < 0.5 else 0)
                      for _ in range(24)] for _ in range(frames)]
    tof_width = [log_uniform(rng, 1, 1023) for _ in range(frames)]
    idle_timeout = [0 if rng.random() < 0.3 else log_uniform(rng, 1, (1 << 24) - 1) for _ in range(frames)]

    # Keep the watchdog above the lag of a healthy link, so only injected errors fail the time check
    watchdog_limit = log_uniform(rng, 3 * LINK_LAG, 500000)

    # Draw the descriptor ring inside its region
    ring_size = 1 << rng.randrange(1, 13)
    longest = rng.choice((32, 64, 256, 1024, 4096, 16384))
    longest = max(32, min(longest, BUFFER_SPACE // ring_size // 32 * 32))
    buffer_lengths = [0 if rng.random() < 0.05 else 32 * rng.randrange(1, longest // 32 + 1)
                      for _ in range(ring_size)]
    ring_base = RING_REGION + 32 * rng.randrange(0x1000)
    producer_address = ring_base + 16 * ring_size + 4 * rng.randrange(1024)

    frame_cycles = [rng.randrange(3000, 6000) for _ in range(frames)]

    # Draw memory latency, backpressure and stalls
    stalls = []
    if rng.random() < 0.4:
        for _ in range(rng.randrange(1, 4)):
            stalls.append((rng.randrange(500, 6000), rng.randrange(50, 800)))
    stalls.sort()
    gate_edges = sorted((rng.randrange(0, 5000), rng.randrange(16)) for _ in range(rng.randrange(0, 6)))

    # Start anywhere, or so that the frames cross a 2^36 epoch boundary or the 2^48 wrap
    roll = rng.random()
    if roll < 1 / 3:
        timebase = rng.randrange(1 << 48)
    else:
        boundary = 1 << 48 if roll < 2 / 3 else rng.randrange(1, 1 << 12) << 36
        timebase = (boundary - BRING_UP_LSB - rng.randrange(sum(frame_cycles) * 326)) & TIME_MASK

    draw = Draw(
        seed=seed, timebase=timebase, columns=columns, rings=rings, frames=frames,
        frame_cycles=frame_cycles, pair_rate=pair_rate,
        single_rate=single_rate, points=points, window=window, delay=delay, prompt_policy=prompt_policy,
        delayed_policy=delayed_policy, sector_accept=sector_accept, tof_width=tof_width, tof_bins=tof_bins,
        horizon=horizon, watchdog_limit=watchdog_limit, transaxial_count=n, radial_bins=radial_bins,
        module_base=module_base, crystal_map=crystal_map, ring_diff=ring_diff, calib=tables,
        swap_calib=swap_calib, ring_size=ring_size, buffer_lengths=buffer_lengths, ring_base=ring_base,
        producer_address=producer_address, idle_timeout=idle_timeout, host_period=rng.randrange(40, 400),
        hist_latency=rng.randrange(8, 300), hist_write_latency=rng.randrange(4, 120),
        lmode_latency=rng.randrange(8, 300), lmode_write_latency=rng.randrange(4, 120),
        ready_busy=rng.randrange(0, 45), hist_busy=rng.randrange(0, 45), lmode_busy=rng.randrange(0, 45),
        link_gap=rng.randrange(0, 25), stalls=stalls, gate_edges=gate_edges, link_errors=seed == LINK_ERROR_SEED)
    if lowest > min(highest, (1 << 20) - 1):
        draw.notes.append(f"rates allow no horizon above the lowest {lowest}, which was taken")

    # Redraw both limits from a generator of their own, so that every other setting stays as the seed draws it
    if seed in FULL_RANGE_SEEDS:
        wide = random.Random(seed + 10_000)
        draw.horizon = full_range(wide, HORIZON_MAX)
        draw.watchdog_limit = full_range(wide, WATCHDOG_LIMIT_MAX)
        draw.full_range = True
        draw.notes = []
    if seed in STRESS_SEEDS:
        draw_regime(draw, STRESS_SEEDS[seed])
    if seed in WIDE_SEEDS + DENSE_SEEDS + LONG_SEEDS + EDGE_SEEDS + HOST_SEEDS + IDLE_SEEDS:
        draw_wide(draw, locals_, offsets, map_rings, offsets_span)
    if seed in EPOCH_SEEDS:
        draw_epochs(draw)
    return draw


def draw_epochs(draw):
    """Place the time base in an epoch, before a boundary or before a jump into a second half, and draw how often a
    cut carries an epoch packet, from a generator of its own."""
    rng = random.Random(draw.seed + 110_000)
    draw.epochs = True
    draw.epoch_rate = rng.uniform(0.03, 0.08)
    place = draw.epoch_place = rng.choice(EPOCH_PLACES)
    epoch = rng.randrange(1 << 12) << STAMP_BITS
    half = 1 << (STAMP_BITS - 1)

    # Start short of the boundary by more than the bring-up can take, and place it in the first frame
    run = 1 << 28
    if place == "boundary":
        draw.epoch_boundary = epoch or 1 << 48
        draw.boundary_lead = 900 * 326 + rng.randrange(draw.frame_cycles[0] * 326)
        draw.timebase = draw.epoch_boundary - draw.boundary_lead - bring_up_bound(draw) * 326

    # Keep the whole run inside its half, which it leaves only by a jump
    elif place == "second half":
        draw.timebase = epoch + half + rng.randrange(half - run)
    else:
        draw.timebase = epoch + rng.randrange(half - run)
    if place == "jump":
        draw.jump_frame = rng.randrange(draw.frames)
        draw.jump_offset = log_uniform(rng, 1 << 20, 1 << 34)


def draw_regime(draw, regime):
    """Redraw the settings of one stress regime, from a generator of their own, over full-range limits."""
    rng = random.Random(draw.seed + 20_000)
    draw.full_range = True
    draw.regime = regime
    draw.horizon = full_range(rng, HORIZON_MAX)
    # Keep WATCHDOG_LIMIT above the lag of the module disorder and the packet cut, or the time check drops every single
    draw.watchdog_limit = log_uniform(rng, LINK_LAG, WATCHDOG_LIMIT_MAX)

    # Fill a small ring of short buffers faster than a slow host returns them
    if regime == "loss":
        draw.ring_size = 1 << rng.randrange(1, 3)
        draw.buffer_lengths = [32 * rng.randrange(1, 3) for _ in range(draw.ring_size)]
        draw.producer_address = draw.ring_base + 16 * draw.ring_size + 4 * rng.randrange(1024)
        draw.host_period = log_uniform(rng, 2000, 8000)
        draw.pair_rate = 16e6 * rng.uniform(0.5, 1.0)

    # Send one point source through one accepted sector pair into few TOF bins, onto counters preloaded near the top
    if regime == "saturation":
        draw.points = [(rng.uniform(-80, 80), rng.uniform(-80, 80), rng.randrange(draw.rings))]
        draw.sector_accept = [[0] * 24 for _ in range(draw.frames)]
        for rows in draw.sector_accept:
            low = rng.randrange(2)
            rows[low] = 1 << (low + 2)
        draw.tof_bins = rng.randrange(1, 6)
        draw.pair_rate = 16e6 * rng.uniform(0.6, 1.0)
        draw.single_rate = rng.uniform(0.1, 0.5) * 1e6
        draw.preload = rng.randrange(PRELOAD_GAP + 1)

    # Crowd more singles into one DELAY than the delay line holds, with a narrow window to keep the pairs few
    if regime == "drops":
        draw.delay = [rng.randrange(110000, 125001) for _ in range(draw.frames)]
        draw.window = [rng.randrange(62, 121) for _ in range(draw.frames)]
        draw.pair_rate = 16e6 * rng.uniform(0.1, 0.3)
        draw.burst = [(int(DELAY_DEPTH * rng.uniform(1.2, 1.35)), rng.uniform(0.15, 0.35)) for _ in range(draw.frames)]

        # Accept one sector pair and keep the histogram reads short, because binning pairs slower than the merge
        # would stretch the burst's backlog past the time check
        draw.sector_accept = [[0] * 24 for _ in range(draw.frames)]
        for rows in draw.sector_accept:
            low = rng.randrange(LINKS - 1)
            rows[low] = 1 << rng.randrange(low + 1, LINKS)
        draw.hist_latency = rng.randrange(8, 100)

        # Keep the backlog of the burst, about 360,000 LSB, inside the time check, and the lanes past the disorder
        draw.watchdog_limit = log_uniform(rng, 450000, WATCHDOG_LIMIT_MAX)
        draw.horizon = log_uniform(rng, 16000, HORIZON_MAX)


def bring_up_bound(draw):
    """Cycles that the reset, the programming of the tables and the swap frame can take at most."""
    dump = stats.dump_beats(LINKS, CRYSTALS_PER_LINK)
    return int(1.3 * (dump * slow_factor(draw) + 110 * draw.rings * draw.columns)) + 3000


def extend(values, count, make):
    """Append drawn values to a per-frame list until it covers count frames."""
    while len(values) < count:
        values.append(make())


def histogram_bytes(geometry, planes):
    counters = histogram_counters(geometry["transaxial_count"], geometry["radial_bins"], geometry["tof_bins"], planes)
    return -(-2 * counters // 32) * 32


def high_address(rng, slots, space):
    """A 32-byte aligned address in one of the 4 GiB slots, with space bytes free above it."""
    slot = rng.randrange(*slots)
    return slot << 32 | 32 * rng.randrange(((1 << 32) - space) // 32)


def draw_hist_bases(rng, size):
    """Prompt and delayed bases: as programmed, swapped, above 4 GiB, or a prompt histogram wrapping at 2^40."""
    roll = rng.random()
    if roll < 0.3:
        return sc.HIST_BASE_PROMPT, sc.HIST_BASE_DELAYED
    if roll < 0.55:
        return sc.HIST_BASE_DELAYED, sc.HIST_BASE_PROMPT
    if roll < 0.8 or size > RING_REGION:
        prompt = high_address(rng, HIGH_HIST_SLOTS, 2 * size + (1 << 16))
        return prompt, prompt + size + 32 * rng.randrange(1 << 11)
    # Wrap the prompt histogram into the free memory below the ring region
    return ADDRESS_SPACE - 32 * rng.randrange(1, size // 32 + 1), sc.HIST_BASE_DELAYED


def draw_ring(rng):
    """A descriptor ring with its buffers, low or above 4 GiB."""
    size = 1 << rng.randrange(1, 13)
    high = rng.random() < 0.4
    if high:
        base = high_address(rng, HIGH_RING_SLOTS, 16 * 4096 + 4 * 1024)
        buffer_base = high_address(rng, HIGH_BUFFER_SLOTS, BUFFER_SPACE)
    else:
        base = RING_REGION + 32 * rng.randrange(0x1000)
        buffer_base = BUFFER_REGION
    longest = rng.choice((32, 64, 256, 1024, 4096, 16384))
    longest = max(32, min(longest, BUFFER_SPACE // size // 32 * 32))
    lengths = [0 if rng.random() < 0.05 else 32 * rng.randrange(1, longest // 32 + 1) for _ in range(size)]
    producer = base + 16 * size + 4 * rng.randrange(1024)
    return dict(size=size, lengths=lengths, base=base, producer=producer, buffer_base=buffer_base)


def draw_bad_writes(rng, geometry):
    """Writes between frames that the block must refuse with SLVERR, leaving the register as it was."""
    n = geometry["transaxial_count"]
    candidates = [
        (regs.PROMPT_WINDOW, 61), (regs.PROMPT_WINDOW, 1001), (regs.DELAY, 2499), (regs.DELAY, 125001),
        (regs.POLICY, 3), (regs.POLICY, 3 << 8), (regs.TOF_WIDTH, 0), (regs.TOF_WIDTH, 1024), (regs.TOF_BINS, 0),
        (regs.TOF_BINS, TOF_BINS_MAX + 1), (regs.TRANSAXIAL_COUNT, n + 1), (regs.TRANSAXIAL_COUNT, 4098),
        (regs.TRANSAXIAL_COUNT, 0), (regs.RADIAL_BINS, 2 * rng.randrange(1, n // 2)), (regs.RADIAL_BINS, n | 1),
        (regs.RING_SIZE, 3), (regs.RING_SIZE, 8192), (regs.RING_SIZE, 1), (regs.HORIZON, 0),
        (regs.HORIZON, HORIZON_MAX + 1), (regs.WATCHDOG_LIMIT, 0), (regs.WATCHDOG_LIMIT, WATCHDOG_LIMIT_MAX + 1),
        (regs.IDLE_TIMEOUT, 1 << 24), (regs.module_base(rng.randrange(LINKS)), 4096),
        (regs.module_base(LINKS + rng.randrange(24 - LINKS)), 4096), (regs.FRAME_NUMBER, 1 << 16),
        (regs.FRAME_START_HI, 1 << 16), (regs.HIST_BASE_P_HI, 0x100), (regs.RING_BASE_HI, 0x100),
        (regs.PRODUCER_ADDR_HI, 0x100), (regs.STATS_BASE_HI, 0x100), (regs.RING_PRODUCER, 1), (regs.STATUS, 0),
    ]
    writes = [(address, value, 4) for address, value in rng.sample(candidates, rng.randrange(0, 4))]
    # Add a partial-strobe write of a value that would be in range
    if rng.random() < 0.3:
        writes.append((regs.PROMPT_WINDOW, rng.randrange(62, 1001), 2))
    return writes


def draw_wide(draw, locals_, offsets, map_rings, offsets_span):
    """Draw the options of a wide seed from a generator of its own, so that the other settings stay as drawn."""
    rng = random.Random(draw.seed + 40_000)
    long = draw.seed in LONG_SEEDS
    draw.wide = True
    frames = draw.frames = rng.randint(*(LONG_FRAMES if long else WIDE_FRAMES))
    if long:
        draw.frame_cycles = [rng.randrange(8000, 20000) for _ in range(frames)]
    else:
        draw.frame_cycles = [rng.randrange(2000, 4500) for _ in range(frames)]

    # Extend the engine settings to every frame, taking the ends of the ranges often
    def window():
        roll = rng.random()
        return 62 if roll < 0.15 else 1000 if roll < 0.3 else rng.randrange(62, 1001)

    def delay():
        roll = rng.random()
        return 2500 if roll < 0.15 else 125000 if roll < 0.3 else log_uniform(rng, 2500, 125000)

    extend(draw.window, frames, window)
    extend(draw.delay, frames, delay)
    extend(draw.prompt_policy, frames, lambda: rng.randrange(3))
    extend(draw.delayed_policy, frames, lambda: rng.randrange(3))
    extend(draw.sector_accept, frames, lambda: [rng.randrange(1 << 24) for _ in range(24)])
    extend(draw.tof_width, frames, lambda: log_uniform(rng, 1, 1023))
    extend(draw.idle_timeout, frames, lambda: 0 if rng.random() < 0.3 else log_uniform(rng, 1, (1 << 24) - 1))
    draw.lead_cycles = [rng.randrange(LEAD_CYCLES_MIN, 400) if rng.random() < 0.4 else 900 for _ in range(frames)]

    # Draw the sinogram shape, tables and memory layout of each later frame
    n = LINKS * draw.columns
    planes = draw.planes = offsets_span + 2 * (map_rings - 1) + 1
    held = dict(transaxial_count=draw.transaxial_count, radial_bins=draw.radial_bins, tof_bins=draw.tof_bins,
                module_base=list(draw.module_base), ring_diff=dict(draw.ring_diff))
    draw.geometry_plan = [dict(held)]
    draw.hist_bases = [(sc.HIST_BASE_PROMPT, sc.HIST_BASE_DELAYED)]
    draw.stats_bases = [sc.STATS_BASE]
    draw.ring_plan = [None]
    for _ in range(1, frames):
        geometry = dict(held)
        if rng.random() < 0.6:
            while True:
                count = rng.randrange(n, min(2 * n, 4096) + 1, 2)
                # RADIAL_BINS is checked against the count held when it is written, so it may end at or above N
                most = max(held["transaxial_count"], count)
                radial = rng.randrange(count // 2 | 1, most, 2) if rng.random() < 0.7 else rng.randrange(1, most, 2)
                tof_bins = rng.randrange(1, TOF_BINS_MAX + 1)
                if 2 * histogram_counters(count, radial, tof_bins, planes) <= sc.HIST_SPAN:
                    break
            geometry.update(transaxial_count=count, radial_bins=radial, tof_bins=tof_bins)
        if rng.random() < 0.4:
            rotation = rng.randrange(n)
            geometry["module_base"] = [(l * draw.columns + rotation) % n for l in range(LINKS)]
        if rng.random() < 0.4:
            geometry["ring_diff"] = {index: lor.ring_entry(rng.random() < 0.8 or index == 256,
                                                          rng.randrange(offsets_span + 1))
                                     for index in held["ring_diff"]}
        draw.geometry_plan.append(geometry)
        held = geometry
        draw.hist_bases.append(draw_hist_bases(rng, histogram_bytes(geometry, planes)))
        draw.stats_bases.append(sc.STATS_BASE if rng.random() < 0.5 else
                                high_address(rng, HIGH_STATS_SLOTS, 4 * stats.dump_beats(LINKS, CRYSTALS_PER_LINK) * 8))
        draw.ring_plan.append(draw_ring(rng) if rng.random() < 0.4 else None)

    # Swap in new calibration tables with time offsets inside the drawn span, which set the lowest horizon
    low, high = min(offsets), max(offsets)
    draw.swaps = [None]
    for _ in range(1, frames):
        if rng.random() < 0.45:
            tables = draw_calib(rng, locals_)
            for entries in tables:
                for k, entry in entries.items():
                    entries[k] = CalibEntry(min(max(entry.time_offset, low), high), entry.energy_gain,
                                            entry.energy_offset, entry.window_low, entry.window_high)
            partial = None
            if rng.random() < 0.5:
                partial = [sorted(rng.sample(locals_, rng.randrange(1, len(locals_) + 1))) for _ in range(LINKS)]
            draw.swaps.append((tables, partial))
        else:
            draw.swaps.append(None)

    # Keep two links or more enabled in every frame
    draw.link_enable = [rng.choice((0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE)) if rng.random() < 0.35
                        else 0xF for _ in range(frames)]
    draw.bad_writes = [draw_bad_writes(rng, geometry) for geometry in draw.geometry_plan]
    lockable = ("PROMPT_WINDOW", "DELAY", "POLICY", "TOF_WIDTH", "TOF_BINS", "LINK_ENABLE", "HORIZON",
                "MODULE_BASE", "SECTOR_ACCEPT", "FRAME_START_LO", "RING_SIZE", "IDLE_TIMEOUT", "HIST_BASE_P_LO",
                "CRYSTAL_MAP", "RING_DIFF", "TRANSAXIAL_COUNT")
    draw.locked_writes = [[(rng.randrange(20, 1000), name) for name in rng.sample(lockable, rng.randrange(0, 3))]
                          for _ in range(frames)]

    # Widen the memory timing, keeping histogram reads fast enough that backpressure cannot reach the links
    draw.hist_latency = log_uniform(rng, 1, 400)
    draw.lmode_latency = log_uniform(rng, 1, 600)
    draw.hist_write_latency = log_uniform(rng, 1, 200)
    draw.lmode_write_latency = log_uniform(rng, 1, 200)
    draw.ready_busy, draw.hist_busy, draw.lmode_busy = (rng.randrange(0, 71) for _ in range(3))
    draw.stalls = sorted((rng.randrange(0, 5000), rng.randrange(20, 800)) for _ in range(rng.randrange(0, 5)))
    draw.frame_gates = [sorted((rng.randrange(0, lead + cycles + 1500), rng.randrange(16))
                               for _ in range(rng.randrange(0, GATE_EDGES_MAX + 1)))
                        for lead, cycles in zip(draw.lead_cycles, draw.frame_cycles)]
    draw.link_errors = draw.link_errors or rng.random() < 0.3
    draw.quiet_enables = [True] * frames
    draw.late_enables = [False] * frames
    draw.boundary_gates = [[] for _ in range(frames)]
    draw.error_rates = [(0, 0)] * frames
    if draw.seed in DENSE_SEEDS + EDGE_SEEDS + HOST_SEEDS + IDLE_SEEDS or long:
        draw_dense(draw, offsets)
    if draw.seed in EDGE_SEEDS + HOST_SEEDS + IDLE_SEEDS:
        draw_edges(draw)
    if draw.seed in IDLE_SEEDS:
        draw.link_enable[random.Random(draw.seed + 100_000).randrange(frames)] = 0
    accept_enabled_pair(draw)
    if draw.seed in HOST_SEEDS + IDLE_SEEDS:
        rng = random.Random(draw.seed + 90_000)
        draw.host_checks = True
        draw.interrupt_enables = [regs.IRQ_FRAME_DONE | rng.randrange(1 << 10) for _ in range(frames)]
        for writes in draw.locked_writes:
            if rng.random() < 0.6:
                writes.append((rng.randrange(20, 600), rng.choice(("ARM", "ARM_SWAP"))))


def draw_edges(draw):
    """Write LINK_ENABLE just before the arm, put gate edges on the start and stop cycles and give error
    responses, from a generator of their own."""
    rng = random.Random(draw.seed + 70_000)
    frames = draw.frames
    draw.lead_cycles = [rng.randrange(LEAD_CYCLES_MIN, 300) if rng.random() < 0.7 else 900 for _ in range(frames)]
    draw.link_enable = [rng.choice((0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE)) if rng.random() < 0.6
                        else 0xF for _ in range(frames)]
    draw.quiet_enables = [False] * frames
    draw.late_enables = [rng.random() < 0.8 for _ in range(frames)]
    draw.boundary_gates = [[(rng.choice(("start", "stop")), rng.randrange(-1, 2), rng.randrange(16))
                            for _ in range(rng.randrange(0, 3))] for _ in range(frames)]
    draw.frame_gates = [gates[:GATE_EDGES_MAX - len(boundary)]
                        for gates, boundary in zip(draw.frame_gates, draw.boundary_gates)]
    draw.error_rates = [(rng.choice((0, 0.01, 0.05, 0.2)), rng.choice((0, 0.02, 0.1))) for _ in range(frames)]


def accept_enabled_pair(draw):
    """Accept the first two enabled sectors in a frame whose SECTOR_ACCEPT rejects every pair of different enabled
    sectors, because the phantom's pairs cross the ring and such a frame would bin nothing."""
    for enables, rows in zip(draw.link_enable, draw.sector_accept):
        enabled = [l for l in range(LINKS) if enables >> l & 1]
        if len(enabled) > 1 and not any(rows[a] >> b & 1 for a in enabled for b in enabled if a < b):
            rows[enabled[0]] |= 1 << enabled[1]


def draw_dense(draw, offsets):
    """Raise the rates and frame lengths of a wide seed, and change its link enables while heartbeats flow."""
    rng = random.Random(draw.seed + 60_000)
    scale = rng.uniform(0.6, 1.0)
    draw.pair_rate = 16e6 * scale
    draw.single_rate = rng.uniform(1.0, 4.0) * 1e6 * scale
    lowest = ARRIVAL_SPREAD + max(offsets) - min(offsets) + 200
    highest = int(HELD_MEAN / ((draw.pair_rate + draw.single_rate) * 8e-12))
    draw.horizon = log_uniform(rng, lowest, max(lowest, min(highest, HORIZON_MAX)))
    if draw.seed not in LONG_SEEDS:
        draw.frame_cycles = [rng.randrange(4000, 8000) for _ in range(draw.frames)]
    draw.link_enable = [rng.choice((0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE)) if rng.random() < 0.5
                        else 0xF for _ in range(draw.frames)]
    draw.quiet_enables = [rng.random() < 0.3 for _ in range(draw.frames)]
    draw.frame_gates = [sorted((rng.randrange(0, lead + cycles + 1500), rng.randrange(16))
                               for _ in range(rng.randrange(0, GATE_EDGES_MAX + 1)))
                        for lead, cycles in zip(draw.lead_cycles, draw.frame_cycles)]
    draw.link_errors = rng.random() < 0.5


def describe(draw):
    """Settings lines for the log, tables summarized."""
    brief = asdict(draw)
    for name in ("calib", "swap_calib"):
        tables = getattr(draw, name)
        if tables:
            entries = [e for t in tables for e in t.values()]
            brief[name] = (f"{len(entries)} entries, time offsets {min(e.time_offset for e in entries)} to "
                           f"{max(e.time_offset for e in entries)}, gains {min(e.energy_gain for e in entries)} to "
                           f"{max(e.energy_gain for e in entries)}, "
                           f"{sum(1 for e in entries if e.window_low > e.window_high)} empty windows")
    brief["crystal_map"] = {k: v for k, v in draw.crystal_map.items() if v != (k // draw.columns, k % draw.columns)}
    brief["ring_diff"] = {index - 256: hex(entry) for index, entry in draw.ring_diff.items()}
    brief["sector_accept"] = [[hex(row) for row in table[:LINKS]] for table in draw.sector_accept]
    lengths = draw.buffer_lengths
    brief["buffer_lengths"] = (f"{len(lengths)} buffers of {min(lengths)} to {max(lengths)} bytes, "
                               f"{sum(lengths)} in all")
    brief["timebase"] = hex(draw.timebase)
    brief["ring_base"] = hex(draw.ring_base)
    brief["producer_address"] = hex(draw.producer_address)
    brief["swaps"] = [None if swap is None else "full" if swap[1] is None else
                      f"partial, {sum(len(k) for k in swap[1])} entries" for swap in draw.swaps]
    brief["geometry_plan"] = [{name: value for name, value in plan.items() if name != "ring_diff"}
                              for plan in draw.geometry_plan]
    brief["hist_bases"] = [(hex(prompt), hex(delayed)) for prompt, delayed in draw.hist_bases]
    brief["stats_bases"] = [hex(base) for base in draw.stats_bases]
    brief["ring_plan"] = [None if ring is None else
                          f"{ring['size']} descriptors at {ring['base']:#x}, buffers from {ring['buffer_base']:#x} of "
                          f"{min(ring['lengths'])} to {max(ring['lengths'])} bytes, producer at {ring['producer']:#x}"
                          for ring in draw.ring_plan]
    brief["bad_writes"] = [[(hex(address), hex(value), length) for address, value, length in writes]
                           for writes in draw.bad_writes]
    return [f"{name} = {value}" for name, value in brief.items()]


class RandomRing(sc.RingHost):
    """Descriptor ring with its own base, producer address and a length per descriptor."""

    def __init__(self, env, draw):
        super().__init__(env, draw.ring_size, 0)
        self.base = draw.ring_base
        self.producer_address = draw.producer_address
        self.lengths = draw.buffer_lengths
        self.period = draw.host_period
        self.checked = 0
        self.addresses = []
        address = BUFFER_REGION
        for length in self.lengths:
            self.addresses.append(address)
            # a zero length is taken as 32 bytes
            address += max(length, 32)

    def status_problems(self, idle_timeout):
        """Completion reasons of the buffers returned since the last call, against their status bits."""
        problems = []
        self.env.log.info("%d buffers returned, checking their status words", len(self.buffers) - self.checked)
        for buf in self.buffers[self.checked:]:
            closes = any(lmode.record_type(r) == lmode.FRAME_CLOSE for r in buf.records)
            frame_end = bool(buf.status & lmode.STATUS_FRAME_END)
            idle = bool(buf.status & lmode.STATUS_IDLE)
            if frame_end != closes:
                problems.append(f"buffer {buf.index}: frame end bit {frame_end} with frame close record {closes}")
            if idle and not idle_timeout:
                problems.append(f"buffer {buf.index}: idle bit set with IDLE_TIMEOUT 0")
            if not (frame_end or idle) and buf.bytes_written != buf.length:
                problems.append(f"buffer {buf.index}: completed with {buf.bytes_written} of {buf.length} bytes "
                                f"and neither frame end nor idle set (status 0x{buf.status:08x})")
        self.checked = len(self.buffers)
        return problems

    async def service(self, period=None):
        await super().service(self.period)

    def rebuild(self, plan):
        """Take a new ring between frames: its descriptors from the consumer index on, and that index at the new
        producer address, because the block's indices carry on."""
        self.size, self.base, self.producer_address = plan["size"], plan["base"], plan["producer"]
        self.lengths = plan["lengths"]
        self.addresses = []
        address = plan["buffer_base"]
        for length in self.lengths:
            self.addresses.append(address)
            address += max(length, 32)
        for i in range(self.size):
            self.env.memory.write(self.base + 16 * i, self.descriptor(i))
        self.env.memory.write(self.producer_address, self.consumed.to_bytes(4, "little"))

    def buffer_address(self, index):
        return self.addresses[index % self.size]

    def descriptor(self, index):
        return lmode.descriptor(self.buffer_address(index), self.lengths[index % self.size])

    def install(self):
        for i in range(self.size):
            self.env.memory.write(self.base + 16 * i, self.descriptor(i))
        self.env.memory.write(self.producer_address, bytes(4))

    def produced(self):
        return int.from_bytes(self.env.memory.read(self.producer_address, 4), "little")

    async def poll(self):
        produced = self.produced()
        if produced == self.consumed:
            return
        memory = self.env.memory
        while self.consumed != produced:
            buffer = lmode.read_buffer(memory.read, self.base, self.size, self.consumed)
            # a zero length is taken as 32 bytes
            buffer.length = max(buffer.length, 32)
            self.buffers.append(buffer)
            memory.write(self.base + 16 * (self.consumed % self.size), self.descriptor(self.consumed))
            self.consumed = (self.consumed + 1) & 0xFFFFFFFF
        if self.returning:
            await self.give_back()


class RandomBench(sc.Bench):
    """Bench whose tables, geometry, ring and engine settings come from one draw."""

    def __init__(self, env, draw):
        scanner = stimulus.Scanner(links=LINKS, columns=draw.columns, rings=draw.rings)
        cfg = sc.Config(scanner=scanner, window=draw.window[0], horizon=draw.horizon,
                        watchdog_limit=draw.watchdog_limit, prompt_policy=draw.prompt_policy[0],
                        delayed_policy=draw.delayed_policy[0], radial_bins=draw.radial_bins,
                        tof_width=draw.tof_width[0], tof_bins=draw.tof_bins, ring_size=draw.ring_size,
                        idle_timeout=draw.idle_timeout[0], sector_accept=draw.sector_accept[0][:LINKS])
        super().__init__(env, cfg)
        self.draw = draw
        self.calib = self.first_calib = draw.calib
        self.settings.delay = draw.delay[0]
        g = self.settings.geometry
        g.transaxial_count = draw.transaxial_count
        g.module_base = list(draw.module_base) + [0] * (24 - LINKS)
        g.crystal_map = dict(draw.crystal_map)
        g.ring_diff = dict(draw.ring_diff)
        self.ring = RandomRing(env, draw)
        self.watchdog_seen = [0] * LINKS
        self.hist_bases = (sc.HIST_BASE_PROMPT, sc.HIST_BASE_DELAYED)
        self.stats_base = sc.STATS_BASE
        self.link_enable = (1 << LINKS) - 1
        self.enable_watch = None
        self.hist_writes_seen = 0
        self.link_errors_seen = 0
        self.arm_refused = False
        self.epoch_traffics = []
        self.epoch_earliest = 0

    def epoch_traffic(self):
        """Epoch inserts of a seed that draws them. The time check limit behind the first cut stays clear of the
        bring-up swap, and the frame's own swap start is avoided from 100,000 LSB before it until its late check can
        no longer meet a single that passes the time check."""
        draw = self.draw
        if not draw.epochs:
            return None
        limit = self.settings.watchdog_limit
        avoid = [] if self.swap_time is None else [(self.swap_time - 100_000, self.swap_time + limit + 100_000)]
        traffic = stimulus.EpochTraffic(random.Random(draw.seed + 120_000 + len(self.epoch_traffics)), self.scanner,
                                        self.settings.horizon, limit, draw.epoch_rate, self.epoch_earliest, avoid)
        self.epoch_traffics.append(traffic)
        return traffic

    def histogram_bytes(self):
        g = self.settings.geometry
        return histogram_bytes(dict(transaxial_count=g.transaxial_count, radial_bins=g.radial_bins,
                                    tof_bins=g.tof_bins), self.draw.planes)

    def histogram(self, base):
        """Counters of the class whose fixed base is given, found at the base the frame programmed."""
        if not self.draw.wide:
            return super().histogram(base)
        actual = self.hist_bases[0 if base == sc.HIST_BASE_PROMPT else 1]
        size = self.histogram_bytes()
        out = {}
        for line, value in self.env.memory.lines.items():
            address = line << 5
            if (address - actual) % ADDRESS_SPACE < size and value:
                for i in range(16):
                    count = (value >> (16 * i)) & 0xFFFF
                    if count:
                        out[address + 2 * i] = count
        return out

    def zero_histograms(self):
        super().zero_histograms()
        if self.draw.wide:
            size = self.histogram_bytes()
            lines = self.env.memory.lines
            for base in self.hist_bases:
                for line in [l for l in lines if ((l << 5) - base) % ADDRESS_SPACE < size]:
                    del lines[line]

    def stats_dump(self):
        return stats.Dump(self.env.memory.read, self.stats_base, LINKS, CRYSTALS_PER_LINK)

    def clear_dump(self):
        """Clear the dump region, so that a dump the block leaves out cannot pass on an earlier frame's data."""
        first = self.stats_base >> 5
        for line in range(first, first + stats.dump_beats(LINKS, CRYSTALS_PER_LINK)):
            self.env.memory.lines.pop(line, None)

    def predict(self, frame, hist_initial=None):
        watch = self.enable_watch
        if watch is None or not any(watch.changes):
            prediction = super().predict(frame, hist_initial)
        else:
            prediction = top_support.predict(self, frame)

        # A frame armed with every link disabled closes at the arm, before any edge inside it is stamped
        if self.draw.wide and not self.link_enable:
            edges = lmode.gate_edges(self.env.gate_samples)
            kept = [edge for edge in edges if not frame.contains(edge.stamp & TIME_MASK)]
            prediction.records = lmode.frame_records(frame, prediction.binned, edges=kept)
            self.log.info("frame %d armed with every link disabled: %d gate edges inside it left out",
                          frame.number, len(edges) - len(kept))
        return prediction

    def changed_links(self):
        watch = self.enable_watch
        return [l for l in range(LINKS) if watch is not None and watch.changes[l]]

    def hist_write_problems(self):
        """Histogram writes of the frame outside both histograms."""
        size = self.histogram_bytes()
        problems = []
        for _, address, _, _ in self.env.hist.write_log[self.hist_writes_seen:]:
            if all((address - base) % ADDRESS_SPACE >= size for base in self.hist_bases):
                problems.append(f"histogram write to 0x{address:010x} outside both histograms "
                                f"(bases 0x{self.hist_bases[0]:010x} and 0x{self.hist_bases[1]:010x}, {size} bytes)")
        self.hist_writes_seen = len(self.env.hist.write_log)
        return problems[:5]

    async def write_pair(self, low_register, high_register, value):
        await self.env.write(low_register, value & 0xFFFFFFFF)
        await self.env.write(high_register, value >> 32)

    async def reprogram_wide(self, frame_index):
        """Load the sinogram shape, tables, memory layout and ring of a later frame of a wide seed."""
        env, draw, g = self.env, self.draw, self.settings.geometry
        plan = draw.geometry_plan[frame_index]

        # Write RADIAL_BINS first when the held count allows it, else after the count
        count, radial = plan["transaxial_count"], plan["radial_bins"]
        order = [(regs.RADIAL_BINS, radial, g.radial_bins), (regs.TRANSAXIAL_COUNT, count, g.transaxial_count)]
        if radial > g.transaxial_count - 1:
            order.reverse()
        for address, value, held in order + [(regs.TOF_BINS, plan["tof_bins"], g.tof_bins)]:
            if value != held:
                await env.write(address, value)
        g.transaxial_count, g.radial_bins, g.tof_bins = count, radial, plan["tof_bins"]
        self.cfg.radial_bins, self.cfg.tof_bins = radial, plan["tof_bins"]

        # Rewrite the module bases and ring-difference entries that change
        for link, base in enumerate(plan["module_base"]):
            if base != g.module_base[link]:
                await env.write(regs.module_base(link), base)
                g.module_base[link] = base
        for index, entry in plan["ring_diff"].items():
            if entry != g.ring_diff[index]:
                await env.write(regs.ring_diff(index), entry)
                g.ring_diff[index] = entry

        # Move the histograms and the dump
        self.hist_bases = draw.hist_bases[frame_index]
        self.settings.hist_base_prompt, self.settings.hist_base_delayed = self.hist_bases
        await self.write_pair(regs.HIST_BASE_P_LO, regs.HIST_BASE_P_HI, self.hist_bases[0])
        await self.write_pair(regs.HIST_BASE_D_LO, regs.HIST_BASE_D_HI, self.hist_bases[1])
        self.stats_base = draw.stats_bases[frame_index]
        await self.write_pair(regs.STATS_BASE_LO, regs.STATS_BASE_HI, self.stats_base)

        # Give the block a new ring, its descriptors in memory before the registers point to them
        ring = draw.ring_plan[frame_index]
        if ring is not None:
            self.ring.rebuild(ring)
            await self.write_pair(regs.RING_BASE_LO, regs.RING_BASE_HI, ring["base"])
            await env.write(regs.RING_SIZE, ring["size"])
            await self.write_pair(regs.PRODUCER_ADDR_LO, regs.PRODUCER_ADDR_HI, ring["producer"])
            self.cfg.ring_size = ring["size"]
            env.log.info("frame %d: ring of %d descriptors at 0x%010x, buffers from 0x%010x, producer at 0x%010x",
                         frame_index, ring["size"], ring["base"], ring["buffer_base"], ring["producer"])
        env.log.info("frame %d: N %d, R %d, T %d, histograms at 0x%010x and 0x%010x, dump at 0x%010x", frame_index,
                     count, radial, plan["tof_bins"], self.hist_bases[0], self.hist_bases[1], self.stats_base)

    async def refused_writes(self, frame_index, check):
        """Writes out of range, to read-only registers or with partial strobes, each refused with SLVERR."""
        for address, value, length in self.draw.bad_writes[frame_index]:
            response = await self.env.write_resp(address, value, length)
            check.eq(f"frame {frame_index}: write 0x{value:x} to 0x{address:06x} ({length} bytes) response",
                     response, regs.SLVERR)

    async def set_link_enable(self, value, quiet=True):
        """Write LINK_ENABLE, when quiet once the links that change have sent their last word, so each takes a
        header first."""
        env = self.env
        changing = [l for l in range(LINKS) if (value ^ self.link_enable) >> l & 1] if quiet else []
        for l in changing:
            env.auto_heartbeat[l] = False
        await env.wait_until(lambda: all(env.lanes[l].ptr >= len(env.lanes[l].words) and not env.lanes[l].valid
                                         for l in changing), 2000, "changing links quiet", step=4)
        await env.wait_cycles(8)
        await env.write(regs.LINK_ENABLE, value)
        for l in changing:
            env.auto_heartbeat[l] = True
        env.wake_lanes()
        self.link_enable = self.settings.link_enable = value
        env.log.info("LINK_ENABLE 0x%x written at cycle %d", value, env.cycle)

    async def load_swap(self, frame_index, check):
        """Load the shadow banks for a swap, in full or only the drawn entries over the outgoing bank."""
        env = self.env
        tables, partial = self.draw.swaps[frame_index]
        merged = []
        for link in range(LINKS):
            if partial is None or self.shadow is None:
                entries, written = dict(tables[link]), tables[link]
            else:
                entries = dict(self.shadow[link])
                written = {k: tables[link][k] for k in partial[link]}
                entries.update(written)
            for k, entry in written.items():
                value = entry.pack()
                await env.write(regs.calib(link, k), value & 0xFFFFFFFF)
                await env.write(regs.calib(link, k, True), value >> 32)
            merged.append(entries)
        kind = "full" if partial is None or self.shadow is None else "partial"
        self.shadow = merged

        # Read a few entries back from the shadow banks
        rng = random.Random(self.draw.seed + 50_000 + frame_index)
        for link in range(LINKS):
            for k in rng.sample(sorted(merged[link]), min(4, len(merged[link]))):
                value = merged[link][k].pack()
                check.eq(f"link {link} shadow entry {k} low word", await env.read(regs.calib(link, k)),
                         value & 0xFFFFFFFF)
                check.eq(f"link {link} shadow entry {k} high word", await env.read(regs.calib(link, k, True)),
                         value >> 32)
        env.log.info("frame %d: %s calibration swap loaded", frame_index, kind)

    async def arm_again(self, frame_index, swap, check):
        """Arm again inside the frame, which must be refused as busy and leave the frame as it runs. The lead and
        swap reasons are checked only where the time base and SWAP_PENDING around the write agree on them."""
        env = self.env
        start = (await env.read(regs.FRAME_START_HI)) << 32 | await env.read(regs.FRAME_START_LO)
        stop = (await env.read(regs.FRAME_STOP_HI)) << 32 | await env.read(regs.FRAME_STOP_LO)
        pending_before = bool(await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        before = env.timebase.now
        response = await env.write_resp(regs.CONTROL, regs.CTRL_ARM | (regs.CTRL_SWAP if swap else 0))
        after = env.timebase.now
        status = await env.read(regs.STATUS)
        error = await env.read(regs.ARM_ERROR)
        check.eq(f"frame {frame_index}: second arm response", response, regs.OKAY)
        check.true(f"frame {frame_index}: second arm came after frame done", status & regs.ST_ARMED)
        check.true(f"frame {frame_index}: second arm not refused as busy (ARM_ERROR 0x{error:x})",
                   error & regs.ARM_ERR_BUSY)
        check.eq(f"frame {frame_index}: second arm refused for the counter sweep", error & regs.ARM_ERR_INIT, 0)
        times = {regs.arm_times_refused(start, stop, timebase, swap) for timebase in (before, after)}
        if len(times) == 1:
            check.eq(f"frame {frame_index}: second arm lead reason", bool(error & regs.ARM_ERR_TIMES), times.pop())
        pending_after = bool(status & regs.ST_SWAP_PENDING)
        if pending_before == pending_after:
            check.eq(f"frame {frame_index}: second arm swap reason", bool(error & regs.ARM_ERR_SWAP),
                     swap and pending_after)
        self.arm_refused = True
        env.log.info("frame %d: second arm%s refused with ARM_ERROR 0x%x at cycle %d", frame_index,
                     " with swap" if swap else "", error, env.cycle)

    async def host_checks(self, frame_index, check):
        """Status, time base, interrupt line and a swap written without arm, between two frames."""
        env = self.env
        status = await env.read(regs.STATUS)
        check.eq(f"frame {frame_index}: STATUS between frames", status, regs.ST_INIT_DONE)
        check.eq(f"frame {frame_index}: LINK_STALLED between frames", await env.read(regs.LINK_STALLED), 0)

        # Read the time base, which must fall between the values around the two reads
        before = env.timebase.now
        low = await env.read(regs.TIMEBASE_LO)
        high = await env.read(regs.TIMEBASE_HI)
        after = env.timebase.now
        value = high << 32 | low
        check.true(f"frame {frame_index}: TIMEBASE 0x{value:012x} outside 0x{before & TIME_MASK:012x} to "
                   f"0x{after & TIME_MASK:012x}", ((value - before) & TIME_MASK) <= after - before)

        # Write CONTROL.SWAP alone, which arms nothing
        check.eq(f"frame {frame_index}: CONTROL.SWAP without ARM response",
                 await env.write_resp(regs.CONTROL, regs.CTRL_SWAP), regs.OKAY)
        check.eq(f"frame {frame_index}: STATUS after CONTROL.SWAP alone", await env.read(regs.STATUS),
                 regs.ST_INIT_DONE)

        # Enable the drawn interrupt sources and compare the line with them
        enable = self.draw.interrupt_enables[frame_index]
        await env.write(regs.INT_ENABLE, enable)
        check.eq(f"frame {frame_index}: INT_ENABLE read back", await env.read(regs.INT_ENABLE), enable)
        pending = await env.read(regs.INT_STATUS)
        line = int(env.dut.irq.value)
        check.eq(f"frame {frame_index}: irq with INT_STATUS 0x{pending:x} and INT_ENABLE 0x{enable:x}", line,
                 int(bool(pending & enable)))

    async def locked_writes(self, frame_index, check):
        """Configuration writes while the frame is armed, each refused as locked and leaving its target."""
        env, s = self.env, self.settings
        g = s.geometry
        for wait, name in self.draw.locked_writes[frame_index]:
            await env.wait_cycles(wait)
            local = min(g.crystal_map)
            map_value = lor.map_entry(*g.crystal_map[local])
            targets = {
                "PROMPT_WINDOW": (regs.PROMPT_WINDOW, 62 if s.window != 62 else 1000),
                "DELAY": (regs.DELAY, 2500 if s.delay != 2500 else 125000),
                "POLICY": (regs.POLICY, (s.prompt_policy + 1) % 3 | s.delayed_policy << 8),
                "TOF_WIDTH": (regs.TOF_WIDTH, 1 if g.tof_width != 1 else 1023),
                "TOF_BINS": (regs.TOF_BINS, 1 if g.tof_bins != 1 else 2),
                "LINK_ENABLE": (regs.LINK_ENABLE, self.link_enable ^ 1),
                "HORIZON": (regs.HORIZON, s.horizon ^ 1 or 2),
                "MODULE_BASE": (regs.module_base(0), g.module_base[0] ^ 1),
                "SECTOR_ACCEPT": (regs.sector_accept(0), s.sector_accept[0] ^ 0xE),
                "FRAME_START_LO": (regs.FRAME_START_LO, 0),
                "RING_SIZE": (regs.RING_SIZE, 4096 if self.ring.size != 4096 else 2),
                "IDLE_TIMEOUT": (regs.IDLE_TIMEOUT, self.cfg.idle_timeout ^ 1),
                "HIST_BASE_P_LO": (regs.HIST_BASE_P_LO, (self.hist_bases[0] ^ 0x20) & 0xFFFFFFFF),
                "CRYSTAL_MAP": (regs.crystal_map(local), map_value ^ 1),
                "RING_DIFF": (regs.ring_diff(256), g.ring_diff[256] ^ 1),
                "TRANSAXIAL_COUNT": (regs.TRANSAXIAL_COUNT, g.transaxial_count ^ 2 or 4),
            }
            if name.startswith("ARM"):
                await self.arm_again(frame_index, name == "ARM_SWAP", check)
                continue
            address, value = targets[name]
            armed = await env.read(regs.STATUS) & regs.ST_ARMED
            response = await env.write_resp(address, value)
            check.true(f"frame {frame_index}: locked write to {name} came after frame done", armed)
            check.eq(f"frame {frame_index}: locked write 0x{value:x} to {name} response", response, regs.SLVERR)
            if name == "CRYSTAL_MAP":
                check.eq("crystal map entry after a locked write", await env.read(address) & 0xFFFF, map_value)
            if name == "RING_DIFF":
                check.eq("ring-difference entry after a locked write", await env.read(address), g.ring_diff[256])
            env.log.info("frame %d: locked write to %s refused at cycle %d", frame_index, name, env.cycle)

    def preload_counters(self, frame_index):
        """Load the prompt counters that the point source can reach to within a few counts of saturation."""
        rng = random.Random(self.draw.seed + 30_000 + frame_index)
        initial = {}
        for address in sorted(source_counters(self.scanner, self.settings.geometry, self.draw.points[0])):
            initial[address] = 0xFFFF - rng.randrange(self.draw.preload + 1)
            self.env.memory.write(address, initial[address].to_bytes(2, "little"))
        self.hist_initial = {0: initial, 1: {}}
        self.env.log.info("frame %d: %d prompt counters preloaded within %d of saturation", frame_index, len(initial),
                          self.draw.preload)

    async def program(self):
        await super().program()
        env, draw = self.env, self.draw
        await env.write(regs.DELAY, self.settings.delay)
        await env.write(regs.RING_BASE_LO, draw.ring_base & 0xFFFFFFFF)
        await env.write(regs.RING_BASE_HI, draw.ring_base >> 32)
        await env.write(regs.PRODUCER_ADDR_LO, draw.producer_address & 0xFFFFFFFF)
        await env.write(regs.PRODUCER_ADDR_HI, draw.producer_address >> 32)
        await self.write_sector_rows(0)

    async def write_sector_rows(self, frame_index):
        """Write all 24 rows, the ones at or above L included, which must ignore the write."""
        for row, value in enumerate(self.draw.sector_accept[frame_index]):
            await self.env.write(regs.sector_accept(row), value)

    async def reprogram(self, frame_index):
        """Load the engine settings of a later frame."""
        env, draw, cfg, s = self.env, self.draw, self.cfg, self.settings
        cfg.window = s.window = draw.window[frame_index]
        s.delay = draw.delay[frame_index]
        cfg.prompt_policy = s.prompt_policy = draw.prompt_policy[frame_index]
        cfg.delayed_policy = s.delayed_policy = draw.delayed_policy[frame_index]
        s.sector_accept = list(draw.sector_accept[frame_index][:LINKS])
        cfg.tof_width = s.geometry.tof_width = draw.tof_width[frame_index]
        cfg.idle_timeout = draw.idle_timeout[frame_index]
        for address, value in ((regs.PROMPT_WINDOW, s.window), (regs.DELAY, s.delay),
                               (regs.POLICY, s.prompt_policy | s.delayed_policy << 8),
                               (regs.TOF_WIDTH, s.geometry.tof_width), (regs.IDLE_TIMEOUT, cfg.idle_timeout)):
            await env.write(address, value)
        await self.write_sector_rows(frame_index)


def source_counters(scanner, geometry, point, steps=6000):
    """Prompt counters that the pairs of one point source can reach, traced as stimulus.pairs places them."""
    x, y, ring = point
    count = scanner.transaxial_count
    found = set()
    for theta in np.linspace(0, np.pi, steps, endpoint=False):
        (angle_a, distance_a), (angle_b, distance_b) = stimulus._hit(scanner, x, y, theta)
        ta = int(np.rint(angle_a / (2 * np.pi) * count)) % count
        tb = int(np.rint(angle_b / (2 * np.pi) * count)) % count
        time_a = round(distance_a / stimulus.SPEED_MM_PER_LSB)
        time_b = round(distance_b / stimulus.SPEED_MM_PER_LSB)
        for ring_b in {min(max(ring + step, 0), scanner.rings - 1) for step in (-1, 0, 1)}:
            crystal_a, crystal_b = scanner.crystal(ta, ring), scanner.crystal(tb, ring_b)
            singles = [stream.Single(time_a, crystal_a // scanner.crystals_per_link, crystal_a, 420, 0),
                       stream.Single(time_b, crystal_b // scanner.crystals_per_link, crystal_b, 420, 1)]
            opener, partner = sorted(singles, key=stream.Single.key)
            item = lor.bin_pair(geometry, coinc.Pair(coinc.PROMPT, opener.time, opener, partner), [0, 0])
            if item is not None:
                found.add(lor.address(sc.HIST_BASE_PROMPT, item.index))
    return found


def burst_singles(scanner, rng, begin, span, count):
    """Uncorrelated photopeak singles on every link, crowded into span LSB from begin."""
    times = np.sort(rng.integers(begin, begin + span, count))
    links = rng.integers(0, scanner.links, count)
    locals_ = rng.integers(0, scanner.rings * scanner.columns, count)
    energies = stimulus.photopeak(rng, count)
    return [stimulus.Event(int(t), int(l) * scanner.crystals_per_link + int(k), int(e))
            for t, l, k, e in zip(times, links, locals_, energies)]


async def check_programmed(bench, frame_index, check):
    """Read back the settings of one frame, with rows and bits at or above L reading zero."""
    env, s, draw = bench.env, bench.settings, bench.draw
    mask = (1 << LINKS) - 1
    for row, value in enumerate(draw.sector_accept[frame_index]):
        expected = value & mask if row < LINKS else 0
        check.eq(f"SECTOR_ACCEPT[{row}] read back", await env.read(regs.sector_accept(row)), expected)
    for address, name, value in ((regs.PROMPT_WINDOW, "PROMPT_WINDOW", s.window), (regs.DELAY, "DELAY", s.delay),
                                 (regs.POLICY, "POLICY", s.prompt_policy | s.delayed_policy << 8),
                                 (regs.HORIZON, "HORIZON", s.horizon),
                                 (regs.WATCHDOG_LIMIT, "WATCHDOG_LIMIT", s.watchdog_limit),
                                 (regs.TOF_WIDTH, "TOF_WIDTH", s.geometry.tof_width),
                                 (regs.TOF_BINS, "TOF_BINS", s.geometry.tof_bins),
                                 (regs.RING_SIZE, "RING_SIZE", bench.ring.size),
                                 (regs.IDLE_TIMEOUT, "IDLE_TIMEOUT", bench.cfg.idle_timeout)):
        check.eq(f"{name} read back", await env.read(address), value)
    if draw.wide:
        await check_programmed_wide(bench, check)


async def check_programmed_wide(bench, check):
    """Read back the shape, bases, ring and link enables that a wide seed changes between frames."""
    env, g, ring = bench.env, bench.settings.geometry, bench.ring
    values = [(regs.TRANSAXIAL_COUNT, "TRANSAXIAL_COUNT", g.transaxial_count),
              (regs.RADIAL_BINS, "RADIAL_BINS", g.radial_bins), (regs.LINK_ENABLE, "LINK_ENABLE", bench.link_enable)]
    for low, high, name, value, mask in ((regs.HIST_BASE_P_LO, regs.HIST_BASE_P_HI, "HIST_BASE_P", bench.hist_bases[0],
                                          ~0x1F),
                                         (regs.HIST_BASE_D_LO, regs.HIST_BASE_D_HI, "HIST_BASE_D", bench.hist_bases[1],
                                          ~0x1F),
                                         (regs.STATS_BASE_LO, regs.STATS_BASE_HI, "STATS_BASE", bench.stats_base, ~0x1F),
                                         (regs.RING_BASE_LO, regs.RING_BASE_HI, "RING_BASE", ring.base, ~0x1F),
                                         (regs.PRODUCER_ADDR_LO, regs.PRODUCER_ADDR_HI, "PRODUCER_ADDR",
                                          ring.producer_address, ~0x3)):
        values += [(low, f"{name}_LO", value & mask & 0xFFFFFFFF), (high, f"{name}_HI", value >> 32)]
    values += [(regs.module_base(l), f"MODULE_BASE[{l}]", g.module_base[l] if l < LINKS else 0) for l in range(24)]
    for address, name, value in values:
        check.eq(f"{name} read back", await env.read(address), value)
    for index, entry in sorted(g.ring_diff.items()):
        check.eq(f"RING_DIFF[{index}] read back", await env.read(regs.ring_diff(index)), entry)


def configure_memory(env, draw):
    env.hist.latency, env.hist.write_latency = draw.hist_latency, draw.hist_write_latency
    env.lmode.latency, env.lmode.write_latency = draw.lmode_latency, draw.lmode_write_latency
    env.set_busy(draw.ready_busy)
    env.hist.busy, env.lmode.busy = draw.hist_busy, draw.lmode_busy
    env.link_gap = draw.link_gap


async def stall_memory(env, draw, first_cycle):
    for offset, length in draw.stalls:
        await env.wait_cycles(max(0, first_cycle + offset - env.cycle))
        env.stall_memory(True)
        await env.wait_cycles(length)
        env.stall_memory(False)
        env.log.info("memory stall of %d cycles ended at cycle %d", length, env.cycle)


def check_lossy(check, bench, prediction, stage, links, records):
    """List mode when records were lost: an ordered subset of the model, with every loss counted."""
    expected_events = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
    seen_events = [r for r in records if lmode.record_type(r) == lmode.EVENT]
    remaining = iter(expected_events)
    check.true("written events are not an ordered subset of the model's",
               all(any(r == e for e in remaining) for r in seen_events))
    lost_prompt, lost_delayed = stage[IDX["LOST_PROMPT"]], stage[IDX["LOST_DELAYED"]]
    check.eq("events written + lost vs model", len(seen_events) + lost_prompt + lost_delayed, len(expected_events))
    for cls, name in ((0, "PROMPT"), (1, "DELAYED")):
        written = sum(1 for r in seen_events if lmode.decode(r)["pair_class"] == cls)
        model = sum(1 for r in expected_events if lmode.decode(r)["pair_class"] == cls)
        check.eq(f"{name} events written + lost vs model", written + stage[IDX[f"LOST_{name}"]], model)
    losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
    check.eq("loss records prompt total", sum(d["prompt"] for d in losses), lost_prompt)
    check.eq("loss records delayed total", sum(d["delayed"] for d in losses), lost_delayed)
    check.eq("loss records other total", sum(d["other"] for d in losses), stage[IDX["LOST_OTHER"]])
    close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
    if check.eq("frame close records", len(close), 1):
        check.eq("frame close lost prompt", close[0]["lost_prompt"], lost_prompt)
        check.eq("frame close lost delayed", close[0]["lost_delayed"], lost_delayed)
    for i, r in enumerate(records):
        if lmode.record_type(r) == lmode.LOSS:
            check.true("loss record not followed by a gate state record",
                       i + 1 < len(records) and lmode.record_type(records[i + 1]) == lmode.GATE_STATE)
    for l in range(LINKS):
        if l in bench.changed_links():
            continue
        for name in sc.LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {l} counter {name}", links[l][j], prediction.link_counters[l][j])
    sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_PROMPT), prediction.hist_prompt.counts,
                         "prompt histogram")
    sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_DELAYED), prediction.hist_delayed.counts,
                         "delayed histogram")
    for name in ("MERGED", "PROMPT_PAIRS", "DELAYED_PAIRS", "SATURATED_PROMPT", "SATURATED_DELAYED", "RING_DROPS",
                 "RADIAL_DROPS", "PROMPT_REJECTS", "DELAYED_REJECTS"):
        check.eq(f"stage counter {name}", stage[IDX[name]], prediction.stage[IDX[name]])


async def check_frame(bench, frame, frame_index):
    """Compare one frame with the model: exact without loss, an ordered subset with every loss counted."""
    env = bench.env
    check, prediction, stage, links = await full_check(bench, frame, exact=False)
    records = frame_records(bench, frame)
    changed = bench.changed_links()
    exact_links = [l for l in range(LINKS) if l not in changed]
    lost = stage[IDX["LOST_PROMPT"]] + stage[IDX["LOST_DELAYED"]] + stage[IDX["LOST_OTHER"]]
    if lost:
        env.log.info("frame %d: %d records lost, list mode checked as an ordered subset", frame.number, lost)
        # every record fits in a buffer of its own when the ring has a descriptor for each
        records_due = len(prediction.records) + 1
        check.true(f"frame {frame.number}: {lost} records lost although the ring of {bench.ring.size} "
                   f"descriptors holds all {records_due} records of the frame", bench.ring.size < records_due)
        check_lossy(check, bench, prediction, stage, links, records)
    else:
        sc.check_exact(check, bench, prediction, stage, links, records, exact_links=exact_links)

    # Compare the links enabled again with the model, RELEASED short by at most the singles a flush can catch
    for l in bench.changed_links():
        for name in sc.LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            expected = prediction.link_counters[l][j]
            low = expected - prediction.flushed[l] if name == "RELEASED" else expected
            check.true(f"link {l} counter {name} {links[l][j]} outside {low} to {expected}",
                       low <= links[l][j] <= expected)
    if bench.draw.wide:
        for problem in bench.hist_write_problems():
            check.true(problem, False)
    for problem in bench.ring.status_problems(bench.cfg.idle_timeout):
        check.true(problem, False)
    for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER"):
        check.eq(f"{name} register", await env.read(getattr(regs, name)), stage[IDX[name]])

    # Bound the stalls of each link, which only injected errors can cause
    stalled = False
    for l in range(LINKS):
        low, high = watchdog_bounds(env, l, bench.settings.watchdog_limit)
        seen = links[l][lk.WATCHDOG]
        check.true(f"link {l} WATCHDOG {seen} outside the {low} to {high} stalls of its traffic", low <= seen <= high)
        stalled |= seen != bench.watchdog_seen[l]
        bench.watchdog_seen[l] = seen
        if high:
            env.log.info("link %d: %d stalls, %d to %d from its traffic", l, seen, low, high)

    # Compare the interrupt sources raised since the last frame
    expected = regs.IRQ_BUFFER_DONE
    expected |= regs.IRQ_LINK_WATCHDOG if stalled else 0
    expected |= regs.IRQ_LMODE_LOSS if lost else 0
    # Expect LINK_ERROR of a new seed by the model's counters, because errors on disabled links are not counted
    if bench.draw.wide:
        expected |= regs.IRQ_LINK_ERROR if link_errors_moved(bench, prediction) else 0
    else:
        expected |= regs.IRQ_LINK_ERROR if bench.draw.link_errors or link_errors_moved(bench, prediction) else 0
    expected |= regs.IRQ_SWAP_DONE if bench.swap_time is not None else 0
    expected |= regs.IRQ_ARM_REFUSED if bench.arm_refused else 0
    bench.arm_refused = False
    expected |= regs.IRQ_HIST_ERROR if prediction.stage[IDX["HIST_ERRORS"]] else 0
    if prediction.stage[IDX["HIST_ERRORS"]] or prediction.stage[IDX["LMODE_ERRORS"]]:
        env.log.info("frame %d: %d histogram and %d list-mode error responses given", frame.number,
                     prediction.stage[IDX["HIST_ERRORS"]], prediction.stage[IDX["LMODE_ERRORS"]])
    expected |= regs.IRQ_LMODE_ERROR if prediction.stage[IDX["LMODE_ERRORS"]] else 0
    watched = regs.IRQ_ALL & ~(regs.IRQ_FRAME_DONE | regs.IRQ_INIT_DONE)
    status = await env.read(regs.INT_STATUS)
    check.eq(f"frame {frame.number} interrupt sources", hex(status & watched), hex(expected))
    if bench.draw.host_checks:
        enable = bench.draw.interrupt_enables[frame_index]
        check.eq(f"frame {frame.number}: irq with INT_STATUS 0x{status:x} and INT_ENABLE 0x{enable:x}",
                 int(env.dut.irq.value), int(bool(status & enable)))
    # Check the sum rule of each class against the model's pair count
    for cls, name in ((0, "PROMPT"), (1, "DELAYED")):
        base = sc.HIST_BASE_PROMPT if cls == 0 else sc.HIST_BASE_DELAYED
        total = sum(bench.histogram(base).values()) - sum(bench.hist_initial[cls].values())
        model = sum(1 for b in prediction.binned if b.pair_class == cls)
        check.eq(f"{name} histogram sum + saturation vs model pairs", total + stage[IDX[f"SATURATED_{name}"]], model)
    expect = prediction.stage
    env.log.info("frame %d model: %d merged, %d prompt and %d delayed pairs, %d binned, %d ring drops, "
                 "%d radial drops, %d prompt multiples, %d prompt rejects, %d records", frame.number,
                 expect[IDX["MERGED"]], expect[IDX["PROMPT_PAIRS"]], expect[IDX["DELAYED_PAIRS"]],
                 len(prediction.binned), expect[IDX["RING_DROPS"]], expect[IDX["RADIAL_DROPS"]],
                 expect[IDX["PROMPT_MULTIPLES"]], expect[IDX["PROMPT_REJECTS"]], len(prediction.records))
    env.log.info("frame %d: %d records lost, %d and %d increments saturated, %d delay-line drops", frame.number, lost,
                 stage[IDX["SATURATED_PROMPT"]], stage[IDX["SATURATED_DELAYED"]], stage[IDX["DELAY_LINE_DROPS"]])
    return check, prediction, stage, links


def link_errors_moved(bench, prediction):
    """Whether the model's error counters of any link moved since the last frame, which an enable change in the
    middle of a packet can cause."""
    names = ("CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "RANGE_ERRORS", "TIME_ERRORS")
    total = sum(counters[lk.LINK_COUNTER_NAMES.index(name)] for counters in prediction.link_counters for name in names)
    moved = total != bench.link_errors_seen
    bench.link_errors_seen = total
    return moved


def check_regimes(check, env, draw, stages):
    """Log the stress counters each frame moved, and fail a seed that missed the regime it was drawn for."""
    for regime, names in REGIME_COUNTERS.items():
        moved = [sum(stage[IDX[name]] for name in names) for stage in stages]
        env.log.info("seed %d: %s counters %s by frame", draw.seed, " and ".join(names), moved)
        if regime == draw.regime:
            check.true(f"seed {draw.seed} did not reach its {regime} regime, {' and '.join(names)} zero in every "
                       f"frame", any(moved))


def set_error_responses(env, draw, index):
    """Answer a share of the frame's histogram reads and writes and list-mode writes with SLVERR. List-mode
    reads are left alone, because descriptor reads between frames would count in the frame before the arm."""
    hist_rate, lmode_rate = draw.error_rates[index]
    rng = random.Random(draw.seed + 80_000 + index)
    env.hist.error_filter = (lambda kind, address: rng.random() < hist_rate) if hist_rate else None
    env.lmode.error_filter = (lambda kind, address: kind == "B" and rng.random() < lmode_rate) if lmode_rate else None
    if hist_rate or lmode_rate:
        env.log.info("frame %d: error responses on %.0f%% of histogram and %.0f%% of list-mode writes", index,
                     100 * hist_rate, 100 * lmode_rate)


async def jump_into_second_half(env, draw):
    """Step the time base forward into the second half of an epoch while no link is inside a packet, then let every
    lane take a heartbeat at the new time base. Each lane stalls until that heartbeat."""
    for link in range(LINKS):
        env.auto_heartbeat[link] = False
    await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 2000,
                         "links quiet before the jump", step=1)

    # Wait out the acceptance of the last heartbeats, which the time base of their own cycles must judge
    await env.wait_cycles(8)
    now = env.timebase.now
    target = (now >> STAMP_BITS << STAMP_BITS) + (1 << (STAMP_BITS - 1)) + draw.jump_offset
    if target <= now:
        target += 1 << STAMP_BITS
    env.jump_timebase(target - now)
    for link in range(LINKS):
        env.auto_heartbeat[link] = True
    env.wake_lanes()
    env.log.info("time base jumped by 0x%x LSB from 0x%012x to 0x%012x at cycle %d", target - now, now & TIME_MASK,
                 target & TIME_MASK, env.cycle)
    await env.wait_cycles(200)


def far_singles(bench, link):
    """Singles sent on link in the far band of an epoch insert, each of which the reorder may drop as late."""
    return sum(kind == "far" for traffic in bench.epoch_traffics for insert in traffic.inserts
               if insert.link == link for kind, _ in insert.singles)


def epoch_replay(bench):
    """Replay every link through the receive model and count its epoch packets by branch of the rule, the singles
    accepted from the singles packet after each, and the time errors."""
    branches = dict(kept=0, following=0, otherwise=0)
    accepted = time_errors = 0
    for link in range(LINKS):
        sent = bench.env.sent[link]
        if not sent:
            continue
        receiver = lk.LinkRx(link, CRYSTALS_PER_LINK, bench.settings.watchdog_limit, sent[0][2])
        packet, after_epoch = [], False
        for word, last, timebase in sent:
            if not receiver.words and not receiver.discarding:
                packet = []
            packet.append(word)
            reference, good = receiver.reference, receiver.counters[lk.PACKETS]
            items = receiver.feed(word, last, timebase & TIME_MASK)
            if receiver.counters[lk.PACKETS] == good:
                continue
            kind = (packet[0] >> 40) & 0xFF
            if kind == lk.TYPE_EPOCH:
                ahead = ((packet[1] & lk.EPOCH_MASK) - (reference >> STAMP_BITS)) & lk.EPOCH_MASK
                branches["kept" if not ahead else "following" if ahead < lk.EPOCH_HALF else "otherwise"] += 1
                after_epoch = True
            else:
                if kind == lk.TYPE_SINGLES and after_epoch:
                    accepted += sum(isinstance(item, lk.RxSingle) for item in items)
                after_epoch = False
        time_errors += receiver.counters[lk.TIME_ERRORS]
    return branches, accepted, time_errors


def check_epochs(check, bench):
    """Log what the epoch inserts reached, and fail a seed that sent none or sent one too late for its margins."""
    env, draw = bench.env, bench.draw
    inserts = [insert for traffic in bench.epoch_traffics for insert in traffic.inserts]
    names = {name: sum(insert.name == name for insert in inserts) for name in stimulus.EPOCH_NAMES}
    halves = [sum((insert.timebase >> (STAMP_BITS - 1)) & 1 == half for insert in inserts) for half in (0, 1)]
    beside = sum(insert.timebase % (1 << STAMP_BITS) < 100_000 or -insert.timebase % (1 << STAMP_BITS) < 100_000
                 for insert in inserts)
    kinds = {}
    for insert in inserts:
        for kind, _ in insert.singles:
            kinds[kind] = kinds.get(kind, 0) + 1
    env.log.info("seed %d (%s): %d epoch inserts, by name %s, %d and %d in the first and second halves, %d within "
                 "100,000 LSB of a boundary, singles by kind %s", draw.seed, draw.epoch_place, len(inserts), names,
                 halves[0], halves[1], beside, dict(sorted(kinds.items())))
    branches, accepted, time_errors = epoch_replay(bench)
    env.log.info("seed %d: model epoch packets by branch %s, %d singles accepted from the packets after them, %d "
                 "time errors", draw.seed, branches, accepted, time_errors)
    check.true(f"seed {draw.seed} drew epoch inserts but sent none", inserts)
    if draw.epoch_place == "jump":
        check.true(f"seed {draw.seed} sent no epoch insert after its jump into a second half", halves[1])
    if draw.epoch_place == "boundary":
        check.true(f"seed {draw.seed} sent no epoch insert within 100,000 LSB of its boundary", beside)

    # Find how long after its cut each insert left
    latest = 0
    for insert in inserts:
        sent = next((timebase for word, last, timebase in env.sent[insert.link] if word == insert.header and not last),
                    None)
        if check.true(f"link {insert.link}: epoch insert of cycle {insert.cycle} never sent", sent is not None):
            latest = max(latest, sent - insert.timebase)
    env.log.info("seed %d: epoch inserts left up to %d LSB after their cuts", draw.seed, latest)
    check.true(f"an epoch insert left {latest} LSB after its cut, past the margin of its singles",
               latest < stimulus.CHECK_MARGIN - 48 * 326)


def slow_factor(draw):
    return 1 / (1 - max(draw.ready_busy, draw.lmode_busy) / 100)


def expected_cycles(draw):
    """Cycle budget of one seed: bring-up, then each frame with its lead, tail, horizon and dump."""
    dump = stats.dump_beats(LINKS, CRYSTALS_PER_LINK)
    slow = slow_factor(draw)
    stalled = sum(length for _, length in draw.stalls)
    bring_up = 12000 + 8 * 2 * LINKS * draw.rings * draw.columns + int(slow * 2 * dump)
    frames = sum(900 + cycles + 600 + draw.horizon // 300 + int(slow * 2 * dump) + 8000 for cycles in
                 draw.frame_cycles)
    # a burst leaves the merge at one single a cycle, and the frame close waits for a buffer from the host
    bursts = sum(count for count, _ in draw.burst)
    # a wide seed stalls the memory in every frame and writes tables, rings and refused values between frames
    wide = draw.frames * (stalled + 20000 + int(slow * dump)) if draw.wide else 0
    return bring_up + frames + stalled + bursts + draw.frames * draw.host_period + wide


async def run_seed(dut, seed):
    wall = time.monotonic()
    draw = draw_settings(seed)
    env = Env(dut, links=LINKS, seed=seed, timebase=draw.timebase)
    env.log.info("seed %d settings:", seed)
    for line in describe(draw):
        env.log.info("  %s", line)
    budget = 2 * expected_cycles(draw)
    env.log.info("seed %d: cycle watchdog %d", seed, budget)

    async def body():
        bench = RandomBench(env, draw)
        configure_memory(env, draw)
        await bench.bring_up()
        env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)
        bench.epoch_earliest = env.timebase.now + draw.watchdog_limit
        if draw.epoch_boundary:
            wait = draw.epoch_boundary - draw.boundary_lead
            await env.wait_until(lambda: env.timebase.now >= wait, bring_up_bound(draw),
                                 "time base short of the boundary")
            env.log.info("waited until cycle %d to arm the first frame %d LSB before the boundary", env.cycle,
                         draw.boundary_lead)
        watch = invariants.CounterWatch(env, LINKS)
        if draw.full_range:
            await watch.rebase()
        else:
            await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        check = sc.Checker(env.log)
        rng = np.random.default_rng(seed)
        binned = 0
        stages = []
        if draw.wide:
            bench.enable_watch = top_support.EnableWatch(env, bench.link_enable)
        for index in range(draw.frames):
            if index == draw.jump_frame:
                await jump_into_second_half(env, draw)
            if index:
                await bench.reprogram(index)
                if draw.wide:
                    await bench.reprogram_wide(index)
                bench.zero_histograms()
            if draw.regime == "saturation":
                bench.preload_counters(index)
            if draw.host_checks:
                await bench.host_checks(index, check)
            if draw.wide:
                bench.clear_dump()
                await bench.refused_writes(index, check)
                if draw.link_enable[index] != bench.link_enable and not draw.late_enables[index]:
                    await bench.set_link_enable(draw.link_enable[index], draw.quiet_enables[index])
            await check_programmed(bench, index, check)
            swap = index == 1 and draw.swap_calib is not None
            if draw.wide:
                swap = draw.swaps[index] is not None
                if swap:
                    await bench.load_swap(index, check)
            elif swap:
                await bench.load_shadow(draw.swap_calib)
                bench.shadow = draw.swap_calib
            # Write a late enable change right before the arm, which the frame gate must still wait for
            if draw.wide and draw.link_enable[index] != bench.link_enable:
                await bench.set_link_enable(draw.link_enable[index], quiet=False)
            first = env.cycle
            if draw.wide:
                plans = [(first + offset, levels) for offset, levels in draw.frame_gates[index]]

                # Place edges on the cycles whose time base is the frame's start or, within an LSB, its stop
                lead, cycles = draw.lead_cycles[index], draw.frame_cycles[index]
                plans += [(first + lead + delta + (cycles if where == "stop" else 0), levels)
                          for where, delta, levels in draw.boundary_gates[index]]
                for cycle, levels in sorted(plans):
                    env.plan_gate(cycle, levels)
                set_error_responses(env, draw, index)
            else:
                for offset, levels in draw.gate_edges:
                    env.plan_gate(first + 600 + offset, levels)
            locked = []
            cocotb.start_soon(stall_memory(env, draw, first))
            corrupt, counts = (corruptor(np.random.default_rng(seed + 1000 * index), CRYSTALS_PER_LINK)
                               if draw.link_errors else (None, {}))

            def make(start, stop, first_time, swap=swap, index=index):
                events, _ = bench.phantom(rng, max(first_time, start - 200000), stop + 150000, draw.pair_rate,
                                          draw.single_rate, points=draw.points)
                if draw.burst:
                    count, offset = draw.burst[index]
                    begin = start + int(offset * (stop - start))
                    events += burst_singles(bench.scanner, rng, begin, draw.delay[index] + draw.window[index], count)
                    env.log.info("burst of %d singles over %d LSB from 0x%012x", count,
                                 draw.delay[index] + draw.window[index], begin & TIME_MASK)
                if draw.wide:
                    locked.append(cocotb.start_soon(bench.locked_writes(index, check)))
                return [delayed_by_crystal(bench, e, start if swap else None) for e in events]

            dump = stats.dump_beats(LINKS, CRYSTALS_PER_LINK)
            lead = draw.lead_cycles[index] if draw.wide else 900
            done_limit = 20000 + 3 * dump + draw.horizon // 300
            if draw.wide:
                done_limit += int(3 * dump * slow_factor(draw)) + sum(length for _, length in draw.stalls)
            frame = await bench.run_frame(make, rng, lead_cycles=lead, frame_cycles=draw.frame_cycles[index],
                                          corrupt=corrupt, swap=swap, done_limit=done_limit)
            for task in locked:
                await task
            env.hist.error_filter = env.lmode.error_filter = None
            env.log.info("frame %d done after %.0f s", frame.number, time.monotonic() - wall)

            # Check a full-range frame by its invariants, because the model cannot time its late singles and stalls
            if draw.full_range:
                sub, stage, events = await invariants.check_frame(bench, frame, watch, swap)
                check.errors += sub.errors
                binned += len(events)
                stages.append(stage)
                if swap:
                    bench.swap_done()
                continue

            sub, prediction, stage, links = await check_frame(bench, frame, index)
            check.errors += sub.errors
            binned += len(prediction.binned)
            # Check the injected kinds of a new seed after its last frame, because a frame can disable every link
            if draw.link_errors:
                env.log.info("injected link errors by kind: %s", dict(sorted(counts.items())))
            if draw.link_errors and (not draw.wide or index == draw.frames - 1):
                for name in ("CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS"):
                    j = lk.LINK_COUNTER_NAMES.index(name)
                    check.true(f"model saw no {name}", sum(c[j] for c in prediction.link_counters) > 0)
            if swap:
                bench.swap_done()
            for l in range(LINKS):
                check.eq(f"link {l} OVERFLOWS", links[l][lk.OVERFLOWS], 0)
                late = links[l][lk.LATE_SINGLES]
                if draw.epochs:
                    far = far_singles(bench, l)
                    env.log.info("link %d: %d late singles of %d far epoch singles", l, late, far)
                    check.true(f"link {l} LATE_SINGLES {late} above its {far} far epoch singles", late <= far)
                else:
                    check.eq(f"link {l} LATE_SINGLES", late, 0)
            await env.write(regs.INT_STATUS, regs.IRQ_ALL & ~regs.IRQ_FRAME_DONE)
        if draw.epochs:
            check_epochs(check, bench)
        if draw.full_range:
            env.log.info("seed %d: %d events written over %d frames", seed, binned, draw.frames)
            check_regimes(check, env, draw, stages)
        else:
            check.true("the phantom gave no binned pair in any frame", binned > 0)
        env.log.info("seed %d: %d cycles, %.0f s of wall time, %.0f s of CPU time", seed, env.cycle,
                     time.monotonic() - wall, time.process_time())
        check.finish()

    await watchdog(body(), budget, f"test_random_seed_{seed}")


@cocotb.test()
async def test_random_seed_3(dut):
    """Random settings, phantom and memory timing of seed 3."""
    await run_seed(dut, 3)


@cocotb.test()
async def test_random_seed_17(dut):
    """Random settings, phantom and memory timing of seed 17."""
    await run_seed(dut, 17)


@cocotb.test()
async def test_random_seed_29(dut):
    """Random settings, phantom and memory timing of seed 29."""
    await run_seed(dut, 29)


@cocotb.test()
async def test_random_seed_41(dut):
    """Random settings, phantom, memory timing and link errors of seed 41."""
    await run_seed(dut, 41)


@cocotb.test()
async def test_random_seed_58(dut):
    """Random settings, phantom and memory timing of seed 58."""
    await run_seed(dut, 58)


@cocotb.test()
async def test_random_seed_76(dut):
    """Random settings, phantom and memory timing of seed 76."""
    await run_seed(dut, 76)


@cocotb.test()
async def test_random_seed_7(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 7."""
    await run_seed(dut, 7)


@cocotb.test()
async def test_random_seed_64(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 64."""
    await run_seed(dut, 64)


@cocotb.test()
async def test_random_seed_93(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 93."""
    await run_seed(dut, 93)


@cocotb.test()
async def test_random_seed_121(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 121."""
    await run_seed(dut, 121)


@cocotb.test()
async def test_random_seed_133(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 133."""
    await run_seed(dut, 133)


@cocotb.test()
async def test_random_seed_152(dut):
    """Full-range HORIZON and WATCHDOG_LIMIT with random settings, phantom and memory timing of seed 152."""
    await run_seed(dut, 152)


@cocotb.test()
async def test_random_seed_211(dut):
    """Full-range limits with a small ring and a slow host, which must lose list-mode records, of seed 211."""
    await run_seed(dut, 211)


@cocotb.test()
async def test_random_seed_223(dut):
    """Full-range limits with a point source onto preloaded counters, which must saturate, of seed 223."""
    await run_seed(dut, 223)


@cocotb.test()
async def test_random_seed_227(dut):
    """Full-range limits with a burst of singles, which must overfill the delay line, of seed 227."""
    await run_seed(dut, 227)


@cocotb.test()
async def test_random_seed_305(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 305."""
    await run_seed(dut, 305)


@cocotb.test()
async def test_random_seed_311(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 311."""
    await run_seed(dut, 311)


@cocotb.test()
async def test_random_seed_318(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 318."""
    await run_seed(dut, 318)


@cocotb.test()
async def test_random_seed_322(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 322."""
    await run_seed(dut, 322)


@cocotb.test()
async def test_random_seed_337(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 337."""
    await run_seed(dut, 337)


@cocotb.test()
async def test_random_seed_343(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 343."""
    await run_seed(dut, 343)


@cocotb.test()
async def test_random_seed_356(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 356."""
    await run_seed(dut, 356)


@cocotb.test()
async def test_random_seed_361(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 361."""
    await run_seed(dut, 361)


@cocotb.test()
async def test_random_seed_374(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 374."""
    await run_seed(dut, 374)


@cocotb.test()
async def test_random_seed_389(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 389."""
    await run_seed(dut, 389)


@cocotb.test()
async def test_random_seed_392(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 392."""
    await run_seed(dut, 392)


@cocotb.test()
async def test_random_seed_408(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 408."""
    await run_seed(dut, 408)


@cocotb.test()
async def test_random_seed_415(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 415."""
    await run_seed(dut, 415)


@cocotb.test()
async def test_random_seed_427(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 427."""
    await run_seed(dut, 427)


@cocotb.test()
async def test_random_seed_433(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 433."""
    await run_seed(dut, 433)


@cocotb.test()
async def test_random_seed_446(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 446."""
    await run_seed(dut, 446)


@cocotb.test()
async def test_random_seed_452(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 452."""
    await run_seed(dut, 452)


@cocotb.test()
async def test_random_seed_469(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 469."""
    await run_seed(dut, 469)


@cocotb.test()
async def test_random_seed_471(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 471."""
    await run_seed(dut, 471)


@cocotb.test()
async def test_random_seed_488(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 488."""
    await run_seed(dut, 488)


@cocotb.test()
async def test_random_seed_494(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 494."""
    await run_seed(dut, 494)


@cocotb.test()
async def test_random_seed_503(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 503."""
    await run_seed(dut, 503)


@cocotb.test()
async def test_random_seed_517(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 517."""
    await run_seed(dut, 517)


@cocotb.test()
async def test_random_seed_529(dut):
    """Random settings and host writes between two to four frames, link enables and memory timing of seed 529."""
    await run_seed(dut, 529)


@cocotb.test()
async def test_random_seed_601(dut):
    """Random settings and host writes between five to eight long frames of seed 601."""
    await run_seed(dut, 601)


@cocotb.test()
async def test_random_seed_613(dut):
    """Random settings and host writes between five to eight long frames of seed 613."""
    await run_seed(dut, 613)


@cocotb.test()
async def test_random_seed_627(dut):
    """Random settings and host writes between five to eight long frames of seed 627."""
    await run_seed(dut, 627)


@cocotb.test()
async def test_random_seed_638(dut):
    """Random settings and host writes between five to eight long frames of seed 638."""
    await run_seed(dut, 638)


@cocotb.test()
async def test_random_seed_702(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 702."""
    await run_seed(dut, 702)


@cocotb.test()
async def test_random_seed_715(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 715."""
    await run_seed(dut, 715)


@cocotb.test()
async def test_random_seed_723(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 723."""
    await run_seed(dut, 723)


@cocotb.test()
async def test_random_seed_731(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 731."""
    await run_seed(dut, 731)


@cocotb.test()
async def test_random_seed_746(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 746."""
    await run_seed(dut, 746)


@cocotb.test()
async def test_random_seed_758(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 758."""
    await run_seed(dut, 758)


@cocotb.test()
async def test_random_seed_764(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 764."""
    await run_seed(dut, 764)


@cocotb.test()
async def test_random_seed_779(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 779."""
    await run_seed(dut, 779)


@cocotb.test()
async def test_random_seed_781(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 781."""
    await run_seed(dut, 781)


@cocotb.test()
async def test_random_seed_797(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 797."""
    await run_seed(dut, 797)


@cocotb.test()
async def test_random_seed_806(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 806."""
    await run_seed(dut, 806)


@cocotb.test()
async def test_random_seed_812(dut):
    """Random settings, host writes and link enables between frames at higher rates of seed 812."""
    await run_seed(dut, 812)


@cocotb.test()
async def test_random_seed_902(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 902."""
    await run_seed(dut, 902)


@cocotb.test()
async def test_random_seed_915(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 915."""
    await run_seed(dut, 915)


@cocotb.test()
async def test_random_seed_921(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 921."""
    await run_seed(dut, 921)


@cocotb.test()
async def test_random_seed_934(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 934."""
    await run_seed(dut, 934)


@cocotb.test()
async def test_random_seed_947(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 947."""
    await run_seed(dut, 947)


@cocotb.test()
async def test_random_seed_953(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 953."""
    await run_seed(dut, 953)


@cocotb.test()
async def test_random_seed_968(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 968."""
    await run_seed(dut, 968)


@cocotb.test()
async def test_random_seed_976(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 976."""
    await run_seed(dut, 976)


@cocotb.test()
async def test_random_seed_983(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 983."""
    await run_seed(dut, 983)


@cocotb.test()
async def test_random_seed_991(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 991."""
    await run_seed(dut, 991)


@cocotb.test()
async def test_random_seed_1004(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 1004."""
    await run_seed(dut, 1004)


@cocotb.test()
async def test_random_seed_1019(dut):
    """Random settings with an enable just before the arm, gate edges on the frame edges and error responses of
    seed 1019."""
    await run_seed(dut, 1019)


@cocotb.test()
async def test_random_seed_1103(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1103."""
    await run_seed(dut, 1103)


@cocotb.test()
async def test_random_seed_1117(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1117."""
    await run_seed(dut, 1117)


@cocotb.test()
async def test_random_seed_1122(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1122."""
    await run_seed(dut, 1122)


@cocotb.test()
async def test_random_seed_1138(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1138."""
    await run_seed(dut, 1138)


@cocotb.test()
async def test_random_seed_1141(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1141."""
    await run_seed(dut, 1141)


@cocotb.test()
async def test_random_seed_1156(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1156."""
    await run_seed(dut, 1156)


@cocotb.test()
async def test_random_seed_1169(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1169."""
    await run_seed(dut, 1169)


@cocotb.test()
async def test_random_seed_1173(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1173."""
    await run_seed(dut, 1173)


@cocotb.test()
async def test_random_seed_1188(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1188."""
    await run_seed(dut, 1188)


@cocotb.test()
async def test_random_seed_1194(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1194."""
    await run_seed(dut, 1194)


@cocotb.test()
async def test_random_seed_1207(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1207."""
    await run_seed(dut, 1207)


@cocotb.test()
async def test_random_seed_1212(dut):
    """Random settings with status, time base and interrupt checks between frames and a second arm inside one
    of seed 1212."""
    await run_seed(dut, 1212)


@cocotb.test()
async def test_random_seed_1301(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1301."""
    await run_seed(dut, 1301)


@cocotb.test()
async def test_random_seed_1318(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1318."""
    await run_seed(dut, 1318)


@cocotb.test()
async def test_random_seed_1325(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1325."""
    await run_seed(dut, 1325)


@cocotb.test()
async def test_random_seed_1342(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1342."""
    await run_seed(dut, 1342)


@cocotb.test()
async def test_random_seed_1359(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1359."""
    await run_seed(dut, 1359)


@cocotb.test()
async def test_random_seed_1366(dut):
    """Random settings with one frame armed while every link is disabled, and host checks, of seed 1366."""
    await run_seed(dut, 1366)


@cocotb.test()
async def test_random_seed_1404(dut):
    """Random settings with epoch packets at random cuts in the second half of an epoch, of seed 1404."""
    await run_seed(dut, 1404)


@cocotb.test()
async def test_random_seed_1409(dut):
    """Random settings with epoch packets at random cuts in the first half of an epoch, of seed 1409."""
    await run_seed(dut, 1409)


@cocotb.test()
async def test_random_seed_1413(dut):
    """Random settings with epoch packets at random cuts across an epoch boundary, of seed 1413."""
    await run_seed(dut, 1413)


@cocotb.test()
async def test_random_seed_1425(dut):
    """Random settings with epoch packets at random cuts before and after a jump into the second half of an epoch,
    of seed 1425."""
    await run_seed(dut, 1425)
