"""Borax-CP top-level tests at 24 links"""

import math
import time
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import Timer

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import coinc, lmode, pipeline, stimulus
from model import link as lk
from model.checks import check_true_pairs
from model.timebase import TIME_MASK
from top_support import (NEXT_PAIRS, TIME_STEPS, WRAP_STEPS, HeldCase, busy_held_case, full_check, frame_records,
                         held_bench_config, held_frame_across_steps, quiet_across_steps)

IDX = pipeline.STAGE
LINKS = 24
ALL_LINKS = (1 << LINKS) - 1
SUSTAINED_CYCLES = 40000
RANDOMS_CYCLES = 80000
READ_LATENCY = 120
QUIET_LINK = 17
STEPPED_FRAME_CYCLES = 1500

LINK_LOSSES = ("CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "LOST_PACKETS", "LOST_SINGLES", "RANGE_ERRORS",
               "TIME_ERRORS", "WATCHDOG", "TREADY_LOW", "CALIB_LATE", "LATE_SINGLES", "OVERFLOWS")
STAGE_LOSSES = ("PROMPT_OVERFLOWS", "DELAYED_OVERFLOWS", "DELAY_LINE_DROPS", "HIST_ERRORS", "LOST_PROMPT",
                "LOST_DELAYED", "LOST_OTHER", "LMODE_ERRORS")


def seconds(cycles):
    return cycles * tb_env.CLOCK_PS * 1e-12


def in_window_singles(rng, scanner, rates, begin, end):
    """Uncorrelated singles with Poisson arrivals at rates[l] singles/s on link l, all inside the energy window.

    Raw energies are clipped to 340 to 520, which every calibration entry of the bench maps into 300 to 700.
    """
    out = []
    span = (end - begin) * 8e-12
    for link, rate in enumerate(rates):
        n = rng.poisson(rate * span)
        times = np.sort(rng.integers(begin, end, n))
        locals_ = rng.integers(0, scanner.rings * scanner.columns, n)
        energies = np.clip(np.rint(rng.normal(420, 25, n)), 340, 520).astype(int)
        for t, k, e in zip(times, locals_, energies):
            out.append(stimulus.Event(int(t), link * scanner.crystals_per_link + int(k), int(e)))
    return out


def full_radial(scanner, **kwargs):
    """Bench settings under which bx_lor drops no pair of different sectors."""
    return sc.Config(scanner=scanner, radial_bins=scanner.transaxial_count - 1, tof_bins=5, invalid_deltas=(),
                     link_enable=ALL_LINKS, ring_size=16, buffer_length=4096, **kwargs)


def cycle_of(env, time_lsb):
    """Cycle in which the time base reaches a 48-bit time near the present."""
    ahead = ((time_lsb - env.timebase.now) + (1 << 47)) % (1 << 48) - (1 << 47)
    return env.cycle + math.ceil(2 * ahead / 651)


async def bring_up(env, bench, wall):
    await bench.bring_up()
    env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)


async def report_progress(env, every=10000):
    wall = time.monotonic()
    first = env.cycle
    while True:
        await Timer(every * tb_env.CLOCK_PS, unit="ps")
        sent = sum(len(s) for s in env.sent)
        env.log.info("cycle %d: %d link words sent, %d list-mode and %d histogram writes, %.0f cycles/s",
                     env.cycle, sent, env.lmode.writes, env.hist.writes,
                     (env.cycle - first) / (time.monotonic() - wall))


async def sustained_frame(env, bench, make, rng, frame_cycles, progress_every=10000):
    """Run one frame with tready watched on every link from the arm until the traffic has ended."""
    env.tready_low = [0] * LINKS
    env.tready_low_watch = True
    frame_wall = time.monotonic()
    first = env.cycle
    progress = cocotb.start_soon(report_progress(env, progress_every))
    frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=frame_cycles, tail_cycles=600,
                                  done_limit=80000)
    progress.cancel()
    env.tready_low_watch = False
    env.log.info("frame %d done after %.0f s of wall time, %.0f cycles/s", frame.number,
                 time.monotonic() - frame_wall, (env.cycle - first) / (time.monotonic() - frame_wall))
    return frame


def check_no_loss(check, env, stage, links):
    for l in range(LINKS):
        for name in LINK_LOSSES:
            check.eq(f"link {l} {name}", links[l][lk.LINK_COUNTER_NAMES.index(name)], 0)
    for name in STAGE_LOSSES:
        check.eq(f"stage counter {name}", stage[IDX[name]], 0)
    check.eq("tready low cycles seen at the links", env.tready_low, [0] * LINKS)


def check_records_and_sums(check, bench, records):
    """No loss record, and each histogram's sum equal to the list-mode events of its class."""
    kinds = [lmode.record_type(r) for r in records]
    check.eq("loss records in the frame", kinds.count(lmode.LOSS), 0)
    events = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.EVENT]
    for cls, base, name in ((0, sc.HIST_BASE_PROMPT, "prompt"), (1, sc.HIST_BASE_DELAYED, "delayed")):
        total = sum(bench.histogram(base).values()) - sum(bench.hist_initial[cls].values())
        check.eq(f"{name} histogram sum vs {name} list-mode events", total,
                 sum(1 for e in events if e["pair_class"] == cls))
    return events


async def coincidence_bench(env, window, seed, wall):
    """Bring up all links with identity time calibration under memory backpressure, and return (scanner, bench, rng)."""
    scanner = stimulus.Scanner(links=LINKS, rings=2)
    bench = sc.Bench(env, full_radial(scanner, window=window, identity_time=True))
    await bring_up(env, bench, wall)
    env.set_busy(10)
    return scanner, bench, np.random.default_rng(seed)


def coincidence_stimulus(env, scanner, rng, window, target, pair_rate):
    """True pairs at pair_rate and uncorrelated singles whose randoms bring the coincidences to target per second.

    Returns the make function for run_frame and the list it fills with (t_a, crystal_a, t_b, crystal_b) per pair.
    """
    tau = (window + 1) * 8e-12
    singles_total = math.sqrt((target - pair_rate) / (2 * tau * (1 - 1 / LINKS)))
    single_rate = (singles_total - 2 * pair_rate) / LINKS
    env.log.info("phantom: %.1f M pairs/s, %.2f M uncorrelated singles/s per link, %.1f M singles/s in all",
                 pair_rate / 1e6, single_rate / 1e6, singles_total / 1e6)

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

    return make, truth


def check_singles_rate(check, env, bench, prediction, stage, links, cycles):
    """Check the merged singles and the dump against the model, and their rate into the engines against 288 M/s."""
    for l in range(LINKS):
        check.eq(f"link {l} ENERGY_REJECTS", links[l][lk.ENERGY_REJECTS], 0)

    # Compare the merged stream and the dump with the model
    span = seconds(cycles)
    merged = stage[IDX["MERGED"]]
    check.eq("MERGED vs the model's in-frame singles", merged, len(prediction.inside))
    dump = bench.stats_dump()
    check.eq("per-crystal dump total vs MERGED", sum(dump.crystals.values()), merged)
    per_link = [sum(v for (link, _), v in dump.crystals.items() if link == l) / span / 1e6 for l in range(LINKS)]
    env.log.info("singles per link into the window engines: min %.2f, mean %.2f, max %.2f M/s",
                 min(per_link), sum(per_link) / LINKS, max(per_link))
    env.log.info("sustained singles rate into the window engines: %.1f M/s (%d singles in %d cycles, %.2f us)",
                 merged / span / 1e6, merged, cycles, span * 1e6)
    env.log.info("prompt pairs %d, delayed pairs %d, events written %d (%d prompt, %d delayed)",
                 stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]],
                 stage[IDX["RECORDS_PROMPT"]] + stage[IDX["RECORDS_DELAYED"]], stage[IDX["RECORDS_PROMPT"]],
                 stage[IDX["RECORDS_DELAYED"]])
    check.true(f"singles rate into the window engines {merged / span / 1e6:.1f} M/s, below 288 M/s",
               merged / span >= 288e6)


def check_coincidence_rate(check, env, stage, cycles, target):
    """Log the coincidences written over the frame and check their rate within 5% of target per second."""
    span = seconds(cycles)
    rate = (stage[IDX["RECORDS_PROMPT"]] + stage[IDX["RECORDS_DELAYED"]]) / span
    env.log.info("coincidences written: %d prompt, %d delayed, %.2f M/s in all over %.2f us "
                 "(engines: %d prompt, %d delayed pairs)", stage[IDX["RECORDS_PROMPT"]],
                 stage[IDX["RECORDS_DELAYED"]], rate / 1e6, span * 1e6, stage[IDX["PROMPT_PAIRS"]],
                 stage[IDX["DELAYED_PAIRS"]])
    check.true(f"coincidence rate {rate / 1e6:.2f} M/s outside {target / 1e6:.0f} M/s +-5%",
               abs(rate - target) <= 0.05 * target)


@cocotb.test()
async def test_rated_load_24(dut):
    """24 links at 12 M singles/s each for a few microseconds: no loss from the links to the window engines."""
    env = Env(dut, links=LINKS, seed=31)
    wall = time.monotonic()

    async def body():
        scanner = stimulus.Scanner(links=LINKS)
        bench = sc.Bench(env, sc.Config(scanner=scanner, link_enable=(1 << LINKS) - 1))
        await bench.bring_up()
        env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)
        env.set_busy(10)
        rng = np.random.default_rng(31)
        frame_cycles = 2400
        target = 12.3e6

        def make(start, stop, first_time):
            begin, end = max(first_time, start - 60000), stop + 60000
            events, _ = bench.phantom(rng, begin, end, 40e6, 0.0)
            span = (end - begin) * 8e-12
            cpl = scanner.crystals_per_link
            for l in range(LINKS):
                have = sum(1 for e in events if e.crystal // cpl == l) / span
                events += stimulus.singles(rng, scanner, max(target - have, 0.0), begin, end, [l])
            return events

        env.tready_low = [0] * LINKS

        async def watch():
            await env.wait_cycles(950)
            env.tready_low_watch = True
            await env.wait_cycles(frame_cycles)
            env.tready_low_watch = False

        cocotb.start_soon(watch())
        frame_wall = time.monotonic()
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=frame_cycles, done_limit=60000)
        env.log.info("frame done after %.0f s of wall time", time.monotonic() - frame_wall)
        check, prediction, stage, links = await full_check(bench, frame)
        seconds = frame_cycles * tb_env.CLOCK_PS * 1e-12
        for l in range(LINKS):
            for name in ("TREADY_LOW", "CRC_ERRORS", "TIME_ERRORS", "LATE_SINGLES", "OVERFLOWS", "WATCHDOG"):
                check.eq(f"link {l} {name}", links[l][lk.LINK_COUNTER_NAMES.index(name)], 0)
        check.eq("tready low cycles seen at the links during the frame", env.tready_low, [0] * LINKS)
        cpl = scanner.crystals_per_link
        offered = [sum(1 for e in bench.last_events if e.crystal // cpl == l and frame.contains(e.time & TIME_MASK))
                   / seconds / 1e6 for l in range(LINKS)]
        merged = stage[IDX["MERGED"]] / seconds / 1e6
        env.log.info("offered singles rate per link: min %.2f, mean %.2f, max %.2f M/s", min(offered),
                     sum(offered) / LINKS, max(offered))
        env.log.info("sustained singles rate into the window engines: %.1f M/s (%d singles in %.2f us), "
                     "prompt pairs %d, delayed pairs %d", merged, stage[IDX["MERGED"]], seconds * 1e6,
                     stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]])
        check.eq("singles into the window engines vs the model's in-frame singles", stage[IDX["MERGED"]],
                 len(prediction.inside))
        # each link is a Poisson source of 12 M/s, so only the mean over the links is held to the rate
        check.true(f"mean offered load {sum(offered) / LINKS:.2f} M singles/s per link, below 11.5",
                   sum(offered) / LINKS > 11.5)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), 160000, "test_rated_load_24")


@cocotb.test()
async def test_sustained_singles_24(dut):
    """288 M singles/s inside the energy window reach the window engines for 40,000 cycles with no loss."""
    env = Env(dut, links=LINKS, seed=41)
    wall = time.monotonic()

    async def body():
        scanner = stimulus.Scanner(links=LINKS, rings=2)
        bench = sc.Bench(env, sc.Config(scanner=scanner, window=62, link_enable=ALL_LINKS, ring_size=16,
                                        buffer_length=4096))
        await bring_up(env, bench, wall)
        env.set_busy(10)
        rng = np.random.default_rng(41)

        # Offer 12.1 M/s per link, so that the Poisson count of the whole frame stays above 288 M/s
        rates = [12.1e6] * LINKS

        def make(start, stop, first_time):
            return in_window_singles(rng, scanner, rates, max(first_time, start - 60000), stop + 60000)

        frame = await sustained_frame(env, bench, make, rng, SUSTAINED_CYCLES)
        check, prediction, stage, links = await full_check(bench, frame)
        check_no_loss(check, env, stage, links)
        check_singles_rate(check, env, bench, prediction, stage, links, SUSTAINED_CYCLES)
        check_records_and_sums(check, bench, frame_records(bench, frame))
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), 215000, "test_sustained_singles_24")


@cocotb.test()
async def test_sustained_coincidences_24(dut):
    """40 M/s prompt plus delayed coincidences for 40,000 cycles reach list mode and both histograms."""
    env = Env(dut, links=LINKS, seed=42)
    wall = time.monotonic()

    async def body():
        window = 100
        scanner, bench, rng = await coincidence_bench(env, window, 42, wall)

        # Split the load evenly between trues and randoms
        target = 40e6
        make, truth = coincidence_stimulus(env, scanner, rng, window, target, 20e6)

        frame = await sustained_frame(env, bench, make, rng, SUSTAINED_CYCLES)
        check, prediction, stage, links = await full_check(bench, frame)
        check_no_loss(check, env, stage, links)
        records = frame_records(bench, frame)
        events = check_records_and_sums(check, bench, records)

        # Find every true pair inside the frame with its TOF
        check_true_pairs(check, env, events, truth, frame, scanner.crystals_per_link)

        # Measure the coincidence rate and the histogram reads in flight
        check_coincidence_rate(check, env, stage, SUSTAINED_CYCLES, target)
        first = cycle_of(env, frame.start) + 200
        last = cycle_of(env, frame.stop)
        mean, peak = env.hist.reads_in_flight(first, last)
        reads = sum(1 for cycle in read_accepts(env.hist) if first <= cycle <= last)
        env.log.info("histogram reads in flight over cycles %d to %d: mean %.1f, peak %d (expected about 13 at "
                     "%d cycles latency; %d reads, %.1f by Little's law)", first, last, mean, peak, READ_LATENCY,
                     reads, reads / (last - first + 1) * READ_LATENCY)
        check.true(f"histogram reads in flight peaked at {peak}, above the 32 MSHRs", peak <= 32)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), 215000, "test_sustained_coincidences_24")


def read_accepts(slave):
    """Cycles in which the slave accepted a read, from its in-flight log."""
    cycles, previous = [], 0
    for cycle, count in slave.in_flight_log:
        if count > previous:
            cycles.append(cycle)
        previous = count
    return cycles


def poisson_outside(mean, low, high):
    """Probability that a Poisson count with the given mean falls below low or above high."""
    top = int(high + 10 * math.sqrt(mean) + 20)
    k = np.arange(top + 1)
    log_pmf = k * math.log(mean) - mean - np.array([math.lgamma(i + 1) for i in k])
    pmf = np.exp(log_pmf)
    return float(pmf[k < low].sum() + (1.0 - pmf[k <= high].sum()))


def poisson_at_least(mean, count):
    """Probability that a Poisson count with the given mean reaches count."""
    k = np.arange(count)
    log_pmf = k * math.log(mean) - mean - np.array([math.lgamma(i + 1) for i in k])
    return float(max(0.0, 1.0 - np.exp(log_pmf).sum()))


def chi_square_cdf(x, dof):
    """Lower tail of the chi-square distribution with dof degrees of freedom."""
    # Sum the series of the regularized lower incomplete gamma function P(dof/2, x/2) until a term falls below
    # 1e-16 of the sum, so the result is good to about 1e-13 for the few hundred degrees of freedom used here
    a, y = dof / 2, x / 2
    if y <= 0:
        return 0.0
    term = total = 1.0 / a
    n = 1
    while term > total * 1e-16:
        term *= y / (a + n)
        total += term
        n += 1
    return min(1.0, math.exp(a * math.log(y) - y - math.lgamma(a)) * total)


def chi_square_point(probability, dof):
    """Point below which the chi-square distribution with dof degrees of freedom has the given probability."""
    # Bisect the lower tail to 1e-9, far finer than the two decimals logged
    low, high = 0.0, dof + 40 * math.sqrt(2 * dof)
    while high - low > 1e-9:
        middle = (low + high) / 2
        if chi_square_cdf(middle, dof) < probability:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def normal_point(probability):
    """Point z with a two-sided normal tail of the given probability beyond +-z."""
    low, high = 0.0, 40.0
    while high - low > 1e-9:
        middle = (low + high) / 2
        if math.erfc(middle / math.sqrt(2)) > probability:
            low = middle
        else:
            high = middle
    return (low + high) / 2


@dataclass
class Randoms:
    """Delayed pair statistics of one frame of uncorrelated singles."""

    scores: list            # (z, sector a, sector b, delayed pairs seen, expected)
    total_seen: float
    total_expected: float
    total_sigma: float
    beyond2: int
    beyond3: int
    chance2: float
    chance3: float
    chi_square: float
    chi_low: float
    chi_high: float
    by_difference: dict     # |a - b| -> (sector pairs, mean z)


def score_randoms(env, bench, frame, events, window):
    """Score each pair of different sectors against 2 tau S_a S_b T and log the statistics of the frame."""
    # Measure each link's rate from the per-crystal dump
    length = frame.length
    dump = bench.stats_dump()
    counts = np.zeros(LINKS)
    for (link, _), value in dump.crystals.items():
        counts[link] += value
    rate = counts / length

    # Count delayed pairs whose copy window lies wholly inside the frame
    delay = bench.settings.delay
    first_copy, last_copy = delay, length - window - 1
    effective = last_copy - first_copy + 1
    local_bits = bench.settings.geometry.local_bits
    seen = np.zeros((LINKS, LINKS))
    for e in events:
        if e["pair_class"] != coinc.DELAYED or not first_copy <= frame.elapsed(e["time"]) <= last_copy:
            continue
        a, b = sorted((e["crystal_a"] >> local_bits, e["crystal_b"] >> local_bits))
        seen[a, b] += 1

    # Score the pairs of different sectors
    tau = window + 1
    scores = []
    chance2 = chance3 = 0.0
    for a in range(LINKS):
        for b in range(a + 1, LINKS):
            expected = 2 * tau * rate[a] * rate[b] * effective
            sigma = math.sqrt(expected * (1 + 2 * tau * (rate[a] + rate[b])))
            scores.append(((seen[a, b] - expected) / sigma, a, b, seen[a, b], expected))
            chance2 += poisson_outside(expected, expected - 2 * sigma, expected + 2 * sigma)
            chance3 += poisson_outside(expected, expected - 3 * sigma, expected + 3 * sigma)
    z = np.array([s[0] for s in scores])
    beyond2, beyond3 = int((abs(z) > 2).sum()), int((abs(z) > 3).sum())
    total_seen = sum(s[3] for s in scores)
    total_expected = sum(s[4] for s in scores)
    env.log.info("delayed pairs of different sectors: %d seen, %.1f expected over %d LSB, mean per sector pair "
                 "%.1f", total_seen, total_expected, effective, total_expected / len(scores))
    env.log.info("sector pairs beyond 2 sigma: %d (by chance %.1f, normal %.1f); beyond 3 sigma: %d "
                 "(by chance %.2f, normal %.2f) of %d", beyond2, chance2, 0.0455 * len(scores), beyond3,
                 chance3, 0.0027 * len(scores), len(scores))
    for score, a, b, got, expected in sorted(scores, key=lambda s: -abs(s[0]))[:5]:
        env.log.info("sectors %d-%d: %d delayed pairs, expected %.1f, z %.2f", a, b, got, expected, score)

    # A single is shared by about 2 tau (S - S_l) pairs of the total, which widens its variance
    others = rate.sum() - rate
    total_sigma = math.sqrt(total_expected + float((rate * effective * (2 * tau * others) ** 2).sum()))
    env.log.info("total delayed count z %.2f (sigma %.1f)", (total_seen - total_expected) / total_sigma,
                 total_sigma)

    # Sum z squared over the sector pairs. S comes from the frame's own dump, which takes out most of the
    # shared-single spread that sigma allows for, so the sum runs about 1.5% below its degrees of freedom.
    chi_square = float((z ** 2).sum())
    chi_low, chi_high = chi_square_point(0.001, len(scores)), chi_square_point(0.999, len(scores))
    env.log.info("chi-square of the %d sector pairs: %.1f (0.1%% point %.1f, 99.9%% point %.1f)", len(scores),
                 chi_square, chi_low, chi_high)

    # Average z over the sector pairs of each difference
    by_difference = {}
    for difference in range(1, LINKS):
        group = [s[0] for s in scores if s[2] - s[1] == difference]
        by_difference[difference] = (len(group), float(np.mean(group)))
    env.log.info("mean z by sector difference |a - b|, with its sector pairs: %s",
                 ", ".join(f"{d}: {mean:+.2f} ({n})" for d, (n, mean) in by_difference.items()))
    widest = max(by_difference, key=lambda d: abs(by_difference[d][1]) * math.sqrt(by_difference[d][0]))
    count, mean = by_difference[widest]
    env.log.info("largest mean z times the root of its sector pairs: %+.2f at difference %d", mean * math.sqrt(count),
                 widest)
    return Randoms(scores, total_seen, total_expected, total_sigma, beyond2, beyond3, chance2, chance3, chi_square,
                   chi_low, chi_high, by_difference)


async def randoms_frame(env, seed, frame_cycles, wall):
    """Run one frame of uncorrelated singles with every sector pair accepted and compare it with the model.

    Returns (check, bench, frame, events, window).
    """
    scanner = stimulus.Scanner(links=LINKS, rings=2)
    window = 62
    accept_all = [ALL_LINKS & ~((1 << a) - 1) for a in range(LINKS)]
    bench = sc.Bench(env, full_radial(scanner, window=window, sector_accept=accept_all))
    await bring_up(env, bench, wall)
    env.set_busy(10)
    rng = np.random.default_rng(seed)

    # Keep prompt plus delayed near 40 M/s with the narrowest window
    rates = list(np.linspace(5.0e6, 11.5e6, LINKS))
    env.log.info("singles offered: %.1f M/s in all, %.1f to %.1f M/s per link, window %d LSB, %d cycles",
                 sum(rates) / 1e6, rates[0] / 1e6, rates[-1] / 1e6, window, frame_cycles)

    def make(start, stop, first_time):
        return in_window_singles(rng, scanner, rates, max(first_time, start - 60000), stop + 60000)

    frame = await sustained_frame(env, bench, make, rng, frame_cycles)
    check, prediction, stage, links = await full_check(bench, frame)
    check_no_loss(check, env, stage, links)
    records = frame_records(bench, frame)
    events = check_records_and_sums(check, bench, records)
    span = seconds(frame_cycles)
    env.log.info("coincidences: %d prompt, %d delayed, %.2f M/s in all", stage[IDX["PROMPT_PAIRS"]],
                 stage[IDX["DELAYED_PAIRS"]], (stage[IDX["PROMPT_PAIRS"]] + stage[IDX["DELAYED_PAIRS"]]) / span / 1e6)
    return check, bench, frame, events, window


# Statistics that test_randoms_24 leaves for test_randoms_24_chi_square
randoms_24 = None


@cocotb.test()
async def test_randoms_24(dut):
    """On uncorrelated singles each sector pair's delayed count is within 3 sigma of 2 tau S_a S_b T."""
    global randoms_24
    randoms_24 = None
    env = Env(dut, links=LINKS, seed=43)
    wall = time.monotonic()

    async def body():
        global randoms_24
        check, bench, frame, events, window = await randoms_frame(env, 43, RANDOMS_CYCLES, wall)
        result = score_randoms(env, bench, frame, events, window)

        # Hand the scores on only from a frame that matched the model, so the chi-square test fails on any other
        if not check.errors:
            randoms_24 = result
        check.true(f"total delayed count {result.total_seen:.0f} more than 3 sigma from {result.total_expected:.1f}",
                   abs(result.total_seen - result.total_expected) <= 3 * result.total_sigma)
        for score, a, b, got, expected in result.scores:
            check.true(f"sectors {a}-{b}: {got:.0f} delayed pairs, expected {expected:.1f}, z {score:.2f}",
                       abs(score) <= 3)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), RANDOMS_CYCLES + 215000, "test_randoms_24")


@cocotb.test()
async def test_randoms_24_chi_square(dut):
    """The chi-square of the 276 sector pairs of test_randoms_24 lies between its 0.1% and 99.9% points."""
    result = randoms_24
    assert result is not None, "test_randoms_24 left no sector pair scores: it did not run first in this " \
                               "invocation, or its frame did not match the model"
    assert len(result.scores) == LINKS * (LINKS - 1) // 2, f"{len(result.scores)} sector pairs scored"
    dut._log.info("chi-square %.1f over %d sector pairs, 0.1%% point %.1f, 99.9%% point %.1f", result.chi_square,
                  len(result.scores), result.chi_low, result.chi_high)
    assert result.chi_low <= result.chi_square <= result.chi_high, \
        f"chi-square {result.chi_square:.1f} of {len(result.scores)} sector pairs outside {result.chi_low:.1f} " \
        f"to {result.chi_high:.1f}"


@cocotb.test()
async def test_quiet_lane_across_time_steps_24(dut):
    """Link 17 sends no single while the time base steps forward by 2^47 + 2^44 LSB in nine steps of 2^44, and every
    other link sends one single after each step. The next frame, armed 40,000 LSB ahead of the time base with
    singles on every link, equals the model."""
    env = Env(dut, links=LINKS, seed=91)
    bench = sc.Bench(env, sc.Config(scanner=stimulus.Scanner(links=LINKS), link_enable=ALL_LINKS))
    await watchdog(quiet_across_steps(env, bench, 91, [QUIET_LINK], STEPPED_FRAME_CYCLES), 250000,
                   "test_quiet_lane_across_time_steps_24")


@cocotb.test()
async def test_quiet_lanes_across_time_steps_24(dut):
    """As test_quiet_lane_across_time_steps_24, with no link sending a single while the time base steps."""
    env = Env(dut, links=LINKS, seed=93)
    bench = sc.Bench(env, sc.Config(scanner=stimulus.Scanner(links=LINKS), link_enable=ALL_LINKS))
    await watchdog(quiet_across_steps(env, bench, 93, range(LINKS), STEPPED_FRAME_CYCLES), 250000,
                   "test_quiet_lanes_across_time_steps_24")


@cocotb.test()
async def test_held_frame_across_time_steps_24(dut):
    """The histogram memory answers no request from the arm on, so the engines fill and singles of a frame of 60 to
    110 pairs on random link pairs wait in the lanes. The time base then steps forward by 2^47 + 2^44 LSB in nine
    steps of 2^44 with heartbeats on every link, and the memory answers again. The frame and the next one, with
    singles on every link, equal the model."""
    env = Env(dut, links=LINKS, seed=97)
    # Keep two rings, so each histogram of 383 radial bins stays inside its own span
    bench = sc.Bench(env, held_bench_config(stimulus.Scanner(links=LINKS, rings=2)))
    await watchdog(held_frame_across_steps(env, bench, 97), 250000, "test_held_frame_across_time_steps_24")


def held_bench_24(env):
    return sc.Bench(env, held_bench_config(stimulus.Scanner(links=LINKS, rings=2)))


@cocotb.test()
async def test_held_frame_across_wrap_24(dut):
    """As test_held_frame_across_time_steps_24, with seventeen steps, 2^48 + 2^44 LSB in all, a bank swap armed
    with the held frame and 20 pairs with singles on every link in the frame after the steps."""
    env = Env(dut, links=LINKS, seed=101)
    case = HeldCase(steps=WRAP_STEPS, swap=True, next_pairs=NEXT_PAIRS)
    await watchdog(held_frame_across_steps(env, held_bench_24(env), 101, case=case), 300000,
                   "test_held_frame_across_wrap_24")


@cocotb.test()
async def test_held_busy_lane_across_time_steps_24(dut):
    """A held frame of 30 to 50 pairs armed with a bank swap, with about 400 more singles on one link whose lane
    holds its input, so words wait in its receive buffer while the time base steps nine times by 2^44 LSB. The
    held frame and a frame of 20 pairs with singles on every link after it equal the model."""
    env = Env(dut, links=LINKS, seed=103)
    await watchdog(held_frame_across_steps(env, held_bench_24(env), 103, case=busy_held_case(TIME_STEPS)), 300000,
                   "test_held_busy_lane_across_time_steps_24")


@cocotb.test()
async def test_held_busy_lane_across_wrap_24(dut):
    """As test_held_busy_lane_across_time_steps_24, with seventeen steps, 2^48 + 2^44 LSB in all."""
    env = Env(dut, links=LINKS, seed=107)
    await watchdog(held_frame_across_steps(env, held_bench_24(env), 107, case=busy_held_case(WRAP_STEPS)), 300000,
                   "test_held_busy_lane_across_wrap_24")
