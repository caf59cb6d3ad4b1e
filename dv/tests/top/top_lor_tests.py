"""LOR and TOF binning tests of bx_top at 4 links"""

import numpy as np
import random

import cocotb

import scenario as sc
from env import Env, watchdog
from model import lor, regs
from model import stimulus
from model.checks import plane_sums, spec_bin, spec_drop, spec_index
from top_support import (Clusters, IDX, PlacedHistograms, bench_up, frame_records, full_check, in_region,
                         point_and_line)
from top_support import Directed, frame_check, give_plain_calibration
from top_support import CRYSTALS, LINKS

# Module bases past N: link 2 lands on N to N + 7 after one subtraction, link 3 takes base + transaxial past 4095
WIDE_BASES = {2: 120, 3: 4095}

# TOF width and bin count of each frame, with the TOF values probed around its bin edges
TOF_SETTINGS = (
    (1023, 41, (-1000, -512, -511, 0, 511, 512, 1000)),
    (3, 41, (-1000, -62, -61, -59, -58, -2, -1, 0, 1, 2, 58, 59, 61, 62, 1000)),
    (997, 2, (-998, -997, -1, 0, 1, 996, 997, 998)),
    (1, 41, (-21, -20, -1, 0, 1, 20, 21)),
    (512, 3, (-257, -256, -255, 255, 256, 257)),
)
TOF_SPACING = 9000


# Place the histograms far apart, because planes near 2^18 put counters gigabytes above the base
PLANE_PROMPT = 0x10_0000_0000
PLANE_DELAYED = 0x20_0000_0000

# Plane offsets by ring difference for the four rings of the bench scanner. The sums reach -2^17 (rings 0 and 0),
# -1 and 0 (ring differences +1 and -1 at rings 0 and 1), and 2^17 - 1 and 2^17 (ring differences +2 and -3).
PLANE_OFFSETS = {0: -(1 << 17), 1: -2, -1: -3, 2: (1 << 17) - 5, -2: -5, 3: -4, -3: (1 << 17) - 3}


async def write_hist_bases(env, prompt, delayed):
    for low, high, value in ((regs.HIST_BASE_P_LO, regs.HIST_BASE_P_HI, prompt),
                             (regs.HIST_BASE_D_LO, regs.HIST_BASE_D_HI, delayed)):
        await env.write(low, value & 0xFFFFFFFF)
        await env.write(high, value >> 32)


class PlaneBench(PlacedHistograms, sc.Bench):
    """Bench with a ring-difference table that gives plane sums below zero, and histograms placed for the planes
    they wrap to."""

    hist_bases = {sc.HIST_BASE_PROMPT: PLANE_PROMPT, sc.HIST_BASE_DELAYED: PLANE_DELAYED}

    def __init__(self, env, cfg=None):
        super().__init__(env, cfg)
        g = self.settings.geometry
        for delta, offset in PLANE_OFFSETS.items():
            g.ring_diff[delta + 256] = lor.ring_entry(True, offset)
        self.settings.hist_base_prompt = PLANE_PROMPT
        self.settings.hist_base_delayed = PLANE_DELAYED
        self.hist_extent = 2 * (1 << 18) * g.views * g.radial_bins * g.tof_bins

    async def program(self):
        await super().program()
        await write_hist_bases(self.env, PLANE_PROMPT, PLANE_DELAYED)


@cocotb.test()
async def test_lor_binning_cases(dut):
    """Directed pairs for canonical order, TOF sign, both outer TOF bins and bin edges, the view wrap, and ring
    and radial drops, at an even TOF bin count, and delayed pairs into a counter near saturation."""
    env = Env(dut, seed=45)

    # (opener link, column, ring), (partner link, column, ring), partner time after the opener
    cases = [
        ((0, 5, 1), (2, 5, 1), 30),
        ((2, 5, 1), (0, 5, 1), 30),
        ((0, 6, 0), (2, 7, 2), 400),
        ((2, 7, 2), (0, 6, 0), 400),
        ((0, 9, 1), (2, 8, 1), 74),
        ((0, 9, 1), (2, 8, 1), 75),
        ((2, 8, 1), (0, 9, 1), 75),
        ((2, 8, 1), (0, 9, 1), 76),
        ((0, 5, 0), (2, 5, 3), 20),
        ((0, 14, 1), (1, 1, 1), 20),
        ((1, 4, 1), (3, 2, 1), 20),
        ((3, 2, 2), (1, 4, 1), 200),
    ]

    async def body():
        bench, _, rng = await bench_up(env, 45, sc.Config(tof_width=25, tof_bins=8, radial_bins=31))
        columns = bench.scanner.columns
        cpl = bench.scanner.crystals_per_link
        delay = bench.settings.delay

        # Load a delayed counter three increments short of saturation
        first = sc.stream.Single(0, 0, columns + 5, 420, 0)
        second = sc.stream.Single(10, 2, 2 * cpl + columns + 5, 420, 0)
        index = sc.lor.bin_pair(bench.settings.geometry, sc.coinc.Pair(1, 0, first, second), [0, 0]).index
        near = sc.lor.address(sc.HIST_BASE_DELAYED, index)
        env.memory.write(near, (65532).to_bytes(2, "little"))
        bench.hist_initial = {0: {}, 1: {near: 65532}}

        def make(start, stop, first_time):
            clusters = Clusters(bench)
            t = start + 20000
            for repeat in range(3):
                for (la, ca, ra), (lb, cb, rb), gap in cases:
                    clusters.add(la, ra * columns + ca, t, 420 + repeat)
                    clusters.add(lb, rb * columns + cb, t + gap, 410)
                    t += 9000

            # Pair delayed copies of link 0 with link 2 singles 10 LSB later
            for _ in range(8):
                clusters.add(0, columns + 5, t, 420)
                clusters.add(2, columns + 5, t + delay + 10, 420)
                t += 20000
            return clusters.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
        check, prediction, stage, _ = await full_check(bench, frame)
        binned = prediction.binned
        bins = {b.tof_bin for b in binned}
        check.true(f"model TOF bins {sorted(bins)} miss an outer bin", {0, 7} <= bins)
        check.true("model has no negative TOF", any(b.tof < 0 for b in binned))
        check.true("model has no positive TOF", any(b.tof > 0 for b in binned))
        swapped = sum(1 for p in prediction.prompt_pairs if p.second.crystal < p.first.crystal)
        check.true("model has no pair whose opener is the higher crystal", swapped > 0)
        views = {b.view for b in binned}
        check.true(f"model views {sorted(views)} miss the wrapped view 3", 3 in views)
        for name in ("RING_DROPS", "RADIAL_DROPS"):
            check.true(f"model has no {name}", prediction.stage[IDX[name]] > 0)
        check.eq("prompt pairs of the directed cases", stage[IDX["PROMPT_PAIRS"]], 3 * len(cases))
        check.eq("model SATURATED_DELAYED", prediction.stage[IDX["SATURATED_DELAYED"]], 5)
        check.eq("delayed counter near saturation", int.from_bytes(env.memory.read(near, 2), "little"), 65535)
        env.log.info("%d pairs binned, TOF bins %s, %d ring and %d radial drops, %d delayed increments saturated",
                     len(binned), sorted(bins), stage[IDX["RING_DROPS"]], stage[IDX["RADIAL_DROPS"]],
                     stage[IDX["SATURATED_DELAYED"]])
        check.finish()

    await watchdog(body(), 30000, "test_lor_binning_cases")


@cocotb.test()
async def test_module_base_beyond_n(dut):
    """MODULE_BASE of 120 and 4095 with N of 64 and R of 63, so transaxial positions stay at N or more after their
    one subtraction and base plus transaxial index passes 4095. The binner follows the geometry rules as written, with
    its pairs, ring and radial drops, histograms and list mode equal to the model."""
    env = Env(dut, seed=310)

    async def body():
        bench, check, rng = await bench_up(env, 310)
        geometry = bench.settings.geometry
        for link, base in WIDE_BASES.items():
            await env.write(regs.module_base(link), base)
            geometry.module_base[link] = base

        # Widen the radial range to the largest R below N
        geometry.radial_bins = geometry.transaxial_count - 1
        await env.write(regs.RADIAL_BINS, geometry.radial_bins)
        env.log.info("MODULE_BASE %s with N %d and R %d", WIDE_BASES, geometry.transaxial_count, geometry.radial_bins)

        # Run one frame of point and line sources
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=12e6), rng, lead_cycles=900,
                                      frame_cycles=3000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Require pairs that reach the wide positions
        wide = [b for b in prediction.binned
                if any(sc.lor.locate(geometry, c)[1] >= geometry.transaxial_count for c in (b.crystal_a, b.crystal_b))]
        radial = prediction.stage[sc.pipeline.STAGE["RADIAL_DROPS"]]
        check.true(f"only {len(wide)} model pairs binned with a position at N or more", len(wide) >= 5)
        check.true(f"only {radial} radial drops in the model", radial >= 5)
        env.log.info("%d pairs binned, %d of them at a position of N or more, %d radial drops",
                     len(prediction.binned), len(wide), radial)
        check.finish()

    await watchdog(body(), 40000, "test_module_base_beyond_n")


@cocotb.test()
async def test_tof_bin_edges(dut):
    """Directed prompt pairs with TOF values on both sides of the bin edges, for TOF widths of 1023, 3, 997, 1 and
    512 with 41, 41, 2, 41 and 3 bins and a window of 1000, one frame each. Every TOF bin, histogram and record equals
    the model."""
    env = Env(dut, seed=311)

    async def body():
        bench, check, rng = await bench_up(env, 311, sc.Config(window=1000))
        geometry = bench.settings.geometry
        columns = bench.scanner.columns
        low_local, high_local = columns + 5, columns + 5

        for width, bins, tofs in TOF_SETTINGS:
            # Program the TOF binning between frames
            await env.write(regs.TOF_WIDTH, width)
            await env.write(regs.TOF_BINS, bins)
            geometry.tof_width, geometry.tof_bins = width, bins
            bench.zero_histograms()

            def make(start, stop, first_time, tofs=tofs):
                clusters = Clusters(bench)
                t = start + 20000
                for tof in tofs:
                    # Open on link 0 for a positive TOF and on link 2 for a negative one
                    if tof >= 0:
                        clusters.add(0, low_local, t, 420)
                        clusters.add(2, high_local, t + tof, 410)
                    else:
                        clusters.add(2, high_local, t, 410)
                        clusters.add(0, low_local, t - tof, 420)
                    t += TOF_SPACING
                return clusters.events

            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            seen = sorted((b.tof, b.tof_bin) for b in prediction.binned)
            check.eq(f"width {width}, {bins} bins: model TOF values", [tof for tof, _ in seen], sorted(tofs))
            env.log.info("width %d, %d bins: model bins by TOF %s", width, bins, seen)
        check.finish()

    await watchdog(body(), 60000, "test_tof_bin_edges")


@cocotb.test()
async def test_drops_with_tof_ends(dut):
    """Ring-difference and radial drops, both together on one pair and each at the edge of its rule, beside kept
    pairs at TOF -W, W and either side of every clamped bin edge, for prompt and delayed pairs at 41 bins of 1 LSB
    and of 25 LSB."""
    env = Env(dut, seed=403)

    # (opener link, column, ring), (partner link, column, ring), partner time after the opener
    shapes = (
        ((0, 5, 1), (2, 5, 1)),
        ((2, 5, 1), (0, 5, 1)),
        ((0, 5, 0), (2, 5, 3)),
        ((2, 6, 3), (0, 6, 0)),
        ((0, 5, 0), (1, 5, 3)),
        ((0, 5, 1), (1, 5, 1)),
        ((0, 5, 1), (1, 6, 1)),
        ((0, 5, 2), (3, 4, 2)),
        ((3, 5, 2), (0, 5, 2)),
    )
    settings = ((1, (0, 19, 20, 21, 500)), (25, (0, 487, 488, 500)))

    async def body():
        bench, check, rng = await bench_up(env, 403, sc.Config(tof_bins=41, tof_width=1, radial_bins=31))
        s = bench.settings
        columns = bench.scanner.columns
        w = s.window
        for width, gaps in settings:
            await env.write(regs.TOF_WIDTH, width)
            s.geometry.tof_width = width
            bench.zero_histograms()
            expected = {"RING_DROPS": 0, "RADIAL_DROPS": 0}
            kept = []

            def make(start, stop, first_time, gaps=gaps, expected=expected, kept=kept):
                clusters = Clusters(bench)
                t = start + 20000

                def pair(opener, partner, opener_time, partner_time, pair_class):
                    (la, ca, ra), (lb, cb, rb) = opener, partner
                    a = clusters.add(la, ra * columns + ca, opener_time, 430)
                    b = clusters.add(lb, rb * columns + cb, partner_time, 420)
                    reason = spec_drop(bench, a, b)
                    if reason:
                        expected[reason] += 1
                    else:
                        first = opener_time + (s.delay if pair_class else 0)
                        tof = partner_time - first if a < b else first - partner_time
                        kept.append((pair_class, tof, spec_bin(tof, width, s.geometry.tof_bins)))

                # Place prompt pairs at each gap
                for gap in gaps:
                    for opener, partner in shapes:
                        pair(opener, partner, t, t + gap, 0)
                        t += 9000

                # Place delayed pairs at the window ends, well apart so no copy meets another pair
                t += 30000
                for gap in (0, w):
                    for opener, partner in shapes:
                        pair(opener, partner, t, t + s.delay + gap, 1)
                        t += 40000
                return clusters.events

            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3800)
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            for name, count in expected.items():
                check.eq(f"TOF width {width}: {name}", stage[IDX[name]], count)
            events = [sc.lmode.decode(r) for r in frame_records(bench, frame)]
            seen = sorted((e["pair_class"], e["tof"], e["tof_bin"]) for e in events if e["type"] == "event")
            check.eq(f"TOF width {width}: class, TOF and bin of every event", seen, sorted(kept))
            bins = {b for _, _, b in kept}
            check.true(f"TOF width {width}: bins {sorted(bins)} miss an outer bin", {0, 40} <= bins)
            env.log.info("TOF width %d: %d events, drops %s", width, len(seen), expected)
        check.finish()

    await watchdog(body(), 70000, "test_drops_with_tof_ends")


@cocotb.test()
async def test_plane_sum_below_zero(dut):
    """A ring-difference table whose plane offsets put the plane sums of the four rings on both sides of zero, down
    to -2^17 and up to 2^17. A point source in each ring gives prompt and delayed pairs whose plane wraps modulo
    2^18, and the histograms, list mode and counters equal the model."""
    env = Env(dut, seed=81)

    async def body():
        bench = PlaneBench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(81)

        # Read the table back with its offsets below zero
        for delta, offset in sorted(PLANE_OFFSETS.items()):
            check.eq(f"RING_DIFF entry of ring difference {delta:+d}", await env.read(regs.ring_diff(delta + 256)),
                     lor.ring_entry(True, offset))

        # Send a point source in each ring with randoms
        spots = ((0.0, 0.0), (-80.0, 40.0), (60.0, -90.0), (120.0, 30.0))
        points = [(x, y, ring) for ring, (x, y) in enumerate(spots)]

        def make(start, stop, first):
            return bench.phantom(rng, max(first, start - 200_000), stop + 200_000, 12e6, 2e6, points=points)[0]

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=6000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Require sums below zero in both classes, and at -2^17, -1, 0 and 2^17
        sums = plane_sums(bench.settings.geometry, prediction.binned)
        values = {value for value, _ in sums}
        below = [value for value, _ in sums if value < 0]
        check.true(f"only {len(below)} of {len(sums)} model pairs have a plane sum below zero", len(below) >= 50)
        for cls, name in ((0, "prompt"), (1, "delayed")):
            count = sum(1 for value, pair_class in sums if value < 0 and pair_class == cls)
            check.true(f"no {name} model pair has a plane sum below zero", count > 0)
        for value in (-(1 << 17), -1, 0, 1 << 17):
            check.true(f"no model pair has a plane sum of {value}", value in values)

        # Check every histogram write lands in its class's histogram
        for cycle, address, line, _ in env.hist.write_log:
            check.true(f"histogram write of 0x{line << 5:x} at cycle {cycle} outside both histograms",
                       in_region(line << 5, PLANE_PROMPT, bench.hist_extent)
                       or in_region(line << 5, PLANE_DELAYED, bench.hist_extent))
        wrapped = sum(1 for address in prediction.hist_prompt.counts
                      if address - PLANE_PROMPT >= bench.hist_extent // 2)
        env.log.info("%d pairs binned, %d with a plane sum below zero (lowest %d), %d prompt counters in the planes "
                     "from 2^17 up, %d ring and %d radial drops", len(sums), len(below), min(values), wrapped,
                     stage[IDX["RING_DROPS"]], stage[IDX["RADIAL_DROPS"]])
        check.finish()

    await watchdog(body(), 45000, "test_plane_sum_below_zero")


CACHE_LINES = 64

# Everything the list-mode master writes in the wide test lies below this address
LIST_MODE_TOP = 0x0400_0000

# Wide geometry: N of 4096, R of 4095, 41 TOF bins, every crystal map field at its ends
WIDE_N = 4096
WIDE_R = 4095
WIDE_T = 41
WIDE_W = 25
WIDE_MODULE_BASES = (0, 2047, 2046, 4095)
WIDE_MAP = {100: (0, 0), 101: (127, 511), 102: (64, 256), 103: (63, 255), 4096: (1, 300), 8190: (126, 1),
            8191: (100, 510)}
WIDE_INVALID = (126, -126, 36)
WIDE_OFFSET_MOD = 145

# Each histogram spans at most 2^38 bytes, the prompt one wrapping at 2^40, and the two stay apart
WIDE_PROMPT = 0xF8_0000_0000
WIDE_DELAYED = 0x40_0000_0000
WIDE_EXTENT = 1 << 38


def wide_offset(delta):
    return (delta * 53) % WIDE_OFFSET_MOD


class WideBench(PlacedHistograms, sc.Bench):
    """Bench with the wide geometry and its histograms placed high, the prompt one across 2^40."""

    hist_bases = {sc.HIST_BASE_PROMPT: WIDE_PROMPT, sc.HIST_BASE_DELAYED: WIDE_DELAYED}
    hist_extent = WIDE_EXTENT

    def __init__(self, env, cfg):
        super().__init__(env, cfg)
        g = self.settings.geometry
        g.transaxial_count = WIDE_N
        g.module_base = list(WIDE_MODULE_BASES) + [0] * 20
        g.crystal_map.update(WIDE_MAP)
        g.ring_diff = {delta + 256: lor.ring_entry(delta not in WIDE_INVALID, wide_offset(delta))
                       for delta in range(-127, 128)}
        give_plain_calibration(self, WIDE_MAP)
        self.settings.hist_base_prompt = WIDE_PROMPT
        self.settings.hist_base_delayed = WIDE_DELAYED

    async def program(self):
        await super().program()
        await write_hist_bases(self.env, WIDE_PROMPT, WIDE_DELAYED)

    def histogram(self, base):
        # Leave out the list-mode lines, which the prompt histogram covers past its wrap at 2^40
        return {address: count for address, count in super().histogram(base).items() if address >= LIST_MODE_TOP}


@cocotb.test()
async def test_wide_sinogram_address(dut):
    """Geometry and Sinogram index at the widest settings: N of 4096, R of 4095 and 41 TOF bins, crystal map
    entries with ring 0, 63, 64, 126, 127 and transaxial 0, 255, 256, 511, MODULE_BASE up to 4095, ring
    differences of -127 to 127 with the table ends valid and three entries invalid, and pairs with |q| of h and
    h + 1 on both sides of the view wrap. Sinogram indices pass 2^36, and the prompt histogram wraps at 2^40
    (Histogram). Every pair is sent twice, so second increments meet lines written back or still cached. Both
    histograms, the drops and list mode equal the model, and the model's bins equal the rules worked out afresh."""
    env = Env(dut, seed=501)

    async def body():
        bench = WideBench(env, sc.Config(radial_bins=WIDE_R, tof_bins=WIDE_T, tof_width=WIDE_W))
        await bench.bring_up()
        check = sc.Checker(env.log)
        picks = random.Random(501)
        delay = bench.settings.delay
        window = bench.settings.window

        # Pick pairs of crystals on different links, with the edge pairs first
        crystals = [(link, local) for link in range(4) for local in WIDE_MAP]
        edges = [((1, 100), (2, 100)), ((1, 101), (2, 101)), ((1, 100), (2, 8190)), ((0, 8190), (3, 8190)),
                 ((0, 100), (3, 101)), ((3, 101), (0, 100)), ((0, 100), (3, 8190))]
        others = [(a, b) for a in crystals for b in crystals if a[0] != b[0]]
        picks.shuffle(others)
        pairs = edges + others[:110]
        delayed = others[110:130]

        def make(start, stop, first_time):
            placed = Directed(bench)
            t = start + 20000
            for _ in range(2):
                for (la, ka), (lb, kb) in pairs:
                    placed.add(la, ka, t)
                    placed.add(lb, kb, t + picks.randrange(window + 1))
                    t += 10000
            for (la, ka), (lb, kb) in delayed:
                placed.add(la, ka, t)
                placed.add(lb, kb, t + delay + picks.randrange(window + 1))
                t += 40000
            return placed.events

        frame = await bench.run_frame(make, np.random.default_rng(501), lead_cycles=900, frame_cycles=12000,
                                      done_limit=60000)
        sub, prediction, stage, _ = await frame_check(bench, frame)
        check.errors += sub.errors

        # Check the model's bins against the rules worked out afresh
        for item in prediction.binned:
            check.eq(f"model index of pair {item.crystal_a}-{item.crystal_b} tof {item.tof}", item.index,
                     spec_index(bench.settings, item.crystal_a, item.crystal_b, item.tof))
            check.true(f"pair {item.crystal_a}-{item.crystal_b} not in canonical order",
                       item.crystal_a <= item.crystal_b)

        # Check the test reached the ends it was written for
        indices = [item.index for item in prediction.binned]
        radials = {item.radial for item in prediction.binned}
        check.true(f"largest index {max(indices):#x} below 2^36", max(indices) >= 1 << 36)
        check.true(f"radial bins 0 and {WIDE_R - 1} not both reached", {0, WIDE_R - 1} <= radials)
        check.true("no prompt counter past the 2^40 wrap",
                   any(a < WIDE_PROMPT for a in prediction.hist_prompt.counts))
        check.true("no delayed pair binned", len(prediction.hist_delayed.counts) > 0)
        check.true("no ring drop", stage[IDX["RING_DROPS"]] > 0)
        check.true("no radial drop", stage[IDX["RADIAL_DROPS"]] > 0)
        check.true("fewer distinct lines than the cache holds",
                   len({a >> 5 for a in prediction.hist_prompt.counts}) > CACHE_LINES)
        for address in list(prediction.hist_prompt.counts) + list(prediction.hist_delayed.counts):
            check.true(f"model counter 0x{address:x} falls among the list-mode addresses", address >= LIST_MODE_TOP)

        # Check every histogram write lands in its class's histogram
        for cycle, _, line, _ in env.hist.write_log:
            check.true(f"histogram write of 0x{line << 5:x} at cycle {cycle} outside both histograms",
                       in_region(line << 5, WIDE_PROMPT, WIDE_EXTENT) or in_region(line << 5, WIDE_DELAYED,
                                                                                    WIDE_EXTENT))
            check.true(f"histogram write of 0x{line << 5:x} at cycle {cycle} among the list-mode addresses",
                       line << 5 >= LIST_MODE_TOP)
        env.log.info("%d pairs binned, largest index %#x, %d ring and %d radial drops, %d histogram writes",
                     len(indices), max(indices), stage[IDX["RING_DROPS"]], stage[IDX["RADIAL_DROPS"]],
                     len(env.hist.write_log))
        check.finish()

    await watchdog(body(), 90000, "test_wide_sinogram_address")


# Span and maximum ring difference
SPAN_RINGS = 9
SPAN_CASES = ((3, 7), (5, 6))


def segment_of(delta, span):
    size = (abs(delta) + (span - 1) // 2) // span
    return size if delta >= 0 else -size


def span_entries(rings, span, max_difference):
    """RING_DIFF entries for a span and maximum ring difference, segments in the order 0, +1, -1, +2, -2, ..."""
    members = {}
    for delta in range(-(rings - 1), rings):
        if abs(delta) <= max_difference:
            members.setdefault(segment_of(delta, span), []).append(delta)
    entries = {delta + 256: lor.ring_entry(False, 0x2A5A5 + delta) for delta in range(-(rings - 1), rings)}
    base = 0
    for segment in sorted(members, key=lambda s: (abs(s), -s)):
        smallest = min(abs(d) for d in members[segment])
        for delta in members[segment]:
            entries[delta + 256] = lor.ring_entry(True, base - smallest)
        base += 2 * rings - 1 - 2 * smallest
    return entries


def plane_ranks(rings, span, max_difference):
    """Plane of each ring pair, found by ranking the (segment, r_a + r_b) classes of every kept ring pair."""
    classes = {}
    for ring_a in range(rings):
        for ring_b in range(rings):
            delta = ring_b - ring_a
            if abs(delta) <= max_difference:
                classes.setdefault(segment_of(delta, span), set()).add(ring_a + ring_b)
    rank, plane = {}, 0
    for segment in sorted(classes, key=lambda s: (abs(s), -s)):
        for total in sorted(classes[segment]):
            rank[(segment, total)] = plane
            plane += 1
    return {(a, b): rank[(segment_of(b - a, span), a + b)] for a in range(rings) for b in range(rings)
            if abs(b - a) <= max_difference}, plane


@cocotb.test()
async def test_span_ring_difference_tables(dut):
    """Geometry: RING_DIFF loaded as the host loads it for a span and a maximum ring difference, on a scanner of 9
    rings. One frame runs with span 3 and maximum ring difference 7, and a second with span 5 and maximum ring
    difference 6, the table written between the frames. Every ordered ring pair (r_a, r_b) of the 81 is sent as a
    prompt pair on two links, so every ring difference from -8 to 8 and every plane of both tables is hit. The
    histogram, list mode and RING_DROPS equal the model, and the planes, sinogram addresses and ring drops equal
    an independent ranking of the Michelogram planes with the Sinogram index rule."""
    env = Env(dut, seed=901)

    async def body():
        scanner = stimulus.Scanner(rings=SPAN_RINGS)
        cfg = sc.Config(scanner=scanner, radial_bins=scanner.transaxial_count - 1, invalid_deltas=(),
                        watchdog_limit=500000)
        bench = sc.Bench(env, cfg)
        give_plain_calibration(bench, bench.scanner.locals())
        g = bench.settings.geometry
        g.ring_diff = span_entries(SPAN_RINGS, *SPAN_CASES[0])
        await bench.bring_up()
        check = sc.Checker(env.log)
        picks = random.Random(901)
        rng = np.random.default_rng(901)
        window = bench.settings.window

        for span, max_difference in SPAN_CASES:
            # Load the table of this span between frames
            g.ring_diff = span_entries(SPAN_RINGS, span, max_difference)
            for index, entry in g.ring_diff.items():
                await env.write(regs.ring_diff(index), entry)
            for index, entry in g.ring_diff.items():
                check.eq(f"span {span}: RING_DIFF[{index}] read back", await env.read(regs.ring_diff(index)), entry)
            planes, plane_count = plane_ranks(SPAN_RINGS, span, max_difference)
            env.log.info("span %d, maximum ring difference %d: %d planes", span, max_difference, plane_count)

            # Send every ordered ring pair once, the lower link's single first or second in time
            sent = []

            def make(start, stop, first_time):
                placed = Directed(bench)
                t = start + 20000
                for ring_a in range(SPAN_RINGS):
                    for ring_b in range(SPAN_RINGS):
                        link_a, link_b = sorted(picks.sample(range(LINKS), 2))
                        local_a = ring_a * scanner.columns + picks.randrange(scanner.columns)
                        local_b = ring_b * scanner.columns + picks.randrange(scanner.columns)
                        gap = picks.randrange(window + 1)
                        time_a, time_b = (t, t + gap) if picks.random() < 0.5 else (t + gap, t)
                        placed.add(link_a, local_a, time_a)
                        placed.add(link_b, local_b, time_b)
                        sent.append((ring_a, ring_b, link_a * CRYSTALS + local_a, link_b * CRYSTALS + local_b,
                                     time_b - time_a))
                        t += 10000
                return placed.events

            bench.zero_histograms()
            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, done_limit=60000)
            sub, prediction, stage, _ = await frame_check(bench, frame)
            check.errors += sub.errors

            # Work out every pair afresh
            expected, drops = {}, 0
            for ring_a, ring_b, crystal_a, crystal_b, tof in sent:
                if (ring_a, ring_b) not in planes:
                    drops += 1
                    continue
                index = spec_index(bench.settings, crystal_a, crystal_b, tof, planes[(ring_a, ring_b)])
                assert index != "radial", f"pair {crystal_a}-{crystal_b} falls outside the radial range"
                address = lor.address(sc.HIST_BASE_PROMPT, index)
                expected[address] = expected.get(address, 0) + 1
            sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_PROMPT), expected,
                                 f"span {span}: prompt histogram against the independent planes")
            check.eq(f"span {span}: RING_DROPS against the ring pairs beyond {max_difference}",
                     stage[IDX["RING_DROPS"]], drops)
            check.eq(f"span {span}: delayed pairs", prediction.stage[IDX["DELAYED_PAIRS"]], 0)

            # Check the model's planes and the reach of the stimulus
            for item in prediction.binned:
                ring_a = g.crystal_map[item.crystal_a % CRYSTALS][0]
                ring_b = g.crystal_map[item.crystal_b % CRYSTALS][0]
                check.eq(f"span {span}: model plane of rings {ring_a}, {ring_b}", item.plane,
                         planes[(ring_a, ring_b)])
            check.eq(f"span {span}: ring differences sent", sorted({b - a for a, b, *_ in sent}),
                     list(range(-(SPAN_RINGS - 1), SPAN_RINGS)))
            check.eq(f"span {span}: planes reached", len({item.plane for item in prediction.binned}), plane_count)
            check.true(f"span {span}: no ring drop", drops > 0)
            env.log.info("span %d: %d pairs binned on %d planes, %d ring drops", span, len(prediction.binned),
                         plane_count, stage[IDX["RING_DROPS"]])
        check.finish()

    await watchdog(body(), 120000, "test_span_ring_difference_tables")
