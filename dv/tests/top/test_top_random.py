"""Constrained-random top-level tests of bx_top at 4 links"""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import runner  # noqa: E402
from top_parts import BUILD_NAME, check, marked, run_one  # noqa: E402

# Seeds fixed before the first run, kept when one fails. From 7 on they draw HORIZON and WATCHDOG_LIMIT over their
# whole ranges and are checked by invariants instead of the model, and the next three also draw the settings of
# list-mode loss, histogram saturation and delay-line drops. The last four add epoch packets at random cuts and are
# compared with the model exactly.
SEEDS = (3, 17, 29, 41, 58, 76, 7, 64, 93, 121, 133, 152, 211, 223, 227, 1404, 1409, 1413, 1425)

# Seeds of each kind that change the block between frames, run in make test. The other seeds of these kinds run in
# make random-long, because all 66 take about 24 minutes of worker time. Seed 311 wraps the prompt histogram at 2^40,
# 322 runs a frame with R above N, 934 loses list-mode records, and 1342 arms its first frame with no link enabled.
CHANGE_SEEDS = {"wide": (311, 322), "dense": (702,), "edge": (934,), "host": (1194,), "idle": (1342,)}

# Known issues: seed -> the defect that makes it fail
KNOWN_ISSUES = {}


def cocotb_name(seed):
    return f"test_random_seed_{seed}"


def run_seed(seed):
    """Run one seed in its own simulator invocation and folder of the shared 4-link build, and return its outcome."""
    return run_one(cocotb_name(seed), "top_random_tests", "random", folder=runner.BUILD / BUILD_NAME / f"seed{seed}")


@pytest.mark.parametrize("seed", marked(SEEDS, KNOWN_ISSUES))
def test_random(seed):
    check_seed(seed)


def kind_seeds(kind):
    import top_random_tests as random_tests

    return getattr(random_tests, f"{kind.upper()}_SEEDS")


def seed_params(seeds):
    return marked(list(seeds), KNOWN_ISSUES)


def check_seed(seed):
    check(cocotb_name(seed), *run_seed(seed))


class TestChanges:
    @pytest.mark.parametrize("seed", seed_params(seed for seeds in CHANGE_SEEDS.values() for seed in seeds))
    def test_random_changes(self, seed):
        check_seed(seed)


def test_draws_inside_ranges():
    """Every drawn setting is one the specification allows, and the list-mode memory stays clear of the rest."""
    import top_random_tests as random_tests
    import scenario

    assert random_tests.LINK_ERROR_SEED in SEEDS, f"link error seed {random_tests.LINK_ERROR_SEED} not drawn"
    missing = (set(random_tests.FULL_RANGE_SEEDS) | set(random_tests.STRESS_SEEDS)) - set(SEEDS)
    assert not missing, f"full-range seeds {sorted(missing)} not run"
    regimes = set(random_tests.REGIME_COUNTERS) - set(random_tests.STRESS_SEEDS.values())
    assert not regimes, f"no seed is drawn for the regimes {sorted(regimes)}"
    for kind, seeds in CHANGE_SEEDS.items():
        drawn = kind_seeds(kind)
        assert seeds and set(seeds) <= set(drawn), f"{kind} seeds {seeds} not among the drawn {drawn}"
    problems = []
    for seed in SEEDS + sum((kind_seeds(kind) for kind in CHANGE_SEEDS), ()) + random_tests.LONG_SEEDS:
        draw = random_tests.draw_settings(seed)
        print(f"seed {seed}: {draw.frames} frames of {draw.frame_cycles} cycles, window {draw.window}, delay "
              f"{draw.delay}, policies {draw.prompt_policy}/{draw.delayed_policy}, horizon {draw.horizon}, "
              f"watchdog {draw.watchdog_limit}, ring {draw.ring_size}, idle {draw.idle_timeout}")
        ranges = [("HORIZON", draw.horizon, 1, (1 << 20) - 1), ("WATCHDOG_LIMIT", draw.watchdog_limit, 1, 500000),
                  ("TRANSAXIAL_COUNT", draw.transaxial_count, 2, 4096),
                  ("RADIAL_BINS", draw.radial_bins, 1, draw.transaxial_count - 1),
                  ("TOF_BINS", draw.tof_bins, 1, random_tests.TOF_BINS_MAX), ("RING_SIZE", draw.ring_size, 2, 4096)]
        for index in range(draw.frames):
            ranges += [("PROMPT_WINDOW", draw.window[index], 62, 1000), ("DELAY", draw.delay[index], 2500, 125000),
                       ("POLICY.PROMPT", draw.prompt_policy[index], 0, 2),
                       ("POLICY.DELAYED", draw.delayed_policy[index], 0, 2),
                       ("TOF_WIDTH", draw.tof_width[index], 1, 1023),
                       ("IDLE_TIMEOUT", draw.idle_timeout[index], 0, (1 << 24) - 1)]
        ranges += [("MODULE_BASE", base, 0, 4095) for base in draw.module_base]
        ranges += [("burst singles", count, random_tests.DELAY_DEPTH + 1, 2 * random_tests.DELAY_DEPTH)
                   for count, _ in draw.burst]
        for name, value, low, high in ranges:
            if not low <= value <= high:
                problems.append(f"seed {seed}: {name} {value} outside {low} to {high}")
        problems += wide_problems(draw)
        if draw.transaxial_count % 2 or not draw.radial_bins % 2:
            problems.append(f"seed {seed}: TRANSAXIAL_COUNT {draw.transaxial_count} odd or RADIAL_BINS even")
        if draw.ring_size & (draw.ring_size - 1):
            problems.append(f"seed {seed}: RING_SIZE {draw.ring_size} not a power of two")
        if any(length % 32 or length >= 1 << 24 for length in draw.buffer_lengths):
            problems.append(f"seed {seed}: a buffer length is not a multiple of 32 below 2^24")
        if draw.ring_base % 32 or draw.producer_address % 4:
            problems.append(f"seed {seed}: ring base or producer address misaligned")
        buffers_end = random_tests.BUFFER_REGION + sum(max(length, 32) for length in draw.buffer_lengths)
        if draw.producer_address + 4 > random_tests.BUFFER_REGION or buffers_end > scenario.HIST_BASE_PROMPT:
            problems.append(f"seed {seed}: list-mode memory overlaps the buffers or the histograms")
        for tables in [draw.calib] + ([draw.swap_calib] if draw.swap_calib else []):
            for entries in tables:
                for entry in entries.values():
                    if entry.pack() >> 54 or calib_fields(entry) != calib_fields(type(entry).unpack(entry.pack())):
                        problems.append(f"seed {seed}: calibration entry {entry} does not fit its fields")
    assert not problems, "; ".join(problems[:10])


def test_full_range_keeps_other_draws(monkeypatch):
    """A full-range seed draws every setting but HORIZON and WATCHDOG_LIMIT as it would without the wide ranges."""
    from dataclasses import asdict

    import top_random_tests as random_tests

    wide = {seed: asdict(random_tests.draw_settings(seed)) for seed in random_tests.FULL_RANGE_SEEDS}
    monkeypatch.setattr(random_tests, "FULL_RANGE_SEEDS", ())
    for seed, settings in wide.items():
        narrow = asdict(random_tests.draw_settings(seed))
        changed = sorted(name for name in settings if settings[name] != narrow[name])
        print(f"seed {seed}: {', '.join(changed)} changed by the full ranges")
        assert set(changed) <= {"horizon", "watchdog_limit", "full_range", "notes"}, f"seed {seed}: {changed}"


def test_stress_keeps_other_draws(monkeypatch):
    """A stress seed draws every setting but the limits and those of its regime as it would without them."""
    from dataclasses import asdict

    import top_random_tests as random_tests

    stress = {seed: asdict(random_tests.draw_settings(seed)) for seed in random_tests.STRESS_SEEDS}
    monkeypatch.setattr(random_tests, "STRESS_SEEDS", {})
    for seed, settings in stress.items():
        regime = settings["regime"]
        narrow = asdict(random_tests.draw_settings(seed))
        changed = sorted(name for name in settings if settings[name] != narrow[name])
        print(f"seed {seed}: {', '.join(changed)} changed by the {regime} regime")
        allowed = {"horizon", "watchdog_limit", "full_range", "notes", "regime"} | random_tests.REGIME_FIELDS[regime]
        assert set(changed) <= allowed, f"seed {seed}: {sorted(set(changed) - allowed)} changed"


def test_epoch_keeps_other_draws(monkeypatch):
    """An epoch seed draws every setting but the time base as it would without epoch packets, and no other seed
    draws them."""
    from dataclasses import asdict

    import top_random_tests as random_tests

    assert set(random_tests.EPOCH_SEEDS) <= set(SEEDS), "an epoch seed is not run"
    others = SEEDS + sum((kind_seeds(kind) for kind in CHANGE_SEEDS), ()) + random_tests.LONG_SEEDS
    drawn = [seed for seed in others
             if seed not in random_tests.EPOCH_SEEDS and random_tests.draw_settings(seed).epochs]
    assert not drawn, f"seeds {drawn} draw epoch packets"
    epochs = {seed: asdict(random_tests.draw_settings(seed)) for seed in random_tests.EPOCH_SEEDS}
    monkeypatch.setattr(random_tests, "EPOCH_SEEDS", ())
    allowed = {"timebase", "epochs", "epoch_place", "epoch_rate", "jump_frame", "jump_offset", "epoch_boundary",
               "boundary_lead"}
    for seed, settings in epochs.items():
        plain = asdict(random_tests.draw_settings(seed))
        changed = sorted(name for name in settings if settings[name] != plain[name])
        print(f"seed {seed}: {settings['epoch_place']}, {', '.join(changed)} changed by the epoch packets")
        assert set(changed) <= allowed, f"seed {seed}: {sorted(set(changed) - allowed)} changed"
    places = {settings["epoch_place"] for settings in epochs.values()}
    missing = set(random_tests.EPOCH_PLACES) - places
    assert not missing, f"no epoch seed is placed {sorted(missing)}"


def test_invariant_rules():
    """The settled-pair and delay-line rules of the full-range checks on streams worked out by hand."""
    import invariants
    from model import coinc, pipeline, stream

    # Expect a take-all pair across a single of unknown fate, and nothing under discard or a shallow window
    first, unknown, second = (stream.Single(t, link, link << 13, 400, 0) for t, link in ((0, 0), (30, 2), (50, 1)))
    cases = ((coinc.TAKE_ALL, 32, 1), (coinc.DISCARD, 32, 0), (coinc.HIGHEST, 32, 0), (coinc.TAKE_ALL, 2, 0))
    for policy, depth, count in cases:
        settings = pipeline.Settings(window=100, delay=2500, prompt_policy=policy, window_depth=depth)
        pairs = invariants.settled_pairs([first, second], [first, unknown, second], settings, set())
        print(f"policy {policy}, window depth {depth}: {len(pairs)} settled pairs")
        assert [(p.first.time, p.second.time) for p in pairs] == [(0, 50)] * count, pairs

    # Drop two of six copies that all wait at once in a line of four, and none when they are spread out
    settings = pipeline.Settings(window=10, delay=1000, delay_depth=4)
    crowded = [stream.Single(t, 0, 0, 400, t) for t in range(6)]
    spread = [stream.Single(t * 100_000, 0, 0, 400, t) for t in range(6)]
    for singles, drops in ((crowded, 2), (spread, 0)):
        fewest, most, _ = invariants.delay_line_bounds(singles, singles, settings)
        print(f"{len(singles)} singles over {singles[-1].time} LSB: {fewest} to {most} drops")
        assert (fewest, most) == (drops, drops)


def wide_problems(draw):
    """Settings of a wide seed outside their ranges, or memory regions that overlap."""
    import top_random_tests as random_tests
    import scenario

    if not draw.wide:
        return []
    problems = []
    held, held_radial = draw.transaxial_count, draw.radial_bins
    ring_held = dict(base=draw.ring_base, size=draw.ring_size, producer=draw.producer_address,
                     buffer_base=random_tests.BUFFER_REGION, lengths=draw.buffer_lengths)
    for index, plan in enumerate(draw.geometry_plan):
        count, radial = plan["transaxial_count"], plan["radial_bins"]
        # RADIAL_BINS is written only when it changes, and checked against the larger of the two counts
        written = radial != held_radial
        if count % 2 or not 2 <= count <= 4096 or not radial % 2 or written and not 1 <= radial < max(held, count):
            problems.append(f"seed {draw.seed} frame {index}: N {count} or R {radial} outside its range")
        held_radial = radial
        if not 1 <= plan["tof_bins"] <= random_tests.TOF_BINS_MAX:
            problems.append(f"seed {draw.seed} frame {index}: TOF_BINS {plan['tof_bins']}")
        held = count
        size = random_tests.histogram_bytes(plan, draw.planes)
        dump = 4 * random_tests.stats.dump_beats(random_tests.LINKS, random_tests.CRYSTALS_PER_LINK) * 8
        ring = ring_held = draw.ring_plan[index] or ring_held
        frame_regions = [(base, size) for base in draw.hist_bases[index]] + [(draw.stats_bases[index], dump)]
        frame_regions += [(ring["base"], 16 * ring["size"]), (ring["producer"], 4),
                          (ring["buffer_base"], sum(max(length, 32) for length in ring["lengths"]))]
        for base, _ in frame_regions:
            if base % 4 or base >> 40:
                problems.append(f"seed {draw.seed} frame {index}: address 0x{base:x} misaligned or past 2^40")
        for i, (base, length) in enumerate(frame_regions):
            for other, other_length in frame_regions[i + 1:]:
                if (other - base) % (1 << 40) < length or (base - other) % (1 << 40) < other_length:
                    problems.append(f"seed {draw.seed} frame {index}: regions at 0x{base:x} and 0x{other:x} overlap")
        for address, value, length in draw.bad_writes[index]:
            if length == 4 and address == scenario.regs.RADIAL_BINS and value % 2 and value < count:
                problems.append(f"seed {draw.seed} frame {index}: RADIAL_BINS {value} would be accepted")
        if bin(draw.link_enable[index]).count("1") < 2 and draw.seed not in random_tests.IDLE_SEEDS:
            problems.append(f"seed {draw.seed} frame {index}: fewer than two links enabled")
        if len(draw.frame_gates[index]) > random_tests.GATE_EDGES_MAX:
            problems.append(f"seed {draw.seed} frame {index}: {len(draw.frame_gates[index])} gate edges")
        if draw.lead_cycles[index] < random_tests.LEAD_CYCLES_MIN:
            problems.append(f"seed {draw.seed} frame {index}: lead of {draw.lead_cycles[index]} cycles")
    return problems


def calib_fields(entry):
    return (entry.time_offset, entry.energy_gain, entry.energy_offset, entry.window_low, entry.window_high)
