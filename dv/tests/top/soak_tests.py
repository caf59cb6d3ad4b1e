"""Borax-CP soak run at 24 links"""

import math
import time

import numpy as np

import cocotb
from cocotb.triggers import Timer

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import coinc, pipeline, stimulus
from model.timebase import TIME_MASK
from top_tests import full_check, frame_records
from top24_tests import (LINKS, READ_LATENCY, bring_up, check_no_loss, check_records_and_sums, cycle_of,
                         full_radial, in_window_singles, read_accepts, seconds, sustained_frame)

IDX = pipeline.STAGE
SEED = 47
HIST_MSHRS = 32
BLOCK_CYCLES = 40000

# Run just over 1 ms, so the frame also holds its first time tag
SOAK_CYCLES = 400000

# Allow for the bring-up, the swap frame and the closing register reads
WATCHDOG_CYCLES = SOAK_CYCLES + 200000


def outstanding_per_cycle(log, first, last):
    """Reads outstanding at the end of each cycle from first to last, from a slave's in-flight log."""
    level = 0
    changes = {}
    for cycle, count in log:
        if cycle > last:
            break
        if cycle < first:
            level = count
        else:
            # an accept and a retire in one cycle leave two entries, and the later one holds
            changes[cycle] = count
    levels = np.empty(last - first + 1, dtype=np.int32)
    position = first
    for cycle, count in changes.items():
        levels[position - first:cycle - first] = level
        position, level = cycle, count
    levels[position - first:] = level
    return levels


def full_runs(levels, full):
    """Start offsets and lengths of the runs of cycles with every MSHR busy."""
    edges = np.diff(np.concatenate(([0], (levels >= full).astype(np.int8), [0])))
    starts = np.flatnonzero(edges == 1)
    return starts, np.flatnonzero(edges == -1) - starts


def longest_run(levels, first):
    starts, lengths = full_runs(levels, HIST_MSHRS)
    if not len(lengths):
        return 0, None
    longest = int(np.argmax(lengths))
    return int(lengths[longest]), first + int(starts[longest])


async def report_mshrs(env, every=50000):
    """Log the histogram reads outstanding over each stretch of the run."""
    first = env.cycle + 1
    longest, longest_at = 0, None
    while True:
        await Timer(every * tb_env.CLOCK_PS, unit="ps")
        last = env.cycle
        levels = outstanding_per_cycle(env.hist.in_flight_log, first, last)
        length, start = longest_run(levels, first)
        if length > longest:
            longest, longest_at = length, start
        env.log.info("cycles %d to %d: histogram reads outstanding mean %.1f, peak %d, %d cycles with all %d, "
                     "longest run so far %d cycles (from cycle %s)", first, last, levels.mean(), levels.max(),
                     int((levels >= HIST_MSHRS).sum()), HIST_MSHRS, longest, longest_at)
        first = last + 1


async def watch_tready(env, every=1000):
    """Log each stretch of the run in which a link saw tready low, with the reads outstanding then."""
    seen = 0
    while True:
        first = env.cycle + 1
        await Timer(every * tb_env.CLOCK_PS, unit="ps")
        total = sum(env.tready_low)
        if total > seen:
            levels = outstanding_per_cycle(env.hist.in_flight_log, first, env.cycle)
            env.log.warning("tready low on links %s in cycles %d to %d (%d link cycles in all); histogram reads "
                            "outstanding there mean %.1f, peak %d, %d cycles with all %d",
                            [l for l, count in enumerate(env.tready_low) if count], first, env.cycle, total,
                            levels.mean(), levels.max(), int((levels >= HIST_MSHRS).sum()), HIST_MSHRS)
            seen = total


def missing_true_pairs(events, truth, frame, crystals_per_link):
    """Count the true pairs inside the frame and those absent from the prompt events with their TOF."""
    found = {(e["crystal_a"], e["crystal_b"], e["tof"]) for e in events if e["pair_class"] == coinc.PROMPT}
    inside = missing = 0
    for t1, c1, t2, c2 in truth:
        if not (frame.contains(t1 & TIME_MASK) and frame.contains(t2 & TIME_MASK)):
            continue
        if c1 // crystals_per_link == c2 // crystals_per_link:
            continue
        inside += 1
        (ta, a), (tb, b) = sorted(((t1, c1), (t2, c2)), key=lambda item: item[1])
        missing += (a, b, tb - ta) not in found
    return inside, missing


def log_mshr_summary(env, levels, first):
    """Log the reads outstanding of the whole frame, per block and as runs with every MSHR busy."""
    starts, lengths = full_runs(levels, HIST_MSHRS)
    for offset in range(0, len(levels), BLOCK_CYCLES):
        block = levels[offset:offset + BLOCK_CYCLES]
        length, _ = longest_run(block, first + offset)
        env.log.info("block from cycle %d: mean %.1f, peak %d, %d cycles with all %d, longest run %d", first + offset,
                     block.mean(), block.max(), int((block >= HIST_MSHRS).sum()), HIST_MSHRS, length)
    if len(lengths):
        env.log.info("runs with all %d outstanding: %d, length mean %.1f, median %.0f, 99th percentile %.0f, "
                     "max %d cycles", HIST_MSHRS, len(lengths), lengths.mean(), np.median(lengths),
                     np.percentile(lengths, 99), lengths.max())
        for bound in (1, 10, 50, READ_LATENCY, 2 * READ_LATENCY):
            env.log.info("runs longer than %d cycles: %d", bound, int((lengths > bound).sum()))
        longest = int(np.argmax(lengths))
        start = int(starts[longest])
        after = levels[start + lengths[longest]:start + lengths[longest] + 2 * READ_LATENCY]
        env.log.info("longest run: %d cycles from cycle %d, reads outstanding %s in the %d cycles after it",
                     int(lengths[longest]), first + start,
                     f"{after.min()} to {after.max()}" if len(after) else "not seen", len(after))
    else:
        env.log.info("no cycle with all %d reads outstanding", HIST_MSHRS)


@cocotb.test()
async def test_soak_coincidences_24(dut):
    """40 M/s prompt plus delayed coincidences for 400,000 cycles reach list mode and both histograms."""
    env = Env(dut, links=LINKS, seed=SEED)
    wall = time.monotonic()

    async def body():
        scanner = stimulus.Scanner(links=LINKS, rings=2)
        window = 100
        bench = sc.Bench(env, full_radial(scanner, window=window, identity_time=True))
        await bring_up(env, bench, wall)
        env.set_busy(10)
        rng = np.random.default_rng(SEED)

        # Split the load evenly between trues and randoms
        target = 40e6
        pair_rate = 20e6
        tau = (window + 1) * 8e-12
        singles_total = math.sqrt((target - pair_rate) / (2 * tau * (1 - 1 / LINKS)))
        single_rate = (singles_total - 2 * pair_rate) / LINKS
        env.log.info("phantom: %.1f M pairs/s, %.2f M uncorrelated singles/s per link, %.1f M singles/s in all, "
                     "frame of %d cycles", pair_rate / 1e6, single_rate / 1e6, singles_total / 1e6, SOAK_CYCLES)

        # Place the sources within 100 mm of the axis, so every true pair fits the window and the radial range
        points = [(0.0, 0.0, 0), (40.0, -30.0, 1), (-60.0, 20.0, 0)]
        points += stimulus.line_points(-80.0, 40.0, 80.0, -30.0, 1, 9)
        truth = []

        def make(start, stop, first_time):
            begin, end = max(first_time, start - 60000), stop + 60000
            generated = time.monotonic()
            events, pairs = stimulus.pairs(rng, scanner, pair_rate, begin, end, points)
            for event in events:
                event.energy = min(max(event.energy, 340), 520)
            truth.extend(pairs)
            events += in_window_singles(rng, scanner, [single_rate] * LINKS, begin, end)
            env.log.info("stimulus: %d events with %d true pairs made in %.0f s", len(events), len(pairs),
                         time.monotonic() - generated)
            return events

        # Run the frame with the reads outstanding logged as it goes
        monitors = [cocotb.start_soon(report_mshrs(env)), cocotb.start_soon(watch_tready(env))]
        frame = await sustained_frame(env, bench, make, rng, SOAK_CYCLES)
        for monitor in monitors:
            monitor.cancel()
        outstanding_after = len(env.hist.reads_pending)

        # Compare with the model
        predicted = time.monotonic()
        check, prediction, stage, links = await full_check(bench, frame)
        env.log.info("model prediction and comparison took %.0f s", time.monotonic() - predicted)
        check_no_loss(check, env, stage, links)
        records = frame_records(bench, frame)
        events = check_records_and_sums(check, bench, records)
        check.eq("histogram reads outstanding after frame done", outstanding_after, 0)

        # Find every true pair inside the frame with its TOF
        inside, missing = missing_true_pairs(events, truth, frame, scanner.crystals_per_link)
        env.log.info("true pairs inside the frame: %d, %d of them missing from list mode", inside, missing)
        check.eq("true pairs missing from list mode with their TOF", missing, 0)
        check.true("no true pair inside the frame", inside > 0)

        # Measure the coincidence rate
        span = seconds(SOAK_CYCLES)
        written = stage[IDX["RECORDS_PROMPT"]] + stage[IDX["RECORDS_DELAYED"]]
        rate = written / span
        env.log.info("coincidences written: %d prompt, %d delayed, %.2f M/s in all over %.1f us "
                     "(engines: %d prompt, %d delayed pairs)", stage[IDX["RECORDS_PROMPT"]],
                     stage[IDX["RECORDS_DELAYED"]], rate / 1e6, span * 1e6, stage[IDX["PROMPT_PAIRS"]],
                     stage[IDX["DELAYED_PAIRS"]])
        check.true(f"coincidence rate {rate / 1e6:.2f} M/s outside 40 M/s +-5%", abs(rate - target) <= 0.05 * target)

        # Measure the histogram reads outstanding over the frame
        first = cycle_of(env, frame.start) + 200
        last = cycle_of(env, frame.stop)
        levels = outstanding_per_cycle(env.hist.in_flight_log, first, last)
        reads = sum(1 for cycle in read_accepts(env.hist) if first <= cycle <= last)
        length, start = longest_run(levels, first)
        env.log.info("histogram reads outstanding over cycles %d to %d: mean %.2f, peak %d, %d cycles with all %d "
                     "(%.3f%%), longest run %d cycles from cycle %s; %d reads, %.1f by Little's law at %d cycles",
                     first, last, levels.mean(), levels.max(), int((levels >= HIST_MSHRS).sum()), HIST_MSHRS,
                     100 * (levels >= HIST_MSHRS).mean(), length, start, reads,
                     reads / (last - first + 1) * READ_LATENCY, READ_LATENCY)
        log_mshr_summary(env, levels, first)
        check.true(f"histogram reads outstanding peaked at {levels.max()}, above the {HIST_MSHRS} MSHRs",
                   levels.max() <= HIST_MSHRS)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), WATCHDOG_CYCLES, "test_soak_coincidences_24")
