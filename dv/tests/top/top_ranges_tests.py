"""Borax-CP top-level tests at the ends and middles of the build ranges"""

import dataclasses
import os
import time

import numpy as np

import cocotb

import scenario as sc
from env import Env, watchdog
from model import build as bx_build
from model import coinc, lor, pipeline, regs, stats, stimulus
from top_support import full_check

IDX = pipeline.STAGE
BUILD_NAME = os.environ.get("BX_RANGE_BUILD", "max24")
BUILD = bx_build.RANGE_BUILDS[BUILD_NAME]

WINDOW = 500
DELAY = 125000
FRAME_CYCLES = 4000
TOF_SPREAD = 400
MARGIN = 1000
BURST = 100


class TopScanner(stimulus.Scanner):
    """Toy scanner whose last ring sits on the top local indices of every link."""

    def local(self, ring, column):
        if ring == self.rings - 1:
            return self.crystals_per_link - self.columns + column
        return ring * self.columns + column

    def crystal(self, ta, ring):
        return (ta // self.columns) * self.crystals_per_link + self.local(ring, ta % self.columns)

    def locals(self):
        return [self.local(r, c) for r in range(self.rings) for c in range(self.columns)]

    def map_entry(self, local):
        top = self.crystals_per_link - self.columns
        if local >= top:
            return self.rings - 1, local - top
        return local // self.columns, local % self.columns


class RangeBench(sc.Bench):
    """Bench whose model takes its sizes from the build and whose host also programs DELAY."""

    def __init__(self, env, build, cfg):
        super().__init__(env, cfg)
        self.build = build
        self.settings = dataclasses.replace(self.settings, delay=DELAY, **build.sizes())

    async def program(self):
        await super().program()
        await self.env.write(regs.DELAY, self.settings.delay)


def tof_width(build):
    """TOF width that puts the outer bin edges well inside the window."""
    return max(1, TOF_SPREAD // build.tof_bins_max)


def radial_bins(scanner, tof_bins):
    """Largest odd radial bin count up to 31 that keeps each histogram inside its own span."""
    rings = scanner.rings
    planes = (2 * rings - 1) * 2 * rings + 2 * (rings - 1) + 1
    bins = 31
    while bins > 1 and 2 * planes * (scanner.transaxial_count // 2) * bins * tof_bins > sc.HIST_SPAN:
        bins -= 2
    return bins


def make_bench(env, build):
    scanner = TopScanner(links=build.links, crystals_per_link=build.crystals_per_link)
    cfg = sc.Config(scanner=scanner, window=WINDOW, link_enable=(1 << build.links) - 1,
                    radial_bins=radial_bins(scanner, build.tof_bins_max), tof_bins=build.tof_bins_max,
                    tof_width=tof_width(build), ring_size=16)
    return RangeBench(env, build, cfg)


def edge_tofs(build):
    """TOF values around the edges of the first and last bin, at the window edge and at zero."""
    width, bins = tof_width(build), build.tof_bins_max
    low = -((bins * width) // 2)
    last = -((-width * (bins - 2)) // 2)
    high = (bins * width + 1) // 2
    values = {0, 1, -1, low - 1, low, low + 1, last - 1, last, last + 1, high - 1, high, high + 1, -last,
              WINDOW, WINDOW - 1, -WINDOW, -WINDOW + 1}
    return sorted(v for v in values if abs(v) <= WINDOW)


class Phantom:
    """Point and line sources with randoms, and placed singles that reach the build's limits."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.scanner = bench.scanner
        self.build = bench.build
        self.quiet = []
        self.placed = []

    def single(self, crystal, cal_time, energy=420):
        """Placed single whose calibrated time is cal_time."""
        per_link = self.scanner.crystals_per_link
        link, local = crystal // per_link, crystal % per_link
        self.placed.append(stimulus.Event(self.bench.raw_for(link, local, cal_time), crystal, energy))

    def background(self, begin, end):
        scanner, rng = self.scanner, self.rng
        points = [(0.0, 0.0, 1)] + stimulus.line_points(-120.0, 60.0, 120.0, -40.0, 2, 9)
        events, _ = stimulus.pairs(rng, scanner, 8e6, begin, end, points)
        local_list = scanner.locals()
        span = (end - begin) * 8e-12
        for link in range(scanner.links):
            n = rng.poisson(2e6 * span)
            times = np.sort(rng.integers(begin, end, n))
            picks = rng.integers(0, len(local_list), n)
            energies = np.clip(np.rint(rng.normal(380, 90, n)), 0, 1023).astype(int)
            for t, k, e in zip(times, picks, energies):
                events.append(stimulus.Event(int(t), link * scanner.crystals_per_link + local_list[k], int(e)))
        return events

    def cluster(self, t0, size, last_gap):
        """size singles on alternating sides of the ring, the last one last_gap after the first."""
        scanner = self.scanner
        n = scanner.transaxial_count
        step = max(1, (WINDOW - 20) // size)
        for i in range(size):
            ta = (7 * i + (n // 2 if i % 2 else 0)) % n
            ring = (scanner.rings - 1) if i % 3 == 0 else i % 3
            t = t0 + last_gap if i == size - 1 else t0 + i * step
            self.single(scanner.crystal(ta, ring), t)
        self.quiet.append((t0 - WINDOW - MARGIN, t0 + last_gap + WINDOW + MARGIN))

    def tof_pairs(self, t0, spacing):
        """Isolated pairs across the ring with the edge TOF values, each on a crystal at the top of its link."""
        scanner = self.scanner
        n = scanner.transaxial_count
        t = t0
        for i, tof in enumerate(edge_tofs(self.build)):
            for flip in (False, True):
                link = (i * 2 + flip) % scanner.links
                ta = link * scanner.columns + scanner.columns - 1
                tb = (ta + n // 2) % n
                a = scanner.crystal(ta, scanner.rings - 1)
                b = scanner.crystal(tb, scanner.rings - 2 + flip)
                low, high = min(a, b), max(a, b)
                # tof is t_b - t_a with a the lower crystal index
                self.single(low, t)
                self.single(high, t + tof)
                t += spacing
        self.quiet.append((t0 - WINDOW - MARGIN, t + WINDOW + MARGIN))
        return t

    def burst(self, begin):
        """BURST singles one LSB wider apart than the window, so each is a lone opener for the delay line."""
        scanner = self.scanner
        local_list = scanner.locals()
        per_link = scanner.crystals_per_link
        spacing = WINDOW + 1
        for i in range(BURST):
            link = i % scanner.links
            self.single(link * per_link + local_list[(5 * i) % len(local_list)], begin + i * spacing)
        span = BURST * spacing
        slack = coinc.DELAY_LINE_SLACK
        self.quiet += [
            (begin - WINDOW - MARGIN, begin + span + WINDOW + MARGIN),
            # an empty line when the burst starts, so the burst copies alone fill it
            (begin - DELAY - WINDOW - slack - MARGIN, begin),
            # originals of the burst copies, and the time the engine needs to decide them
            (begin + DELAY - WINDOW - MARGIN, begin + span + DELAY + WINDOW + slack + MARGIN),
        ]

    def delayed_group(self, t0, size):
        """Lone single whose copy finds size originals from its own time to the window edge."""
        scanner = self.scanner
        self.single(scanner.crystal(scanner.columns // 2, 1), t0)
        self.quiet.append((t0 - WINDOW - MARGIN, t0 + WINDOW + MARGIN))
        self.cluster(t0 + DELAY, size, WINDOW)

    def make(self, start, stop, first_time):
        events = self.background(max(first_time, start - 200000), stop + 200000)
        m = self.build.window_depth
        self.cluster(start + 40000, m, WINDOW)
        self.cluster(start + 60000, m + 1, WINDOW)
        self.cluster(start + 80000, m + 1, WINDOW + 1)

        # Place the TOF pairs while the burst copies fill a short line, so their own copies drop for certain
        burst = start + 300000
        self.burst(burst)
        self.tof_pairs(burst + BURST * (WINDOW + 1) + 3000, 1900)

        self.delayed_group(start + 560000, m + 1)
        self.delayed_group(start + 580000, m - 1)

        # Clear the background out of every quiet span, allowing for the time offsets
        offset = 301
        kept = [e for e in events
                if not any(lo - offset <= e.time <= hi + offset for lo, hi in self.quiet)]
        return kept + self.placed


async def check_build_registers(env, build, check):
    """Registers whose value or range follows from the build."""
    links = build.links
    check.eq("BUILD", await env.read(regs.BUILD), build.build_register())
    check.eq("ID", await env.read(regs.ID), regs.ID_VALUE)
    check.eq("LINK_ENABLE reset", await env.read(regs.LINK_ENABLE), (1 << links) - 1)
    for row in range(24):
        expected = coinc.default_accept(links)[row] if row < links else 0
        check.eq(f"SECTOR_ACCEPT[{row}] reset", await env.read(regs.sector_accept(row)), expected)
    await env.write(regs.LINK_ENABLE, 0xFFFFFFFF, expect=None)
    check.eq("LINK_ENABLE bits at or above L", await env.read(regs.LINK_ENABLE), (1 << links) - 1)
    if links < 24:
        await env.write(regs.module_base(links), 5, expect=None)
        check.eq(f"MODULE_BASE[{links}] after a write", await env.read(regs.module_base(links)), 0)
        await env.write(regs.sector_accept(links), 0xFFFFFF, expect=None)
        check.eq(f"SECTOR_ACCEPT[{links}] after a write", await env.read(regs.sector_accept(links)), 0)
    await env.write(regs.sector_accept(0), 0xFFFFFFFF, expect=None)
    check.eq("SECTOR_ACCEPT[0] bits at or above L", await env.read(regs.sector_accept(0)) >> links, 0)
    await env.write(regs.sector_accept(0), coinc.default_accept(links)[0])

    bins = build.tof_bins_max
    check.eq(f"TOF_BINS = {bins} response", await env.write(regs.TOF_BINS, bins, expect=None), regs.OKAY)
    check.eq("TOF_BINS read back", await env.read(regs.TOF_BINS), bins)
    check.eq(f"TOF_BINS = {bins + 1} response", await env.write(regs.TOF_BINS, bins + 1, expect=None),
             regs.SLVERR)
    check.eq("TOF_BINS = 0 response", await env.write(regs.TOF_BINS, 0, expect=None), regs.SLVERR)
    check.eq("TOF_BINS after refused writes", await env.read(regs.TOF_BINS), bins)

    top = build.crystals_per_link - 1
    await env.write(regs.crystal_map(top), lor.map_entry(3, 15))
    check.eq(f"CRYSTAL_MAP[{top}] read back", await env.read(regs.crystal_map(top)), lor.map_entry(3, 15))


async def wait_init(env, build, check):
    """Poll STATUS from reset on and check the sweep takes about C/8 cycles."""
    sweep = build.crystals_per_link // 8
    limit = sweep + 64
    while not await env.read(regs.STATUS) & regs.ST_INIT_DONE:
        if env.cycle - env.reset_cycle > 4 * limit:
            raise AssertionError(f"INIT_DONE not set {4 * limit} cycles after reset")
    took = env.cycle - env.reset_cycle
    env.log.info("INIT_DONE seen %d cycles after reset (sweep of %d cycles)", took, sweep)
    check.true(f"INIT_DONE seen {took} cycles after reset, sweep of C/8 = {sweep}", took <= limit)


@cocotb.test()
async def test_build_registers(dut):
    """BUILD and the registers sized by the build, and the length of the counter sweep."""
    env = Env(dut, links=BUILD.links, seed=41)
    env.log.info("build %s: %s", BUILD_NAME, BUILD)

    async def body():
        await env.reset()
        check = sc.Checker(env.log)
        check.true("an output was active while rst_n was low", not env.quiet_error())
        await wait_init(env, BUILD, check)
        await check_build_registers(env, BUILD, check)
        check.finish()

    await watchdog(body(), 20000 + BUILD.crystals_per_link, "test_build_registers")


@cocotb.test()
async def test_phantom(dut):
    """One frame of point and line sources, randoms and placed singles, checked exactly against the model."""
    build = BUILD
    env = Env(dut, links=build.links, seed=43)
    wall = time.monotonic()
    env.log.info("build %s: %s", BUILD_NAME, build)

    async def body():
        bench = make_bench(env, build)
        await bench.bring_up()
        env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)
        env.set_busy(10)
        rng = np.random.default_rng(43)
        phantom = Phantom(bench, rng)
        arm_cycle = env.cycle
        dump_beats = stats.dump_beats(build.links, build.crystals_per_link)
        frame = await bench.run_frame(phantom.make, rng, lead_cycles=900, frame_cycles=FRAME_CYCLES,
                                      done_limit=40000 + 2 * dump_beats)
        env.log.info("frame done after %.0f s", time.monotonic() - wall)
        check, prediction, stage, _ = await full_check(bench, frame)

        # Check the dump covers its region once
        base = sc.STATS_BASE >> 5
        lines = sorted(line for cycle, _, line, _ in env.lmode.write_log
                       if cycle > arm_cycle and base <= line < base + dump_beats)
        check.eq("dump beats cover the region once", lines, list(range(base, base + dump_beats)))

        # Check the phantom reached the build's limits
        expect = prediction.stage
        binned = prediction.binned
        width, bins = tof_width(build), build.tof_bins_max
        check.true("no prompt group overflowed the window depth", expect[IDX["PROMPT_OVERFLOWS"]] > 0)
        check.true("no prompt multiple", expect[IDX["PROMPT_MULTIPLES"]] > 0)
        check.true("no delayed group overflowed the window depth", expect[IDX["DELAYED_OVERFLOWS"]] > 0)
        check.true("no delayed multiple", expect[IDX["DELAYED_MULTIPLES"]] > 0)
        check.true("no pair below the first TOF bin", any(2 * b.tof + bins * width < 0 for b in binned))
        check.true("no pair beyond the last TOF bin", any(2 * b.tof + bins * width >= 2 * width * bins
                                                          for b in binned))
        check.true("no pair on the window edge", any(abs(b.tof) == WINDOW for b in binned))
        top = build.crystals_per_link - 1
        counted = prediction.crystal_counts
        check.true("a link has no single on its top crystal",
                   all(counted.get((l, top), 0) > 0 for l in range(build.links)))
        held = min(BURST, build.delay_depth)
        if build.delay_depth < BURST:
            check.true("the delay line never filled", expect[IDX["DELAY_LINE_DROPS"]] > 0)
        env.log.info("model: %d binned pairs, %d prompt overflows, %d prompt multiples, %d delayed pairs, "
                     "%d delayed overflows, %d delayed multiples, %d delay line drops with at least %d copies held, "
                     "TOF bins %d of width %d", len(binned), expect[IDX["PROMPT_OVERFLOWS"]],
                     expect[IDX["PROMPT_MULTIPLES"]], expect[IDX["DELAYED_PAIRS"]], expect[IDX["DELAYED_OVERFLOWS"]],
                     expect[IDX["DELAYED_MULTIPLES"]], expect[IDX["DELAY_LINE_DROPS"]], held, bins, width)
        check.true("phantom produced too few pairs to mean anything", len(binned) >= 50)
        highest = max((lor.address(sc.HIST_BASE_PROMPT, b.index) for b in binned), default=0)
        check.true(f"prompt histogram reaches 0x{highest:x}, into the delayed one", highest < sc.HIST_BASE_DELAYED)
        env.log.info("test wall time %.0f s", time.monotonic() - wall)
        check.finish()

    await watchdog(body(), 250000 + 4 * stats.dump_beats(build.links, build.crystals_per_link), "test_phantom")
