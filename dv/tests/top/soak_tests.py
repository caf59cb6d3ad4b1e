"""Borax-CP soak run at 24 links"""

import time

import numpy as np

import cocotb
from cocotb.triggers import Timer

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import stimulus
from model.checks import check_true_pairs
from top_support import full_check, frame_records
from top24_tests import (ALL_LINKS, LINKS, READ_LATENCY, bring_up, check_coincidence_rate, check_no_loss,
                         check_records_and_sums, check_singles_rate, coincidence_bench,
                         coincidence_stimulus, cycle_of, in_window_singles, read_accepts, sustained_frame)

SEED = 47
SINGLES_SEED = 61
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
    """Log the reads outstanding at both masters over each stretch of the run."""
    first = env.cycle + 1
    longest, longest_at = 0, None
    while True:
        await Timer(every * tb_env.CLOCK_PS, unit="ps")
        last = env.cycle
        levels = outstanding_per_cycle(env.hist.in_flight_log, first, last)
        length, start = longest_run(levels, first)
        if length > longest:
            longest, longest_at = length, start
        listed = outstanding_per_cycle(env.lmode.in_flight_log, first, last)
        env.log.info("cycles %d to %d: histogram reads outstanding mean %.1f, peak %d, %d cycles with all %d, "
                     "longest run so far %d cycles (from cycle %s); list-mode reads outstanding mean %.2f, peak %d",
                     first, last, levels.mean(), levels.max(), int((levels >= HIST_MSHRS).sum()), HIST_MSHRS,
                     longest, longest_at, listed.mean(), listed.max())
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


def check_reads_outstanding(check, env, frame):
    """Log the reads outstanding at both masters over the frame, and check the histogram's against its MSHRs."""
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

    # Log the list-mode descriptor reads, which have no MSHRs to fill
    listed = outstanding_per_cycle(env.lmode.in_flight_log, first, last)
    descriptor_reads = sum(1 for cycle in read_accepts(env.lmode) if first <= cycle <= last)
    env.log.info("list-mode reads outstanding over cycles %d to %d: mean %.3f, peak %d; %d reads", first, last,
                 listed.mean(), listed.max(), descriptor_reads)

    # Fail on a log that misses part of the frame, because its peak of zero would pass
    stretches = max(1, round((last + 1 - first) / BLOCK_CYCLES))
    problem = env.hist.read_log_gaps(first, last, stretches)
    check.true(f"histogram reads outstanding not measured: {problem}", problem is None)
    check.true(f"histogram reads outstanding peaked at {levels.max()}, above the {HIST_MSHRS} MSHRs",
               levels.max() <= HIST_MSHRS)


@cocotb.test()
async def test_soak_coincidences_24(dut):
    """40 M/s prompt plus delayed coincidences for 400,000 cycles reach list mode and both histograms."""
    env = Env(dut, links=LINKS, seed=SEED)
    wall = time.monotonic()

    async def body():
        window = 100
        scanner, bench, rng = await coincidence_bench(env, window, SEED, wall)

        # Split the load evenly between trues and randoms
        target = 40e6
        env.log.info("soak frame of %d cycles", SOAK_CYCLES)
        make, truth = coincidence_stimulus(env, scanner, rng, window, target, 20e6)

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
        inside = check_true_pairs(check, env, events, truth, frame, scanner.crystals_per_link)
        check.true("no true pair inside the frame", inside > 0)

        # Measure the coincidence rate
        check_coincidence_rate(check, env, stage, SOAK_CYCLES, target)

        # Measure the reads outstanding over the frame
        check_reads_outstanding(check, env, frame)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), WATCHDOG_CYCLES, "test_soak_coincidences_24")


@cocotb.test()
async def test_soak_singles_24(dut):
    """288 M singles/s inside the energy window reach the window engines for 400,000 cycles with no loss."""
    env = Env(dut, links=LINKS, seed=SINGLES_SEED)
    wall = time.monotonic()

    async def body():
        scanner = stimulus.Scanner(links=LINKS, rings=2)
        bench = sc.Bench(env, sc.Config(scanner=scanner, window=62, link_enable=ALL_LINKS, ring_size=16,
                                        buffer_length=4096))
        await bring_up(env, bench, wall)
        env.set_busy(10)
        rng = np.random.default_rng(SINGLES_SEED)

        # Offer 12.1 M/s per link, so that the Poisson count of the whole frame stays above 288 M/s
        rates = [12.1e6] * LINKS
        env.log.info("soak frame of %d cycles, %.1f M singles/s per link offered", SOAK_CYCLES, rates[0] / 1e6)

        def make(start, stop, first_time):
            generated = time.monotonic()
            events = in_window_singles(rng, scanner, rates, max(first_time, start - 60000), stop + 60000)
            env.log.info("stimulus: %d singles made in %.0f s", len(events), time.monotonic() - generated)
            return events

        # Run the frame with the reads outstanding logged as it goes
        monitors = [cocotb.start_soon(report_mshrs(env, BLOCK_CYCLES)), cocotb.start_soon(watch_tready(env))]
        frame = await sustained_frame(env, bench, make, rng, SOAK_CYCLES, progress_every=BLOCK_CYCLES)
        for monitor in monitors:
            monitor.cancel()
        outstanding_after = len(env.hist.reads_pending)

        # Compare with the model
        predicted = time.monotonic()
        check, prediction, stage, links = await full_check(bench, frame)
        env.log.info("model prediction and comparison took %.0f s", time.monotonic() - predicted)
        check_no_loss(check, env, stage, links)
        check.eq("histogram reads outstanding after frame done", outstanding_after, 0)
        check_singles_rate(check, env, bench, prediction, stage, links, SOAK_CYCLES)
        check_records_and_sums(check, bench, frame_records(bench, frame))

        # Measure the reads outstanding over the frame
        check_reads_outstanding(check, env, frame)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), WATCHDOG_CYCLES, "test_soak_singles_24")
