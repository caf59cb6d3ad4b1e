"""bx_lor floor steps"""

from bisect import bisect_left

import cocotb

from lor_model import (DELAYED, KIND_CLOSE, KIND_MARKER, KIND_OPEN, KIND_SINGLE, PROMPT, TIME_MOD, Item, Single,
                       bin_pair)
from lor_tests import CRYSTALS, LINKS, keeping_bench, loaded_bench

HALF_RANGE = TIME_MOD >> 1
TIME_MASK = TIME_MOD - 1
SMALLEST_STEP = 1 << 40
LARGEST_STEP = HALF_RANGE - 4096
FRAME_SPAN = TIME_MOD - (1 << 26)
WINDOW = 1000


def make_pair(rng, time):
    local_bits = CRYSTALS.bit_length() - 1
    crystals = [rng.randrange(LINKS << local_bits) for _ in range(2)]
    tof = rng.randint(0, WINDOW)
    first = Single(time & TIME_MASK, crystals[0], rng.getrandbits(10), crystals[0] >> local_bits)
    second = Single((time + tof) & TIME_MASK, crystals[1], rng.getrandbits(10), crystals[1] >> local_bits)
    return Item(KIND_SINGLE, time, first, second)


class Stream:
    """One engine's items with their positions on the frame's line."""

    def __init__(self, start):
        self.items = [Item(KIND_OPEN, start)]
        self.positions = [0]
        self.time = start
        self.position = 0

    def add(self, kind, step, rng=None):
        self.time = (self.time + step) & TIME_MASK
        self.position += step
        item = make_pair(rng, self.time) if kind == KIND_SINGLE else Item(KIND_MARKER, self.time & TIME_MASK)
        self.items.append(item)
        self.positions.append(self.position)
        return len(self.items)

    def traffic(self, rng, count):
        """Pairs in non-decreasing event time with a marker before one in four."""
        for _ in range(count):
            gap = int(rng.expovariate(1 / 200)) if rng.random() < 0.8 else 0
            if rng.random() < 0.25:
                self.add(KIND_MARKER, rng.randrange(gap + 1))
                gap = 0
            self.add(KIND_SINGLE, gap, rng)

    def steps(self, rng, distance, pairs=0.0):
        """Steps below 2^47 LSB that add up to distance, each a marker or, with probability pairs, a pair."""
        moved = 0
        while moved < distance:
            step = min(rng.randint(SMALLEST_STEP, LARGEST_STEP), distance - moved) or 1
            moved += step
            self.add(KIND_SINGLE if rng.random() < pairs else KIND_MARKER, step, rng)


def expected_records(geo, streams):
    """Pair records and bin increments in merge order, by position on the frame's line, and the drop counts."""
    keyed = []
    for pair_class, stream in enumerate(streams):
        for order, (item, position) in enumerate(zip(stream.items, stream.positions)):
            if item.kind == KIND_SINGLE:
                keyed.append((position, pair_class, order, item))
    keyed.sort(key=lambda entry: entry[:3])
    records, bins = [], []
    drops = {"ring": 0, "radial": 0}
    for position, pair_class, _, item in keyed:
        reason, result = bin_pair(geo, item, pair_class)
        if reason:
            drops[reason] += 1
        else:
            records.append((result[0], position))
            bins.append((pair_class, result[1]))
    return records, bins, drops


def check_records(bench, geo, streams, drops_before):
    """Compare pairs, increments, drops and markers of one frame with the model."""
    dut = bench.dut
    records, bins, drops = expected_records(geo, streams)
    got = bench.records
    kinds = [record["kind"] for record in got]
    assert kinds and kinds[0] == KIND_OPEN and kinds[-1] == KIND_CLOSE, f"frame items out of place: {kinds[:3]}"
    assert kinds.count(KIND_OPEN) == 1 and kinds.count(KIND_CLOSE) == 1, "more than one open or close"

    # Pairs in merge order with every field
    pairs = [record for record in got if record["kind"] == KIND_SINGLE]
    assert len(pairs) == len(records), f"{len(pairs)} pair records, expected {len(records)}"
    for number, (seen, (expected, _)) in enumerate(zip(pairs, records)):
        assert seen == expected, f"pair record {number}: got {seen}, expected {expected}"

    # Markers carry an input's floor or the time of its next pair, move forward and never pass a later pair
    floors = {streams[0].items[0].time: [0]}
    for stream in streams:
        for item, position in zip(stream.items, stream.positions):
            floors.setdefault(item.time, []).append(position)
    for choices in floors.values():
        choices.sort()
    last = None
    pair_number = 0
    markers = 0
    for number, record in enumerate(got):
        if record["kind"] == KIND_MARKER:
            choices = floors.get(record["event_time"], [])
            index = bisect_left(choices, last + 1 if last is not None else 0)
            assert index < len(choices), f"record {number}: marker {record['event_time']:#x} is no later input time"
            last = choices[index]
            markers += 1
        elif record["kind"] == KIND_SINGLE:
            position = records[pair_number][1]
            pair_number += 1
            assert last is None or position >= last, f"record {number}: pair {last - position} LSB before the marker"
    final = min(stream.positions[-1] for stream in streams)
    assert last == final, f"last record marker at {last}, merged floor at {final}"

    # Bin stream: the same pairs, then the close item
    assert bench.bins and bench.bins[-1][0] == 1, "bin stream does not end with a close item"
    assert [b for b in bench.bins if b[0] == 1] == [bench.bins[-1]], "extra close items on the bin stream"
    seen_bins = [(c, a) for _, c, a in bench.bins[:-1]]
    assert seen_bins == bins, f"{len(seen_bins)} increments differ from the {len(bins)} expected"

    ring = dut.ring_drops_o.value.to_unsigned() - drops_before[0]
    radial = dut.radial_drops_o.value.to_unsigned() - drops_before[1]
    assert (ring, radial) == (drops["ring"], drops["radial"]), f"drops {ring}, {radial}, expected {drops}"
    return len(records), len(records) + drops["ring"] + drops["radial"], markers


async def close_and_check(bench, geo, streams, drops_before, label):
    """Close the frame on both inputs, wait for the close on both outputs and check its records against the model."""
    for pair_class, stream in enumerate(streams):
        queue = bench.prompt_queue if pair_class == PROMPT else bench.delayed_queue
        queue.append(Item(KIND_CLOSE, (stream.time + 1000) & TIME_MASK).packed(pair_class))

    def closed():
        return (bench.records and bench.records[-1]["kind"] == KIND_CLOSE and bench.bins and
                bench.bins[-1][0] == 1)

    await bench.wait_until(closed, f"{label}: frame close on both outputs")
    await bench.clocks(5)
    kept, total, markers = check_records(bench, geo, streams, drops_before)
    bench.log.info("%s: %d of %d pairs kept and %d markers as the model gives", label, kept, total, markers)
    return kept, total


async def stepped_frame(bench, geo, rng, label):
    """Send one frame with a step in it. The record output is held while one input's head waits and the other input's
    floor moves 2^47 LSB or more past it, or while both floors move past the last marker. The steps add up to less
    than 2^48 - 2^24 LSB, the longest frame."""
    start = rng.getrandbits(48)
    streams = [Stream(start), Stream(start)]
    drops_before = (bench.dut.ring_drops_o.value.to_unsigned(), bench.dut.radial_drops_o.value.to_unsigned())
    bench.records.clear()
    bench.bins.clear()
    sent = [0, 0]

    async def send(hold=0):
        bench.prompt_queue.extend(item.packed(PROMPT) for item in streams[PROMPT].items[sent[PROMPT]:])
        bench.delayed_queue.extend(item.packed(DELAYED) for item in streams[DELAYED].items[sent[DELAYED]:])
        sent[:] = [len(stream.items) for stream in streams]
        if hold:
            bench.record_ready = lambda cycle: False
            await bench.clocks(hold)
            bench.record_ready = lambda cycle: rng.random() < 0.8
        else:
            await bench.wait_until(lambda: not bench.prompt_queue and not bench.delayed_queue,
                                   f"{label}: inputs taken")

    def meet(extra=1):
        """Bring both inputs to one place past their last pairs with a marker, so the merge can pass every pair."""
        ahead = max(stream.position for stream in streams) + extra
        for stream in streams:
            stream.add(KIND_MARKER, ahead - stream.position)

    for stream in streams:
        stream.traffic(rng, rng.randint(20, 60))
    meet()
    await send()

    # Step one input past the other's waiting head, or both inputs, with the record output held
    distance = rng.randint(HALF_RANGE, FRAME_SPAN)
    mode = rng.choice(["prompt waits", "delayed waits", "both step"])
    if mode == "both step":
        for stream in streams:
            stream.steps(rng, distance, pairs=0.3)
    else:
        waiting = streams[PROMPT if mode == "prompt waits" else DELAYED]
        moving = streams[DELAYED if mode == "prompt waits" else PROMPT]
        for _ in range(rng.randint(1, 3)):
            waiting.add(KIND_SINGLE, rng.randrange(100), rng)
        moving.steps(rng, distance, pairs=rng.choice([0.0, 0.3]))
    hold = rng.randint(100, 1500)
    bench.log.info("%s: %s %#x LSB with the record output held %d cycles", label, mode, distance, hold)
    await send(hold)

    # Let the waiting input catch up in steps
    ahead = max(stream.position for stream in streams)
    for stream in streams:
        stream.steps(rng, ahead - stream.position)

    # Let the last floor out, then close on both inputs
    for stream in streams:
        stream.traffic(rng, rng.randint(5, 20))
    meet(WINDOW)
    await send()
    await bench.clocks(300)
    return await close_and_check(bench, geo, streams, drops_before, label)


async def floor_steps(dut, seed, frames=5):
    bench, geo = await loaded_bench(dut, seed)
    rng = bench.rng
    bench.bin_ready = lambda cycle: rng.random() < 0.9
    bench.record_ready = lambda cycle: rng.random() < 0.8
    kept = total = 0
    for frame in range(frames):
        counts = await stepped_frame(bench, geo, rng, f"seed {seed}, frame {frame}")
        kept += counts[0]
        total += counts[1]
    assert total > 300 and kept > 10, f"weak stimulus: {kept} of {total} pairs kept"


@cocotb.test()
async def test_steps_seed_1(dut):
    """Floor steps of 2^47 LSB or more in a frame on either input or both, with the record output held through
    each."""
    await floor_steps(dut, 501)


@cocotb.test()
async def test_steps_seed_2(dut):
    """Floor steps with a second seed."""
    await floor_steps(dut, 502)


@cocotb.test()
async def test_steps_seed_3(dut):
    """Floor steps with a third seed."""
    await floor_steps(dut, 503)


async def far_step_frame(bench, geo, rng, label, far_kind, hold):
    """Send one frame in which the prompt input sends a pair and then a pair or marker 2^47 LSB or more later, while
    the delayed input sends pairs between the two in smaller steps."""
    start = rng.getrandbits(48)
    streams = [Stream(start), Stream(start)]
    prompt, delayed = streams
    drops_before = (bench.dut.ring_drops_o.value.to_unsigned(), bench.dut.radial_drops_o.value.to_unsigned())
    bench.records.clear()
    bench.bins.clear()

    # Traffic on both inputs, then the far step on the prompt input
    for stream in streams:
        stream.traffic(rng, rng.randint(20, 40))
    prompt.add(KIND_SINGLE, rng.randrange(100), rng)
    far = rng.randint(HALF_RANGE, HALF_RANGE + (HALF_RANGE >> 1))
    prompt.add(far_kind, far, rng)

    # Delayed pairs near the prompt pair and in steps up to the far item and past it
    delayed.traffic(rng, rng.randint(5, 15))
    delayed.steps(rng, prompt.position - delayed.position + rng.randrange(-1000, 1000), pairs=0.4)

    # Pairs after the step, then the last floor and the close
    for stream in streams:
        stream.traffic(rng, rng.randint(5, 20))
    ahead = max(stream.position for stream in streams) + WINDOW
    for stream in streams:
        stream.add(KIND_MARKER, ahead - stream.position)
    bench.log.info("%s: prompt %s %#x LSB after its pair, record output %s", label,
                   "pair" if far_kind == KIND_SINGLE else "marker", far, "held" if hold else "free")

    if hold:
        bench.record_ready = lambda cycle: False
    bench.prompt_queue.extend(item.packed(PROMPT) for item in prompt.items)
    bench.delayed_queue.extend(item.packed(DELAYED) for item in delayed.items)
    if hold:
        await bench.clocks(rng.randint(300, 1200))
        bench.record_ready = lambda cycle: rng.random() < 0.8

    # Let the last floor out, then close on both inputs
    await bench.wait_until(lambda: not bench.prompt_queue and not bench.delayed_queue, f"{label}: inputs taken")
    await bench.clocks(300)
    return await close_and_check(bench, geo, streams, drops_before, label)


@cocotb.test()
async def test_far_prompt_steps(dut):
    """The prompt input steps 2^47 LSB or more between two items, a pair then a pair or a marker, with the record
    output free and held, and the pairs and markers leave as the model gives."""
    bench, geo = await keeping_bench(dut, 504)
    rng = bench.rng
    bench.bin_ready = lambda cycle: rng.random() < 0.9
    bench.record_ready = lambda cycle: rng.random() < 0.8
    kept = total = 0
    for repeat in range(2):
        for far_kind in (KIND_SINGLE, KIND_MARKER):
            for hold in (False, True):
                counts = await far_step_frame(bench, geo, rng, f"far step {repeat}", far_kind, hold)
                kept += counts[0]
                total += counts[1]
    assert kept > 400, f"weak stimulus: {kept} of {total} pairs kept"
