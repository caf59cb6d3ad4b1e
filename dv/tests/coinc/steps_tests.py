"""Prompt engine floor steps"""

import random
from bisect import bisect_left

import cocotb

from coinc_bench import STIMULUS, Bench
from coinc_model import (HALF_RANGE, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, MAX_LINKS, POLICY_DISCARD,
                         POLICY_HIGHEST, POLICY_TAKE_ALL, TIME_MASK, FrameLine, reference)

SMALLEST_STEP = 1 << 40
LARGEST_STEP = HALF_RANGE - 4096


def burst(stimulus, rng, time, size, spread, energies=None):
    offsets = sorted(rng.randrange(spread + 1) for _ in range(size))
    return [stimulus.single_item(stimulus.make_single(rng, time + offset,
                                                      energy=rng.choice(energies) if energies else None))
            for offset in offsets]


def stepped_frame(stimulus, rng, start, depth, window, tail, blocks=3, overflow=0.0, energies=None, largest=None):
    """Bursts of singles broken by step blocks, in which markers and small bursts step the time forward.

    Each step is below 2^47 LSB, and the steps of one block add up to between 2^47 and 3 * 2^47 LSB. The last
    marker lies tail LSB after the last single, and bursts below the depth hold at most largest singles.
    Return the frame's items up to its last marker, the close item, the (first, last) index of every block and
    the time of the last marker.
    """
    marker_item = stimulus.marker_item
    largest = min(depth - 1, largest or depth)
    items = [stimulus.frame_item(ITEM_OPEN, start)]
    spans = []
    time = start + rng.randrange(50)
    for _ in range(blocks):
        # Fill a stretch with bursts that stay below the depth, and some that overflow
        for _ in range(rng.randint(6, 16)):
            time += window + 1 + int(rng.expovariate(1.0 / (2 * window)))
            size = rng.randint(1, largest) if rng.random() >= overflow else depth + rng.randint(0, 2)
            group = burst(stimulus, rng, time, size, rng.randrange(window + 1), energies)
            if rng.random() < 0.2:
                index = rng.randrange(len(group) + 1)
                group.insert(index, marker_item(group[index - 1].single.time if index else time))
            items += group
            time = group[-1].single.time

        # Step the time forward in markers and small bursts
        first = len(items)
        target = rng.randint(HALF_RANGE, 3 * HALF_RANGE)
        moved = 0
        while moved < target:
            step = rng.randint(SMALLEST_STEP, LARGEST_STEP)
            time += step
            moved += step
            if rng.random() < 0.6:
                items.append(marker_item(time))
            else:
                size = rng.randint(1, min(3, depth - 1))
                group = burst(stimulus, rng, time, size, rng.randrange(window + 1), energies)
                items += group
                time = group[-1].single.time
        spans.append((first, len(items) - 1))
    items.append(marker_item(time + tail))
    return items, stimulus.frame_item(ITEM_CLOSE, time + tail + 100), spans, time + tail


def placed(items, offset=0):
    """Return the position of every single and a map from time to the sorted positions of the frame's floors.

    Times are placed on the frame's line, and offset is added to both times and positions.
    """
    line = None
    singles = {}
    floors = {}
    for item in items:
        if item.kind == ITEM_OPEN:
            line = FrameLine(item.single.time)
        elif item.kind in (ITEM_SINGLE, ITEM_MARKER):
            position = line.place(item.single.time) + offset
            floors.setdefault((item.single.time + offset) & TIME_MASK, []).append(position)
            if item.kind == ITEM_SINGLE:
                singles[item.single] = position
    return singles, floors


def check_markers(outputs, frames, opener_position, offset=0, strict=True, step_limit=None):
    """Check each frame's markers against the floors the engine can hold, and return where the output line jumps.

    Every marker must carry the time of an input single or marker of its frame plus offset, later on the frame's
    line than the marker before it and no later than the opener of any pair after it. The last marker of a frame
    must be its last floor. frames holds each frame's items from its open up to its last floor. The return value
    lists the outputs placed 2^47 LSB or more after the output before them. Without strict nothing is asserted.
    With step_limit, a marker that carries no floor may also lie less than step_limit past the marker before it, the
    steps in which the delayed engine's output floor catches up after a held output.
    """
    frame = -1
    last = None
    before = None
    restart = []
    for position, output in enumerate(outputs):
        kind = output["kind"]
        if kind == ITEM_OPEN:
            frame += 1
            if frame >= len(frames):
                break
            singles, floors = placed(frames[frame], offset)
            final = (frames[frame][-1].single.time + offset) & TIME_MASK
            last = None
            before = None
            continue
        if kind == ITEM_CLOSE:
            assert not strict or (last is not None and last[1] == final), (
                f"frame {frame}: last marker {hex(last[1]) if last else None}, last floor {final:#x}")
            continue
        if kind == ITEM_MARKER:
            choices = floors.get(output["event_time"], [])
            index = bisect_left(choices, last[0] if last else -1)
            if last is not None and index < len(choices) and choices[index] == last[0]:
                index += 1
            step = (output["event_time"] - last[1]) & TIME_MASK if last is not None else None
            if index >= len(choices) and step_limit is not None and step is not None and 0 < step < step_limit:
                last = (last[0] + step, output["event_time"])
            elif index >= len(choices):
                assert not strict, (f"frame {frame}, output {position}: marker {output['event_time']:#x} is no "
                                    f"floor after {hex(last[1]) if last else None}")
                continue
            else:
                last = (choices[index], output["event_time"])
            here = last[0]
        else:
            here = opener_position(singles, output)
            if here is None:
                assert not strict, f"frame {frame}, output {position}: pair of no input single"
                continue
            assert not strict or last is None or here >= last[0], (
                f"frame {frame}, output {position}: pair opened {last[0] - here} LSB before the marker")
        if before is not None and here - before >= HALF_RANGE:
            restart.append(position)
        before = here
    assert not strict or frame + 1 == len(frames), f"{frame + 1} frames sent, {len(frames)} expected"
    return restart


def log_pairs(bench, expected):
    """Log the pairs and counters seen against the model's pair count."""
    seen = sum(1 for output in bench.outputs if output["kind"] == ITEM_SINGLE)
    bench.log.info("%d pairs seen, %d expected, counters %s", seen, expected, bench.counters())


def random_table(rng):
    return [sum(1 << b for b in range(MAX_LINKS) if rng.random() < 0.8) for _ in range(MAX_LINKS)]


async def send_stepped(bench, rng, body, close, blocks, number):
    """Send one frame, holding the output for a random stretch from the first item of each step block.

    Return the largest distance the input moved on the frame's line while the output was held.
    """
    line = FrameLine(body[0].single.time)
    positions = [0] + [line.place(item.single.time) for item in body[1:]]
    largest = 0
    sent = 0
    for first, last in blocks:
        await bench.run(body[sent:first], ready_prob=0.75, first_cycle=sent > 0)

        # Hold the output, and go on from the cycle the hold ends in so the item on the input is not sent twice
        hold = rng.randint(50, 1500)
        taken = await bench.run(body[first:last + 1], stop_after=hold, ready_pattern=lambda cycle: False)
        sent = first + taken
        moved = positions[sent - 1] - positions[first - 1]
        largest = max(largest, moved)
        bench.log.info("frame %d: %d of %d step items in with the output held %d cycles, %#x LSB", number,
                       taken, last + 1 - first, hold, moved)
    await bench.run(body[sent:], ready_prob=0.75, first_cycle=True)
    await bench.run([close], ready_prob=0.8)
    return largest


async def floor_steps(dut, seed, policy, frames=2, overflow=0.0, energies=None, table=False):
    """Run frames of bursts and step blocks with the output held through each block, and compare with the model."""
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    window = rng.choice([62, 300, 500, 1000])
    bench.configure(window=window, policy=policy, table=random_table(rng) if table else None)
    dut._log.info("seed %d: window %d, policy %d, depth %d", seed, window, policy, bench.depth)
    items = []
    bodies = []
    start = rng.getrandbits(48)
    largest = 0
    for number in range(frames):
        body, close, blocks, time = stepped_frame(STIMULUS, rng, start, bench.depth, window, window + 1,
                                                  overflow=overflow, energies=energies)
        largest = max(largest, await send_stepped(bench, rng, body, close, blocks, number))
        items += body + [close]
        bodies.append(body)
        start = (time + rng.randint(1000, 1 << 30)) & TIME_MASK
    assert largest >= HALF_RANGE, f"weak stimulus: the output was held through at most {largest:#x} LSB"

    # Compare pairs and counters, then every marker with the floors on the frame's line
    def opener(singles, output):
        return singles.get(output["first"])

    expected, _ = reference(items, bench.window, bench.policy, bench.table, bench.depth)
    log_pairs(bench, sum(1 for event in expected if event[0] == "pair"))
    restart = check_markers(bench.outputs, bodies, opener, strict=False)
    counts = bench.check(items, restart=restart)
    check_markers(bench.outputs, bodies, opener)
    dut._log.info("counters %s", counts)
    return counts


@cocotb.test()
async def test_steps_take_all(dut):
    """Floor steps adding up past 2^48 LSB under take-all, the output held through every step block."""
    counts = await floor_steps(dut, 301, POLICY_TAKE_ALL)
    assert counts["PAIRS"] > 50 and counts["MULTIPLES"] > 5, f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_discard(dut):
    """Floor steps under discard."""
    counts = await floor_steps(dut, 311, POLICY_DISCARD)
    assert counts["MULTIPLES"] > 5 and counts["GROUPS"] > counts["MULTIPLES"], f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_highest(dut):
    """Floor steps under highest, with few energy values so that sums tie."""
    counts = await floor_steps(dut, 321, POLICY_HIGHEST, energies=[100, 200, 300])
    assert counts["MULTIPLES"] > 5, f"weak stimulus: {counts}"


@cocotb.test()
async def test_steps_overflow(dut):
    """Floor steps under take-all with random acceptance and bursts past the depth."""
    counts = await floor_steps(dut, 331, POLICY_TAKE_ALL, overflow=0.25, table=True)
    assert counts["OVERFLOWS"] > 3 and counts["REJECTS"] > 0, f"weak stimulus: {counts}"
