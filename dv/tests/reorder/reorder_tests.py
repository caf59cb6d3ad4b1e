"""cocotb tests of bx_reorder against the lane reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from lane_model import (DEPTH, ERA_MASK, HALF, ITEM_MARKER, ITEM_SINGLE, KIND_NAMES, LONG_MASK, TIME_W,
                        ReorderModel, era, pack, precedes, unpack, wrap)

HORIZON = 10240
DISORDER = 8000
CYCLE_LSB = 326
STALL_STEP = 5 << 43
COUNTER_LATE, COUNTER_OVERFLOW, COUNTER_RELEASED = 0, 1, 2


class Bench:
    """Drives one lane, records every output and the floor of every cycle.

    Times are long times counted from the era of the last reset cycle, so era(t) is the era the lane's own count
    gives t. The bench sends each item's era beside it and keeps the time base as a long time too.
    """

    def __init__(self, dut, timebase, ready_rate=1.0, seed=1):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.timebase = wrap(timebase)
        self.ready_rate = ready_rate
        self.valid_rate = 1.0
        self.cycle = 0
        self.queue = []
        self.offer = None
        self.accepted = []  # (cycle, kind, time, tag)
        self.outputs = []  # (cycle, kind, time, tag)
        self.floors = {}
        self.floor_eras = {}
        self.timebases = {}  # long time base of every cycle
        self.long_times = {}  # long time of every single pushed, by tag
        self.in_ready_low = 0
        self.enable = 1

    async def start(self):
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, 2604, unit="ps").start())
        self.dut.in_valid_i.value = 0
        self.dut.in_item_i.value = 0
        self.dut.in_era_i.value = 0
        self.dut.out_ready_i.value = 0
        self.dut.enable_i.value = 1
        self.dut.horizon_i.value = HORIZON
        self.dut.timebase_i.value = self.timebase
        await self.reset()

    def next_reset_time(self, cycles):
        """Time base that the last cycle of a reset of this length will carry."""
        return wrap(self.timebase + (cycles - 1) * CYCLE_LSB)

    async def reset(self, cycles=3):
        """Assert reset between edges, release it after cycles edges and sample the first cycle."""
        await Timer(100, unit="ps")
        self.dut.rst_ni.value = 0
        self.dut.in_valid_i.value = 0
        self.offer = None
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            # Count eras from the time base this edge samples
            self.reset_time = wrap(self.timebase)
            self.timebase = self.reset_time
            self._tick_timebase()
        self.dut.rst_ni.value = 1
        self.log.info("reset released, time base of the last reset cycle %#x", self.reset_time)
        await self._cycle()
        return self.reset_time

    def _tick_timebase(self):
        self.timebase += CYCLE_LSB
        self.dut.timebase_i.value = wrap(self.timebase)

    def push(self, kind, time, tag=0):
        self.queue.append((kind, time, tag))
        if kind == ITEM_SINGLE:
            self.long_times[tag] = time

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        self._tick_timebase()
        await self._cycle()

    async def _cycle(self):
        """Drive this cycle's inputs and record its handshakes and floor."""
        if self.offer is None and self.queue and self.rng.random() < self.valid_rate:
            self.offer = self.queue.pop(0)
        if self.offer is not None:
            kind, time, tag = self.offer
            self.dut.in_valid_i.value = 1
            self.dut.in_item_i.value = pack(kind, time, link=3, crystal=tag & 0x3FFFF, energy=tag >> 18)
            self.dut.in_era_i.value = era(time)
        else:
            self.dut.in_valid_i.value = 0
        self.dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
        self.dut.enable_i.value = self.enable
        await ReadOnly()
        self.floors[self.cycle] = int(self.dut.lane_floor_o.value)
        self.floor_eras[self.cycle] = int(self.dut.lane_floor_era_o.value)
        self.timebases[self.cycle] = self.timebase
        if self.offer is not None:
            if int(self.dut.in_ready_o.value):
                kind, time, tag = self.offer
                self.accepted.append((self.cycle, kind, time, tag))
                self.offer = None
            else:
                self.in_ready_low += 1
        if int(self.dut.out_valid_o.value) and int(self.dut.out_ready_i.value):
            kind, time, _, crystal, energy = unpack(int(self.dut.out_item_o.value))
            self.outputs.append((self.cycle, kind, time, crystal | (energy << 18)))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Run until the input queue is empty and the output has been quiet for a while."""
        quiet = 0
        count = 0
        while self.queue or self.offer is not None or quiet < 40:
            before = len(self.outputs)
            await self.step()
            quiet = quiet + 1 if len(self.outputs) == before else 0
            count += 1
            assert count < limit, f"watchdog: no progress after {limit} cycles"

    def long_floor(self, cycle):
        """Lane floor of a cycle as a long time, from the floor and its era."""
        return (self.floor_eras[cycle] << TIME_W) | self.floors[cycle]

    def counters(self):
        value = int(self.dut.counters_o.value)
        return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(3)]

    def singles_out(self):
        return [(t, tag) for _, kind, t, tag in self.outputs if kind == ITEM_SINGLE]

    def check_stream(self, since=0):
        """Check order, marker placement and that the floor never passed a single in flight."""
        last = None
        for cycle, kind, time, _ in self.outputs[since:]:
            assert kind in (ITEM_SINGLE, ITEM_MARKER), f"unexpected {KIND_NAMES[kind]} at cycle {cycle}"
            if last is not None:
                assert not precedes(time, last), (
                    f"cycle {cycle}: {KIND_NAMES[kind]} {time:#x} precedes the previous item {last:#x}")
            last = time
        markers = [time for _, kind, time, _ in self.outputs[since:] if kind == ITEM_MARKER]
        for a, b in zip(markers, markers[1:]):
            assert a != b, f"marker {a:#x} sent twice in a row"
        out_cycle = {}
        for cycle, kind, time, tag in self.outputs:
            if kind == ITEM_SINGLE:
                out_cycle[tag] = cycle
        first_cycle = self.outputs[since][0] if since < len(self.outputs) else 0
        for cycle, kind, time, tag in self.accepted:
            if kind != ITEM_SINGLE or tag not in out_cycle or cycle < first_cycle:
                continue
            for c in range(cycle + 2, out_cycle[tag] + 1):
                floor = self.floors[c]
                assert not precedes(time, floor), (
                    f"cycle {c}: lane floor {floor:#x} passed single {tag} at {time:#x}, "
                    f"accepted in cycle {cycle} and sent in cycle {out_cycle[tag]}")


def model_for(bench):
    return ReorderModel(bench.reset_time, HORIZON)


def random_lane(rng, start, count, tag_base=0):
    """Singles with arrival disorder below 64 ns and heartbeats that keep their promise."""
    times = []
    t = start
    for _ in range(count):
        t += 0 if rng.random() < 0.1 else rng.randint(500, 1500)
        times.append(t)
    arrival = sorted(range(count), key=lambda i: times[i] + rng.randint(0, DISORDER))
    items = []
    for position, index in enumerate(arrival):
        items.append((ITEM_SINGLE, times[index], tag_base + index))
        if rng.random() < 0.05:
            pending = [times[i] for i in arrival[position + 1:]] or [times[index]]
            items.append((ITEM_MARKER, min(pending) + rng.randint(0, DISORDER), 0))
    return items, times


def queue_items(bench, model, items, held=False):
    """Push items to the lane and the model, and with held, check that the model holds every single."""
    for kind, time, tag in items:
        bench.push(kind, time, tag)
        if kind == ITEM_SINGLE:
            outcome = model.single(time, tag)
            assert not held or outcome == "held", f"stimulus error: model says {outcome} for single {tag}"
        else:
            model.beat(time)


async def feed_and_check(bench, items, model):
    start = len(bench.outputs)
    queue_items(bench, model, items)
    await bench.drain()
    bench.check_stream(start)
    return start


async def settled_lane(dut, timebase, seed):
    """Start a lane and release one single ahead of a heartbeat, which is returned."""
    bench = Bench(dut, timebase=timebase, ready_rate=1.0, seed=seed)
    await bench.start()
    model = model_for(bench)
    base = bench.reset_time
    beat = base + 50000
    await feed_and_check(bench, [(ITEM_SINGLE, base + 1000, 1), (ITEM_MARKER, beat, 0)], model)
    assert bench.outputs[-1][1:3] == (ITEM_MARKER, wrap(beat - HORIZON)), f"floor not sent: {bench.outputs[-1]}"
    return bench, model, beat


async def beats_under_held_output(bench, model, beat, count):
    """Hold the output while count heartbeats step the newest time forward, and return the last one."""
    held_from = len(bench.outputs)
    bench.ready_rate = 0.0
    model.hold_output()
    for _ in range(count):
        beat += STALL_STEP
        queue_items(bench, model, [(ITEM_MARKER, beat, 0)])
    await bench.run(40)
    assert len(bench.outputs) == held_from, "an item left while the output was held"
    return beat


def check_steps(bench, since, last):
    """Check that every item sent from output since on lies less than 2^47 LSB past the item before it, with last
    the long time of the item before, and return the long time of the last item.

    A single is placed at its own long time and a marker at the nearest time past the item before. A marker that
    hides a step of 2^48 LSB or more therefore shows when the caller compares the result with the model's floor.
    """
    for cycle, kind, time, tag in bench.outputs[since:]:
        if kind == ITEM_SINGLE:
            long_time = bench.long_times[tag]
            assert wrap(long_time) == time, f"cycle {cycle}: single {tag} left at {time:#x}"
        else:
            long_time = last + wrap(time - last)
        step = long_time - last
        assert 0 <= step < HALF, (
            f"cycle {cycle}: {KIND_NAMES[kind]} at {long_time:#x} lies {step:#x} LSB past {last:#x}")
        last = long_time
    return last


def check_against_model(bench, model):
    """Compare the singles out and the counters with the model."""
    got = bench.singles_out()
    expected = [(wrap(t), tag) for t, tag in model.released]
    assert got == expected, f"singles {got}, model {expected}"
    expected = [len(model.late), model.overflows, len(model.released)]
    assert bench.counters() == expected, f"counters {bench.counters()}, model {expected}"
    return got


@cocotb.test()
async def test_random_disorder(dut):
    """Random singles with 64 ns disorder, equal times, heartbeats and backpressure."""
    bench = Bench(dut, timebase=(1 << 47) + 12345, ready_rate=0.8, seed=11)
    bench.valid_rate = 0.4
    await bench.start()
    model = model_for(bench)
    rng = random.Random(5)
    items, times = random_lane(rng, bench.reset_time + 4000, 3000)
    dut._log.info("feeding %d items", len(items))
    queue_items(bench, model, items, held=True)
    queue_items(bench, model, [(ITEM_MARKER, max(times) + 4 * HORIZON, 0)])
    await bench.drain()
    bench.check_stream()

    first = bench.outputs[0]
    assert first[1] == ITEM_MARKER and first[2] == wrap(bench.reset_time - HORIZON), (
        f"first item {first} is not the initial floor {wrap(bench.reset_time - HORIZON):#x}")
    arrival = {tag: position for position, (kind, _, tag) in enumerate(items) if kind == ITEM_SINGLE}
    expected = sorted(((wrap(times[i]), i) for i in range(len(times))), key=lambda e: (times[e[1]], arrival[e[1]]))
    got = bench.singles_out()
    assert len(got) == len(expected), f"{len(got)} singles out, {len(expected)} expected"
    assert [tag for _, tag in got] == [tag for t, tag in expected], "singles left out of (time, arrival) order"
    assert got == [(wrap(t), tag) for t, tag in model.released], "release order differs from the model"
    last = bench.outputs[-1]
    assert last[1] == ITEM_MARKER and last[2] == wrap(model.floor), (
        f"final floor {last[2]:#x}, model {model.floor:#x}")
    assert bench.long_floor(bench.cycle) == model.floor & LONG_MASK, f"long floor {bench.long_floor(bench.cycle):#x}"
    assert bench.counters() == [0, 0, len(times)], f"counters {bench.counters()}"
    dut._log.info("%d singles in order, %d markers, %d cycles with in_ready low", len(got),
                  sum(1 for o in bench.outputs if o[1] == ITEM_MARKER), bench.in_ready_low)


@cocotb.test()
async def test_late_singles(dut):
    """Singles below the last floor sent are dropped and counted; a single at the floor is kept."""
    bench = Bench(dut, timebase=0x7FFF_FFFF_0000, ready_rate=0.8, seed=12)
    await bench.start()
    model = model_for(bench)
    base = bench.reset_time
    beat = base + 50000
    await feed_and_check(bench, [(ITEM_SINGLE, base + 1000, 1), (ITEM_SINGLE, base + 2000, 2),
                                 (ITEM_MARKER, beat, 0)], model)
    floor = beat - HORIZON
    assert bench.outputs[-1][1:3] == (ITEM_MARKER, wrap(floor)), f"floor not sent: {bench.outputs[-1]}"
    assert model.floor == floor

    # One below the floor, one at it, one far below
    cases = [(floor - 1, 10, "late"), (floor, 11, "held"), (floor - 30000, 12, "late")]
    for time, tag, outcome in cases:
        assert model.single(time, tag) == outcome
        bench.push(ITEM_SINGLE, time, tag)
        await bench.drain()
    assert bench.counters()[COUNTER_LATE] == 2, f"late count {bench.counters()}"
    assert [tag for _, tag in bench.singles_out()] == [1, 2], "held single left early or late single sent"

    # Releasing the kept single, then a single below it is late
    queue_items(bench, model, [(ITEM_MARKER, floor + HORIZON + 1, 0)])
    await bench.drain()
    assert [tag for _, tag in bench.singles_out()] == [1, 2, 11]
    bench.push(ITEM_SINGLE, floor, 13)
    assert model.single(floor, 13) == "late"
    await bench.drain()
    bench.check_stream()
    assert bench.counters() == [3, 0, 3], f"counters {bench.counters()}"
    assert sorted(model.late) == [10, 12, 13]


@cocotb.test()
async def test_overflow(dut):
    """A 33rd single releases the oldest at once and raises the floor to it."""
    bench = Bench(dut, timebase=0x1234_5678_9ABC, ready_rate=1.0, seed=13)
    await bench.start()
    model = model_for(bench)
    base = bench.reset_time + 100
    times = [base + 200 * ((i * 7) % 33) for i in range(33)]
    items = [(ITEM_SINGLE, t, i) for i, t in enumerate(times)]
    await feed_and_check(bench, items, model)
    assert bench.counters()[COUNTER_OVERFLOW] == 1 and model.overflows == 1
    oldest = min(range(33), key=lambda i: (times[i], i))
    assert bench.singles_out() == [(wrap(times[oldest]), oldest)], f"released {bench.singles_out()}"
    assert bench.floors[bench.cycle] == wrap(times[oldest]), "floor not raised to the released single"

    # Below the released single is late, at it is kept
    assert model.single(times[oldest] - 1, 40) == "late"
    bench.push(ITEM_SINGLE, times[oldest] - 1, 40)
    await bench.drain()
    assert bench.counters()[COUNTER_LATE] == 1

    # Output stalled: a full buffer holds the input instead of losing singles
    bench.ready_rate = 0.0
    queue_items(bench, model, [(ITEM_SINGLE, base + 50 + 200 * i, 100 + i) for i in range(6)])
    await bench.run(60)
    assert bench.in_ready_low > 0, "in_ready never fell with a full buffer and a stalled output"
    bench.ready_rate = 0.6
    queue_items(bench, model, [(ITEM_MARKER, base + 100000, 0)])
    await bench.drain()
    bench.check_stream()
    assert bench.singles_out() == [(wrap(t), tag) for t, tag in model.released], "overflow order differs from model"
    assert bench.counters() == [1, model.overflows, len(model.released)], f"counters {bench.counters()}"
    dut._log.info("%d overflows, %d cycles with in_ready low", model.overflows, bench.in_ready_low)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic, with a single offered in the first cycle after reset."""
    bench = Bench(dut, timebase=0xFFFF_FFF0_0000, ready_rate=0.7, seed=14)
    await bench.start()
    rng = random.Random(6)
    items, _ = random_lane(rng, bench.reset_time + 2000, 400)
    for kind, time, tag in items:
        bench.push(kind, time, tag)
    await bench.run(150)
    assert bench.singles_out(), "nothing released before the reset"
    bench.queue.clear()

    # Queue the next traffic so that a single is offered in the first cycle after reset
    reset_time = bench.next_reset_time(2)
    model = ReorderModel(reset_time, HORIZON)
    items, times = random_lane(rng, reset_time + 500, 300, tag_base=1000)
    queue_items(bench, model, items, held=True)
    queue_items(bench, model, [(ITEM_MARKER, max(times) + 3 * HORIZON, 0)])
    bench.outputs.clear()
    bench.accepted.clear()
    bench.floors.clear()
    bench.cycle = 0
    bench.valid_rate = 1.0
    await bench.reset(cycles=2)
    bench.valid_rate = 0.4
    bench.ready_rate = 0.8
    assert bench.reset_time == reset_time
    assert bench.accepted and bench.accepted[0][0] == 0, "single not accepted in the first cycle after reset"
    assert bench.counters() == [0, 0, 0], "counters not cleared by reset"
    await bench.drain()
    bench.check_stream()
    assert bench.outputs[0][1:3] == (ITEM_MARKER, wrap(bench.reset_time - HORIZON))
    assert bench.singles_out() == [(wrap(t), tag) for t, tag in model.released]
    assert bench.counters() == [0, 0, len(times)], f"counters {bench.counters()}"


@cocotb.test()
async def test_enable_reload(dut):
    """Link enable loads the newest time from the time base and sends a new initial floor."""
    bench = Bench(dut, timebase=0x0000_1000_0000, ready_rate=0.9, seed=15)
    await bench.start()
    await bench.run(10)
    bench.enable = 0
    await bench.run(20)
    bench.enable = 1
    await bench.step()
    enable_time = bench.timebase
    await bench.run(10)
    markers = [t for _, kind, t, _ in bench.outputs if kind == ITEM_MARKER]
    assert markers[-1] == wrap(enable_time - HORIZON), (
        f"floor after enable {markers[-1]:#x}, expected {wrap(enable_time - HORIZON):#x}")
    assert int(dut.lane_floor_o.value) == wrap(enable_time - HORIZON)


@cocotb.test()
async def test_disabled_floor_ahead(dut):
    """A disabled lane's floor is infinite, so it never precedes a time ahead of the time base."""
    bench = Bench(dut, timebase=0xFFFF_FFF0_0000, ready_rate=1.0, seed=17)
    await bench.start()
    await bench.run(10)
    bench.log.info("disable the lane at time base %#x", bench.timebase)
    bench.enable = 0
    await bench.run(4)
    checked = 0
    for _ in range(40):
        await bench.step()
        floor = int(dut.lane_floor_o.value)
        for lead in (1, 10_000, 1 << 30, 1 << 46):
            swap_time = wrap(bench.timebase + lead)
            assert not precedes(floor, swap_time), (
                f"cycle {bench.cycle}: disabled lane floor {floor:#x} precedes {swap_time:#x}, "
                f"{lead} LSB ahead of the time base")
            checked += 1
    bench.log.info("floor checked against %d times ahead of the time base, across the 2^48 wrap", checked)
    bench.enable = 1
    await bench.step()
    enable_time = bench.timebase
    await bench.run(4)
    assert int(dut.lane_floor_o.value) == wrap(enable_time - HORIZON), "floor not reloaded at the enable"


@cocotb.test()
async def test_saturated_backpressure(dut):
    """Input faster than the output: overflows and late drops, but order and conservation hold."""
    bench = Bench(dut, timebase=0x4000_0000_0000, ready_rate=0.5, seed=16)
    await bench.start()
    rng = random.Random(7)
    items, times = random_lane(rng, bench.reset_time + 3000, 1500)
    for kind, time, tag in items:
        bench.push(kind, time, tag)
    bench.push(ITEM_MARKER, max(times) + 4 * HORIZON)
    await bench.drain()
    bench.check_stream()
    got = bench.singles_out()
    tags = [tag for _, tag in got]
    assert len(set(tags)) == len(tags), "a single left twice"
    assert all(wrap(times[tag]) == t for t, tag in got), "a single changed its time"
    late, overflows, released = bench.counters()
    assert released == len(got) and late == len(times) - len(got), f"counters {bench.counters()}, {len(got)} out"
    assert overflows > 0, "stimulus did not overflow the buffer"
    dut._log.info("%d released, %d late, %d overflows, %d cycles with in_ready low", released, late, overflows,
                  bench.in_ready_low)


@cocotb.test()
async def test_disable_drops_offer(dut):
    """An item on offer when the lane is disabled is dropped, so the reloaded floor comes out first after the enable."""
    bench = Bench(dut, timebase=0x0000_2000_0000, ready_rate=0.0, seed=18)
    await bench.start()
    await bench.run(10)
    assert int(dut.out_valid_o.value), "no item on offer before the disable"
    offered = unpack(int(dut.out_item_o.value))
    bench.log.info("disable the lane for one cycle with a %s at %#x on offer", KIND_NAMES[offered[0]], offered[1])
    bench.enable = 0
    await bench.step()
    bench.enable = 1
    await bench.step()
    enable_time = bench.timebase
    model = ReorderModel(enable_time, HORIZON)
    reload_floor = model.floor

    # Send singles after the enable and move the newest time past all of them
    bench.ready_rate = 1.0
    items = [(ITEM_SINGLE, enable_time - HORIZON + 100 + 50 * index, index) for index in range(4)]
    items.append((ITEM_MARKER, enable_time + 5000, 0))
    queue_items(bench, model, items)
    await bench.drain()
    bench.check_stream()
    first = bench.outputs[0]
    assert first[1:3] == (ITEM_MARKER, wrap(reload_floor)), (
        f"first item after the enable is a {KIND_NAMES[first[1]]} at {first[2]:#x}, "
        f"expected the reloaded floor {reload_floor:#x}")
    check_against_model(bench, model)
    assert bench.counters() == [0, 0, len(model.released)], f"counters {bench.counters()}"


@cocotb.test()
async def test_late_behind_newest(dut):
    """A single that arrives right after the item that moved T and precedes the new T - HORIZON is late."""
    # Settle the lane with one single released and the floor at a heartbeat less HORIZON
    bench, model, beat = await settled_lane(dut, 0x3000_0000_0000, seed=19)
    assert bench.outputs[-1][1:3] == (ITEM_MARKER, wrap(beat - HORIZON)), f"floor not sent: {bench.outputs[-1]}"

    # A heartbeat, then in the next cycle a single below its T - HORIZON and above the floor sent
    beat += 40000
    behind_beat = beat - HORIZON - 100
    bench.log.info("heartbeat at %#x, then a single %d LSB below its T - HORIZON", beat, 100)
    start = await feed_and_check(bench, [(ITEM_MARKER, beat, 0), (ITEM_SINGLE, behind_beat, 2)], model)
    assert model.late == [2], f"stimulus error: model late {model.late}"
    accepted = [(cycle, tag) for cycle, kind, _, tag in bench.accepted if kind == ITEM_SINGLE and tag == 2]
    beat_cycle = max(cycle for cycle, kind, time, _ in bench.accepted if kind == ITEM_MARKER and time == beat)
    assert accepted and accepted[0][0] == beat_cycle + 1, "single not offered in the cycle after the heartbeat"

    # A single that moves T, then in the next cycle a single below its T - HORIZON
    newest = beat + 40000
    behind_single = newest - HORIZON - 100
    bench.log.info("single at %#x, then a single %d LSB below its T - HORIZON", newest, 100)
    await feed_and_check(bench, [(ITEM_SINGLE, newest, 3), (ITEM_SINGLE, behind_single, 4)], model)
    assert model.late == [2, 4], f"stimulus error: model late {model.late}"

    # Release everything and compare with the model
    queue_items(bench, model, [(ITEM_MARKER, newest + 4 * HORIZON, 0)])
    await bench.drain()
    bench.check_stream(start)
    got = check_against_model(bench, model)
    bench.log.info("%d singles released and %d late, as the model gives", len(got), len(model.late))


@cocotb.test()
async def test_heartbeats_through_stall(dut):
    """Heartbeats move the floor more than 2^47 LSB in steps of 5 * 2^43 while the output is held, then the lane goes on."""
    # Settle the lane with one single released
    bench, model, beat = await settled_lane(dut, 0x2000_0000_0000, seed=20)
    held_from = len(bench.outputs)
    markers_from = len(model.markers)
    last_sent = beat - HORIZON

    # Hold the output while seven heartbeats step the newest time forward
    beat = await beats_under_held_output(bench, model, beat, 7)
    assert bench.long_floor(bench.cycle) == model.floor & LONG_MASK, (
        f"floor {bench.long_floor(bench.cycle):#x} under the held output, model {model.floor:#x}")
    bench.log.info("floor moved to %#x with the output held, newest time %#x", model.floor, model.newest)

    # Release the output: the item on offer leaves, then the markers the model gives
    bench.ready_rate = 1.0
    model.free_output()
    await bench.run(30)
    after = bench.outputs[held_from:]
    expected = [wrap(t) for t in model.markers[markers_from:]]
    assert [kind for _, kind, _, _ in after] == [ITEM_MARKER] * len(expected), f"items after the stall {after}"
    assert [time for _, _, time, _ in after] == expected, (
        f"markers {[hex(t) for _, _, t, _ in after]}, model {[hex(t) for t in expected]}")
    assert after[-1][2] == wrap(model.floor) and model.floor == beat - HORIZON, (
        f"floor sent {after[-1][2]:#x}, model {model.floor:#x}")
    assert wrap(model.floor - after[0][2]) > HALF, "stimulus error: the floor did not move 2^47 LSB past the item held"
    check_steps(bench, held_from, last_sent)

    # Singles after the stall leave in order
    start = len(bench.outputs) - 1
    newest = beat + 2000
    items = [(ITEM_SINGLE, newest, 2), (ITEM_SINGLE, newest - 500, 3), (ITEM_MARKER, newest + 4 * HORIZON, 0)]
    await feed_and_check(bench, items, model)
    bench.check_stream(start)
    got = check_against_model(bench, model)
    assert not model.late and not model.overflows, (
        f"stimulus error: model late {model.late}, {model.overflows} overflows")
    bench.log.info("%d singles released in order after the stall", len(got))


@cocotb.test()
async def test_single_held_through_stall(dut):
    """A single waits on the held output while four heartbeats move the newest time 1.25 * 2^47 LSB, and singles
    sent just after the last heartbeat are released once the output is free."""
    # Settle the lane with one single released
    bench, model, beat = await settled_lane(dut, 0x2000_0000_0000, seed=21)

    # Hold the output and send a single that the first heartbeat releases
    held = beat + 100
    queue_items(bench, model, [(ITEM_SINGLE, held, 2)], held=True)
    beat = await beats_under_held_output(bench, model, beat, 4)
    assert model.released[-1] == (held, 2), "stimulus error: the heartbeats do not release the held single"
    assert model.newest - held > HALF, "stimulus error: the newest time did not move 2^47 LSB past the held single"
    bench.log.info("newest time moved 4 * %#x LSB with a single held, model floor %#x", STALL_STEP, model.floor)

    # Release the output
    bench.ready_rate = 1.0
    model.free_output()
    await bench.run(10)
    start = len(bench.outputs)

    # Send three singles just after the last heartbeat and a heartbeat that releases them
    items = [(ITEM_SINGLE, beat + 1000 * n, 20 + n) for n in range(1, 4)]
    items.append((ITEM_MARKER, beat + 4 * HORIZON, 0))
    queue_items(bench, model, items, held=True)
    await bench.drain()

    # Compare singles and counters with the model
    got = bench.singles_out()
    bench.log.info("%d singles out, model releases %d, counters %s", len(got), len(model.released), bench.counters())
    check_against_model(bench, model)
    bench.check_stream(start)


def unwrapped_floors(bench, since, start):
    """Unwrap the lane floor of every cycle after since from its value start there, checking that each move is
    forward and below 2^47 LSB and that the floor's era gives the unwrapped floor."""
    floors = {since: start}
    assert bench.floors[since] == wrap(start), f"floor {bench.floors[since]:#x} in cycle {since}, expected {start:#x}"
    for cycle in range(since + 1, bench.cycle + 1):
        step = wrap(bench.floors[cycle] - bench.floors[cycle - 1])
        assert step < HALF, (
            f"cycle {cycle}: floor moved from {bench.floors[cycle - 1]:#x} to {bench.floors[cycle]:#x}, "
            f"{step:#x} LSB, which reads as a step back")
        floors[cycle] = floors[cycle - 1] + step
    for cycle, floor in floors.items():
        assert bench.long_floor(cycle) == floor & LONG_MASK, (
            f"cycle {cycle}: floor {bench.floors[cycle]:#x} with era {bench.floor_eras[cycle]:#x}, "
            f"expected the long floor {floor:#x}")
    return floors


def check_unwrapped(bench, floors, times):
    """Check that no floor passed a single while it was held or on offer, with times the unwrapped single times
    by tag, and that the singles left in the order of those times."""
    out_cycle = {tag: cycle for cycle, kind, _, tag in bench.outputs if kind == ITEM_SINGLE and tag in times}
    for cycle, kind, _, tag in bench.accepted:
        if kind != ITEM_SINGLE or tag not in out_cycle:
            continue
        for c in range(max(cycle + 2, min(floors)), out_cycle[tag] + 1):
            assert floors[c] <= times[tag], (
                f"cycle {c}: lane floor {floors[c]:#x} passed single {tag} at {times[tag]:#x}")
    sent = [tag for _, kind, _, tag in bench.outputs if kind == ITEM_SINGLE and tag in times]
    assert sent == sorted(sent, key=lambda tag: times[tag]), f"singles out of time order: {sent}"


async def hold_singles_through_steps(bench, model, beat, singles, steps):
    """Hold the output, send singles that the first step releases, then step the newest time steps times by
    STALL_STEP. Return the unwrapped last heartbeat and the cycle before the hold."""
    since = bench.cycle
    bench.ready_rate = 0.0
    model.hold_output()
    queue_items(bench, model, [(ITEM_SINGLE, t, tag) for t, tag in singles], held=True)
    for _ in range(steps):
        beat += STALL_STEP
        queue_items(bench, model, [(ITEM_MARKER, beat, 0)])
    await bench.run(60)
    return beat, since


async def singles_after_stall(bench, model, times, last, since, beat, spacing, order):
    """Send three singles spacing LSB apart after last in the given order and a marker 4 HORIZON on, then check
    every release and the floor on the unwrapped line against the model. Return the singles taken and the marker."""
    for n in range(1, 4):
        times[10 + n] = last + spacing * n
    items = [(ITEM_SINGLE, times[10 + n], 10 + n) for n in order]
    last += 4 * HORIZON
    items.append((ITEM_MARKER, last, 0))
    queue_items(bench, model, items, held=True)
    await bench.drain()
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    check_unwrapped(bench, floors, times)
    got = check_against_model(bench, model)
    assert floors[bench.cycle] == last - HORIZON, f"final floor {floors[bench.cycle]:#x}, expected {last - HORIZON:#x}"
    return got, last


@cocotb.test()
async def test_buffer_held_through_stall(dut):
    """Singles due in the buffer behind a held output, with the newest time moved 1.25 * 2^47 LSB past them, leave in
    order once the output is free, and the floor follows them and then the threshold in moves below 2^47 LSB."""
    bench, model, beat = await settled_lane(dut, 0x2000_0000_0000, seed=22)
    times = {2: beat + 100, 3: beat + 200, 4: beat + 200, 5: beat + 300}
    last, since = await hold_singles_through_steps(bench, model, beat, [(t, tag) for tag, t in times.items()], 4)
    assert len(model.released) == 5, "stimulus error: the first heartbeat does not release every single"
    bench.log.info("four singles held behind the output while the newest time moved to %#x", wrap(last))

    # Release the output and let the floor catch up
    bench.ready_rate = 1.0
    model.free_output()
    await bench.run(20)
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    assert floors[bench.cycle] == last - HORIZON, (
        f"floor {floors[bench.cycle]:#x} after the stall, expected {last - HORIZON:#x}")

    # Singles after the stall
    got, last = await singles_after_stall(bench, model, times, last, since, beat, 700, (2, 1, 3))
    bench.log.info("%d singles released in order, floor followed in %d cycles", len(got), bench.cycle - since)


@cocotb.test()
async def test_single_sorted_after_stall(dut):
    """Singles sent near the newest time after it moved 1.25 * 2^47 LSB past singles held in the buffer and on the
    output are kept and sorted after them."""
    bench, model, beat = await settled_lane(dut, 0x6FFF_FFFF_0000, seed=23)
    times = {2: beat + 100, 3: beat + 200}
    last, since = await hold_singles_through_steps(bench, model, beat, [(t, tag) for tag, t in times.items()], 4)

    # Send singles with the output still held
    times.update({5: last + 500, 6: last + 300, 7: last + 300})
    queue_items(bench, model, [(ITEM_SINGLE, times[tag], tag) for tag in (5, 6, 7)], held=True)
    await bench.run(20)
    assert not model.late and bench.counters()[COUNTER_LATE] == 0, (
        f"a single after the stall counted late: {bench.counters()}")

    # Release the output and then the singles
    bench.ready_rate = 1.0
    model.free_output()
    last += 4 * HORIZON
    queue_items(bench, model, [(ITEM_MARKER, last, 0)])
    await bench.drain()
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    check_unwrapped(bench, floors, times)
    got = check_against_model(bench, model)
    assert [tag for _, tag in got][-5:] == [2, 3, 6, 7, 5], f"release order {got}"
    bench.log.info("%d singles released in order across the stall", len(got))


@cocotb.test()
async def test_single_step_near_half_range(dut):
    """A single that moves the newest time 2^47 - 100 LSB forward is kept and sorted after the singles held, although
    it lies 2^47 LSB or more past the floor."""
    bench, model, beat = await settled_lane(dut, 0x5000_0000_0000, seed=24)
    since = bench.cycle
    times = {2: beat - 2000, 3: beat - 1000, 4: beat + (1 << 47) - 100, 5: beat + (1 << 47) - 3000}
    items = [(ITEM_SINGLE, times[tag], tag) for tag in (2, 3, 4, 5)]
    last = times[4] + 4 * HORIZON
    items.append((ITEM_MARKER, last, 0))
    bench.log.info("singles at %#x and %#x, then one at %#x", times[2], times[3], wrap(times[4]))
    queue_items(bench, model, items, held=True)
    await bench.drain()
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    check_unwrapped(bench, floors, times)
    got = check_against_model(bench, model)
    assert [tag for _, tag in got] == [1, 2, 3, 5, 4], f"release order {got}"
    assert floors[bench.cycle] == last - HORIZON, f"final floor {floors[bench.cycle]:#x}, expected {last - HORIZON:#x}"


@cocotb.test()
async def test_input_held_at_lag_limit(dut):
    """With a single held on the output, the lane takes no item that would move the newest time 3 * 2^46 LSB or more
    past it, and once the output is free it takes the rest and releases every single the model gives."""
    bench, model, beat = await settled_lane(dut, 0x1000_0000_0000, seed=25)
    times = {2: beat + 100}
    last, since = await hold_singles_through_steps(bench, model, beat, [(times[2], 2)], 7)
    # Four heartbeats move the newest time and the fifth waits in the input stage
    beats_taken = sum(1 for cycle, kind, _, _ in bench.accepted if kind == ITEM_MARKER and cycle > since)
    assert beats_taken == 5, f"{beats_taken} heartbeats accepted under the held output, expected 5"
    assert bench.in_ready_low > 0, "the input was never held"
    bench.log.info("input held after 5 of 7 heartbeats, %d cycles with in_ready low", bench.in_ready_low)

    # Release the output, then send singles after the last heartbeat
    bench.ready_rate = 1.0
    model.free_output()
    await bench.run(20)
    got, last = await singles_after_stall(bench, model, times, last, since, beat, 900, (3, 1, 2))
    bench.log.info("%d singles released after the held input, floor at %#x", len(got), wrap(last - HORIZON))


@cocotb.test()
async def test_marker_held_through_steps(dut):
    """A marker waits on the held output while heartbeats move the newest time 2^47 and then 2^48 LSB past it, with a
    single after each of the last two. Every item leaves less than 2^47 LSB past the one before and no single is
    lost."""
    bench, model, beat = await settled_lane(dut, 0x7000_0000_0000, seed=26)
    since = bench.cycle
    last_sent = beat - HORIZON
    held_from = len(bench.outputs)

    # Hold the output, let the first heartbeat place a marker, then step on with singles at the end
    step = 3 << 44
    bench.ready_rate = 0.0
    model.hold_output()
    beats = [beat + step * n for n in range(1, 8)]
    times = {}
    for n, time in enumerate(beats):
        queue_items(bench, model, [(ITEM_MARKER, time, 0)])
        if n >= 5:
            times[10 + n] = time - 2000 + 300 * n
            queue_items(bench, model, [(ITEM_SINGLE, times[10 + n], 10 + n)])
    await bench.run(80)
    held = bench.outputs[held_from:]
    assert not held, f"an item left while the output was held: {held}"
    marker = unpack(int(dut.out_item_o.value))
    assert int(dut.out_valid_o.value) and marker[0] == ITEM_MARKER, "no marker waits on the held output"
    assert beats[3] - (beat - HORIZON) > HALF and beats[-1] - (beat - HORIZON) > 1 << 48, (
        "stimulus error: the heartbeats do not pass 2^47 and 2^48 LSB")
    bench.log.info("marker %#x held, %d items taken, %d cycles with in_ready low", marker[1],
                   len(bench.accepted), bench.in_ready_low)

    # Release the output and the singles
    bench.ready_rate = 1.0
    model.free_output()
    last = beats[-1] + 4 * HORIZON
    queue_items(bench, model, [(ITEM_MARKER, last, 0)])
    await bench.drain()
    check_steps(bench, held_from, last_sent)
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    check_unwrapped(bench, floors, times)
    got = check_against_model(bench, model)
    assert sorted(tag for _, tag in got if tag >= 10) == sorted(times), f"singles out {got}"
    assert floors[bench.cycle] == last - HORIZON, f"final floor {floors[bench.cycle]:#x}, expected {last - HORIZON:#x}"
    assert bench.in_ready_low > 0, "the input was never held"
    bench.log.info("%d items after the hold, each less than 2^47 LSB past the one before",
                   len(bench.outputs) - held_from)


@cocotb.test()
async def test_floor_held_near_step_lag(dut):
    """With a marker held on the output, a heartbeat leaves T just under 2^46 + 2^20 LSB past it and the floor follows
    the threshold. The next heartbeat starts the floor steps, which must not take the floor back to 2^46 LSB past the
    marker."""
    bench, model, beat = await settled_lane(dut, 0x3FFF_0000_0000, seed=27)
    since = bench.cycle
    last_sent = beat - HORIZON
    held_from = len(bench.outputs)

    # Place a marker, then move T close under the step lag and past it
    bench.ready_rate = 0.0
    markers_from = len(model.markers)
    model.hold_output()
    first = beat + 1000
    near = first + (1 << 46) + 100000
    beats = [first, near, near + (1 << 21)]
    queue_items(bench, model, [(ITEM_MARKER, time, 0) for time in beats])
    await bench.run(40)
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    assert floors[bench.cycle] == near - HORIZON, (
        f"floor {floors[bench.cycle]:#x} under the held output, expected {near - HORIZON:#x}")
    assert bench.long_floor(bench.cycle) == model.floor & LONG_MASK, (
        f"floor {bench.long_floor(bench.cycle):#x}, model {model.floor:#x}")

    # Release the output and compare the markers with the model
    bench.ready_rate = 1.0
    model.free_output()
    await bench.drain()
    after = bench.outputs[held_from:]
    assert [time for _, _, time, _ in after] == [wrap(t) for t in model.markers[markers_from:]], (
        f"markers {[hex(t) for _, _, t, _ in after]}, model {[hex(t) for t in model.markers[markers_from:]]}")
    check_steps(bench, held_from, last_sent)
    floors = unwrapped_floors(bench, since, beat - HORIZON)
    assert floors[bench.cycle] == beats[-1] - HORIZON, f"final floor {floors[bench.cycle]:#x}"
    bench.log.info("%d markers after the hold, floor at %#x", len(after), wrap(beats[-1] - HORIZON))


def check_far_step(bench, model, since, held_from, start, times, last):
    """Check a lane that took an item far past T: steps below 2^47 LSB, floors and their eras, singles against the
    model, and the final floor at last less HORIZON."""
    final = check_steps(bench, held_from, start)
    assert final == model.floor == last - HORIZON, (
        f"last item sent at {final:#x}, model floor {model.floor:#x}, expected {last - HORIZON:#x}")
    floors = unwrapped_floors(bench, since, start)
    check_unwrapped(bench, floors, times)
    got = check_against_model(bench, model)
    assert sorted(tag for _, tag in got if tag in times) == sorted(times), f"singles out {got}"
    assert not model.late and bench.counters()[COUNTER_LATE] == 0, f"a single counted late: {bench.counters()}"
    assert floors[bench.cycle] == last - HORIZON, f"final floor {floors[bench.cycle]:#x}"
    return got


async def held_input_far_ahead(dut, timebase, seed, steps):
    """Hold the output with singles in the buffer until the lane holds its input, then send a heartbeat steps * 2^44
    LSB past T and singles just around it, as a link does after a time base step. Free the output and check that the
    lane catches up without a late single and sends every item less than 2^47 LSB past the one before."""
    bench, model, beat = await settled_lane(dut, timebase, seed)
    since = bench.cycle
    held_from = len(bench.outputs)

    # Hold the output with three singles in the buffer, then move T 5 * 2^45 LSB on
    bench.ready_rate = 0.0
    model.hold_output()
    times = {2: beat + 1000, 3: beat + 3000, 4: beat + 2000}
    queue_items(bench, model, [(ITEM_SINGLE, times[tag], tag) for tag in (2, 3, 4)], held=True)
    newest = beat + (5 << 45)
    queue_items(bench, model, [(ITEM_MARKER, newest, 0)])

    # Send the far heartbeat, two singles behind it, one after it and a heartbeat that releases them
    far = newest + steps * (1 << 44)
    times.update({5: far - 3000, 6: far - 1000, 7: far + 500})
    last = far + 4 * HORIZON
    items = [(ITEM_MARKER, far, 0)] + [(ITEM_SINGLE, times[tag], tag) for tag in (5, 6, 7)]
    items.append((ITEM_MARKER, last, 0))
    queue_items(bench, model, items)
    await bench.run(60)
    assert bench.in_ready_low > 0, "the input was never held"
    assert bench.accepted[-1][1:3] == (ITEM_MARKER, far), (
        f"the lane took an item after the heartbeat at {far:#x}: {bench.accepted[-1]}")
    bench.log.info("heartbeat %d * 2^44 LSB past T waits with the output held, %d cycles with in_ready low", steps,
                   bench.in_ready_low)

    # Free the output and let the lane catch up
    bench.ready_rate = 1.0
    model.free_output()
    await bench.drain()
    got = check_far_step(bench, model, since, held_from, beat - HORIZON, times, last)
    bench.log.info("%d singles out, T stepped %d times in the model, floor at %#x", len(got), model.steps,
                   last - HORIZON)
    return model


@cocotb.test()
async def test_held_input_past_half_range(dut):
    """A heartbeat 2^47 + 2^44 LSB past T reaches a lane that holds its input behind a held output."""
    await held_input_far_ahead(dut, 0x4000_0000_0000, seed=28, steps=9)


@cocotb.test()
async def test_held_input_past_full_range(dut):
    """A heartbeat 2^48 + 2^44 LSB past T reaches a lane that holds its input behind a held output. The floor steps
    alone cannot bring the last item sent within 3 * 2^46 LSB of it, so T must step toward it."""
    model = await held_input_far_ahead(dut, 0x9000_0000_0000, seed=29, steps=17)
    assert model.steps > 0, "stimulus error: the model took the far heartbeat without a step of T"


@cocotb.test()
async def test_held_input_past_eras(dut):
    """A heartbeat 5 * 2^48 + 2^44 LSB past T reaches a lane that holds its input behind a held output, and T steps
    across five wraps of its era to reach it."""
    model = await held_input_far_ahead(dut, 0x2000_0000_0000, seed=34, steps=81)
    assert model.steps > 16, f"stimulus error: the model stepped T only {model.steps} times"


@cocotb.test()
async def test_far_item_after_enable(dut):
    """A heartbeat 3 * 2^46 + 2^40 LSB past the time base is judged in the first cycle after an enable, before the
    lane has sent its reloaded floor, and the lane measures the lag from that floor."""
    bench = Bench(dut, timebase=0x6000_0000_0000, ready_rate=1.0, seed=35)
    await bench.start()
    await bench.run(4)
    bench.enable = 0
    await bench.run(10)

    # Offer the heartbeat in the cycle of the enable, so the stage holds it in the first enabled cycle
    enable_time = bench.timebase + CYCLE_LSB
    model = ReorderModel(enable_time, HORIZON)
    far = enable_time + 3 * (1 << 46) + (1 << 40)
    times = {1: far - 4000, 2: far + 300}
    last = far + 4 * HORIZON
    items = [(ITEM_MARKER, far, 0)] + [(ITEM_SINGLE, times[tag], tag) for tag in (1, 2)] + [(ITEM_MARKER, last, 0)]
    queue_items(bench, model, items)
    bench.enable = 1
    await bench.step()
    assert bench.timebase == enable_time and bench.accepted[0][0] == bench.cycle, (
        "stimulus error: the heartbeat is not taken in the cycle of the enable")
    since = bench.cycle + 1
    held_from = len(bench.outputs)
    await bench.drain()
    assert bench.in_ready_low > 0, "the lane took the heartbeat without a lag hold"
    assert model.steps > 0, "stimulus error: the model took the far heartbeat without a step of T"
    got = check_far_step(bench, model, since, held_from, enable_time - HORIZON, times, last)
    bench.log.info("%d singles out after the far heartbeat, floor at %#x", len(got), last - HORIZON)


@cocotb.test()
async def test_single_step_past_half_range(dut):
    """A single 2^47 + 2^40 LSB past T with nothing held moves T, and the floor follows it in moves below 2^47 LSB."""
    bench, model, beat = await settled_lane(dut, 0x5000_0000_0000, seed=30)
    since = bench.cycle
    held_from = len(bench.outputs)
    far = beat + (1 << 47) + (1 << 40)
    times = {2: far, 3: far - 2000, 4: far + 700}
    last = far + 4 * HORIZON
    items = [(ITEM_SINGLE, times[tag], tag) for tag in (2, 3, 4)]
    items.append((ITEM_MARKER, last, 0))
    queue_items(bench, model, items, held=True)
    await bench.drain()
    assert model.steps == 0, "stimulus error: the model held the single"
    got = check_far_step(bench, model, since, held_from, beat - HORIZON, times, last)
    assert [tag for _, tag in got][-3:] == [3, 2, 4], f"release order {got}"
    bench.log.info("single %#x LSB past T taken, %d markers after it", far - beat,
                   sum(1 for o in bench.outputs[held_from:] if o[1] == ITEM_MARKER))


@cocotb.test()
async def test_full_range_step_held(dut):
    """A heartbeat exactly 2^48 LSB past T, which its 48 bits give as T, waits while the output is held, and the
    singles after it leave at their own times once the output is free."""
    bench, model, beat = await settled_lane(dut, 0xC000_0000_0000, seed=31)
    since = bench.cycle
    held_from = len(bench.outputs)
    bench.ready_rate = 0.0
    model.hold_output()
    far = beat + (1 << 48)
    times = {2: far + 1000, 3: far + 500}
    last = far + 4 * HORIZON
    items = [(ITEM_MARKER, far, 0)] + [(ITEM_SINGLE, times[tag], tag) for tag in (2, 3)]
    items.append((ITEM_MARKER, last, 0))
    queue_items(bench, model, items)
    await bench.run(60)
    assert bench.in_ready_low > 0, "the input was never held"
    assert len(bench.outputs) == held_from, "an item left while the output was held"
    bench.log.info("heartbeat 2^48 LSB past T waits, model T stepped %d times under the held output", model.steps)

    # Free the output
    bench.ready_rate = 1.0
    model.free_output()
    await bench.drain()
    got = check_far_step(bench, model, since, held_from, beat - HORIZON, times, last)
    assert [tag for _, tag in got][-2:] == [3, 2], f"release order {got}"
    bench.log.info("%d items after the hold, floor at %#x", len(bench.outputs) - held_from, last - HORIZON)


@cocotb.test()
async def test_floor_era_across_wrap(dut):
    """Random singles and heartbeats carry T and the floor across 2^48, and the floor's era follows them."""
    bench = Bench(dut, timebase=(1 << 48) - 300_000, ready_rate=0.8, seed=32)
    bench.valid_rate = 0.5
    await bench.start()
    model = model_for(bench)
    rng = random.Random(8)
    items, times = random_lane(rng, bench.reset_time + 4000, 600)
    queue_items(bench, model, items, held=True)
    last = max(times) + 4 * HORIZON
    queue_items(bench, model, [(ITEM_MARKER, last, 0)])
    await bench.drain()
    bench.check_stream()
    assert last - HORIZON > 1 << 48, "stimulus error: the floor does not pass 2^48"
    floors = unwrapped_floors(bench, 1, bench.reset_time - HORIZON)
    assert floors[bench.cycle] == model.floor == last - HORIZON, (
        f"final floor {floors[bench.cycle]:#x}, model {model.floor:#x}")
    wrap_cycle = min(cycle for cycle, floor in floors.items() if floor >= 1 << 48)
    check_against_model(bench, model)
    bench.log.info("floor passed 2^48 in cycle %d, era %d from then on", wrap_cycle, bench.floor_eras[bench.cycle])


@cocotb.test()
async def test_floor_era_disabled(dut):
    """A disabled lane gives its floor the time base's era plus 0x7FFF across a wrap of the time base, and the
    enable loads T and the floor with their own eras."""
    bench = Bench(dut, timebase=(1 << 48) - 40 * CYCLE_LSB, ready_rate=1.0, seed=33)
    await bench.start()
    await bench.run(4)
    bench.enable = 0
    await bench.step()
    disabled = bench.cycle
    await bench.run(60)

    # Check every disabled cycle against the time base of the cycle before
    for cycle in range(disabled + 1, bench.cycle + 1):
        timebase = bench.timebases[cycle - 1]
        expected = ((era(timebase) + 0x7FFF) & ERA_MASK) << TIME_W | wrap(timebase + HALF - 1)
        assert bench.long_floor(cycle) == expected, (
            f"cycle {cycle}: disabled floor {bench.long_floor(cycle):#x}, expected {expected:#x}")
        ahead = (bench.long_floor(cycle) - bench.timebases[cycle]) & LONG_MASK
        assert 0 < ahead < 1 << 63, f"cycle {cycle}: disabled floor does not lie ahead of the time base"
    assert era(bench.timebases[disabled]) == 0 and era(bench.timebase) == 1, (
        "stimulus error: the time base does not wrap while the lane is disabled")

    # Enable within HORIZON past the wrap, so the reloaded floor lies in the era before T's
    bench.enable = 1
    await bench.step()
    enable_time = bench.timebase
    assert era(enable_time) == 1 and era(enable_time - HORIZON) == 0, "stimulus error: enable not just past the wrap"
    model = ReorderModel(enable_time, HORIZON)
    since = bench.cycle + 1
    times = {1: enable_time - 2000, 2: enable_time + 500}
    last = enable_time + 4 * HORIZON
    items = [(ITEM_SINGLE, times[tag], tag) for tag in (1, 2)] + [(ITEM_MARKER, last, 0)]
    queue_items(bench, model, items, held=True)
    await bench.drain()
    floors = unwrapped_floors(bench, since, enable_time - HORIZON)
    check_unwrapped(bench, floors, times)
    check_against_model(bench, model)
    assert floors[bench.cycle] == last - HORIZON, f"final floor {floors[bench.cycle]:#x}"
    bench.log.info("disabled floor checked in %d cycles across the wrap, floor reloaded at %#x", bench.cycle - disabled,
                   enable_time - HORIZON)
