"""Constrained-random time base steps of bx_top at 4 links"""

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

MODULE = "top_stepsrandom_tests"
HALF_RANGE = 1 << 47
FULL_RANGE = 1 << 48

# Known issues: seed -> the defect that makes it fail. Each seed fails on an assertion, and the results in
# parentheses are those of the same seed run on with every assertion failure only printed.
KNOWN_ISSUES = {
    3301: "PopWithinLaneFloor of bx_merge_tree fires in episode 0, a frame whose merge output is held behind both "
          "stalled memories while the time base steps past 2^48 (MERGED 103 against 105 of the model, PROMPT_PAIRS "
          "51 against 55, link counters and loss totals as if nothing were lost)",
    3307: "FloorNotAheadOfNewest of bx_reorder fires in episode 2, a frame held behind both stalled memories while "
          "the time base steps 0x997360df39ee LSB (frame done never comes, STATUS stays ARMED and OPEN)",
    3314: "FloorNotAheadOfNewest of bx_reorder fires in episode 0, a frame held behind both stalled memories while "
          "the time base steps 0x95eac5267861 LSB (frame done never comes, STATUS stays ARMED and OPEN)",
    3323: "PopWithinLaneFloor of bx_merge_tree and FloorNotAheadOfNewest of bx_reorder fire in episode 3, a frame held "
          "behind both stalled memories while the time base steps past 2^48 (MERGED 138 against 147, PROMPT_PAIRS "
          "181 against 189, DELAYED_PAIRS 69 against 85, and the frame after the steps never reaches frame done)",
}


def seeds():
    import top_stepsrandom_tests as steps_tests

    return steps_tests.SEEDS


def cocotb_name(seed):
    return f"test_steps_seed_{seed}"


@pytest.mark.parametrize("seed", marked(seeds(), KNOWN_ISSUES))
def test_steps(seed):
    name = cocotb_name(seed)
    check(name, *run_one(name, MODULE, "steps", folder=runner.BUILD / BUILD_NAME / f"steps{seed}"))


def test_step_draws():
    """Every drawn step is forward, the steps of each frame or gap add up past 2^47, and past 2^48 in the wrap
    seeds, every seed holds a frame's merge output behind the memories through 2^47 LSB of steps, and every frame
    is one the arm check accepts."""
    import top_parts
    import top_stepsrandom_tests as steps_tests

    assert sorted(top_parts.cocotb_tests(MODULE)) == sorted(cocotb_name(seed) for seed in seeds()), \
        "the cocotb tests differ from the seeds"
    assert set(steps_tests.WRAP_SEEDS) <= set(seeds()), "a wrap seed is not run"
    problems = []
    for seed in seeds():
        plan = steps_tests.draw(seed)
        for line in steps_tests.describe(plan):
            print(f"seed {seed}: {line}")
        largest = 0
        for index, episode in enumerate(plan.episodes):
            what = f"seed {seed} episode {index}"
            if not all(0 < step < HALF_RANGE for step in episode.steps):
                problems.append(f"{what}: a step outside 1 to 2^47 - 1")
            if not all(hold is None or 10 <= hold <= 200 for hold in episode.holds):
                problems.append(f"{what}: a time base hold outside 10 to 200 cycles")
            total = sum(episode.steps)
            if episode.kind == "inside" and total > steps_tests.INSIDE_TOTAL_MAX:
                problems.append(f"{what}: steps of 0x{total:x} LSB inside an open frame")
            if episode.kind == "ahead" and total + (1 << 24) >= FULL_RANGE - (1 << 24):
                problems.append(f"{what}: lead past the arm check's limit")
            if episode.kind != "inside":
                largest = max(largest, total)
        held = [sum(episode.steps[:episode.release_step]) for episode in plan.episodes
                if episode.kind == "stop" and episode.memory]
        if not any(total >= HALF_RANGE for total in held):
            problems.append(f"seed {seed}: no frame is held behind the memories while the time base steps 2^47 LSB "
                            f"or more past its stop (held steps 0x{max(held, default=0):x} LSB)")
        bound = FULL_RANGE if seed in steps_tests.WRAP_SEEDS else HALF_RANGE
        if largest <= bound:
            problems.append(f"seed {seed}: largest total 0x{largest:x} LSB not past 0x{bound:x}")
    assert not problems, "; ".join(problems)
