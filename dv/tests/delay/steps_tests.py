"""Delayed engine floor steps"""

import importlib.util
import random
from pathlib import Path

import cocotb

from delay_bench import STIMULUS, Bench, frame_item, make_single, marker_item, single_item
from delay_model import (HALF_RANGE, ITEM_CLOSE, ITEM_OPEN, MAX_LINKS, POLICY_DISCARD, POLICY_HIGHEST,
                         POLICY_TAKE_ALL, TIME_MASK, Single)

# The delayed engine sends its output floor as it catches up after a held output, each marker placed by its serial
# distance from the one before
CATCH_UP_STEP = HALF_RANGE

# Load the prompt engine's step stimulus and checks under their own name, because both modules are steps_tests
_spec = importlib.util.spec_from_file_location(
    "coinc_steps", Path(__file__).resolve().parents[1] / "coinc" / "steps_tests.py")
coinc_steps = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(coinc_steps)


def random_table(rng):
    return [sum(1 << b for b in range(MAX_LINKS) if rng.random() < 0.8) for _ in range(MAX_LINKS)]


def original_of(copy, delay):
    return Single((copy.time - delay) & TIME_MASK, copy.link, copy.crystal, copy.energy)


async def floor_steps(dut, seed, policy, frames=2, overflow=0.0, energies=None, table=False):
    """Run frames of bursts and step blocks with the output held through each block, and compare with the model."""
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    window = rng.choice([62, 300, 500, 1000])
    delay = rng.randint(2, 12) * window + rng.randrange(window)
    bench.configure(window=window, delay=delay, policy=policy, table=random_table(rng) if table else None)
    dut._log.info("seed %d: window %d, delay %d, policy %d, depth %d", seed, window, delay, policy, bench.depth)
    items = []
    bodies = []
    start = rng.getrandbits(48)
    largest = 0
    for number in range(frames):
        # Keep each frame's copies below the line depth, so no copy is dropped however long the output is held
        body, close, blocks, time = coinc_steps.stepped_frame(
            STIMULUS, rng, start, bench.depth, window, delay + window + 1, overflow=overflow, energies=energies,
            largest=8)
        largest = max(largest, await coinc_steps.send_stepped(bench, rng, body, close, blocks, number))
        items += body + [close]
        bodies.append(body)
        start = (time + rng.randint(1000, 1 << 30)) & TIME_MASK
    assert largest >= HALF_RANGE, f"weak stimulus: the output was held through at most {largest:#x} LSB"

    # Compare pairs and counters, then every marker with the floors plus the delay on the frame's line
    def opener(singles, output):
        return singles.get(original_of(output["first"], delay))

    expected, _ = bench.expected(items)
    coinc_steps.log_pairs(bench, sum(1 for event in expected if event[0] == "pair"))
    restart = coinc_steps.check_markers(bench.outputs, bodies, opener, offset=delay, strict=False,
                                           step_limit=CATCH_UP_STEP)
    counts = bench.check(items, restart=restart)
    coinc_steps.check_markers(bench.outputs, bodies, opener, offset=delay, step_limit=CATCH_UP_STEP)
    assert counts["DELAY_LINE_DROPS"] == 0, f"copies dropped: {counts}"
    dut._log.info("counters %s", counts)
    return counts


@cocotb.test()
async def test_steps_take_all(dut):
    """Floor steps adding up past 2^48 LSB under take-all, the output held through every step block."""
    counts = await floor_steps(dut, 401, POLICY_TAKE_ALL)
    assert counts["PAIRS"] > 20 and counts["MULTIPLES"] > 2, f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_discard(dut):
    """Floor steps under discard."""
    counts = await floor_steps(dut, 411, POLICY_DISCARD)
    assert counts["MULTIPLES"] > 2 and counts["GROUPS"] > counts["MULTIPLES"], f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_highest(dut):
    """Floor steps under highest, with few energy values so that sums tie."""
    counts = await floor_steps(dut, 421, POLICY_HIGHEST, energies=[100, 200, 300])
    assert counts["MULTIPLES"] > 2, f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_overflow(dut):
    """Floor steps under take-all with random acceptance and bursts past the depth."""
    counts = await floor_steps(dut, 431, POLICY_TAKE_ALL, overflow=0.25, table=True)
    assert counts["OVERFLOWS"] > 0 and counts["REJECTS"] > 0, f"weak stimulus: {counts}"


# Distances above 2^47 - W of the single steps just below half the range
def step_distances(window):
    return sorted({0, 1, window // 4, window // 2, 3 * window // 4, window - 1})


def half_step_frame(rng, start, window, delay, step, kind):
    """One frame whose input floor makes one step of step LSB while copies have their windows open.

    Copies lie from just behind the floor to just ahead of it, with partners up to the floor, and singles follow
    the step within 2W of it, some with partners of their own. kind names the item that makes the step, a marker or
    a single. Return the frame's items up to its last marker, the close item, the (first, last) index of the
    items from the step to the last single near it, and counts of what the step meets: copies whose window is open
    at the step, those the new floor lies 2^47 LSB or more past, and later singles that lie 2^47 to 2^47 + W LSB
    past an open copy.
    """
    items = [frame_item(ITEM_OPEN, start)]
    floor = start + delay + 2 * window + 100

    # Place copies around the floor, the window edges on it included
    copies = {floor - window - 1, floor - window, floor - window + 1, floor - 1, floor, floor + 1}
    copies |= {floor - rng.randint(0, window) for _ in range(6)}
    openers = [make_single(rng, copy - delay) for copy in sorted(copies)]
    partners = sorted(floor - rng.randint(1, window) for _ in range(7)) + [floor]
    items += [single_item(single) for single in openers]
    items += [single_item(make_single(rng, time)) for time in partners]

    # Step the floor, then send singles just past the step
    first = len(items)
    after = floor + step
    if kind == "marker":
        items.append(marker_item(after))
    near = sorted({0} | {rng.randint(0, 2 * window) for _ in range(9)})
    singles = [make_single(rng, after + offset) for offset in near]
    items += [single_item(single) for single in singles]
    last = len(items) - 1

    # Give some of them delayed partners, then pass every window
    later = sorted(single.time + delay + rng.randint(0, window) for single in singles if rng.random() < 0.5)
    items += [single_item(make_single(rng, time)) for time in later]
    end = (later[-1] if later else singles[-1].time) + delay + window + 1
    items.append(marker_item(end))

    # Count what the step meets, on times not yet wrapped
    open_copies = [copy for copy in copies if copy + window >= floor]
    reach = {
        "open": len(open_copies),
        "far": sum(1 for copy in open_copies if after - copy >= HALF_RANGE),
        "aliased": sum(1 for copy in open_copies for offset in near
                       if 0 <= after + offset - copy - HALF_RANGE <= window),
    }
    return items, frame_item(ITEM_CLOSE, end + 100), (first, last), reach


async def half_step_cases(dut, seed, window):
    """Run one frame for every delay, step and step kind, with the output held across the step in every other one
    and the three policies in turn, and compare each with the model. Collect the cases that differ and fail on them
    at the end."""
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    failed = []
    cases = [(delay, HALF_RANGE - window + distance, kind)
             for delay in (2_500, 125_000) for distance in step_distances(window) for kind in ("marker", "single")]
    dut._log.info("window %d, depth %d, %d cases", window, bench.depth, len(cases))
    totals = dict.fromkeys(("before", "after", "open", "far", "aliased"), 0)
    for number, (delay, step, kind) in enumerate(cases):
        held = number % 2 == 1
        policy = (POLICY_TAKE_ALL, POLICY_HIGHEST, POLICY_DISCARD)[number % 3]
        what = (f"case {number}: W {window}, DELAY {delay}, policy {policy}, step 2^47 - {HALF_RANGE - step} by a "
                f"{kind}{', output held' if held else ''}")
        await bench.reset()
        bench.configure(window=window, delay=delay, policy=policy)
        bench.outputs = []
        start = rng.getrandbits(48)
        body, close, block, reach = half_step_frame(rng, start, window, delay, step, kind)
        for name, count in reach.items():
            totals[name] += count
        dut._log.info("%s: %d copies open at the step, %d of them 2^47 LSB or more behind the new floor, %d later "
                      "singles 2^47 to 2^47 + W LSB past one", what, reach["open"], reach["far"], reach["aliased"])
        try:
            if held:
                await coinc_steps.send_stepped(bench, rng, body, close, [block], number)
            else:
                await bench.run(body + [close], ready_prob=0.8)

            # Compare pairs, counters and markers, as the random step tests do
            def opener(singles, output):
                return singles.get(original_of(output["first"], delay))

            items = body + [close]
            restart = coinc_steps.check_markers(bench.outputs, [body], opener, offset=delay, strict=False,
                                                step_limit=CATCH_UP_STEP)
            counts = bench.check(items, restart=restart)
            coinc_steps.check_markers(bench.outputs, [body], opener, offset=delay, step_limit=CATCH_UP_STEP)
        except AssertionError as error:
            dut._log.error("%s: FAILED, %s", what, error)
            failed.append(f"{what}: {error}")
            continue

        # Count the pairs on each side of the step
        expected, _ = bench.expected(items)
        early = {item.single for item in body[1:block[0]]}
        for event in expected:
            if event[0] == "pair":
                totals["before" if original_of(event[1], delay) in early else "after"] += 1
        dut._log.info("%s: passed, counters %s", what, counts)
    assert not failed, f"{len(failed)} of {len(cases)} cases differ from the model: " + "; ".join(failed)
    assert totals["before"] > 20 and totals["after"] > 20, f"weak stimulus: {totals}"
    assert min(totals["open"], totals["far"], totals["aliased"]) > 20, f"weak stimulus: {totals}"
    dut._log.info("%d cases equal the model: %s", len(cases), totals)


@cocotb.test()
async def test_half_step_narrow_window(dut):
    """Single steps of the input floor from 2^47 - W to 2^47 - 1 LSB at W = 62 while copies have their windows
    open, with singles just before and after the step."""
    await half_step_cases(dut, 441, 62)


@cocotb.test()
async def test_half_step_wide_window(dut):
    """As above at W = 1000."""
    await half_step_cases(dut, 451, 1000)
