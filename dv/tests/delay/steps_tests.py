"""Delayed engine floor steps"""

import importlib.util
import random
from pathlib import Path

import cocotb

from delay_bench import STIMULUS, Bench
from delay_model import HALF_RANGE, MAX_LINKS, POLICY_DISCARD, POLICY_HIGHEST, POLICY_TAKE_ALL, TIME_MASK, Single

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
        copy = output["first"]
        return singles.get(Single((copy.time - delay) & TIME_MASK, copy.link, copy.crystal, copy.energy))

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
