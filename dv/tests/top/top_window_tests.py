"""Window engine tests of bx_top at 4 links"""

import dataclasses
import random

import numpy as np

import cocotb

import scenario as sc
from env import Env, watchdog
from model import coinc, lmode, regs, stimulus
from model import link as lk
from model.checks import ENGINE_NAMES, decide, expected_engines, spec_drop
from model.timebase import TimeBase
from top_support import Clusters, IDX, bench_up, frame_records, full_check, point_and_line
from top_support import HIST_MSHRS, arm_next, finish_frame, jump_quiet, resume_heartbeats, silence_and_jump
from top_support import ALL_LINKS, Directed, LINKS, frame_check, give_plain_calibration


def common_energy(entries, near):
    """Lowest calibrated energy from near on that every entry can give."""
    reachable = [{entry.apply(0, raw)[1] for raw in range(1024)} for entry in entries]
    return next(e for e in range(near, 1024) if all(e in values for values in reachable))


async def host_table_traffic(bench, check, delay_cycles):
    """Read the crystal map and ring-difference table, and write and read shadow calibration entries, while
    singles and pairs use the tables."""
    env = bench.env
    geometry = bench.settings.geometry
    await env.wait_cycles(delay_cycles)
    started = env.cycle
    for k, (ring, transaxial) in geometry.crystal_map.items():
        check.eq(f"crystal map entry {k} read under traffic", await env.read(regs.crystal_map(k)),
                 sc.lor.map_entry(ring, transaxial))
    for index, entry in geometry.ring_diff.items():
        value = await env.read(regs.ring_diff(index))
        check.eq(f"ring-difference entry {index} read under traffic", value & 0x8003FFFF, entry)
    for k in range(0, 64, 4):
        value = dataclasses.replace(bench.calib[1][k], energy_gain=900 + k).pack()
        await env.write(regs.calib(1, k), value & 0xFFFFFFFF)
        await env.write(regs.calib(1, k, True), value >> 32)
        low = await env.read(regs.calib(1, k))
        high = await env.read(regs.calib(1, k, True))
        check.eq(f"shadow entry {k} of link 1 written under traffic", high << 32 | low, value)
    env.log.info("host table accesses ran from cycle %d to %d", started, env.cycle)


# Calibration entries at the ends of their fields: clamps at 1023 and 0, and the extreme time offsets
EXTREME_ENTRIES = {
    (0, 60): dict(energy_gain=4095, energy_offset=1023, window_low=0, window_high=1023),
    (1, 61): dict(energy_gain=0, energy_offset=-1024, window_low=0, window_high=1023),
    (2, 62): dict(time_offset=-1024),
    (3, 63): dict(time_offset=1023, energy_gain=2048, energy_offset=0, window_low=1023, window_high=1023),
}

# Rows that refuse sectors 0 and 2 through row 0 but set bit 0 of row 2, and accept 1 and 3 through row 1 only
LOWER_BIT_ROWS = [0b0000, 0b1000, 0b0001, 0b0000]


@dataclasses.dataclass
class Placed:
    time: int
    link: int
    crystal: int
    energy: int


def check_engines(check, what, stage, prompt, delayed):
    for name in ENGINE_NAMES:
        check.eq(f"{what}: PROMPT_{name}", stage[IDX["PROMPT_" + name]], prompt[name])
        check.eq(f"{what}: DELAYED_{name}", stage[IDX["DELAYED_" + name]], delayed[name])


def place(clusters, placed, link, local, time, energy, exact=True):
    crystal = clusters.add(link, local, time, energy, exact=exact)
    entry = clusters.bench.calib[link][local]
    raw = clusters.events[-1].energy
    placed.append(Placed(time, link, crystal, entry.apply(0, raw)[1]))


async def set_policies(bench, prompt, delayed):
    await bench.env.write(regs.POLICY, prompt | delayed << 8)
    bench.settings.prompt_policy, bench.settings.delayed_policy = prompt, delayed


@cocotb.test()
async def test_e2e_point_and_line(dut):
    """One frame of a point and a line source with randoms, checked exactly against the model."""
    env = Env(dut, seed=11)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(20)
        rng = np.random.default_rng(11)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=6000)
        check, prediction, stage, _ = await full_check(bench, frame)
        env.log.info("model: %d prompt pairs binned, %d ring drops, %d radial drops", len(prediction.binned),
                     prediction.stage[IDX["RING_DROPS"]], prediction.stage[IDX["RADIAL_DROPS"]])
        check.true("phantom produced too few pairs to mean anything", len(prediction.binned) >= 50)
        check.finish()

    await watchdog(body(), 45000, "test_e2e_point_and_line")


@cocotb.test()
async def test_window_edge(dut):
    """Singles exactly on the window edge are inside, one LSB beyond are outside."""
    env = Env(dut, seed=15)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(15)
        cpl = bench.scanner.crystals_per_link
        w = bench.cfg.window

        def make(start, stop, first_time):
            events = []
            t = start + 15000
            for i in range(60):
                gap = (w, w + 1, 0, -w)[i % 4]
                la, lb = (0, 2) if i % 3 else (1, 3)
                ka, kb = (i * 7) % 64, (i * 11 + 3) % 64
                events.append(stimulus.Event(bench.raw_for(la, ka, t), la * cpl + ka, 420))
                events.append(stimulus.Event(bench.raw_for(lb, kb, t + gap), lb * cpl + kb, 410))
                t += 9000
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
        check, prediction, _, _ = await full_check(bench, frame)
        edge = [b for b in prediction.binned if abs(b.tof) == w]
        check.true("model has no pair on the window edge", len(edge) >= 20)
        check.true("model paired singles one LSB beyond the window",
                   all(abs(b.tof) <= w for b in prediction.binned))
        check.finish()

    await watchdog(body(), 35000, "test_window_edge")


@cocotb.test()
async def test_policies_sectors_and_delay(dut):
    """Discard and highest on both engines with directed multiples and a tie, a sparse sector table, two DELAY
    and PROMPT_WINDOW settings, and host table accesses under traffic."""
    env = Env(dut, seed=44)

    # Accept 0-1, 0-2, 1-1, 1-3 and 2-3, and refuse 0-0, 0-3, 1-2, 2-2 and 3-3
    accept = [0b0110, 0b1010, 0b1000, 0b0000]
    frames = [
        dict(prompt=sc.coinc.DISCARD, delayed=sc.coinc.HIGHEST, delay=4000, window=500),
        dict(prompt=sc.coinc.HIGHEST, delayed=sc.coinc.DISCARD, delay=125000, window=300),
    ]

    async def body():
        bench, check, rng = await bench_up(env, 44, sc.Config(sector_accept=accept))
        for number, setting in enumerate(frames):
            await env.write(regs.POLICY, setting["prompt"] | setting["delayed"] << 8)
            await env.write(regs.DELAY, setting["delay"])
            await env.write(regs.PROMPT_WINDOW, setting["window"])
            s = bench.settings
            s.prompt_policy, s.delayed_policy = setting["prompt"], setting["delayed"]
            s.delay, s.window = setting["delay"], setting["window"]
            env.log.info("frame settings %s", setting)
            bench.zero_histograms()
            ties = []

            def make(start, stop, first_time, setting=setting, ties=ties):
                events, _ = bench.phantom(rng, first_time, stop + 150000, 4e6, 1e6)
                clusters = Clusters(bench)
                delay, window = setting["delay"], setting["window"]
                t = start + 30000
                for n in range(12):
                    # Build a multiple with its opener on link 0 and partners on links 1 to 3
                    tie = common_energy([bench.calib[1][n + 16], bench.calib[2][n + 32]], 450)
                    a = clusters.add(0, n, t, 430)
                    b = clusters.add(1, n + 16, t + 60, tie, exact=True)
                    c = clusters.add(2, n + 32, t + 120, tie if n % 2 else tie + 20, exact=n % 2)
                    clusters.add(3, n + 48, t + window - n, 400)
                    if n % 2:
                        ties.append((a, b, c))

                    # Add a single whose delayed copy lands just before the multiple
                    clusters.add(1 + n % 3, n + 20, t - delay - 40, 420)
                    t += delay + 3 * window + 20000
                return clusters.clear_of(events, 2 * window + 9000) + clusters.events

            host = cocotb.start_soon(host_table_traffic(bench, check, 1200)) if number == 0 else None
            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000 if number == 0 else 7000)
            if host is not None:
                await host
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            expect = prediction.stage
            for name in ("PROMPT_MULTIPLES", "DELAYED_MULTIPLES", "PROMPT_REJECTS", "DELAYED_REJECTS"):
                check.true(f"frame {frame.number}: model has no {name}", expect[IDX[name]] > 0)
            rejected = sum(counters[lk.ENERGY_REJECTS] for counters in prediction.link_counters)
            check.true(f"frame {frame.number}: model has no single outside the energy window", rejected > 0)
            if setting["prompt"] == sc.coinc.HIGHEST:
                chosen = {(p.first.crystal, p.second.crystal) for p in prediction.prompt_pairs}
                won = sum(1 for a, b, c in ties if (a, b) in chosen and (a, c) not in chosen)
                check.eq(f"frame {frame.number}: ties won by the earlier partner in the model", won, len(ties))
            env.log.info("frame %d: prompt %d pairs of %d multiples, delayed %d pairs of %d multiples, rejects %d and "
                         "%d", frame.number, stage[IDX["PROMPT_PAIRS"]], stage[IDX["PROMPT_MULTIPLES"]],
                         stage[IDX["DELAYED_PAIRS"]], stage[IDX["DELAYED_MULTIPLES"]], stage[IDX["PROMPT_REJECTS"]],
                         stage[IDX["DELAYED_REJECTS"]])
        check.finish()

    await watchdog(body(), 60000, "test_policies_sectors_and_delay")


@cocotb.test()
async def test_delayed_edges_and_class_order(dut):
    """Delayed partners at u - t' of -1, 0, W and W + 1, prompt and delayed pairs with equal event times, and
    calibration entries at the ends of their fields; then a frame with RADIAL_BINS at or above TRANSAXIAL_COUNT and
    pairs of one crystal in both classes."""
    env = Env(dut, seed=72)

    async def body():
        # Take the widest radial range, so every directed pair is binned
        bench = sc.Bench(env, sc.Config(radial_bins=63))
        for (link, local), fields in EXTREME_ENTRIES.items():
            bench.calib[link][local] = dataclasses.replace(bench.calib[link][local], **fields)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(72)
        cpl = bench.scanner.crystals_per_link
        window, delay = bench.settings.window, bench.settings.delay
        probes = {}

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 150_000, 3e6, 1e6)
            clusters = Clusters(bench)
            t = start + 30_000
            for n in range(6):
                # Place partners one LSB outside and exactly on the near edge of a delayed window
                clusters.add(0, n, t, 430)
                clusters.add(1, 10 + n, t + delay - 1, 420)
                near = clusters.add(2, 20 + n, t + delay, 420)
                probes.setdefault("near", []).append((near, t + delay))
                t += 40_000

                # Place partners exactly on and one LSB outside the far edge
                clusters.add(0, 30 + n, t, 430)
                far = clusters.add(3, n, t + delay + window, 420)
                clusters.add(1, 40 + n, t + delay + window + 1, 420)
                probes.setdefault("far", []).append((far, t + delay + window))
                t += 40_000

                # Open a prompt and a delayed group at one event time
                clusters.add(3, 10 + n, t - delay, 430)
                clusters.add(1, 20 + n, t, 420)
                clusters.add(2, 30 + n, t + 200, 425)
                probes.setdefault("equal", []).append(t)
                t += 40_000
            events = clusters.clear_of(events, 2 * window + 9000) + clusters.events

            # Send singles through the extreme calibration entries, one of them outside its window
            for n in range(4):
                when = t + 20_000 * n
                for (link, local), raw_energy, offset in (((0, 60), 420, 0), ((1, 61), 420, 120),
                                                           ((2, 62), 430, 300), ((3, 63), 600, 410)):
                    events.append(stimulus.Event(bench.raw_for(link, local, when + offset), link * cpl + local,
                                                 raw_energy))
                events.append(stimulus.Event(bench.raw_for(3, 63, when + 5000), 3 * cpl + 63, 420))
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=6000)
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors

        # Confirm the stimulus reached each case in the model
        delayed = [p for p in prediction.delayed_pairs]
        for name in ("near", "far"):
            hits = sum(1 for crystal, time in probes[name]
                       if any(p.second.crystal == crystal and p.second.time == time for p in delayed))
            check.eq(f"model delayed pairs on the {name} window edge", hits, len(probes[name]))
        outside = [p for p in delayed if not 0 <= p.second.time - p.event_time <= window]
        check.eq("model delayed pairs outside the window", outside, [])
        order = [(b.event_time, b.pair_class) for b in prediction.binned]
        ties = [t for t in probes["equal"] if (t, 0) in order and (t, 1) in order]
        check.eq("event times held by both classes in the model", len(ties), len(probes["equal"]))
        energies = {b.energy_a for b in prediction.binned} | {b.energy_b for b in prediction.binned}
        check.true(f"model event energies miss a clamp ({sorted(energies)[:3]} ... {sorted(energies)[-3:]})",
                   {0, 1023} <= energies)

        # Check the prompt pair leads the delayed pairs of its event time in list mode
        records = [lmode.decode(r) for r in frame_records(bench, frame) if lmode.record_type(r) == lmode.EVENT]
        for t in probes["equal"]:
            classes = [r["pair_class"] for r in records if r["time"] == t & sc.TIME_MASK]
            check.true(f"records at event time 0x{t & sc.TIME_MASK:x}: classes {classes}, prompt not first",
                       len(classes) >= 2 and classes[0] == 0 and 1 in classes and classes == sorted(classes))
        env.log.info("%d delayed pairs, %d equal-time groups, energies from %d to %d", len(delayed), len(ties),
                     min(energies), max(energies))

        # Leave RADIAL_BINS above a smaller TRANSAXIAL_COUNT
        geometry = bench.settings.geometry
        radial, count = 63, 40
        await env.write(regs.RADIAL_BINS, radial)
        await env.write(regs.TRANSAXIAL_COUNT, count)
        check.eq("RADIAL_BINS kept above TRANSAXIAL_COUNT", (await env.read(regs.RADIAL_BINS),
                                                              await env.read(regs.TRANSAXIAL_COUNT)), (radial, count))
        geometry.radial_bins, geometry.transaxial_count = radial, count

        # Accept pairs within one sector, so that pairs of one crystal reach the binner, which keeps them at this R
        accept = [row | 1 << a for a, row in enumerate(bench.settings.sector_accept)]
        for a, row in enumerate(accept):
            await env.write(regs.sector_accept(a), row)
        bench.settings.sector_accept = accept
        bench.zero_histograms()

        def same_crystal(start, stop, first_time):
            events, _ = bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 8e6, 2e6)
            clusters = Clusters(bench)
            t = start + 40_000
            for n in range(5):
                clusters.add(0, 5 + n, t, 430)
                clusters.add(0, 5 + n, t + 300, 420)
                clusters.add(1, 7 + n, t + 20_000, 430)
                clusters.add(1, 7 + n, t + 20_000 + delay + 100, 420)
                t += 60_000
            return clusters.clear_of(events, 2 * window + 9000) + clusters.events

        frame = await bench.run_frame(same_crystal, rng, lead_cycles=900, frame_cycles=4000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        same = {(b.pair_class, b.tof) for b in prediction.binned if b.crystal_a == b.crystal_b}
        check.true(f"model pairs of one crystal {sorted(same)} miss a class or the opener-first TOF",
                   {(0, 300), (1, 100)} <= same)
        half, views = (radial - 1) // 2, count // 2
        radials = {b.radial for b in prediction.binned}
        check.eq("model RADIAL_DROPS with R at or above N", prediction.stage[IDX["RADIAL_DROPS"]], 0)
        check.true(f"model radial bins {sorted(radials)} outside {half - views} to {half + views}",
                   radials and min(radials) >= half - views and max(radials) <= half + views)
        check.true(f"only {len(prediction.binned)} model pairs binned at N {count}", len(prediction.binned) >= 50)
        env.log.info("R %d at N %d: %d pairs binned, radial bins %d to %d", radial, count, len(prediction.binned),
                     min(radials), max(radials))
        check.finish()

    await watchdog(body(), 60000, "test_delayed_edges_and_class_order")


@cocotb.test()
async def test_sector_accept_lower_bits(dut):
    """SECTOR_ACCEPT rows with a bit below the diagonal set: row 2 bit 0 is set while row 0 bit 2 is clear, so the
    pairs of sectors 0 and 2 are refused, and row 1 bit 3 accepts sectors 1 and 3 while row 3 bit 1 is clear. The
    frame equals the model, with both pair kinds present."""
    env = Env(dut, seed=313)

    async def body():
        bench, check, rng = await bench_up(env, 313, sc.Config(sector_accept=LOWER_BIT_ROWS))
        rows = [await env.read(regs.sector_accept(row)) for row in range(4)]
        check.eq("SECTOR_ACCEPT rows read back", rows, LOWER_BIT_ROWS)

        # Run one frame of point and line sources
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=12e6), rng, lead_cycles=900,
                                      frame_cycles=3000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Require refused pairs of sectors 0 and 2 and kept pairs of sectors 1 and 3
        local_bits = bench.settings.geometry.local_bits
        kept = {tuple(sorted((b.crystal_a >> local_bits, b.crystal_b >> local_bits))) for b in prediction.binned}
        rejects = prediction.stage[sc.pipeline.STAGE["PROMPT_REJECTS"]]
        check.true(f"model pairs of sectors {sorted(kept)} lack sectors 1 and 3", (1, 3) in kept)
        check.true(f"model pairs of sectors {sorted(kept)} hold sectors 0 and 2", (0, 2) not in kept)
        check.true(f"only {rejects} prompt rejects in the model", rejects >= 5)
        env.log.info("sector pairs kept %s, %d prompt rejects", sorted(kept), rejects)
        check.finish()

    await watchdog(body(), 40000, "test_sector_accept_lower_bits")


@cocotb.test()
async def test_group_depth_policies(dut):
    """Bursts of M - 1 to M + 2 singles at one time but the last two on the window edge, and partner bursts of
    M - 1, M, M + 1 and 2 singles DELAY plus 0 to W later, under every policy on both engines, and at W of 1000
    with DELAY of 2500. Groups of M - 2 to M + 1 partners and equal-time ties in link order
    meet each policy, and the counters equal both the model and a count made from the placed singles."""
    env = Env(dut, seed=401)
    frames = ((coinc.DISCARD, coinc.HIGHEST, 500, 12500), (coinc.TAKE_ALL, coinc.DISCARD, 500, 12500),
              (coinc.HIGHEST, coinc.TAKE_ALL, 500, 12500), (coinc.HIGHEST, coinc.HIGHEST, 1000, 2500))

    async def body():
        bench, check, rng = await bench_up(env, 401)
        build = await env.read(regs.BUILD)
        depth = build >> 16 & 0x3F
        env.log.info("window depth M = %d from BUILD 0x%08x", depth, build)
        check.eq("window depth of the 4-link build", depth, bench.settings.window_depth)
        s = bench.settings
        used = [(link, local) for link in range(4) for local in range(16, 64)]
        energy = common_energy([bench.calib[link][local] for link, local in used], 440)
        env.log.info("every burst single at calibrated energy %d", energy)

        for prompt_policy, delayed_policy, window, delay in frames:
            await set_policies(bench, prompt_policy, delayed_policy)
            await env.write(regs.PROMPT_WINDOW, window)
            await env.write(regs.DELAY, delay)
            s.window, s.delay = window, delay
            cases = ((depth - 1, depth - 1, 100), (depth, depth, 0), (depth + 1, depth + 1, window),
                     (depth + 2, 2, 250))
            bench.zero_histograms()
            env.log.info("frame with prompt policy %d, delayed policy %d, W %d and DELAY %d", prompt_policy,
                         delayed_policy, window, delay)
            placed = []

            def make(start, stop, first_time, placed=placed, cases=cases, window=window):
                clusters = Clusters(bench)
                t = start + 20000
                for first, second, offset in cases:
                    # Lay a burst with its last two singles on the window edge, and a partner burst after the copies
                    for i in range(first):
                        place(clusters, placed, i % 4, 16 + i // 4, t + (window if i >= first - 2 else 0), energy)
                    for i in range(second):
                        place(clusters, placed, (i + 1) % 4, 40 + i // 4, t + s.delay + offset, energy)
                    t += s.delay + s.window + 20000
                return clusters.events

            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=1800)
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            prompt, delayed, _ = expected_engines(placed, s.window, s.delay, depth, s.sector_accept,
                                                  prompt_policy, delayed_policy)
            check_engines(check, f"frame {frame.number}", stage, prompt, delayed)
            check.true(f"frame {frame.number}: no prompt group of M - 1 partners",
                       prompt["MULTIPLES"] > 0 and prompt["OVERFLOWS"] > 0)
            env.log.info("frame %d: prompt %s, delayed %s", frame.number, prompt, delayed)
        check.finish()

    await watchdog(body(), 90000, "test_group_depth_policies")


@cocotb.test()
async def test_sector_table_asymmetric(dut):
    """A sector table that accepts 0-0, 0-3, 1-2 and 2-2 only, with a bit below the diagonal set, against single
    pairs of every ordered link pair, highest multiples whose top-energy partner is refused or whose accepted
    partners tie, and delayed take-all groups on every link."""
    env = Env(dut, seed=402)
    table = [0b1001, 0b0101, 0b0100, 0b0000]
    multiples = (
        (1, ((0, 600), (3, 560), (2, 420))),
        (3, ((0, 400), (2, 650))),
        (0, ((0, 500), (1, 640), (3, 520))),
        (2, ((2, 450), (1, 450))),
        (3, ((1, 500), (3, 500))),
        (1, ((1, 450), (2, 450), (2, 450))),
        (0, ((3, 520), (0, 520))),
    )

    async def body():
        bench, check, rng = await bench_up(env, 402, sc.Config(sector_accept=table))
        await set_policies(bench, coinc.HIGHEST, coinc.TAKE_ALL)
        s = bench.settings
        for a in range(4):
            check.eq(f"SECTOR_ACCEPT[{a}] read back", await env.read(regs.sector_accept(a)), table[a])
        placed = []

        def make(start, stop, first_time):
            clusters = Clusters(bench)
            t = start + 20000

            # Pair every ordered link pair once
            for a in range(4):
                for b in range(4):
                    place(clusters, placed, a, 2 + 4 * b, t, 430, exact=False)
                    place(clusters, placed, b, 3 + 4 * a, t + 100, 440, exact=False)
                    t += 9000

            # Build multiples whose best energy is refused
            for n, (opener, partners) in enumerate(multiples):
                place(clusters, placed, opener, 20 + n, t, 430)
                for m, (link, energy) in enumerate(partners):
                    place(clusters, placed, link, 30 + 3 * n + m, t + 60 * (m + 1), energy)
                t += 9000

            # Give each link's copy a partner on every link
            t += 30000
            for a in range(4):
                place(clusters, placed, a, 50 + a, t, 430, exact=False)
                for b in range(4):
                    place(clusters, placed, b, 56 + b, t + s.delay + 50 * (b + 1), 420, exact=False)
                t += 40000
            return clusters.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2400)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        prompt, delayed, pairs = expected_engines(placed, s.window, s.delay, s.window_depth, table, coinc.HIGHEST,
                                                  coinc.TAKE_ALL)
        check_engines(check, "asymmetric table", stage, prompt, delayed)

        # Compare the crystal pairs of the events with the placed pairs
        seen = sorted((e["pair_class"], min(e["crystal_a"], e["crystal_b"]), max(e["crystal_a"], e["crystal_b"]))
                      for e in (sc.lmode.decode(r) for r in frame_records(bench, frame))
                      if e["type"] == "event")
        expected = sorted((c, min(o.crystal, p.crystal), max(o.crystal, p.crystal)) for c, o, p in pairs
                          if spec_drop(bench, o.crystal, p.crystal) is None)
        check.eq("event crystal pairs against the placed singles", seen, expected)
        env.log.info("prompt %s, delayed %s, %d events", prompt, delayed, len(seen))
        check.finish()

    await watchdog(body(), 40000, "test_sector_table_asymmetric")


# Build sizes of the 4-link bench (bx_pkg::BX_CFG_SMALL)
WINDOW_DEPTH = 32
DELAY_DEPTH = 1024

# Reset sector table, which accepts every pair of different links
RESET_ACCEPT = [0b1110, 0b1100, 0b1000, 0b0000]


class PlacedSingles:
    """Directed singles at calibrated times, with identity time calibration."""

    def __init__(self, bench):
        self.bench = bench
        self.cpl = bench.scanner.crystals_per_link
        self.events = []
        self.singles = []

    def add(self, link, local, time, raw_energy=420):
        entry = self.bench.calib[link][local]
        energy = entry.apply(0, raw_energy)[1]
        self.events.append(stimulus.Event(time, link * self.cpl + local, raw_energy))
        self.singles.append((time, link, energy))
        return link * self.cpl + local

    def stream(self, begin, end):
        """Placed singles with begin <= time < end in key order (time, link)."""
        return sorted((s for s in self.singles if begin <= s[0] < end), key=lambda s: (s[0], s[1]))


def engines(stream, window, delay, depth, policies, dropped=()):
    """Count both engines over in-frame singles (time, link, energy) in stream order with the reset sector table;
    return the prompt and delayed counters and pairs. policies holds the prompt and delayed policy, and dropped the
    stream positions whose delayed copy is dropped."""
    singles = [Placed(time, link, None, energy) for time, link, energy in stream]
    prompt = dict.fromkeys(ENGINE_NAMES, 0)
    delayed = dict.fromkeys(ENGINE_NAMES, 0)
    prompt_pairs, delayed_pairs = [], []

    def as_tuple(single):
        return single.time, single.link, single.energy

    for i, opener in enumerate(singles):
        partners = [s for s in singles[i + 1:] if s.time - opener.time <= window]
        for partner in decide(opener, partners, policies[0], RESET_ACCEPT, depth, prompt):
            prompt_pairs.append((as_tuple(opener), as_tuple(partner)))
        if i in dropped:
            continue
        copy = dataclasses.replace(opener, time=opener.time + delay)
        partners = [s for s in singles if 0 <= s.time - copy.time <= window]
        for partner in decide(copy, partners, policies[1], RESET_ACCEPT, depth, delayed):
            delayed_pairs.append((as_tuple(copy), as_tuple(partner)))
    return prompt, delayed, prompt_pairs, delayed_pairs


def check_placed_engines(check, stage, prompt, delayed, drops=0):
    check_engines(check, "against the placed singles", stage, prompt, delayed)
    check.eq("DELAY_LINE_DROPS against the placed singles", stage[IDX["DELAY_LINE_DROPS"]], drops)


@cocotb.test()
async def test_frame_edges_and_open_windows(dut):
    """Frames: a time t is inside when (t - S) mod 2^48 < F, so singles at S - 1 and at the stop count in
    BEFORE_START and AFTER_STOP, and singles at S and stop - 1 are merged. Coincidence engines: only singles
    inside the frame are openers or partners, and at frame close every open window is decided with the singles it
    has.

    A single before S pairs with nothing, and its delayed copy, which would land inside the frame with two
    partners, is never made. Windows open at the stop, prompt and delayed, are decided without the singles at and
    after the stop, and a copy that lands after the stop has no partner. The gate counters and the engine counters
    are compared with a count made from the placed singles, and the frame with the model."""
    env = Env(dut, seed=502)

    async def body():
        bench = sc.Bench(env, sc.Config(identity_time=True, radial_bins=63))
        await bench.bring_up()
        rng = np.random.default_rng(502)
        settings = bench.settings
        window, delay = settings.window, settings.delay
        placed = PlacedSingles(bench)

        def make(start, stop, first_time):
            # Start edge, with a before-start copy that would land inside
            placed.add(0, 1, start - 1)
            placed.add(1, 2, start)
            placed.add(2, 3, start + window)
            placed.add(3, 4, start - window)
            placed.add(1, 5, start - 3000)
            placed.add(2, 6, start - 3000 + delay)
            placed.add(3, 7, start - 3000 + delay + 200)

            # Stop edge, with prompt and delayed windows open at the stop
            placed.add(0, 8, stop - 300)
            placed.add(1, 13, stop - 150)
            placed.add(2, 9, stop - 1)
            placed.add(3, 10, stop)
            placed.add(1, 11, stop + 100)
            placed.add(2, 14, stop + 50)
            placed.add(0, 12, stop - 200 - delay)
            placed.add(3, 15, stop - 1 - delay)
            placed.add(1, 16, stop - delay + 10)
            return placed.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
        start, stop = frame.start, frame.stop
        check, prediction, stage, _ = await full_check(bench, frame)

        # Count the gate and the engines from the placed singles
        times = [s[0] for s in placed.singles]
        check.eq("BEFORE_START", stage[IDX["BEFORE_START"]], sum(t < start for t in times))
        check.eq("AFTER_STOP", stage[IDX["AFTER_STOP"]], sum(t >= stop for t in times))
        check.eq("MERGED", stage[IDX["MERGED"]], sum(start <= t < stop for t in times))
        prompt, delayed, _, delayed_pairs = engines(placed.stream(start, stop), window, delay, WINDOW_DEPTH,
                                                    (settings.prompt_policy, settings.delayed_policy))
        check_placed_engines(check, stage, prompt, delayed)
        opened = sorted(pair[0][0] - delay for pair in delayed_pairs)
        check.eq("placed singles whose copies have partners", opened, [stop - 200 - delay] * 2 + [stop - 1 - delay])
        check.true("model merged the single at S - 1", all(s.time != start - 1 for s in prediction.inside))
        env.log.info("prompt %s, delayed %s", prompt, delayed)
        check.finish()

    await watchdog(body(), 30000, "test_frame_edges_and_open_windows")


class SlowTimeBase(TimeBase):
    """Scanner time base advancing step / 2 LSB per clock."""

    def __init__(self, now, step):
        super().__init__(now)
        self.step = step

    def tick(self, clocks=1):
        self.doubled += self.step * clocks
        return self.doubled >> 1


@cocotb.test()
async def test_delay_line_full(dut):
    """Coincidence engines: the delay line counts up to delay_depth copies (1,024 in the 4-link build). A single
    whose copy finds the count at delay_depth has its copy dropped and counted in DELAY_LINE_DROPS, and still
    serves as a partner. The prompt window is at its smallest, 62 LSB, and DELAY at its largest, 125,000 LSB.

    A burst of 1,064 singles 100 LSB apart spans less than DELAY, so no copy is decided while it arrives, the
    first 1,024 copies are kept and the last 40 are dropped. Two singles inside the window of the first copy
    also meet a full line: they pair with that copy and their own copies are dropped. Singles placed after copies
    of kept and dropped burst singles then show which copies were kept, and a run of lone pairs after the burst
    shows that the line takes copies again.

    The time base advances 40 LSB per cycle, so the burst reaches the merge at under one single per cycle with its
    stamps following the time base, and the floor passes the burst copies more slowly than the line drains."""
    env = Env(dut, seed=503)
    window, delay = 62, 125000
    burst = DELAY_DEPTH + 40
    spacing = 100
    step = 80

    async def body():
        bench = sc.Bench(env, sc.Config(identity_time=True, window=window, watchdog_limit=500000, radial_bins=63))
        await bench.bring_up()
        settings = bench.settings
        await env.write(regs.DELAY, delay)
        settings.delay = delay

        # Slow the time base, so the burst stamps crowd into the delay without running ahead of it
        env.timebase = SlowTimeBase(env.timebase.now, step)
        env.timebase_of_cycle = lambda cycle: (env.timebase.doubled + step * (cycle - env.cycle)) >> 1
        env.log.info("time base slowed to %.1f LSB per cycle at cycle %d", step / 2, env.cycle)

        start = env.timebase.now + 20000
        first = start + 20000
        stop = first + 460000
        frame = sc.stream.Frame(start, stop, await arm_next(bench, start, stop))
        placed = PlacedSingles(bench)
        burst_times = [first + spacing * i for i in range(burst)]

        # Lay the burst, link by link in turn
        for i, time in enumerate(burst_times):
            placed.add(i % 4, (i // 4) % 64, time)

        # Partners of the first copy, whose own copies meet the full line
        placed.add(1, 20, burst_times[0] + delay + 5)
        placed.add(2, 21, burst_times[0] + delay + 40)

        # Partners of kept copies, one on the window edge, and a single one LSB past it
        placed.add(3, 22, burst_times[700] + delay + 20)
        placed.add(1, 23, burst_times[700] + delay + window)
        placed.add(2, 24, burst_times[700] + delay + window + 1)
        placed.add(0, 25, burst_times[DELAY_DEPTH - 1] + delay)

        # Partners of dropped copies
        placed.add(1, 26, burst_times[DELAY_DEPTH] + delay + 10)
        placed.add(2, 27, burst_times[-1] + delay + 30)

        # Lone pairs once the line has drained
        recover = first + 290000
        for i in range(40):
            placed.add(i % 4, 32 + i % 16, recover + 500 * i)
            placed.add((i + 1) % 4, 48 + i % 16, recover + 500 * i + delay + 10)

        # Prompt pairs on the window edge and one LSB past it
        for i in range(4):
            placed.add(0, 40 + i, first + 350000 + 2000 * i)
            placed.add(2, 44 + i, first + 350000 + 2000 * i + window + i % 2)

        rng = np.random.default_rng(503)
        module = stimulus.ModuleModel(bench.scanner, rng, disorder=2000)
        module.sequence = env.sequence
        last = env.cycle + (stop + 60000 - env.timebase.now) * 2 // step
        env.queue_plan(module.plan(placed.events, env.timebase_of_cycle, env.cycle + 2, last))
        env.log.info("%d singles planned up to cycle %d", len(placed.events), last)
        await finish_frame(bench, frame, (stop - env.timebase.now) * 2 // step + 30000)

        check, prediction, stage, _ = await full_check(bench, frame)

        # Count the copies dropped and the engines from the placed singles
        stream = placed.stream(start, stop)
        position = {s: n for n, s in enumerate(stream)}
        dropped = {position[s] for s in placed.singles[DELAY_DEPTH:burst + 2]}
        prompt, delayed, _, delayed_pairs = engines(stream, window, delay, WINDOW_DEPTH,
                                                    (settings.prompt_policy, settings.delayed_policy), dropped)
        check_placed_engines(check, stage, prompt, delayed, drops=len(dropped))
        openers = sorted({pair[0][0] - delay for pair in delayed_pairs if pair[0][0] - delay < recover})
        check.eq("placed burst singles whose copies have partners", openers,
                 [burst_times[0], burst_times[700], burst_times[DELAY_DEPTH - 1]])
        env.log.info("%d copies dropped, prompt %s, delayed %s", stage[IDX["DELAY_LINE_DROPS"]], prompt, delayed)
        check.finish()

    await watchdog(body(), 90000, "test_delay_line_full")


@cocotb.test()
async def test_group_expansion_held_output(dut):
    """Coincidence engines: under take-all a multiple gives every accepted pair, in stream order of its partners,
    under highest the accepted pair of the largest energy sum, and a group of window_depth or more partners
    overflows whatever the policy. PAIRS counts the pairs as they leave the engine. Binning: both outputs see the
    same pairs.

    Bursts of 24 singles within the window give prompt groups of up to 23 partners, and a second burst DELAY later
    gives the copies of the first groups of up to 16 partners, so each engine expands long groups into hundreds of
    pairs. The histogram read latency is 400 cycles, so every MSHR is taken and the histogram holds bx_lor, which
    holds both engines in the middle of their groups. The first frame takes all pairs on both engines, and the
    second takes the highest prompt pair, takes all delayed pairs and adds a burst of 34 singles whose first
    groups overflow. Each frame is compared with the model, and the engine counters with a count made from the
    placed singles."""
    env = Env(dut, seed=504)
    frames = ((sc.coinc.TAKE_ALL, sc.coinc.TAKE_ALL, 0), (sc.coinc.HIGHEST, sc.coinc.TAKE_ALL, 34))

    async def body():
        bench = sc.Bench(env, sc.Config(identity_time=True, radial_bins=63, ring_size=32, buffer_length=4096))
        await bench.bring_up()
        rng = np.random.default_rng(504)
        settings = bench.settings
        window, delay = settings.window, settings.delay
        env.hist.latency = 400
        check = sc.Checker(env.log)

        for prompt_policy, delayed_policy, overflow in frames:
            await env.write(regs.POLICY, prompt_policy | delayed_policy << 8)
            settings.prompt_policy, settings.delayed_policy = prompt_policy, delayed_policy
            bench.zero_histograms()
            reads_before = env.hist.reads
            env.hist.max_reads_in_flight = 0
            placed = PlacedSingles(bench)

            def make(start, stop, first_time, placed=placed, overflow=overflow):
                for burst in range(2):
                    base = start + 30000 + 60000 * burst
                    for j in range(24):
                        placed.add(j % 4, 16 * (burst + j % 2) + j // 4, base + 20 * j, 400 + 7 * j)
                    for j in range(16):
                        placed.add((j + 1) % 4, 16 * (burst + 1) + 8 + j // 4 + 4 * (j % 2), base + delay + 30 * j,
                                   390 + 11 * j)
                for j in range(overflow):
                    placed.add(j % 4, 48 + j // 4, start + 170000 + 10 * j)
                return placed.events

            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2000, done_limit=80000)
            sub, _, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            prompt, delayed, _, _ = engines(placed.stream(frame.start, frame.stop), window, delay, WINDOW_DEPTH,
                                            (prompt_policy, delayed_policy))
            check_placed_engines(check, stage, prompt, delayed)
            check.true(f"frame {frame.number}: histogram reads in flight peaked at {env.hist.max_reads_in_flight}, "
                       f"so no MSHR wait held the engines", env.hist.max_reads_in_flight >= HIST_MSHRS)
            written = sum(1 for r in frame_records(bench, frame) if lmode.record_type(r) == lmode.EVENT)
            check.true(f"frame {frame.number}: only {written} event records", written >= 200)
            check.true(f"frame {frame.number}: no overflow placed", prompt["OVERFLOWS"] > 0 or not overflow)
            env.log.info("frame %d: prompt %s, delayed %s, %d event records, %d histogram reads peaking at %d in "
                         "flight", frame.number, prompt, delayed, written, env.hist.reads - reads_before,
                         env.hist.max_reads_in_flight)
        check.finish()

    await watchdog(body(), 150000, "test_group_expansion_held_output")


# Sector acceptance rows and bits at or above L
SECTOR_ROWS = (0xFFFFFFFB, 0x00ABCD67, 0x8000001E, 0x00FFFFF9)
ACCEPTED_SECTORS = {(0, 0), (0, 1), (0, 3), (1, 1), (1, 2), (2, 2), (2, 3), (3, 3)}


@cocotb.test()
async def test_sector_rows_above_links(dut):
    """Coincidence engines and Registers: SECTOR_ACCEPT rows and bits at or above L read zero and are ignored. At
    the 4-link build, rows 0 to 3 are written with an asymmetric table that accepts some same-sector pairs, with
    bits 4 to 31 and some lower bits set, and rows 4 to 23 are then written with every bit set. Every write gets
    OKAY, rows 0 to 3 read back only bits 3:0, rows 4 to 23 read zero, and the reset values equal the register
    model. A frame with pairs on all ten sector combinations equals the model, and its PAIRS and REJECTS equal
    the count of pairs in the accepted combinations worked out by hand from the table."""
    env = Env(dut, seed=904)

    async def body():
        cfg = sc.Config(radial_bins=63, invalid_deltas=(), watchdog_limit=500000)
        bench = sc.Bench(env, cfg)
        give_plain_calibration(bench, bench.scanner.locals())
        await bench.bring_up()
        check = sc.Checker(env.log)
        table = regs.register_table(links=LINKS)
        picks = random.Random(904)
        rng = np.random.default_rng(904)

        # Read the reset values, still in place after the swap frame
        for row in range(24):
            reg = table[regs.sector_accept(row)]
            check.eq(f"SECTOR_ACCEPT[{row}] reset value", await env.read(regs.sector_accept(row)),
                     reg.reset & reg.read_mask)

        # Write rows below L, then every row at or above L
        for row, value in enumerate(SECTOR_ROWS):
            await env.write(regs.sector_accept(row), value)
        for row in range(LINKS, 24):
            await env.write(regs.sector_accept(row), 0xFFFFFFFF)
        for row in range(24):
            reg = table[regs.sector_accept(row)]
            written = SECTOR_ROWS[row] if row < LINKS else 0xFFFFFFFF
            check.eq(f"SECTOR_ACCEPT[{row}] read back", await env.read(regs.sector_accept(row)),
                     written & reg.read_mask)
        bench.settings.sector_accept = [value & ALL_LINKS for value in SECTOR_ROWS]

        # Send pairs on every sector combination, on different columns and rings
        columns = bench.scanner.columns
        rings = bench.scanner.rings
        combos = [(a, b) for a in range(LINKS) for b in range(a, LINKS)]
        sent = []

        def make(start, stop, first_time):
            placed = Directed(bench)
            t = start + 20000
            for _ in range(6):
                for a, b in combos:
                    column_a, column_b = picks.sample(range(columns), 2)
                    local_a = picks.randrange(rings) * columns + column_a
                    local_b = picks.randrange(rings) * columns + column_b
                    first, second = ((a, local_a), (b, local_b)) if picks.random() < 0.5 else ((b, local_b),
                                                                                              (a, local_a))
                    placed.add(*first, t)
                    placed.add(*second, t + picks.randrange(bench.settings.window + 1))
                    sent.append((a, b))
                    t += 10000
            return placed.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500, done_limit=60000)
        sub, prediction, stage, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        accepted = sum(1 for combo in sent if combo in ACCEPTED_SECTORS)
        check.eq("prompt PAIRS against the accepted combinations", stage[IDX["PROMPT_PAIRS"]], accepted)
        check.eq("prompt REJECTS against the other combinations", stage[IDX["PROMPT_REJECTS"]], len(sent) - accepted)
        check.eq("prompt GROUPS", stage[IDX["PROMPT_GROUPS"]], len(sent))
        check.eq("ring and radial drops", (stage[IDX["RING_DROPS"]], stage[IDX["RADIAL_DROPS"]]), (0, 0))
        env.log.info("%d pairs sent, %d accepted, %d rejected", len(sent), stage[IDX["PROMPT_PAIRS"]],
                     stage[IDX["PROMPT_REJECTS"]])
        check.finish()

    await watchdog(body(), 80000, "test_sector_rows_above_links")


# Two forward steps of the time base inside one frame, each below 2^47 LSB and together past it
FRAME_STEP = (1 << 46) + (1 << 40)
# Time base run while list mode writes the tags of both steps, at up to ten cycles a tag
STEP_MARGIN = 4_000_000_000
# Buffers of 262,144 records, so the two ring slots stay clear of the histograms
TAG_BUFFER_BYTES = 1 << 22
STRETCH_LSB = 2_500_000
QUIET_POLL = 4096


async def quiet_step(env, lsb):
    """Step the time base with every link quiet, and keep the links quiet until list mode has written the time tags
    the step makes due. Return the list-mode writes issued meanwhile."""
    await silence_and_jump(env, lsb)

    # Hold the heartbeats until list mode is quiet, because packets that wait behind the tags fail the time check
    first = env.lmode.writes
    polls = quiet = 0
    while quiet < 2:
        before = env.lmode.writes
        await env.wait_cycles(QUIET_POLL)
        polls += 1
        quiet = quiet + 1 if env.lmode.writes == before else 0
        if polls % 100 == 0:
            env.log.info("cycle %d: %d list-mode writes since the step", env.cycle, env.lmode.writes - first)
    env.log.info("list mode quiet from cycle %d, %d writes since the step", env.cycle - 2 * QUIET_POLL,
                 env.lmode.writes - first)

    resume_heartbeats(env)
    await env.wait_cycles(400)
    return env.lmode.writes - first


async def send_stretch(bench, rng, length):
    """Send point and line traffic from 20,000 LSB ahead of the time base for length LSB; return its events."""
    env = bench.env
    begin = env.timebase.now + 20000
    events, _ = bench.phantom(rng, begin, begin + length, 12e6, 2e6)
    last = env.cycle + int((begin + length - env.timebase.now) / 325.5) + 600
    bench.plan(events, rng, env.cycle + 2, last)
    await env.wait_until(env.links_idle, last - env.cycle + 2000, "end of the stretch")
    env.log.info("%d events sent by cycle %d, time base 0x%012x", len(events), env.cycle,
                 env.timebase.now & sc.TIME_MASK)
    return events


@cocotb.test()
async def test_frame_past_half_range(dut):
    """Frames: a frame can be longer than 2^47 LSB. Inside one frame of 2^47 + 2^41 LSB and 4,000,000,000 LSB more,
    the time base steps forward twice by 2^46 + 2^40 LSB with the links quiet, and point and line traffic runs before,
    between and after the steps. Prompt and delayed pairs of singles more than 2^47 LSB after the start are found as
    the model gives, and the frame, with its 1.14 million time tags, equals the model."""
    env = Env(dut, seed=505)

    async def body():
        bench, check, rng = await bench_up(env, 505, sc.Config(ring_size=2, buffer_length=TAG_BUFFER_BYTES))

        # Arm the frame
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + 2 * FRAME_STEP + STEP_MARGIN
        number = await arm_next(bench, start, stop)
        frame = sc.stream.Frame(start, stop, number)
        tags = (frame.length - 1) // lmode.TAG_PERIOD
        env.log.info("frame %d of 0x%x LSB armed, %d time tags due", number, frame.length, tags)

        # Send a stretch of traffic before, between and after the steps
        events = await send_stretch(bench, rng, STRETCH_LSB)
        for step in range(2):
            writes = await quiet_step(env, FRAME_STEP)
            env.log.info("step %d: %d list-mode writes, time base 0x%x LSB past the start", step + 1, writes,
                         env.timebase.now - start)
            events += await send_stretch(bench, rng, STRETCH_LSB)
        bench.last_events = events

        # Bring the time base to shortly before the stop and close the frame
        remaining = stop - 300_000 - env.timebase.now
        check.true(f"time base only 0x{remaining:x} LSB before the stop after the steps", remaining > 0)
        await jump_quiet(env, max(remaining, 0))
        await finish_frame(bench, frame, 60000)

        # Compare the frame with the model
        sub, prediction, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        late = [single for single in prediction.inside if single.time - start >= 1 << 47]
        prompt = [p for p in prediction.prompt_pairs if p.event_time - start >= 1 << 47]
        delayed = [p for p in prediction.delayed_pairs if p.event_time - start >= 1 << 47]
        written = sum(1 for r in frame_records(bench, frame) if lmode.record_type(r) == lmode.TIME_TAG)
        env.log.info("%d singles, %d prompt and %d delayed pairs 2^47 LSB or more after the start, %d time tags",
                     len(late), len(prompt), len(delayed), written)
        check.true(f"model has only {len(late)} singles late in the frame", len(late) >= 200)
        check.true(f"model has only {len(prompt)} prompt pairs late in the frame", len(prompt) >= 50)
        check.true(f"model has only {len(delayed)} delayed pairs late in the frame", len(delayed) >= 5)
        check.eq("time tags written", written, tags)
        check.finish()

    await watchdog(body(), 8_000_000, "test_frame_past_half_range")
