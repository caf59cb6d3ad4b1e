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

# Known issues: seed -> the defect that makes it fail, with the counts seen against the model
KNOWN_ISSUES = {
    3301: "in episode 3 the lanes hold their input at the lag of 3 * 2^46 LSB (Reorder), and the 22 heartbeats of "
          "each link that wait behind the hold do not fill its receive buffer, so tready never falls and the model, "
          "which sees a hold only as a stretch of tready low, passes them (TIME_ERRORS 22 on every link against 0, "
          "AFTER_STOP 3 against 4, link 3 RELEASED 229 against 230)",
    3356: "in episodes 1 and 2 every lane holds its input behind the histogram hold, and 33 to 45 singles and 8 to 11 "
          "heartbeats a link fail the time check. The model marks singles of these frames as timing dependent, so "
          "they are checked by the timing-free rules, whose traffic replay judges every word at its own handshake "
          "and allows no time error",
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
    is one the arm check accepts. Each loaded seed has a loaded episode, whose link takes singles near 2e-3 per LSB
    through a frame of 900 to 1,200 cycles while the histogram memory is held from the arm through its last step,
    and whose steps of 1 to 2^46 LSB with heartbeats only between them add up past 2^48."""
    import top_parts
    import top_stepsrandom_tests as steps_tests

    assert sorted(top_parts.cocotb_tests(MODULE)) == sorted(cocotb_name(seed) for seed in seeds()), \
        "the cocotb tests differ from the seeds"
    assert set(steps_tests.WRAP_SEEDS) <= set(seeds()), "a wrap seed is not run"
    assert set(steps_tests.LOADED_SEEDS) <= set(seeds()), "a loaded seed is not run"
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
            if episode.kind == "loaded":
                low, high = steps_tests.LOADED_RATES
                if max(episode.steps) > steps_tests.LOADED_STEP_MAX or total <= FULL_RANGE:
                    problems.append(f"{what}: loaded steps up to 0x{max(episode.steps):x} LSB adding up to "
                                    f"0x{total:x}")
                if not low <= episode.loaded_rate <= high or episode.loaded_link not in range(steps_tests.LINKS):
                    problems.append(f"{what}: link {episode.loaded_link} loaded with {episode.loaded_rate} per LSB")
                if (episode.memory, episode.hold_from_arm, episode.release_step) != ("hist", True,
                                                                                   len(episode.steps)):
                    problems.append(f"{what}: the histogram memory is not held from the arm through every step")
                if episode.run_single_rate:
                    problems.append(f"{what}: singles between the steps")
                if not steps_tests.LOADED_FRAME_CYCLES[0] <= episode.frame_cycles <= steps_tests.LOADED_FRAME_CYCLES[1]:
                    problems.append(f"{what}: a loaded frame of {episode.frame_cycles} cycles")
        loaded = [episode for episode in plan.episodes if episode.kind == "loaded"]
        if (seed in steps_tests.LOADED_SEEDS) != bool(loaded):
            problems.append(f"seed {seed}: {len(loaded)} loaded episodes")
        held = [sum(episode.steps[:episode.release_step]) for episode in plan.episodes
                if episode.kind in ("stop", "loaded") and episode.memory]
        if not any(total >= HALF_RANGE for total in held):
            problems.append(f"seed {seed}: no frame is held behind the memories while the time base steps 2^47 LSB "
                            f"or more past its stop (held steps 0x{max(held, default=0):x} LSB)")
        bound = FULL_RANGE if seed in steps_tests.WRAP_SEEDS else HALF_RANGE
        if largest <= bound:
            problems.append(f"seed {seed}: largest total 0x{largest:x} LSB not past 0x{bound:x}")
    assert not problems, "; ".join(problems)
