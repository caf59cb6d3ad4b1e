"""Time base step tests of bx_top at 4 links"""

import numpy as np

import cocotb

import scenario as sc
from env import Env, watchdog
from model import regs, stats, stimulus, stream
from model import link as lk
from model.calib import CalibEntry
from model.checks import stamped_for_swap
from model.timebase import TIME_MASK
from top_support import (CLOCK_LSB, IDX, arm_frame, every_link_inside, finish_frame, full_check, moves,
                         point_and_line, wait_for_cycle)

LINKS = 4
ALL_LINKS = (1 << LINKS) - 1

# Forward steps of the time base in one cycle
STEP_2_46 = 1 << 46
STEP_2_47_LESS_2_21 = (1 << 47) - (1 << 21)
STEP_2_47_LESS_500 = (1 << 47) - 500
STEP_2_47_PLUS_2_40 = (1 << 47) + (1 << 40)

# Packet cut of stimulus.ModuleModel, in cycles
CUT_CYCLES = 48

# Take the step this many cycles after a module cut. The words of that cut are judged by then, and every lane has
# stalled and given its reorder buffer a synthetic heartbeat before the words of the next cut arrive.
STEP_PHASE = 24
SETTLE_CYCLES = 14
STALL_READ_DELAY = 6

AFTER_CYCLES = 700
SINGLES_RATE = 6e6
MIN_SINGLES_AFTER = 2
DONE_LIMIT = 8000 + 2 * stats.dump_beats(LINKS, stimulus.Scanner.crystals_per_link)


def module_clock(env, step_cycle, step):
    """Time base of a cycle as the modules see it, with the step taken in step_cycle."""
    def time_of(cycle):
        return env.timebase_of_cycle(cycle) + (step if cycle >= step_cycle else 0)
    return time_of


def plan_around_step(bench, rng, make, first, cycles_before, step):
    """Plan module traffic from first through a step of the time base; return the step cycle and the last cycle.

    make(begin, end) gives the events stamped from begin to end. The modules' clocks follow the step, and no event
    is delivered across it.
    """
    env = bench.env
    step_cycle = first + CUT_CYCLES * -(-cycles_before // CUT_CYCLES) + STEP_PHASE
    last = step_cycle + AFTER_CYCLES
    clock = module_clock(env, step_cycle, step)

    # Stamp the events before the last cut ahead of the step, and after the step
    events = make(clock(first), clock(step_cycle - STEP_PHASE) - stimulus.DISORDER)
    events += make(clock(step_cycle), clock(last) - stimulus.DISORDER)

    module = stimulus.ModuleModel(bench.scanner, rng, cut_cycles=CUT_CYCLES)
    module.sequence = env.sequence
    env.queue_plan(module.plan(events, clock, first, last))
    env.log.info("traffic of %d events planned for cycles %d to %d, step in cycle %d", len(events), first, last,
                 step_cycle)
    return step_cycle, last


def sending(env, link, step_cycle):
    lane = env.lanes[link]
    return lane.valid or (lane.ptr < len(lane.words) and lane.earliest[lane.ptr] < step_cycle)


async def watchdog_counts(env):
    return [await env.read(regs.link_counter(link, lk.WATCHDOG)) for link in range(env.links)]


async def take_step(env, check, step_cycle, step, what):
    """Step the time base forward in step_cycle and check that every lane stalls; return WATCHDOG before the step
    and the time base after it."""
    before = await watchdog_counts(env)
    assert env.cycle < step_cycle - SETTLE_CYCLES, f"{what}: the step in cycle {step_cycle} came too soon"

    # Check that no word is on its way, because its time check would take the stepped time base
    await wait_for_cycle(env, step_cycle - SETTLE_CYCLES)
    busy = [link for link in range(env.links) if sending(env, link, step_cycle)]
    assert not busy, f"{what}: links {busy} still send {SETTLE_CYCLES} cycles before the step"

    await wait_for_cycle(env, step_cycle)
    env.jump_timebase(step)
    env.log.info("%s: time base stepped by 0x%x LSB in cycle %d to 0x%012x", what, step, env.cycle,
                 env.timebase.now & TIME_MASK)
    stepped = env.timebase.now

    # Read LINK_STALLED before the modules' first words after the step arrive
    await env.wait_cycles(STALL_READ_DELAY)
    stalled = await env.read(regs.LINK_STALLED)
    env.log.info("%s: LINK_STALLED 0x%x in cycle %d", what, stalled, env.cycle)
    check.eq(f"{what}: LINK_STALLED just after the step", stalled, ALL_LINKS)
    return before, stepped


async def check_recovery(bench, check, stepped, what):
    """Check one stall per lane across the step, no stall left, singles taken after it, and the link counters
    against the model."""
    env = bench.env
    before, stepped_time = stepped
    after = await watchdog_counts(env)
    check.eq(f"{what}: WATCHDOG moves across the step", moves(after, before), [1] * env.links)
    check.eq(f"{what}: LINK_STALLED after the step", await env.read(regs.LINK_STALLED), 0)

    _, links = await bench.read_counters()
    prediction = bench.predict(stream.Frame(0, 1, 0))
    taken = [sum(1 for single in prediction.lanes[link] if single.raw_time >= stepped_time - stimulus.DISORDER)
             for link in range(env.links)]
    check.true(f"{what}: the model takes too few singles after the step on some link ({taken})",
               min(taken) >= MIN_SINGLES_AFTER)
    for link in range(env.links):
        for name in sc.LINK_CHECKED:
            index = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"{what}: link {link} {name}", links[link][index], prediction.link_counters[link][index])
    env.log.info("%s: TIME_ERRORS %s, LATE_SINGLES %s, WATCHDOG moves %s", what,
                 [links[link][lk.TIME_ERRORS] for link in range(env.links)],
                 [links[link][lk.LATE_SINGLES] for link in range(env.links)], moves(after, before))
    env.log.info("%s: singles taken after the step by the model %s", what, taken)


async def note_stuck(bench, check, error, what):
    """Note a frame that did not finish, with the link state, and end the test with every mismatch."""
    check.true(f"{what}: {error}", False)
    env = bench.env
    _, links = await bench.read_counters()
    env.log.error("%s: TIME_ERRORS %s, LATE_SINGLES %s, LINK_STALLED 0x%x", what,
                  [links[link][lk.TIME_ERRORS] for link in range(env.links)],
                  [links[link][lk.LATE_SINGLES] for link in range(env.links)], await env.read(regs.LINK_STALLED))
    check.finish()


async def finish_or_note(bench, check, frame, limit, what):
    try:
        await finish_frame(bench, frame, limit)
    except AssertionError as error:
        await note_stuck(bench, check, error, what)


def add_frame_check(check, sub, what):
    check.errors += [f"{what}: {e}" for e in sub.errors]


def toggle_gates(env, first, step_cycle, last, spacing=97):
    """Toggle the gate inputs from first to last, and in the cycles around the step."""
    cycles = list(range(first + 100, step_cycle - 40, spacing)) + [step_cycle - 1, step_cycle, step_cycle + 1]
    cycles += list(range(step_cycle + 60, last, spacing))
    for n, cycle in enumerate(cycles):
        env.plan_gate(cycle, (5 * n + 3) & 0xF)
    return len(cycles)


async def between_frames(bench, check, rng, step):
    env = bench.env
    what = "between frames"

    def make(begin, end):
        return stimulus.singles(rng, bench.scanner, SINGLES_RATE, begin, end)

    step_cycle, _ = plan_around_step(bench, rng, make, env.cycle + 2, 600, step)
    stepped = await take_step(env, check, step_cycle, step, what)
    await env.wait_until(env.links_idle, 4000, "end of link traffic")
    await env.wait_cycles(300)
    await check_recovery(bench, check, stepped, what)


async def stepped_frame(bench, check, rng, step, what, lead_cycles, frame_cycles, cycles_before, swap=False,
                        gates=False):
    """Arm a frame, step the time base while it is armed with singles and pairs flowing, and check the frame."""
    env = bench.env
    bench.zero_histograms()
    bench.released_at_arm = await bench.released()
    start = env.timebase_of_cycle(env.cycle + lead_cycles)
    stop = start + int(frame_cycles * CLOCK_LSB)
    frame = await arm_frame(bench, start, stop, swap=swap)

    def make(begin, end):
        events, _ = bench.phantom(rng, begin, end)
        return stamped_for_swap(bench, events, start) if swap else events

    first = env.cycle + 2
    step_cycle, last = plan_around_step(bench, rng, make, first, cycles_before, step)
    if gates:
        edges = toggle_gates(env, first, step_cycle, last)
        env.log.info("%s: %d gate edges planned", what, edges)
    stepped = await take_step(env, check, step_cycle, step, what)
    await finish_or_note(bench, check, frame, DONE_LIMIT + last - env.cycle, what)
    await check_recovery(bench, check, stepped, what)

    sub, prediction, stage, _ = await full_check(bench, frame)
    add_frame_check(check, sub, what)
    env.log.info("%s: %d singles merged, %d prompt pairs, %d delayed pairs, model %d singles inside", what,
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]],
                 len(prediction.inside))
    return frame, prediction


async def recovery_frame(bench, check, rng, gates=False):
    """Run a frame on every link after the step and check it against the model."""
    env = bench.env
    what = "frame after the step"
    bench.zero_histograms()
    if gates:
        for n in range(4):
            env.plan_gate(env.cycle + 1200 + 300 * n, (7 * n + 5) & 0xF)
    try:
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=2000,
                                      done_limit=DONE_LIMIT)
    except AssertionError as error:
        await note_stuck(bench, check, error, what)
    sub, prediction, stage, _ = await full_check(bench, frame)
    add_frame_check(check, sub, what)
    every_link_inside(check, what, prediction, env.links)
    env.log.info("%s: %d singles merged, %d prompt pairs, %d mismatches in all", what, stage[IDX["MERGED"]],
                 stage[IDX["PROMPT_PAIRS"]], len(check.errors))


def new_bank(bench):
    """Shadow tables with their own time offsets, gains and windows."""
    tables = []
    for entries in bench.calib:
        tables.append({local: CalibEntry(time_offset=-entry.time_offset, energy_gain=entry.energy_gain + 60,
                                         energy_offset=entry.energy_offset + 7, window_low=310, window_high=720)
                       for local, entry in entries.items()})
    return tables


async def step_test(dut, seed, step, state):
    env = Env(dut, seed=seed)
    rng = np.random.default_rng(seed)
    bench = sc.Bench(env)
    await bench.bring_up()
    check = sc.Checker(env.log)
    env.log.info("step of 0x%x LSB %s", step, state)

    if state == "between frames":
        await between_frames(bench, check, rng, step)
    elif state == "in a frame":
        await stepped_frame(bench, check, rng, step, state, lead_cycles=900, frame_cycles=2400,
                            cycles_before=2000)
    elif state == "with a swap pending":
        tables = new_bank(bench)
        await bench.load_shadow(tables)
        bench.shadow = tables
        frame, prediction = await stepped_frame(bench, check, rng, step, state, lead_cycles=700,
                                                frame_cycles=1500, cycles_before=350, swap=True)
        check.true(f"{state}: the model has no single of the stepped frame inside it", not prediction.inside)
        status = await env.read(regs.INT_STATUS)
        check.true(f"{state}: SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        check.eq(f"{state}: SWAP_PENDING after frame done", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        bench.swap_done()
        env.log.info("%s: frame 0x%x done, swap complete", state, frame.number)
    else:
        await stepped_frame(bench, check, rng, step, state, lead_cycles=900, frame_cycles=2400,
                            cycles_before=2000, gates=True)

    await recovery_frame(bench, check, rng, gates=state == "with the gates toggling")
    check.finish()


STEP_TEST_CYCLES = 80000


@cocotb.test()
async def test_step_2_46_between_frames(dut):
    """The time base steps forward by 2^46 LSB between frames while singles flow on every link."""
    await watchdog(step_test(dut, 301, STEP_2_46, "between frames"), STEP_TEST_CYCLES,
                   "test_step_2_46_between_frames")


@cocotb.test()
async def test_step_2_46_in_frame(dut):
    """The time base steps forward by 2^46 LSB in the middle of an open frame with singles, pairs and list mode
    flowing, which closes the frame."""
    await watchdog(step_test(dut, 303, STEP_2_46, "in a frame"), STEP_TEST_CYCLES, "test_step_2_46_in_frame")


@cocotb.test()
async def test_step_2_46_swap_pending(dut):
    """The time base steps forward by 2^46 LSB past the start of a frame armed with a bank swap, while the swap is
    pending."""
    await watchdog(step_test(dut, 307, STEP_2_46, "with a swap pending"), STEP_TEST_CYCLES,
                   "test_step_2_46_swap_pending")


@cocotb.test()
async def test_step_2_46_gates(dut):
    """The time base steps forward by 2^46 LSB in an open frame while the gate inputs toggle, also in the cycles
    around the step."""
    await watchdog(step_test(dut, 311, STEP_2_46, "with the gates toggling"), STEP_TEST_CYCLES,
                   "test_step_2_46_gates")


@cocotb.test()
async def test_step_2_47_less_2_21_between_frames(dut):
    """As test_step_2_46_between_frames, with a step of 2^47 - 2^21 LSB."""
    await watchdog(step_test(dut, 313, STEP_2_47_LESS_2_21, "between frames"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_2_21_between_frames")


@cocotb.test()
async def test_step_2_47_less_2_21_in_frame(dut):
    """As test_step_2_46_in_frame, with a step of 2^47 - 2^21 LSB."""
    await watchdog(step_test(dut, 317, STEP_2_47_LESS_2_21, "in a frame"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_2_21_in_frame")


@cocotb.test()
async def test_step_2_47_less_2_21_swap_pending(dut):
    """As test_step_2_46_swap_pending, with a step of 2^47 - 2^21 LSB."""
    await watchdog(step_test(dut, 331, STEP_2_47_LESS_2_21, "with a swap pending"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_2_21_swap_pending")


@cocotb.test()
async def test_step_2_47_less_2_21_gates(dut):
    """As test_step_2_46_gates, with a step of 2^47 - 2^21 LSB."""
    await watchdog(step_test(dut, 337, STEP_2_47_LESS_2_21, "with the gates toggling"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_2_21_gates")


@cocotb.test()
async def test_step_2_47_less_500_between_frames(dut):
    """As test_step_2_46_between_frames, with a step of 2^47 - 500 LSB."""
    await watchdog(step_test(dut, 347, STEP_2_47_LESS_500, "between frames"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_500_between_frames")


@cocotb.test()
async def test_step_2_47_less_500_in_frame(dut):
    """As test_step_2_46_in_frame, with a step of 2^47 - 500 LSB."""
    await watchdog(step_test(dut, 349, STEP_2_47_LESS_500, "in a frame"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_500_in_frame")


@cocotb.test()
async def test_step_2_47_less_500_swap_pending(dut):
    """As test_step_2_46_swap_pending, with a step of 2^47 - 500 LSB."""
    await watchdog(step_test(dut, 353, STEP_2_47_LESS_500, "with a swap pending"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_500_swap_pending")


@cocotb.test()
async def test_step_2_47_less_500_gates(dut):
    """As test_step_2_46_gates, with a step of 2^47 - 500 LSB."""
    await watchdog(step_test(dut, 359, STEP_2_47_LESS_500, "with the gates toggling"), STEP_TEST_CYCLES,
                   "test_step_2_47_less_500_gates")


@cocotb.test()
async def test_step_2_47_plus_2_40_between_frames(dut):
    """As test_step_2_46_between_frames, with a step of 2^47 + 2^40 LSB, which leaves every new time 2^47 LSB or
    more past the last item of each lane."""
    await watchdog(step_test(dut, 367, STEP_2_47_PLUS_2_40, "between frames"), STEP_TEST_CYCLES,
                   "test_step_2_47_plus_2_40_between_frames")


@cocotb.test()
async def test_step_2_47_plus_2_40_in_frame(dut):
    """As test_step_2_46_in_frame, with a step of 2^47 + 2^40 LSB."""
    await watchdog(step_test(dut, 373, STEP_2_47_PLUS_2_40, "in a frame"), STEP_TEST_CYCLES,
                   "test_step_2_47_plus_2_40_in_frame")


@cocotb.test()
async def test_step_2_47_plus_2_40_swap_pending(dut):
    """As test_step_2_46_swap_pending, with a step of 2^47 + 2^40 LSB."""
    await watchdog(step_test(dut, 379, STEP_2_47_PLUS_2_40, "with a swap pending"), STEP_TEST_CYCLES,
                   "test_step_2_47_plus_2_40_swap_pending")


@cocotb.test()
async def test_step_2_47_plus_2_40_gates(dut):
    """As test_step_2_46_gates, with a step of 2^47 + 2^40 LSB."""
    await watchdog(step_test(dut, 383, STEP_2_47_PLUS_2_40, "with the gates toggling"), STEP_TEST_CYCLES,
                   "test_step_2_47_plus_2_40_gates")
