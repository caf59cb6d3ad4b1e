"""Delayed coincidence engine tests."""

import math
import random

import cocotb
from cocotb.triggers import RisingEdge

from delay_bench import (Bench, frame_item, make_single, marker_item, poisson_frame,
                         single_item, stepped_segment)
from delay_model import (HALF_RANGE, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, MAX_LINKS,
                         POLICY_DISCARD, POLICY_HIGHEST, POLICY_TAKE_ALL, TIME_MASK, Pause,
                         Single, beyond)

ALL_ACCEPTED = [(1 << MAX_LINKS) - 1] * MAX_LINKS


def random_table(rng, density=0.75):
    """Random acceptance rows, with bits below the diagonal set as well (they are ignored)."""
    return [sum(1 << b for b in range(MAX_LINKS) if rng.random() < density)
            for _ in range(MAX_LINKS)]


def pairs_of(outputs):
    return [(o["first"], o["second"]) for o in outputs if o["kind"] == ITEM_SINGLE]


def copy_of(single, delay):
    return Single((single.time + delay) & TIME_MASK, single.link, single.crystal, single.energy)


async def random_traffic(dut, seed, policy, delay=10_000, energies=None, frames=3, count=400,
                         mean_gap=280, ready_prob=0.7, idle_prob=0.2, start=1_000_000):
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    bench.configure(window=500, delay=delay, policy=policy, table=random_table(rng))
    items = []
    time = start
    for frame in range(frames):
        frame_items, time = poisson_frame(rng, time, count, mean_gap, energies=energies)
        items += frame_items
        dut._log.info("frame %d: %d items, delay %d", frame, len(frame_items), delay)
    await bench.run(items, ready_prob=ready_prob, idle_prob=idle_prob)
    counts = bench.check(items)
    dut._log.info("input stalled %d cycles", bench.stall_cycles)
    return bench, counts


@cocotb.test()
async def test_random_take_all(dut):
    """Poisson singles with markers under take-all, random acceptance and backpressure."""
    _, counts = await random_traffic(dut, 11, POLICY_TAKE_ALL)
    assert counts["PAIRS"] > 100 and counts["MULTIPLES"] > 20, f"weak stimulus: {counts}"


@cocotb.test()
async def test_random_discard(dut):
    """Poisson singles under discard."""
    _, counts = await random_traffic(dut, 21, POLICY_DISCARD)
    assert counts["PAIRS"] > 50 and counts["MULTIPLES"] > 20, f"weak stimulus: {counts}"


@cocotb.test()
async def test_random_highest(dut):
    """Poisson singles under highest, with few energy values so that sums tie."""
    _, counts = await random_traffic(dut, 31, POLICY_HIGHEST, energies=[100, 200, 300, 400])
    assert counts["PAIRS"] > 50 and counts["MULTIPLES"] > 20, f"weak stimulus: {counts}"


@cocotb.test()
async def test_dense_traffic(dut):
    """Short gaps at full input rate, so groups reach the buffer depth and the input stalls."""
    bench, counts = await random_traffic(dut, 36, POLICY_TAKE_ALL, frames=1, count=500,
                                         mean_gap=40, ready_prob=0.8, idle_prob=0.0)
    assert counts["OVERFLOWS"] > 0 or bench.depth > 8, f"no overflow in {counts}"


@cocotb.test()
async def test_delay_range(dut):
    """The shortest and longest delays and one between."""
    for seed, delay, window in ((41, 2_500, 1000), (43, 37_777, 62), (45, 125_000, 400)):
        bench = Bench(dut, seed)
        if seed == 41:
            await bench.start()
        else:
            await bench.reset()
        rng = random.Random(seed + 1)
        bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL,
                        table=random_table(rng))
        count = 600 + delay // 250
        items, _ = poisson_frame(rng, 5_000_000, count, 250)
        dut._log.info("delay %d, window %d: %d items", delay, bench.window, len(items))
        await bench.run(items, ready_prob=0.8, idle_prob=0.1)
        counts = bench.check(items)
        assert counts["PAIRS"] > 100, f"weak stimulus: {counts}"
        assert counts["DELAY_LINE_DROPS"] == 0


@cocotb.test()
async def test_time_wrap(dut):
    """Originals near 2^48 whose copies cross the wrap."""
    bench = Bench(dut, 51)
    await bench.start()
    rng = random.Random(52)
    bench.configure(window=700, delay=20_000, policy=POLICY_TAKE_ALL)
    items, _ = poisson_frame(rng, (1 << 48) - 60_000, 400, 260)
    await bench.run(items, ready_prob=0.8, idle_prob=0.1)
    counts = bench.check(items)
    wrapped = [o for o in bench.outputs if o["kind"] == ITEM_SINGLE and o["event_time"] < 100_000]
    assert counts["PAIRS"] > 50 and wrapped, f"no pair across the wrap: {counts}"


@cocotb.test()
async def test_window_edge(dut):
    """Partners at u - t' = 0 and u - t' = W are inside, one LSB outside either edge is not."""
    bench = Bench(dut, 61)
    await bench.start()
    rng = random.Random(62)
    delay = 3_000
    for window in (62, 500, 1000):
        bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL)
        bench.outputs = []
        await bench.clear_counters()
        start = 10_000_000 * window
        spacing = 4 * (delay + window)
        items = [frame_item(ITEM_OPEN, start)]
        cases = []
        for offset in (0, window, -1, window + 1):
            base = start + 100 + spacing * len(cases)
            opener = make_single(rng, base, link=1)
            partner = make_single(rng, base + delay + offset, link=2)
            items += [single_item(opener), single_item(partner)]
            cases.append((offset, opener, partner))
        items.append(frame_item(ITEM_CLOSE, start + 100 + spacing * len(cases)))
        dut._log.info("window %d", window)
        await bench.run(items, ready_prob=0.9)
        bench.check(items)
        pairs = pairs_of(bench.outputs)
        for offset, opener, partner in cases:
            paired = (copy_of(opener, delay), partner) in pairs
            assert paired == (0 <= offset <= window), f"offset {offset}: paired {paired}"


@cocotb.test()
async def test_buffer_overflow(dut):
    """Groups of Depth - 1, Depth and more partners; the last ones stall the input."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = random.Random(72)
    window, delay = 600, 5_000
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL)
    depth = bench.depth
    items = [frame_item(ITEM_OPEN, 100_000)]
    time = 200_000
    sizes = [depth - 1, depth, depth + 8, 3 * depth]
    for size in sizes:
        items.append(single_item(make_single(rng, time, link=0)))
        offsets = sorted(rng.randrange(window + 1) for _ in range(size))
        items += [single_item(make_single(rng, time + delay + o, link=1 + rng.randrange(23)))
                  for o in offsets]
        items.append(marker_item(time + delay + window + 1))
        time += 3 * (delay + window)
    items.append(frame_item(ITEM_CLOSE, time))
    await bench.run(items, ready_prob=0.6)
    counts = bench.check(items)
    assert counts["OVERFLOWS"] >= 3, f"overflows {counts}"
    assert bench.stall_cycles > 0, "a full original buffer never stalled the input"
    dut._log.info("input stalled %d cycles", bench.stall_cycles)


@cocotb.test()
async def test_frames(dut):
    """Empty frames, copies pending at close, singles outside a frame and a delay change."""
    bench = Bench(dut, 81)
    await bench.start()
    rng = random.Random(82)
    delay = 4_000
    bench.configure(window=300, delay=delay, policy=POLICY_TAKE_ALL)

    # Silent frame
    items = [frame_item(ITEM_OPEN, 1_000), marker_item(1_500), marker_item(2_500),
             frame_item(ITEM_CLOSE, 3_000)]

    # Copies still open at close see only the originals they have
    a = make_single(rng, 10_000, link=3)
    b = make_single(rng, 10_000 + delay + 10, link=4)
    c = make_single(rng, 10_000 + delay + 200, link=5)
    items += [frame_item(ITEM_OPEN, 9_000), single_item(a), single_item(b),
              frame_item(ITEM_CLOSE, 10_000 + delay + 20)]

    # A single between frames neither opens a window nor partners
    x = make_single(rng, 20_000, link=6)
    y = make_single(rng, 20_000 + delay + 5, link=7)
    items += [single_item(c), single_item(x), frame_item(ITEM_OPEN, 20_010), single_item(y),
              marker_item(40_000), frame_item(ITEM_CLOSE, 40_000)]
    await bench.run(items, ready_prob=0.8)
    counts = bench.check(items)
    pairs = pairs_of(bench.outputs)
    assert (copy_of(a, delay), b) in pairs, "pending copy not decided at close"
    assert (copy_of(a, delay), c) not in pairs, "partner from after the close"
    assert (copy_of(x, delay), y) not in pairs, "single outside a frame opened a window"
    assert counts["PAIRS"] == 1

    # Random frames with a new delay, counted from a cleared state
    await bench.clear_counters()
    bench.outputs = []
    bench.configure(delay=9_999, policy=POLICY_HIGHEST, table=random_table(rng))
    items = []
    time = 100_000
    for _ in range(4):
        frame_items, time = poisson_frame(rng, time, 120, 300)
        items += frame_items
    await bench.run(items, ready_prob=0.5, idle_prob=0.3)
    bench.check(items)


@cocotb.test()
async def test_frame_after_half_range_pause(dut):
    """A frame opened more than 2^47 LSB after the close of the frame before, starting with a single
    whose copy has partners in the next few cycles."""
    bench = Bench(dut, 91)
    await bench.start()
    rng = random.Random(92)
    delay = 4_000
    bench.configure(window=300, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    first, time = poisson_frame(rng, 1_000_000, 80, 300)
    start = (time + HALF_RANGE + (1 << 30)) & TIME_MASK
    dut._log.info("second frame opens at 0x%x, 0x%x LSB after the first", start, start - time)

    # Start the second frame with partners of the first copy right behind it
    a = make_single(rng, start + 100, link=1)
    partners = [make_single(rng, start + 100 + delay + offset, link=2 + index)
                for index, offset in enumerate((0, 40, 120, 300))]
    rest, _ = poisson_frame(rng, start + 100 + delay + 400, 80, 300)
    second = ([frame_item(ITEM_OPEN, start), single_item(a)] + [single_item(p) for p in partners]
              + rest[1:])
    items = first + second

    # Feed the first frame, then the second back to back with the output always ready
    await bench.run(first, ready_prob=0.8)
    await bench.run(second)
    counts = bench.check(items)
    pairs = pairs_of(bench.outputs)
    missing = [p for p in partners if (copy_of(a, delay), p) not in pairs]
    assert not missing, f"partners of the first copy lost: {missing}"
    opened = [index for index, o in enumerate(bench.outputs) if o["kind"] == ITEM_OPEN][1]
    markers = [o["event_time"] for o in bench.outputs[opened:] if o["kind"] == ITEM_MARKER]
    span = ((second[-1].single.time - start) & TIME_MASK) + delay
    stray = [m for m in markers if (m - start) & TIME_MASK > span]
    assert not stray, f"markers outside the second frame and its delay: {[hex(m) for m in stray]}"
    dut._log.info("%d pairs, %d markers in the second frame", counts["PAIRS"], len(markers))

    # Repeat both frames with backpressure and idle input
    bench.outputs = []
    await bench.clear_counters()
    await bench.run(items, ready_prob=0.6, idle_prob=0.2)
    bench.check(items)


@cocotb.test()
async def test_frame_past_half_range(dut):
    """A frame that starts at 2^47 + 12,345 and lasts 1.25 * 2^47 LSB, so its times wrap past 2^48. The input floor
    steps forward twice by 5 * 2^44 LSB, each time while a copy waits for its window. Copies of singles more than
    2^47 LSB after the first one find their partners as the model gives."""
    bench = Bench(dut, 211)
    await bench.start()
    rng = random.Random(212)
    window, delay = 300, 4_000
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    start = HALF_RANGE + 12_345
    step = 5 << 44

    # Fill the first stretch and leave one copy waiting for its window at the first step
    items = [frame_item(ITEM_OPEN, start)]
    segment, time = stepped_segment(rng, start + 100, 150, 300)
    items += segment
    waiting = make_single(rng, time + 200, link=1)
    partner = make_single(rng, waiting.time + delay + 100, link=2)
    items += [single_item(waiting), single_item(partner)]
    time = partner.time

    # Step the floor while the copy is open, then fill the second stretch
    time += step
    items.append(marker_item(time))
    segment, time = stepped_segment(rng, time, 150, 300)
    items += segment

    # Leave a second copy waiting, then step again and fill the last stretch
    second = make_single(rng, time + 200, link=3)
    follower = make_single(rng, second.time + delay + 250, link=4)
    items += [single_item(second), single_item(follower)]
    time = follower.time + step
    items.append(marker_item(time))
    segment, time = stepped_segment(rng, time, 150, 300)
    items += segment
    items += [marker_item(time + delay + window + 1), frame_item(ITEM_CLOSE, time + delay + window + 10)]
    dut._log.info("frame from %#x to %#x, %d items", start, (time + delay + window + 10) & TIME_MASK, len(items))

    # Compare with the model and require pairs late in the frame
    await bench.run(items, ready_prob=0.7, idle_prob=0.1)
    counts = bench.check(items)
    pairs = pairs_of(bench.outputs)
    late = [pair for pair in pairs if ((pair[0].time - delay - start) & TIME_MASK) >= HALF_RANGE]
    dut._log.info("%d pairs, %d of them from singles 2^47 LSB or more after the start", counts["PAIRS"], len(late))
    for copy, later in ((copy_of(waiting, delay), partner), (copy_of(second, delay), follower)):
        assert (copy, later) in pairs, f"copy at {copy.time:#x} open across a step lost its partner"
    assert len(late) > 20, f"weak stimulus: {len(late)} pairs late in the frame"


@cocotb.test()
async def test_backpressure_stall(dut):
    """Long output stalls while copies are pending: no deadlock, and floors move in a stall."""
    bench = Bench(dut, 91)
    await bench.start()
    rng = random.Random(92)
    bench.configure(window=300, delay=6_000, policy=POLICY_TAKE_ALL,
                    table=random_table(rng, density=0.3))
    items, _ = poisson_frame(rng, 3_000_000, 1500, 60, marker_prob=0.3)

    def pattern(cycle):
        return (cycle % 300) >= 240 or (cycle % 7) == 0

    await bench.run(items, ready_pattern=pattern, max_cycles=200_000)
    bench.check(items)
    dut._log.info("input stalled %d cycles, %d markers sent while stalled", bench.stall_cycles,
                  bench.marker_in_stall)
    assert bench.stall_cycles > 100, "stimulus never stalled the input"
    assert bench.marker_in_stall > 0, "no floor marker while the input was stalled"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a frame, then an item in the first cycle after reset."""
    bench = Bench(dut, 101)
    await bench.start()
    rng = random.Random(102)
    bench.configure(window=500, delay=7_000, policy=POLICY_TAKE_ALL, table=random_table(rng))
    first, _ = poisson_frame(rng, 1_000_000, 600, 150)
    await bench.run(first, ready_prob=0.6, stop_after=500)
    dut._log.info("reset after %d outputs", len(bench.outputs))
    assert bench.counters()["PAIRS"] > 0, "reset came before any pair"
    await bench.reset(cycles=2)
    bench.outputs = []
    second, _ = poisson_frame(rng, 5_000_000, 300, 250)
    await bench.run(second, ready_prob=0.7, first_cycle=True)
    bench.check(second)


@cocotb.test()
async def test_counter_clear(dut):
    """Counter clear zeroes every counter after traffic."""
    bench = Bench(dut, 111)
    await bench.start()
    rng = random.Random(112)
    bench.configure(window=500, delay=2_500, policy=POLICY_TAKE_ALL)
    items, _ = poisson_frame(rng, 1_000_000, 200, 200)
    await bench.run(items)
    assert bench.counters()["PAIRS"] > 0
    await bench.clear_counters()
    await RisingEdge(dut.clk_i)
    assert all(value == 0 for value in bench.counters().values()), bench.counters()


@cocotb.test()
async def test_statistics(dut):
    """Uncorrelated Poisson singles give 2 W S_a S_b T delayed pairs per sector pair."""
    bench = Bench(dut, 121)
    await bench.start()
    rng = random.Random(122)
    window, delay = 500, 10_000
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    weights = [1, 2, 3, 4]
    mean_gap = 350.0
    length = 4_000_000
    start = 7_000_000

    # Draw one Poisson process and thin it into sectors
    items = [frame_item(ITEM_OPEN, start)]
    clock = 0.0
    while True:
        clock += rng.expovariate(1.0 / mean_gap)
        if clock >= length:
            break
        link = rng.choices(range(len(weights)), weights=weights)[0]
        if rng.random() < 0.05:
            items.append(marker_item(start + int(clock)))
        items.append(single_item(make_single(rng, start + int(clock), link=link)))
    items.append(marker_item(start + length))
    items.append(frame_item(ITEM_CLOSE, start + length + 1))
    dut._log.info("%d items over %d LSB", len(items), length)
    await bench.run(items, ready_prob=0.9, max_cycles=400_000)
    bench.check(items)

    # Count pairs whose copy window lies inside the singles
    first_copy = start + delay
    last_copy = start + length - window - 1
    span = last_copy - first_copy + 1
    total_rate = 1.0 / mean_gap
    rates = [total_rate * w / sum(weights) for w in weights]
    counts = {}
    for output in bench.outputs:
        if output["kind"] != ITEM_SINGLE:
            continue
        if not first_copy <= output["event_time"] <= last_copy:
            continue
        key = tuple(sorted((output["first"].link, output["second"].link)))
        counts[key] = counts.get(key, 0) + 1
    outside = 0
    tested = 0
    for a in range(len(weights)):
        for b in range(a + 1, len(weights)):
            expected = 2 * (window + 1) * rates[a] * rates[b] * span
            sigma = math.sqrt(expected * (1 + 2 * (window + 1) * (rates[a] + rates[b])))
            got = counts.get((a, b), 0)
            score = (got - expected) / sigma
            tested += 1
            dut._log.info("sectors %d-%d: %d pairs, expected %.1f, sigma %.1f, z %.2f", a, b,
                          got, expected, sigma, score)
            if abs(score) > 3:
                outside += 1
    dut._log.info("%d of %d sector pairs outside 3 sigma, %.3f expected by chance", outside,
                  tested, tested * 0.0027)
    assert outside == 0, f"{outside} sector pairs outside 3 sigma"


@cocotb.test()
async def test_delay_line_full(dut):
    """Bursts beyond the delay line depth drop copies without stalling the originals."""
    bench = Bench(dut, 131)
    await bench.start()
    rng = random.Random(132)
    window, delay = 300, 2_500
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL)
    line = bench.line_depth
    items = [frame_item(ITEM_OPEN, 10_000)]
    time = 100_000
    expected_drops = 0
    for burst in (line + 36, line, line + 1, 2 * line):
        # A burst of openers at one per LSB fills the line, and later originals in their
        # windows arrive while it is full, so their copies are dropped too.
        openers = [make_single(rng, time + i // 2, link=i % 12) for i in range(burst)]
        span = openers[-1].time - time
        partners = sorted(time + delay + span + rng.randrange(window - span)
                          for _ in range(6))
        items += [single_item(s) for s in openers]
        items += [single_item(make_single(rng, t, link=12 + rng.randrange(12)))
                  for t in partners]
        expected_drops += burst - line + len(partners)
        items.append(marker_item(time + delay + span + window + 1))
        items.append(Pause(8 * line + 200))
        time += 4 * (delay + window)
    items.append(frame_item(ITEM_CLOSE, time))
    await bench.run(items, max_cycles=100_000)
    counts = bench.check(items)
    assert counts["DELAY_LINE_DROPS"] == expected_drops, counts
    assert bench.stall_cycles == 0, f"original stream stalled {bench.stall_cycles} cycles"


@cocotb.test()
async def test_line_full_output_held(dut):
    """Copies whose windows a marker has closed no longer count against the line while the
    output is held, so later copies are kept."""
    bench = Bench(dut, 171)
    await bench.start()
    rng = random.Random(172)
    window, delay = 300, 2_500
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    line = bench.line_depth
    start = 200_000

    # Fill the line, the last copy coming from the one partner of the first copy
    held = [frame_item(ITEM_OPEN, 100_000)]
    held += [single_item(make_single(rng, start + i, link=i % 24)) for i in range(line - 1)]
    held += [single_item(make_single(rng, start + delay, link=5)), Pause(200)]

    # Close the windows of the first ten copies, then send eight singles with time to act on each
    closing = start + delay + window + 10
    held += [marker_item(closing), Pause(200)]
    late = [make_single(rng, closing + step, link=7) for step in range(1, 9)]
    for single in late:
        held += [single_item(single), Pause(100)]
    dut._log.info("line of %d copies, ten closed by the marker at %d, %d singles after it",
                  line, closing, len(late))

    # Hold the output, so the first copy's pair waits, then release it and close the frame
    taken = await bench.run(held, stop_after=line + 1500, ready_pattern=lambda cycle: False)
    assert taken == len(held), f"{taken} of {len(held)} items taken with the output held"
    dut._log.info("every item taken with the output held, %d drops counted so far",
                  bench.counters()["DELAY_LINE_DROPS"])
    rest = [marker_item(late[-1].time + 1),
            frame_item(ITEM_CLOSE, late[-1].time + delay + window + 10)]
    await bench.run(rest)

    # Expect no drop, because the line held line - 10 waiting copies when the first late single came
    items = held + rest
    _, counts = bench.expected(items)
    assert counts["DELAY_LINE_DROPS"] == 0, f"stimulus drops copies in the model: {counts}"
    bench.check(items)


@cocotb.test()
async def test_line_decided_copies_held(dut):
    """A line of decided copies that all wait for a held output leaves room for every copy
    that can still arrive, which is one less than the window depth."""
    bench = Bench(dut, 181)
    await bench.start()
    rng = random.Random(182)
    window, delay = 300, 2_500
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    line = bench.line_depth
    start = 300_000

    # Fill the line with copies that share one partner, the last copy coming from that partner
    held = [frame_item(ITEM_OPEN, 200_000)]
    held += [single_item(make_single(rng, start + i, link=i % 24)) for i in range(line - 1)]
    partner = start + delay + line - 2
    held += [single_item(make_single(rng, partner, link=5)), Pause(200)]

    # Decide every copy but the partner's, then send as many singles as the window buffer can take
    closing = partner + window + 1
    held += [marker_item(closing), Pause(200)]
    late = [make_single(rng, closing + 7 * step, link=9) for step in range(1, bench.depth)]
    for single in late:
        held += [single_item(single), Pause(20)]
    dut._log.info("line of %d copies, %d decided by the marker at %d, %d singles after it",
                  line, line - 1, closing, len(late))

    # Hold the output, so every decided copy waits, then release it and close the frame
    taken = await bench.run(held, stop_after=line + 200 + 25 * len(late) + 1000,
                            ready_pattern=lambda cycle: False)
    assert taken == len(held), f"{taken} of {len(held)} items taken with the output held"
    dut._log.info("every item taken with the output held, %d drops counted so far",
                  bench.counters()["DELAY_LINE_DROPS"])
    rest = [marker_item(late[-1].time + 1),
            frame_item(ITEM_CLOSE, late[-1].time + delay + window + 10)]
    await bench.run(rest)

    # Expect a pair for every decided copy and no drop
    items = held + rest
    _, counts = bench.expected(items)
    assert counts["DELAY_LINE_DROPS"] == 0, f"stimulus drops copies in the model: {counts}"
    assert counts["PAIRS"] == line - 1, f"weak stimulus: {counts}"
    bench.check(items)
    dut._log.info("%d pairs and no drop, as the model gives", counts["PAIRS"])


@cocotb.test()
async def test_line_floor_passes_all(dut):
    """A marker passes the window of every copy in a full line and singles follow it at once, one
    a cycle. The passed copies leave the count one a cycle, so only the first single and those
    beyond a line of kept copies lose their copies."""
    bench = Bench(dut, 191)
    await bench.start()
    rng = random.Random(192)
    window, delay = 300, 2_500
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    line = bench.line_depth
    items = []
    trains = []
    wanted = 0
    start = 400_000
    for train in (8, line + 8):
        # Fill the line with copies that have no partners
        items.append(frame_item(ITEM_OPEN, start - 100_000))
        items += [single_item(make_single(rng, start + i, link=i % 24)) for i in range(line)]
        items.append(Pause(200))

        # Pass every window with one marker, then send singles right behind it
        closing = start + line - 1 + delay + window + 1
        late = [make_single(rng, closing + step, link=3) for step in range(1, train + 1)]
        taken = sum(1 for item in items if not isinstance(item, Pause))
        trains.append(range(taken, taken + min(train, bench.depth) + 1))
        items.append(marker_item(closing))
        items += [single_item(single) for single in late]
        items += [marker_item(late[-1].time + 1),
                  frame_item(ITEM_CLOSE, late[-1].time + delay + window + 10)]
        wanted += 1 + max(0, train - line - 1)
        dut._log.info("line of %d copies passed by the marker at %d, %d singles behind it",
                      line, closing, train)
        start += 1_000_000

    # Count drops from the rule and compare the whole run with the model
    # The window buffer keeps the originals behind the passed copies until the engine has
    # compared them, so only the first window_depth singles of a train are taken back to back.
    await bench.run(items)
    for train in trains:
        cycles = [bench.taken_cycles[index] for index in train]
        assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), (
            f"marker and singles not taken one a cycle: {cycles}")
    _, counts = bench.expected(items)
    dut._log.info("model expects %d drops, the rule gives %d, the counter reads %d",
                  counts["DELAY_LINE_DROPS"], wanted, bench.counters()["DELAY_LINE_DROPS"])
    assert counts["DELAY_LINE_DROPS"] == wanted, f"model disagrees with the rule: {counts}"
    bench.check(items)


@cocotb.test()
async def test_rated_rate(dut):
    """Singles at the rated 0.75 per cycle pass without a stall, and a burst at one per cycle."""
    bench = Bench(dut, 141)
    await bench.start()
    rng = random.Random(142)
    bench.configure(window=200, delay=2_500, policy=POLICY_TAKE_ALL, table=random_table(rng))
    items = [frame_item(ITEM_OPEN, 50_000)]
    time = 60_000
    for _ in range(3000):
        time += rng.randrange(869)
        items.append(single_item(make_single(rng, time)))
    items.append(marker_item(time + 1))
    items.append(frame_item(ITEM_CLOSE, time + 5_000))
    start = bench.cycle
    await bench.run(items, idle_prob=0.25)
    cycles = bench.cycle - start
    counts = bench.check(items)
    dut._log.info("%d items in %d cycles, input stalled %d cycles", len(items), cycles,
                  bench.stall_cycles)
    assert counts["PAIRS"] > 500, f"weak stimulus: {counts}"
    assert bench.stall_cycles == 0, f"input stalled {bench.stall_cycles} cycles at rated load"

    # One single per cycle for a short burst
    bench.outputs = []
    await bench.clear_counters()
    items = [frame_item(ITEM_OPEN, time + 10_000)]
    time += 20_000
    for _ in range(300):
        time += rng.randrange(651)
        items.append(single_item(make_single(rng, time)))
    items.append(frame_item(ITEM_CLOSE, time + 5_000))
    start = bench.cycle
    await bench.run(items)
    cycles = bench.cycle - start
    bench.check(items)
    dut._log.info("burst of %d items in %d cycles, input stalled %d cycles", len(items), cycles,
                  bench.stall_cycles)
    assert bench.stall_cycles == 0, f"input stalled {bench.stall_cycles} cycles in the burst"


@cocotb.test()
async def test_floor_tracking(dut):
    """At rest the output floor is the oldest undecided copy, else the input floor plus D."""
    bench = Bench(dut, 151)
    await bench.start()
    rng = random.Random(152)
    window, delay = 500, 5_000
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL)
    await bench.run([frame_item(ITEM_OPEN, 900_000)])
    time = 1_000_000
    copies = []
    floor = None
    for step in range(40):
        time += rng.choice([1, 300, 700, 2_000, 6_000])
        if rng.random() < 0.3:
            item = marker_item(time)
        else:
            single = make_single(rng, time)
            item = single_item(single)
            copies.append(single.time + delay)
        floor = time
        await bench.run([item])
        waiting = [c for c in copies if not beyond(c, floor, window)]
        expected = min(waiting) if waiting else floor + delay
        markers = [o["event_time"] for o in bench.outputs if o["kind"] == ITEM_MARKER]
        assert markers and markers[-1] == expected, (
            f"step {step}: floor {markers[-1] if markers else None}, expected {expected}")
    dut._log.info("floor matched after %d steps", 40)
    await bench.run([frame_item(ITEM_CLOSE, time + 1)])
    bench.check_floor(bench.outputs)


@cocotb.test()
async def test_copies_through_floor_steps(dut):
    """Four markers step the floor 5 * 2^43 LSB each, 1.25 * 2^47 LSB in all, in back-to-back cycles while the output
    is held and forty copies wait undecided. Later copies are kept as in the model once the output is free."""
    bench = Bench(dut, 201)
    await bench.start()
    rng = random.Random(202)
    window, delay = 300, 100_000
    step = 5 << 43
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    start = 1_000_000

    # Send forty openers whose copies share three partners, so no window closes yet
    openers = [make_single(rng, start + 5 * n, link=n % 12) for n in range(40)]
    last_copy = copy_of(openers[-1], delay).time
    partners = [make_single(rng, last_copy + 5 * n, link=12 + n) for n in range(1, 4)]
    held = [frame_item(ITEM_OPEN, start - 1000)] + [single_item(s) for s in openers + partners] + [Pause(200)]

    # Step the floor in four back-to-back markers with the output held
    floor = partners[-1].time
    for _ in range(4):
        floor = (floor + step) & TIME_MASK
        held.append(marker_item(floor))
    held.append(Pause(200))
    taken = await bench.run(held, stop_after=600, ready_pattern=lambda cycle: False)
    assert taken == len(held), f"{taken} of {len(held)} items taken with the output held"
    dut._log.info("%d copies waiting, floor moved 4 * %#x LSB to %#x with the output held",
                  len(openers) + len(partners), step, floor)

    # Release the output and send lone singles after the new floor
    later = [make_single(rng, floor + 1000 * n, link=n % 24) for n in range(1, 41)]
    rest = [single_item(s) for s in later]
    rest += [marker_item(later[-1].time + delay + window + 1),
             frame_item(ITEM_CLOSE, later[-1].time + delay + window + 10)]
    await bench.run(rest)

    # Compare counters, then pairs and floor, with the model
    # The floor check starts afresh at each marker that jumps more than 2^47 LSB.
    items = held + rest
    _, expected = bench.expected(items)
    dut._log.info("model counts %s, counters %s", expected, bench.counters())
    assert expected["DELAY_LINE_DROPS"] == 0 and expected["MULTIPLES"] == len(openers), f"weak stimulus: {expected}"
    assert bench.counters() == expected, f"counters {bench.counters()}, expected {expected}"
    markers = [(position, o["event_time"]) for position, o in enumerate(bench.outputs) if o["kind"] == ITEM_MARKER]
    jumps = [position for (position, time), (_, before) in zip(markers[1:], markers)
             if ((time - before) & TIME_MASK) > HALF_RANGE]
    bench.check(items, restart=jumps)


async def held_partners_through_steps(dut, seed, openers, partners, later, paired=True, early=False, spread=5):
    """Decide copies whose partners fill much of the window buffer, hold the output while markers move the floor
    1.25 * 2^47 LSB, then send later singles, in pairs or alone, and release the output. With early the later
    singles are sent while the output stays held for 300 more cycles. Returns the model counts."""
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    window, delay = 300, 100_000
    step = 5 << 43
    bench.configure(window=window, delay=delay, policy=POLICY_TAKE_ALL, table=ALL_ACCEPTED)
    start = 1_000_000

    # Send openers whose copies share the partners, then decide every copy with a marker
    firsts = [make_single(rng, start + spread * n, link=n % 12) for n in range(openers)]
    last_copy = copy_of(firsts[-1], delay).time
    seconds = [make_single(rng, last_copy + 3 * n, link=12 + n % 12) for n in range(1, partners + 1)]
    floor = seconds[-1].time + window + 1
    held = [frame_item(ITEM_OPEN, start - 1000)] + [single_item(s) for s in firsts + seconds]
    held += [marker_item(floor), Pause(100)]

    # Step the floor in four markers with the output held
    for _ in range(4):
        floor = (floor + step) & TIME_MASK
        held.append(marker_item(floor))
    held.append(Pause(200))
    taken = await bench.run(held, stop_after=400, ready_pattern=lambda cycle: False)
    assert taken == len(held), f"{taken} of {len(held)} items taken with the output held"
    dut._log.info("%d copies decided with %d partners each, floor moved 4 * %#x LSB to %#x with the output held",
                  openers, partners, step, floor)

    # Send later singles, pairs of an opener and a partner or lone ones 7,001 LSB apart
    singles = []
    time = floor
    for _ in range(later):
        if paired:
            time += 5_000
            singles.append(make_single(rng, time, link=rng.randrange(12)))
            time += delay + rng.randrange(window + 1)
            singles.append(make_single(rng, time, link=12 + rng.randrange(12)))
        else:
            time += 7_001
            singles.append(make_single(rng, time, link=rng.randrange(24)))
    rest = [single_item(s) for s in singles]
    rest += [marker_item(time + delay + window + 1), frame_item(ITEM_CLOSE, time + delay + window + 10)]

    # Release the output, after 300 more cycles if the singles go first
    stalls = bench.stall_cycles
    await bench.run(rest, ready_pattern=(lambda cycle: cycle > 300) if early else None)
    dut._log.info("%d later singles%s, input stalled %d cycles", len(singles),
                  " sent with the output held" if early else "", bench.stall_cycles - stalls)

    # Compare with the model, starting the floor check afresh at any jump past half range
    items = held + rest
    _, expected = bench.expected(items)
    dut._log.info("model counts %s, counters %s", expected, bench.counters())
    markers = [(position, o["event_time"]) for position, o in enumerate(bench.outputs) if o["kind"] == ITEM_MARKER]
    jumps = [position for (position, time), (_, before) in zip(markers[1:], markers)
             if ((time - before) & TIME_MASK) > HALF_RANGE]
    bench.check(items, restart=jumps)
    return expected


@cocotb.test()
async def test_partners_retire_after_floor_steps(dut):
    """Partners of copies decided before four floor steps of 5 * 2^43 LSB each wait in the window buffer while
    the output is held. Once it is free they retire, and later pairs are found as in the model."""
    depth = int(dut.WINDOW_DEPTH.value)
    expected = await held_partners_through_steps(dut, 211, openers=6, partners=depth - 2, later=3 * depth)
    assert expected["PAIRS"] >= 6 * (depth - 2) + 3 * depth, f"weak stimulus: {expected}"


@cocotb.test()
async def test_lone_singles_after_floor_steps(dut):
    """As above with lone singles after the output is free, three window buffers of them, so no young pair
    leaves and every original must retire for the frame to end."""
    depth = int(dut.WINDOW_DEPTH.value)
    expected = await held_partners_through_steps(dut, 221, openers=6, partners=depth - 2, later=3 * depth,
                                                 paired=False)
    assert expected["PAIRS"] == 6 * (depth - 2), f"weak stimulus: {expected}"


@cocotb.test()
async def test_singles_held_after_floor_steps(dut):
    """As above with later pairs that reach the engine while the output is still held, behind the floor steps.
    Every later pair is found once the output is free."""
    depth = int(dut.WINDOW_DEPTH.value)
    expected = await held_partners_through_steps(dut, 231, openers=2, partners=2, later=depth, early=True)
    assert expected["PAIRS"] >= 4 + depth, f"weak stimulus: {expected}"


@cocotb.test()
async def test_dropped_partners_retire_after_floor_steps(dut):
    """A full line of openers drops the copies of their partners, so once the copies of the openers have left,
    no copy keeps the bound near the partners and it must reach the floor past them. Lone singles follow,
    three window buffers of them, and the frame ends as in the model."""
    depth = int(dut.WINDOW_DEPTH.value)
    line = int(dut.DELAY_DEPTH.value)
    expected = await held_partners_through_steps(dut, 241, openers=line, partners=depth - 2, later=3 * depth,
                                                 paired=False, spread=1)
    assert expected["DELAY_LINE_DROPS"] == depth - 2 and expected["PAIRS"] == line * (depth - 2), (
        f"weak stimulus: {expected}")
