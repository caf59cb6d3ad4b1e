"""Prompt coincidence engine tests."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import coinc_model
from coinc_bench import (Bench, frame_item, make_single, marker_item, poisson_frame,
                         single_item, stepped_segment)
from coinc_model import (HALF_RANGE, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, MAX_LINKS,
                         POLICY_DISCARD, POLICY_HIGHEST, POLICY_TAKE_ALL, TIME_MASK, Single,
                         default_acceptance, settled_markers)

STALL_STEP = 5 << 43


def random_table(rng, density=0.75):
    """Random acceptance rows, with bits below the diagonal set as well (they are ignored)."""
    return [sum(1 << b for b in range(MAX_LINKS) if rng.random() < density)
            for _ in range(MAX_LINKS)]


def burst(rng, time, size, spread, energies=None, links=None):
    """size singles within spread of time, in time order."""
    offsets = sorted(rng.randrange(spread + 1) for _ in range(size))
    singles = []
    for position, offset in enumerate(offsets):
        energy = energies[position] if energies else None
        link = links[position] if links else None
        singles.append(single_item(make_single(rng, time + offset, link=link, energy=energy)))
    return singles


async def random_traffic(dut, seed, policy, energies=None, frames=3, count=400):
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    bench.configure(window=500, policy=policy, table=random_table(rng))
    items = []
    time = 1_000_000
    for frame in range(frames):
        frame_items, time = poisson_frame(rng, time, count, 280, energies=energies)
        items += frame_items
        dut._log.info("frame %d: %d items", frame, len(frame_items))
    await bench.run(items, ready_prob=0.7, idle_prob=0.2)
    counts = bench.check(items)
    assert counts["PAIRS"] > 100 and counts["MULTIPLES"] > 20, f"weak stimulus: {counts}"


@cocotb.test()
async def test_random_take_all(dut):
    """Poisson singles with markers under take-all, random acceptance and backpressure."""
    await random_traffic(dut, 11, POLICY_TAKE_ALL)


@cocotb.test()
async def test_random_discard(dut):
    """Poisson singles under discard."""
    await random_traffic(dut, 21, POLICY_DISCARD)


@cocotb.test()
async def test_random_highest(dut):
    """Poisson singles under highest, with few energy values so that sums tie."""
    await random_traffic(dut, 31, POLICY_HIGHEST, energies=[100, 200, 300, 400])


@cocotb.test()
async def test_time_wrap(dut):
    """A frame whose singles cross time 2^48."""
    bench = Bench(dut, 41)
    await bench.start()
    rng = random.Random(42)
    bench.configure(window=700, policy=POLICY_TAKE_ALL)
    items, _ = poisson_frame(rng, (1 << 48) - 40_000, 300, 260)
    await bench.run(items, ready_prob=0.8, idle_prob=0.1)
    counts = bench.check(items)
    assert counts["PAIRS"] > 50


@cocotb.test()
async def test_window_edge(dut):
    """A partner exactly at opener + W is inside, one LSB later is outside."""
    bench = Bench(dut, 51)
    await bench.start()
    rng = random.Random(52)
    for window in (62, 500, 1000):
        bench.configure(window=window, policy=POLICY_TAKE_ALL)
        bench.outputs = []
        start = 5_000_000 * window
        a = make_single(rng, start + 10, link=1)
        b = make_single(rng, start + 10 + window, link=2)
        c = make_single(rng, start + 10 + window + 1, link=3)
        d = make_single(rng, start + 10 + 3 * window + 2, link=4)
        items = [frame_item(ITEM_OPEN, start), single_item(a), single_item(b), single_item(c),
                 single_item(d), frame_item(ITEM_CLOSE, start + 10 * window)]
        dut._log.info("window %d", window)
        await bench.run(items, ready_prob=0.9)
        bench.check(items)
        pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
        assert (a, b) in pairs, "partner on the window edge was not paired"
        assert (a, c) not in pairs, "partner one LSB beyond the edge was paired"
        assert (b, c) in pairs
        bench.dut.counter_clear_i.value = 1
        await RisingEdge(dut.clk_i)
        bench.dut.counter_clear_i.value = 0


@cocotb.test()
async def test_identical_times(dut):
    """Groups of singles with one time stamp on different links."""
    bench = Bench(dut, 61)
    await bench.start()
    rng = random.Random(62)
    bench.configure(window=300, policy=POLICY_TAKE_ALL)
    items = [frame_item(ITEM_OPEN, 1000)]
    time = 2000
    for size in [2, 3, 4, 6, 2, 5]:
        links = rng.sample(range(24), size)
        items += [single_item(make_single(rng, time, link=link)) for link in links]
        time += 5000
    items.append(frame_item(ITEM_CLOSE, time))
    await bench.run(items, ready_prob=0.6)
    counts = bench.check(items)
    assert counts["MULTIPLES"] > 0


@cocotb.test()
async def test_group_sizes(dut):
    """Bursts of 2 up to beyond the buffer depth under every policy, with overflow."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = random.Random(72)
    depth = bench.depth
    time = 10_000
    for policy in (POLICY_DISCARD, POLICY_TAKE_ALL, POLICY_HIGHEST):
        bench.configure(window=400, policy=policy, table=random_table(rng, 0.8))
        bench.outputs = []
        items = [frame_item(ITEM_OPEN, time)]
        time += 10_000
        for size in list(range(2, depth + 4)) + [depth, depth + 1, 2 * depth + 1]:
            items += burst(rng, time, size, 300)
            time += 3000
            if rng.random() < 0.5:
                items.append(marker_item(time - 100))
        items.append(frame_item(ITEM_CLOSE, time))
        time += 10_000
        dut._log.info("policy %d, %d items", policy, len(items))
        await bench.run(items, ready_prob=0.8, idle_prob=0.1)
        counts = bench.check(items)
        assert counts["OVERFLOWS"] > 0, "no overflow reached"
        bench.dut.counter_clear_i.value = 1
        await RisingEdge(dut.clk_i)
        bench.dut.counter_clear_i.value = 0


@cocotb.test()
async def test_highest_ties(dut):
    """Highest summed energy with ties going to the earliest partner."""
    bench = Bench(dut, 81)
    await bench.start()
    rng = random.Random(82)
    table = default_acceptance()
    table[2] &= ~(1 << 5)
    bench.configure(window=500, policy=POLICY_HIGHEST, table=table)
    items = [frame_item(ITEM_OPEN, 0)]
    time = 1000
    # Equal sums, the earlier partner must win
    items += burst(rng, time, 4, 0, energies=[100, 70, 70, 20], links=[1, 4, 6, 8])
    time += 5000
    # The best sum is on a rejected sector pair
    items += burst(rng, time, 3, 0, energies=[100, 900, 50], links=[2, 5, 9])
    time += 5000
    # Ties everywhere
    items += burst(rng, time, 5, 200, energies=[300] * 5, links=[0, 1, 2, 3, 4])
    time += 5000
    items.append(frame_item(ITEM_CLOSE, time))
    await bench.run(items, ready_prob=0.7)
    bench.check(items)
    pairs = [(o["first"].link, o["second"].link) for o in bench.outputs
             if o["kind"] == ITEM_SINGLE]
    assert (1, 4) in pairs and (1, 6) not in pairs, "tie did not go to the earliest partner"
    assert (2, 9) in pairs and (2, 5) not in pairs, "rejected sector pair chosen"


@cocotb.test()
async def test_acceptance_table(dut):
    """Bit max(a, b) of row min(a, b) decides, and bits below the diagonal are ignored."""
    bench = Bench(dut, 91)
    await bench.start()
    rng = random.Random(92)
    table = [0] * MAX_LINKS
    table[3] = (1 << 7) | (1 << 3)
    table[7] = 1 << 3
    table[10] = (1 << 23) | 0x3FF
    bench.configure(window=500, policy=POLICY_TAKE_ALL, table=table)
    items = [frame_item(ITEM_OPEN, 0)]
    time = 1000
    for links in ([3, 7], [7, 3], [3, 3], [7, 7], [10, 23], [23, 10], [10, 2], [2, 10],
                  [5, 6], [3, 7, 10, 23]):
        items += burst(rng, time, len(links), 100, links=links)
        time += 5000
    items.append(frame_item(ITEM_CLOSE, time))
    await bench.run(items, ready_prob=0.8)
    counts = bench.check(items)
    pairs = sorted({tuple(sorted((o["first"].link, o["second"].link))) for o in bench.outputs
                    if o["kind"] == ITEM_SINGLE})
    assert pairs == [(3, 3), (3, 7), (10, 23)], f"accepted sector pairs {pairs}"
    assert counts["REJECTS"] > 0


@cocotb.test()
async def test_markers_close_groups(dut):
    """A marker beyond opener + W decides the group, without one it stays open."""
    bench = Bench(dut, 101)
    await bench.start()
    rng = random.Random(102)
    window = 500
    bench.configure(window=window, policy=POLICY_TAKE_ALL)
    a = make_single(rng, 10_000, link=1)
    b = make_single(rng, 10_200, link=2)

    # Without a later item the group of a stays open
    first = [frame_item(ITEM_OPEN, 9000), single_item(a), single_item(b)]
    await bench.run(first)
    assert not any(o["kind"] == ITEM_SINGLE for o in bench.outputs), "group decided too early"
    markers = [o["event_time"] for o in bench.outputs if o["kind"] == ITEM_MARKER]
    assert markers and markers[-1] == a.time, f"floor {markers} is not the oldest opener"

    # A marker at a + W keeps it open, one LSB later closes it
    await bench.run([marker_item(a.time + window)])
    assert not any(o["kind"] == ITEM_SINGLE for o in bench.outputs), "edge marker closed group"
    await bench.run([marker_item(a.time + window + 1)])
    pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
    assert pairs == [(a, b)], f"pairs after the closing marker: {pairs}"

    # b is still open, and the floor must have reached it
    markers = [o["event_time"] for o in bench.outputs if o["kind"] == ITEM_MARKER]
    assert markers[-1] == b.time, f"floor {markers[-1]} after a was decided"

    # Deciding b leaves the input floor as the output floor
    await bench.run([marker_item(b.time + window + 7)])
    markers = [o["event_time"] for o in bench.outputs if o["kind"] == ITEM_MARKER]
    assert markers[-1] == b.time + window + 7, "output floor is not the input floor"

    rest = [single_item(make_single(rng, b.time + 2000)), frame_item(ITEM_CLOSE, 20_000)]
    await bench.run(rest)
    items = first + [marker_item(a.time + window), marker_item(a.time + window + 1),
                     marker_item(b.time + window + 7)] + rest
    bench.check(items)


@cocotb.test()
async def test_first_marker_of_frame(dut):
    """A frame sends its first marker even when it equals the last one of the frame before."""
    bench = Bench(dut, 151)
    await bench.start()
    rng = random.Random(152)
    window = 500
    bench.configure(window=window, policy=POLICY_TAKE_ALL)
    a = make_single(rng, 2000, link=1)
    last = a.time + window + 1
    b = make_single(rng, last + 200, link=2)
    items = [frame_item(ITEM_OPEN, 1000), single_item(a), marker_item(last),
             frame_item(ITEM_CLOSE, 2600), frame_item(ITEM_OPEN, 2600), marker_item(last),
             single_item(b), marker_item(b.time + window + 1), frame_item(ITEM_CLOSE, 4000)]

    # Feed one item at a time so that every floor step reaches the output
    for item in items:
        await bench.run([item])
    bench.check(items)

    frames = []
    for output in bench.outputs:
        if output["kind"] == ITEM_OPEN:
            frames.append([])
        elif output["kind"] == ITEM_MARKER:
            frames[-1].append(output["event_time"])
    expected = settled_markers(items, window, bench.depth)
    dut._log.info("markers per frame %s, expected %s", frames, expected)
    assert expected[1][0] == last, "model does not repeat the floor at the second frame"
    assert frames == expected, f"markers per frame {frames}, expected {expected}"


@cocotb.test()
async def test_frame_after_half_range_pause(dut):
    """A frame opened more than 2^47 LSB after the close of the frame before, whose times all precede that
    frame's last floor in serial order."""
    bench = Bench(dut, 161)
    await bench.start()
    rng = random.Random(162)
    window = 500
    bench.configure(window=window, policy=POLICY_TAKE_ALL)
    first, time = poisson_frame(rng, 1_000_000, 60, 280)
    start = (time + HALF_RANGE + (1 << 30)) & TIME_MASK
    second, _ = poisson_frame(rng, start, 60, 280)
    items = first + second
    dut._log.info("second frame opens at 0x%x, 0x%x LSB after the first", start, start - time)

    # Feed one item at a time so that every floor step reaches the output
    for item in items:
        await bench.run([item])
    counts = bench.check(items)
    frames = []
    for output in bench.outputs:
        if output["kind"] == ITEM_OPEN:
            frames.append([])
        elif output["kind"] == ITEM_MARKER:
            frames[-1].append(output["event_time"])
    expected = settled_markers(items, window, bench.depth)
    dut._log.info("%d and %d markers in the two frames, %d pairs", len(frames[0]), len(frames[1]),
                  counts["PAIRS"])
    assert counts["PAIRS"] > 5, f"weak stimulus: {counts}"

    # Require every settled floor, in order, and the settled floor as the first marker of each frame
    # Openers decided one after another also send the floors between them.
    for number, (got, want) in enumerate(zip(frames, expected)):
        assert got and got[0] == want[0], f"frame {number}: first marker {got[:1]}, expected {want[0]}"
        remaining = iter(got)
        missing = [floor for floor in want if floor not in remaining]
        assert not missing, f"frame {number}: settled floors {missing} not sent in order"
    assert len(frames) == len(expected) == 2, f"{len(frames)} frames sent, {len(expected)} expected"

    # Repeat both frames with backpressure and idle input
    bench.outputs = []
    await bench.clear_counters()
    await bench.run(items, ready_prob=0.6, idle_prob=0.2)
    bench.check(items)


@cocotb.test()
async def test_frame_past_half_range(dut):
    """A frame that starts at 2^47 + 12,345 and lasts 1.25 * 2^47 LSB, so its times wrap past 2^48. The input floor
    steps forward twice by 5 * 2^44 LSB, each time while a group of three is open. Groups more than 2^47 LSB after
    the first single pair as the model gives."""
    bench = Bench(dut, 191)
    await bench.start()
    rng = random.Random(192)
    window = 500
    bench.configure(window=window, policy=POLICY_TAKE_ALL, table=default_acceptance())
    start = HALF_RANGE + 12_345
    step = 5 << 44

    # Fill the first stretch and leave a group open at the first step
    items = [frame_item(ITEM_OPEN, start)]
    segment, time = stepped_segment(rng, start + 100, 150, 280)
    items += segment
    group = [make_single(rng, time + 1000 + 150 * n, link=4 + n) for n in range(3)]
    items += [single_item(single) for single in group]
    time = group[-1].time

    # Step the floor while the group is open, then fill the second stretch
    time += step
    items.append(marker_item(time))
    segment, time = stepped_segment(rng, time, 150, 280)
    items += segment

    # Leave a second group open, then step again and fill the last stretch
    second = [make_single(rng, time + 1000 + 200 * n, link=8 + n) for n in range(3)]
    items += [single_item(single) for single in second]
    time = second[-1].time + step
    items.append(marker_item(time))
    segment, time = stepped_segment(rng, time, 150, 280)
    items += segment
    items += [marker_item(time + window + 1), frame_item(ITEM_CLOSE, time + window + 10)]
    dut._log.info("frame from %#x to %#x, %d items", start, (time + window + 10) & TIME_MASK, len(items))

    # Compare with the model and require pairs late in the frame
    await bench.run(items, ready_prob=0.7, idle_prob=0.1)
    counts = bench.check(items)
    pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
    late = [pair for pair in pairs if ((pair[0].time - start) & TIME_MASK) >= HALF_RANGE]
    dut._log.info("%d pairs, %d of them opened 2^47 LSB or more after the start", counts["PAIRS"], len(late))
    for opener, *partners in (group, second):
        missing = [partner for partner in partners if (opener, partner) not in pairs]
        assert not missing, f"group at {opener.time:#x} open across a step lost its pairs with {missing}"
    assert len(late) > 20, f"weak stimulus: {len(late)} pairs late in the frame"


@cocotb.test()
async def test_frame_open_close(dut):
    """Empty frames, marker-only frames, open windows at close, and counter clear."""
    bench = Bench(dut, 111)
    await bench.start()
    rng = random.Random(112)
    bench.configure(window=600, policy=POLICY_TAKE_ALL)
    time = 100_000
    history = []
    for frame in range(5):
        items = [frame_item(ITEM_OPEN, time)]
        if frame == 1:
            pass
        elif frame == 2:
            items += [marker_item(time + 10 * step) for step in range(1, 6)]
        else:
            items += burst(rng, time + 100, 12, 4000)
            # Singles still inside open windows when the frame closes
            items += burst(rng, time + 4200, 4, 300)
        items.append(frame_item(ITEM_CLOSE, time + 4600))
        bench.outputs = []
        dut._log.info("frame %d with %d items", frame, len(items))
        await bench.run(items, ready_prob=0.75, idle_prob=0.3)
        bench.check(items)
        kinds = [o["kind"] for o in bench.outputs if o["kind"] != ITEM_MARKER]
        assert kinds[0] == ITEM_OPEN and kinds[-1] == ITEM_CLOSE
        history.append(bench.counters())
        # Clear between frames and check that the counters read zero
        bench.dut.counter_clear_i.value = 1
        await RisingEdge(dut.clk_i)
        bench.dut.counter_clear_i.value = 0
        await ReadOnly()
        assert all(value == 0 for value in bench.counters().values()), "counters not cleared"
        await RisingEdge(dut.clk_i)
        time += 10_000
    assert history[0]["PAIRS"] > 0 and history[1]["PAIRS"] == 0


@cocotb.test()
async def test_backpressure_stall(dut):
    """The input stalls only with a full buffer, and the floor moves while it is stalled."""
    bench = Bench(dut, 121)
    await bench.start()
    rng = random.Random(122)
    bench.configure(window=500, policy=POLICY_TAKE_ALL)
    depth = bench.depth
    items = [frame_item(ITEM_OPEN, 0)]
    time = 1000
    for _ in range(3 * depth):
        items += burst(rng, time, 2, 100, links=[1, 2])
        time += 2000
    items.append(frame_item(ITEM_CLOSE, time))

    # Output held: count the singles taken before the input stalls
    taken = await bench.run(items, stop_after=40 * depth, ready_pattern=lambda cycle: False)
    singles_taken = sum(1 for item in items[:taken] if item.kind == ITEM_SINGLE)
    dut._log.info("%d singles taken with the output held", singles_taken)
    assert singles_taken >= depth, f"input stalled after {singles_taken} singles, depth {depth}"
    assert singles_taken < len(items), "input never stalled"

    # Release the output slowly
    await bench.run(items[taken:], ready_pattern=lambda cycle: cycle % 5 == 0)
    bench.check(items)
    dut._log.info("%d markers sent while the input was stalled", bench.marker_in_stall)
    assert bench.marker_in_stall > 0, "no floor marker while the input was stalled"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during traffic, then a fresh stream from the first cycle after reset."""
    bench = Bench(dut, 131)
    await bench.start()
    rng = random.Random(132)
    bench.configure(window=500, policy=POLICY_TAKE_ALL, table=random_table(rng))
    first, time = poisson_frame(rng, 50_000, 300, 250)
    taken = await bench.run(first, ready_prob=0.6, stop_after=300)
    dut._log.info("reset after %d of %d items", taken, len(first))
    assert 0 < taken < len(first)
    bench.check(first[:taken], expect_counts=False, prefix_only=True)

    dut.rst_ni.value = 0
    dut.in_valid_i.value = 1
    dut.out_ready_i.value = 1
    for _ in range(4):
        await ReadOnly()
        assert not dut.in_ready_o.value, "input ready during reset"
        assert not dut.out_valid_o.value, "output valid during reset"
        assert all(v == 0 for v in bench.counters().values()), "counters not reset"
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.outputs = []
    second, _ = poisson_frame(rng, time + 100_000, 300, 250)
    await bench.run(second, ready_prob=0.7, idle_prob=0.1, first_cycle=True)
    bench.check(second)


@cocotb.test()
async def test_throughput(dut):
    """One single per cycle with small groups, and rated load, without an input stall."""
    bench = Bench(dut, 141)
    await bench.start()
    rng = random.Random(142)
    bench.configure(window=500, policy=POLICY_TAKE_ALL)

    # Pairs and lone singles back to back at one item per cycle
    items = [frame_item(ITEM_OPEN, 0)]
    time = 1000
    for index in range(1500):
        time += 100 if index % 3 == 1 else 900
        items.append(single_item(make_single(rng, time)))
    items.append(frame_item(ITEM_CLOSE, time + 1000))
    start = bench.cycle
    bench.stall_cycles = 0
    await bench.run(items)
    bench.check(items)
    dut._log.info("full rate: %d stall cycles over %d items", bench.stall_cycles, len(items))
    assert bench.stall_cycles <= 4, f"{bench.stall_cycles} stall cycles at one single per cycle"

    # Rated load: 0.75 singles per cycle, about 0.1 pairs per cycle
    bench.configure(window=62)
    bench.outputs = []
    bench.dut.counter_clear_i.value = 1
    await RisingEdge(dut.clk_i)
    bench.dut.counter_clear_i.value = 0
    items, _ = poisson_frame(rng, time + 10_000, 3000, 434, marker_prob=0.0, same_prob=0.0)
    bench.stall_cycles = 0
    start = bench.cycle
    await bench.run(items, idle_prob=0.25)
    counts = bench.check(items)
    cycles = bench.cycle - start
    dut._log.info("rated load: %d pairs in %d cycles, %d stall cycles", counts["PAIRS"], cycles,
                  bench.stall_cycles)
    assert bench.stall_cycles <= 4, f"{bench.stall_cycles} stall cycles at rated load"


async def counter_trace(bench, clear_at, cycles):
    """Sample the counters in every cycle from the current one, pulsing the counter clear in cycle clear_at."""
    dut = bench.dut
    trace = []
    for cycle in range(cycles):
        if cycle:
            await RisingEdge(dut.clk_i)
        dut.counter_clear_i.value = int(cycle == clear_at)
        await ReadOnly()
        trace.append(bench.counters())
    await RisingEdge(dut.clk_i)
    dut.counter_clear_i.value = 0
    return trace


async def traced_run(bench, items, clear_at, cycles):
    """Run items from the current cycle while the counters are sampled."""
    bench.outputs = []
    await RisingEdge(bench.dut.clk_i)
    sampler = cocotb.start_soon(counter_trace(bench, clear_at, cycles))
    await bench.run(items, first_cycle=True)
    trace = await sampler
    await RisingEdge(bench.dut.clk_i)
    return trace


@cocotb.test()
async def test_clear_cut(dut):
    """A counted event in the cycle of a counter clear is cleared and one in the next cycle is counted."""
    bench = Bench(dut, 151)
    await bench.start()
    rng = random.Random(152)
    bench.configure(window=500, policy=POLICY_TAKE_ALL)
    items = [frame_item(ITEM_OPEN, 0)]
    time = 1000
    for _ in range(6):
        time += 2000
        items += [single_item(make_single(rng, time + offset)) for offset in (0, 10, 20)]
    items.append(frame_item(ITEM_CLOSE, time + 1000))
    cycles = 40 * len(items)

    # Time the events without a clear
    reference = await traced_run(bench, items, None, cycles)
    counts = bench.check(items)
    assert reference[-1] == bench.counters() == counts, "counters moved after the sampled cycles"
    events = {name: {t - 1: reference[t][name] - reference[t - 1][name] for t in range(1, cycles)
                     if reference[t][name] != reference[t - 1][name]} for name in counts}
    dut._log.info("reference event cycles: %s", {name: sorted(cycles) for name, cycles in events.items()})

    # Sweep the clear across the events
    moments = sorted(set().union(*events.values()))
    pairs_seen = set()
    for clear_at in range(moments[0] - 1, moments[-1] + 2):
        await bench.clear_counters()
        trace = await traced_run(bench, items, clear_at, cycles)
        bench.check(items, expect_counts=False)
        assert trace[:clear_at + 1] == reference[:clear_at + 1], f"clear in cycle {clear_at}: traffic not repeated"
        seen = bench.counters()
        expected = {name: sum(count for cycle, count in events[name].items() if cycle > clear_at) for name in counts}
        dut._log.info("clear in cycle %d: counters %s", clear_at, seen)
        assert seen == expected, f"clear in cycle {clear_at}: counters {seen}, expected {expected}"
        pairs_seen.update(name for name in counts if clear_at in events[name] and clear_at + 1 in events[name])
    assert "PAIRS" in pairs_seen, f"no clear placed with pairs in its own cycle and the next: {pairs_seen}"


@cocotb.test()
async def test_marker_on_window_edge(dut):
    """A marker at opener + W leaves the window open for a single at that time, and one LSB later closes it.
    The output is then held while bursts around the buffer depth arrive on the window edge."""
    bench = Bench(dut, 91)
    await bench.start()
    rng = random.Random(92)
    depth = bench.depth
    for window in (62, 1000):
        bench.configure(window=window, policy=POLICY_TAKE_ALL)
        bench.outputs = []
        start = 7_000_000 * window
        opener = make_single(rng, start + 20, link=1)
        on_edge = make_single(rng, start + 20 + window, link=2)
        past_edge = make_single(rng, start + 21 + window, link=3)
        items = [frame_item(ITEM_OPEN, start), single_item(opener), marker_item(start + 20 + window),
                 single_item(on_edge), marker_item(start + 21 + window), single_item(past_edge)]

        # Send bursts of depth - 1 to depth + 1 singles spread exactly over the window
        time = start + 10 * window
        for size in (depth - 1, depth, depth + 1):
            links = [rng.randrange(24) for _ in range(size)]
            group = burst(rng, time, size - 2, window, links=links[1:-1])
            group.insert(0, single_item(make_single(rng, time, link=links[0])))
            group.append(single_item(make_single(rng, time + window, link=links[-1])))
            items += group + [marker_item(time + window)]
            time += 3 * window
        items.append(frame_item(ITEM_CLOSE, time))

        dut._log.info("window %d, %d items, output ready one cycle in five", window, len(items))
        await bench.run(items, ready_prob=0.2, max_cycles=40 * depth * depth + 4000)
        counts = bench.check(items)
        pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
        assert (opener, on_edge) in pairs, "single on the window edge after a marker there was not paired"
        assert (opener, past_edge) not in pairs, "single past the edge was paired"
        assert (on_edge, past_edge) in pairs
        assert counts["OVERFLOWS"] >= 1 and counts["MULTIPLES"] >= 2, f"weak stimulus: {counts}"
        dut._log.info("window %d: %s", window, counts)
        bench.dut.counter_clear_i.value = 1
        await RisingEdge(dut.clk_i)
        bench.dut.counter_clear_i.value = 0


async def take_all_pair(dut, seed, window):
    """Start the engine under take-all and make the two singles of a first pair."""
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 1)
    bench.configure(window=window, policy=POLICY_TAKE_ALL)
    a = make_single(rng, 10_000, link=1)
    b = make_single(rng, 10_200, link=2)
    return bench, rng, a, b


async def markers_under_held_output(bench, floor, count):
    """Hold the output while count markers step the floor, and return the markers and the last floor."""
    stalled = []
    for _ in range(count):
        floor = (floor + STALL_STEP) & TIME_MASK
        stalled.append(marker_item(floor))
    held_from = len(bench.outputs)
    taken = await bench.run(stalled, stop_after=60, ready_pattern=lambda cycle: False)
    assert taken == len(stalled), f"{taken} of {len(stalled)} markers taken with the output held"
    assert len(bench.outputs) == held_from, "an item left while the output was held"
    return stalled, floor


def pair_past_floor(rng, floor, window):
    """Two singles 300 and 450 LSB past the floor that pair, and the marker that ends their window."""
    c = make_single(rng, floor + 300, link=3)
    d = make_single(rng, floor + 450, link=4)
    return c, d, [single_item(c), single_item(d), marker_item(d.time + window + 1)]


@cocotb.test()
async def test_floor_through_output_stall(dut):
    """Markers step the input floor 5 * 2^43 LSB at a time, more than 2^47 LSB in all, while the output is held.
    The engine then sends that floor and goes on pairing."""
    window = 500
    bench, rng, a, b = await take_all_pair(dut, 171, window)
    floor = b.time + window + 1
    first = [frame_item(ITEM_OPEN, 9000), single_item(a), single_item(b), marker_item(floor)]
    await bench.run(first)

    # Hold the output while seven markers move the floor
    held_from = len(bench.outputs)
    stalled, floor = await markers_under_held_output(bench, floor, 7)

    # Release the output and pair two singles at the new floor
    c, d, rest = pair_past_floor(rng, floor, window)
    rest.append(frame_item(ITEM_CLOSE, d.time + 2000))
    await bench.run(rest)

    # Find the marker that carries the floor of the last held marker
    markers = [(position, o["event_time"]) for position, o in enumerate(bench.outputs)
               if o["kind"] == ITEM_MARKER and position >= held_from]
    jump = [position for (position, time), (_, before) in zip(markers[1:], markers)
            if time == floor and ((time - before) & TIME_MASK) > HALF_RANGE]
    assert jump, f"no marker at {floor:#x} more than 2^47 LSB past the one before: {markers}"
    dut._log.info("floor marker at output %d moved more than 2^47 LSB past the marker before it", jump[0])
    counts = bench.check(first + stalled + rest, restart=jump)
    pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
    assert pairs == [(a, b), (c, d)], f"pairs {pairs}"
    assert counts["PAIRS"] == 2


@cocotb.test()
async def test_group_open_through_output_stall(dut):
    """A group of six singles is still open when four markers step the floor 5 * 2^43 LSB each, 1.25 * 2^47 LSB in
    all, while the output is held. Its pairs and those of the singles after the stall follow the model."""
    window = 500
    bench, rng, a, b = await take_all_pair(dut, 181, window)

    # Pair two singles, then leave a group of six open
    group = [single_item(make_single(rng, 20_000 + 40 * n, link=5 + n)) for n in range(6)]
    first = [frame_item(ITEM_OPEN, 9000), single_item(a), single_item(b)] + group
    await bench.run(first)

    # Hold the output while four markers move the floor
    stalled, floor = await markers_under_held_output(bench, group[-1].single.time, 4)
    dut._log.info("floor moved 4 * %#x LSB to %#x with the output held", STALL_STEP, floor)

    # Release the output, pair two singles at the new floor and send lone singles
    _, d, rest = pair_past_floor(rng, floor, window)
    rest += [single_item(make_single(rng, d.time + 1000 + 600 * n, link=n % 24)) for n in range(40)]
    rest.append(frame_item(ITEM_CLOSE, d.time + 1000 + 600 * 40))
    await bench.run(rest)

    # Compare with the model, checking the floor afresh at each marker that jumps more than 2^47 LSB
    items = first + stalled + rest
    _, expected = coinc_model.reference(items, window, bench.policy, bench.table, bench.depth)
    dut._log.info("model counts %s, counters %s", expected, bench.counters())
    markers = [(position, o["event_time"]) for position, o in enumerate(bench.outputs) if o["kind"] == ITEM_MARKER]
    jumps = [position for (position, time), (_, before) in zip(markers[1:], markers)
             if ((time - before) & TIME_MASK) > HALF_RANGE]
    counts = bench.check(items, restart=jumps)
    assert counts["MULTIPLES"] > 0 and counts["OVERFLOWS"] == 0, f"weak stimulus: {counts}"
    dut._log.info("%d pairs in %d groups, as the model gives", counts["PAIRS"], counts["GROUPS"])


@cocotb.test()
async def test_floor_step_just_under_half_range(dut):
    """One marker steps the floor 2^47 - 1 LSB while an opener's window edge is the floor, so the floor lies
    2^47 + W - 1 LSB past the opener. The opener is closed alone, and the pairs after it follow the model."""
    window = 500
    bench, rng, a, b = await take_all_pair(dut, 191, window)
    opener = make_single(rng, 20_000, link=7)
    edge = opener.time + window
    step = edge + HALF_RANGE - 1
    items = [frame_item(ITEM_OPEN, 9000), single_item(a), single_item(b), single_item(opener),
             marker_item(edge), marker_item(step)]

    # Pair singles past the step, more of them than the buffer holds
    time = step
    for n in range(bench.depth + 8):
        time += 2000
        items += [single_item(make_single(rng, time, link=n % 12)),
                  single_item(make_single(rng, time + 200, link=12 + n % 12))]
    items.append(frame_item(ITEM_CLOSE, time + 2000))
    dut._log.info("floor at %#x, %#x LSB past the opener at %#x", step & TIME_MASK, step - opener.time, opener.time)
    await bench.run(items)
    counts = bench.check(items)
    assert counts["PAIRS"] == bench.depth + 9 and counts["OVERFLOWS"] == 0, f"counts {counts}"
    dut._log.info("%d pairs and no overflow, as the model gives", counts["PAIRS"])


@cocotb.test()
async def test_closed_openers_skip_later_singles(dut):
    """Ten singles within one window are closed by a marker while the output is held, and markers then step the
    floor 2^48 + 50 LSB past the first of them. Two singles taken before the output is released carry times
    inside the old windows modulo 2^48, and are no partners of the old openers."""
    window = 500
    bench, rng, a, b = await take_all_pair(dut, 201, window)
    group = [single_item(make_single(rng, 20_000 + 40 * n, link=5 + n)) for n in range(10)]
    first = [frame_item(ITEM_OPEN, 9000), single_item(a), single_item(b)] + group
    await bench.run(first)

    # Hold the output while seven markers step the floor 2^48 + 50 LSB past the first opener
    start = group[0].single.time
    steps = [STALL_STEP] * 6 + [(1 << 48) + 50 - 6 * STALL_STEP]
    stalled = []
    position = start
    for step in steps:
        position += step
        stalled.append(marker_item(position))
    late = [make_single(rng, position + 100, link=20), make_single(rng, position + 250, link=21)]
    stalled += [single_item(single) for single in late]
    held_from = len(bench.outputs)
    taken = await bench.run(stalled, stop_after=80, ready_pattern=lambda cycle: False)
    assert taken == len(stalled), f"{taken} of {len(stalled)} items taken with the output held"
    assert len(bench.outputs) == held_from, "an item left while the output was held"
    dut._log.info("singles at %#x and %#x taken beside openers from %#x", late[0].time, late[1].time, start)

    # Release the output and end the frame
    rest = [marker_item(late[1].time + window + 1), frame_item(ITEM_CLOSE, late[1].time + 2000)]
    await bench.run(rest)
    items = first + stalled + rest
    counts = bench.check(items)
    pairs = [(o["first"], o["second"]) for o in bench.outputs if o["kind"] == ITEM_SINGLE]
    assert (late[0], late[1]) in pairs, "the late singles were not paired"
    assert counts["MULTIPLES"] == 8 and counts["OVERFLOWS"] == 0, f"counts {counts}"
    dut._log.info("%d pairs in %d groups, as the model gives", counts["PAIRS"], counts["GROUPS"])
