"""cocotb tests of bx_merge: key order, floors, conservation and the frame gate."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "reorder"))
from lane_model import (ERA_MASK, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, ITEM_W, KIND_NAMES,  # noqa: E402
                        STEP, TIME_MASK, TIME_W, pack, unpack, wrap)

LINKS = int(os.environ.get("MERGE_LINKS", "4"))
COUNTER_BEFORE_START, COUNTER_AFTER_STOP, COUNTER_BETWEEN_FRAMES, COUNTER_MERGED = range(4)


class MergeBench:
    """Drives every lane from one coroutine and records the merged stream.

    Tests give times unbounded, so a time also tells its era. The merge reads the time base only for the era of the
    first item its gate takes after reset or after a cycle with no lane enabled, so the bench moves the time base
    forward to the first item a lane takes after either, and holds it there otherwise. The era of a frame start is
    then counted from the time base of the last reset cycle, as the frame control counts it.
    """

    def __init__(self, dut, seed=1, ready_rate=1.0, valid_rate=0.5):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.queues = [[] for _ in range(LINKS)]
        self.offers = [None] * LINKS
        self.enable = (1 << LINKS) - 1
        self.arrival = [0] * LINKS
        self.outputs = []  # (cycle, kind, time, link, tag)
        self.cycle = 0
        self.close_events = []
        self.open_levels = []
        self.arm_next = False
        self.start_time = 0
        self.stop_time = 0
        self.start_era = 0
        self.timebase = 0
        self.reset_era = 0
        self.timebase_pending = True

    async def start(self):
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, 2604, unit="ps").start())
        self.dut.lane_valid_i.value = 0
        self.dut.lane_item_i.value = 0
        self.dut.lane_enable_i.value = self.enable
        self.dut.frame_start_i.value = 0
        self.dut.frame_stop_i.value = 0
        self.dut.start_era_i.value = 0
        self.dut.arm_i.value = 0
        self.dut.out_ready_i.value = 0
        self.dut.timebase_i.value = 0
        await self.reset()

    async def reset(self, cycles=3):
        await Timer(100, unit="ps")
        self.dut.rst_ni.value = 0
        self.dut.lane_valid_i.value = 0
        self.dut.arm_i.value = 0
        self.dut.timebase_i.value = wrap(self.timebase)
        self.offers = [None] * LINKS
        self.arrival = [0] * LINKS
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.reset_era = self.timebase >> TIME_W
        self.timebase_pending = True
        self.log.info("reset released with the time base at %#x", self.timebase)
        await self._cycle()

    def push(self, lane, kind, time, tag=0):
        self.queues[lane].append((kind, time, tag))

    def arm(self, start, stop):
        self.start_time = wrap(start)
        self.stop_time = wrap(stop)
        self.start_era = ((start >> TIME_W) - self.reset_era) & ERA_MASK
        self.arm_next = True

    def follow_timebase(self, time):
        """Move the time base forward to a time a lane took, once after reset or a cycle with no lane."""
        if not self.timebase_pending:
            return
        step = time - self.timebase
        if step > 0:
            assert step < 1 << TIME_W, f"time base step of {step:#x} LSB is 2^48 or more"
            self.timebase = time
        self.timebase_pending = False
        self.log.info("time base at %#x for the merge's next first item", self.timebase)

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await self._cycle()

    async def _cycle(self):
        valid = 0
        items = 0
        for lane in range(LINKS):
            if self.offers[lane] is None and self.queues[lane] and self.rng.random() < self.valid_rate:
                self.offers[lane] = self.queues[lane].pop(0)
            if self.offers[lane] is not None:
                kind, time, tag = self.offers[lane]
                valid |= 1 << lane
                items |= pack(kind, time, link=lane, crystal=tag & 0x3FFFF, energy=(tag >> 18) & 0x3FF) << (
                    ITEM_W * lane)
        self.dut.lane_valid_i.value = valid
        self.dut.lane_item_i.value = items
        self.dut.lane_enable_i.value = self.enable
        self.dut.timebase_i.value = wrap(self.timebase)
        self.dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
        if self.arm_next:
            self.dut.frame_start_i.value = self.start_time
            self.dut.frame_stop_i.value = self.stop_time
            self.dut.start_era_i.value = self.start_era
            self.dut.arm_i.value = 1
            self.arm_next = False
        else:
            self.dut.arm_i.value = 0
        await ReadOnly()
        ready = int(self.dut.lane_ready_o.value)
        taken = []
        for lane in range(LINKS):
            if (valid >> lane) & 1 and (ready >> lane) & 1:
                if (self.enable >> lane) & 1:
                    taken.append(self.offers[lane][1])
                self.offers[lane] = None
        if self.enable == 0:
            self.timebase_pending = True
        elif taken:
            self.follow_timebase(min(taken))
        if int(self.dut.out_valid_o.value) and int(self.dut.out_ready_i.value):
            kind, time, link, crystal, energy = unpack(int(self.dut.out_item_o.value))
            self.outputs.append((self.cycle, kind, time, link, crystal | (energy << 18)))
        if int(self.dut.frame_close_event_o.value):
            self.close_events.append(self.cycle)
        self.open_levels.append(int(self.dut.frame_open_o.value))

    def idle(self):
        return not any(self.queues) and all(o is None for o in self.offers)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, quiet_cycles=60, limit=40000):
        quiet = 0
        count = 0
        while not self.idle() or quiet < quiet_cycles:
            before = (len(self.outputs), self.counters())
            await self.step()
            quiet = quiet + 1 if (len(self.outputs), self.counters()) == before else 0
            count += 1
            assert count < limit, f"watchdog: merge made no progress in {limit} cycles"

    def counters(self):
        value = int(self.dut.counters_o.value)
        return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(4)]


class MergeModel:
    """Expected merged singles and gate counts; times are ordered by their offset from a base time.

    With long_times the singles are ordered and gated by their unbounded times, and the start and stop given to gate
    must be unbounded too.
    """

    def __init__(self, base, long_times=False):
        self.base = wrap(base)
        self.long_times = long_times
        self.singles = []  # (offset or unbounded time, link, arrival, time, tag)
        self.arrival = [0] * LINKS

    def offset(self, t):
        return (t - self.base) & TIME_MASK

    def single(self, lane, t, tag):
        key = t if self.long_times else self.offset(t)
        self.singles.append((key, lane, self.arrival[lane], wrap(t), tag))
        self.arrival[lane] += 1

    def ordered(self):
        return [(t, link, tag) for _, link, _, t, tag in sorted(self.singles)]

    def gate(self, start, stop):
        """Split the ordered singles into before start, inside and after stop."""
        if self.long_times:
            return self.gate_long(start, stop)
        length = (stop - start) & TIME_MASK
        before, inside, after = [], [], []
        for t, link, tag in self.ordered():
            if ((t - start) & TIME_MASK) < length:
                inside.append((t, link, tag))
            elif self.offset(t) < self.offset(start):
                before.append((t, link, tag))
            else:
                after.append((t, link, tag))
        return before, inside, after

    def gate_long(self, start, stop):
        """gate on unbounded times, where a single before the start stays before it however far it lags."""
        before, inside, after = [], [], []
        for key, link, _, t, tag in sorted(self.singles):
            if key < start:
                before.append((t, link, tag))
            elif key < stop:
                inside.append((t, link, tag))
            else:
                after.append((t, link, tag))
        return before, inside, after


def check_frame_stream(bench, model, start, stop, outputs, expect_close=True):
    """Check one frame's output: open, singles in key order with markers between, close."""
    length = (stop - start) & TIME_MASK
    assert outputs, "no output for the frame"
    kinds = [o[1] for o in outputs]
    assert kinds[0] == ITEM_OPEN, f"first item is {KIND_NAMES[kinds[0]]}, not open"
    assert outputs[0][2] == wrap(start), "open item does not carry the start time"
    assert kinds.count(ITEM_OPEN) == 1, "more than one open"
    if expect_close:
        assert kinds[-1] == ITEM_CLOSE and kinds.count(ITEM_CLOSE) == 1, "frame did not end in one close"
        assert outputs[-1][2] == wrap(stop), "close item does not carry the stop time"
    body = outputs[1:-1] if expect_close else outputs[1:]
    last = None
    for cycle, kind, time, link, tag in body:
        assert kind in (ITEM_SINGLE, ITEM_MARKER), f"cycle {cycle}: {KIND_NAMES[kind]} inside the frame"
        elapsed = (time - start) & TIME_MASK
        assert elapsed < length, f"cycle {cycle}: {KIND_NAMES[kind]} at {time:#x} outside the frame"
        if last is not None:
            assert model.offset(time) >= model.offset(last), (
                f"cycle {cycle}: {KIND_NAMES[kind]} {time:#x} precedes the previous item {last:#x}")
        last = time
    _, inside, _ = model.gate(start, stop)
    got = [(time, link, tag) for _, kind, time, link, tag in body if kind == ITEM_SINGLE]
    assert len(got) == len(inside), f"{len(got)} singles in the frame, model {len(inside)}"
    for index, (a, b) in enumerate(zip(got, inside)):
        assert a == b, f"single {index}: got {a}, model {b} (key order time, link, arrival)"
    return got


def random_lanes(rng, base, span, singles_per_lane, marker_lanes=(), disabled=()):
    """Per-lane non-decreasing streams with shared times across links and floors interleaved."""
    shared = sorted(rng.randrange(0, span) for _ in range(singles_per_lane))
    lanes = []
    for lane in range(LINKS):
        if lane in disabled:
            lanes.append([])
            continue
        items = []
        if lane % 3 != 1:
            items.append((ITEM_MARKER, base, 0))
        if lane in marker_lanes:
            offsets = []
        else:
            offsets = [t if rng.random() < 0.3 else rng.randrange(0, span) for t in shared]
            offsets.sort()
        previous = 0
        for index, offset in enumerate(offsets):
            if rng.random() < 0.3 and offset > previous:
                items.append((ITEM_MARKER, base + rng.randrange(previous, offset + 1), 0))
            items.append((ITEM_SINGLE, base + offset, lane * 100000 + index))
            previous = offset
        step = max(1, span // 40)
        for marker in range(previous, span, step):
            if lane in marker_lanes or rng.random() < 0.2:
                items.append((ITEM_MARKER, base + marker, 0))
        items.append((ITEM_MARKER, base + span + 1000, 0))
        lanes.append(items)
    return lanes


def queue_singles(bench, model, first, spacing, end, tag_base=0):
    """Queue three singles on every lane, spacing LSB apart from first plus the lane number, then a floor at end."""
    for lane in range(LINKS):
        for index in range(3):
            t = first + spacing * index + lane
            tag = tag_base + lane * 10 + index
            bench.push(lane, ITEM_SINGLE, t, tag)
            model.single(lane, t, tag)
        bench.push(lane, ITEM_MARKER, end)


def check_second_frame(bench, model, start, stop, first):
    """Check a second frame that holds every single queue_singles sent, from output index first on."""
    got = check_frame_stream(bench, model, start, stop, bench.outputs[first:])
    before, inside, after = model.gate(start, stop)
    assert len(inside) == 3 * LINKS and not before and not after
    assert bench.counters() == [0, 0, 0, len(inside)], f"counters {bench.counters()}, model {[0, 0, 0, len(inside)]}"
    assert len(bench.close_events) == 2 and bench.open_levels[-1] == 0
    return got


def load(bench, model, lanes):
    for lane, items in enumerate(lanes):
        for kind, time, tag in items:
            bench.push(lane, kind, time, tag)
            if kind == ITEM_SINGLE:
                model.single(lane, time, tag)


@cocotb.test()
async def test_random_lanes(dut):
    """Random lanes with floors, equal times, heartbeat-only and disabled lanes, and backpressure."""
    bench = MergeBench(dut, seed=21, ready_rate=0.75, valid_rate=0.6)
    disabled = {LINKS - 2} if LINKS > 4 else set()
    bench.enable = ((1 << LINKS) - 1) & ~sum(1 << lane for lane in disabled)
    await bench.start()
    base = (1 << 48) - 300000
    span = 600000
    model = MergeModel(base - 100000)
    rng = random.Random(22)
    lanes = random_lanes(rng, base, span, 200 if LINKS <= 4 else 60, marker_lanes={1}, disabled=disabled)
    load(bench, model, lanes)
    start, stop = base + span // 5, base + 4 * span // 5
    bench.arm(start, stop)
    dut._log.info("%d lanes, %d singles, frame %#x to %#x", LINKS, len(model.singles), start, stop)
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], (
        f"counters {bench.counters()}, model {[len(before), len(after), 0, len(inside)]}")
    ties = sum(1 for a, b in zip(got, got[1:]) if a[0] == b[0] and a[1] != b[1])
    assert ties > 0, "stimulus produced no equal times on different links"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    dut._log.info("%d singles merged, %d equal-time pairs across links, %d markers", len(got), ties,
                  sum(1 for o in bench.outputs if o[1] == ITEM_MARKER))


@cocotb.test()
async def test_frame_sequence(dut):
    """Singles before any arm, before start, inside and after stop, then a second frame."""
    bench = MergeBench(dut, seed=23, ready_rate=0.9, valid_rate=0.7)
    await bench.start()
    base = 0x5555_0000_0000
    model = MergeModel(base - 100000)

    # Nothing armed: every single is dropped and counted
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
        for i in range(3):
            bench.push(lane, ITEM_SINGLE, base + 1000 * i + lane, lane * 10 + i)
        bench.push(lane, ITEM_MARKER, base + 5000)
    await bench.drain()
    assert bench.outputs == [], "gate emitted before any arm"
    assert bench.counters() == [0, 0, 3 * LINKS, 0], f"counters {bench.counters()}"

    # First frame from base + 20000 to base + 40000
    start, stop = base + 20000, base + 40000
    bench.arm(start, stop)
    await bench.step()
    lanes = random_lanes(random.Random(24), base + 10000, 40000, 20)
    load(bench, model, lanes)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], f"counters {bench.counters()}"
    assert len(bench.close_events) == 1

    # Second frame: the counters clear on the arm
    first = len(bench.outputs)
    model2 = MergeModel(base)
    start2, stop2 = base + 100000, base + 130000
    bench.arm(start2, stop2)
    await bench.run(2)
    assert bench.counters() == [0, 0, 0, 0], "counters not cleared by the arm"
    lanes = random_lanes(random.Random(25), base + 90000, 50000, 20)
    load(bench, model2, lanes)
    await bench.drain()
    check_frame_stream(bench, model2, start2, stop2, bench.outputs[first:])
    before, inside, after = model2.gate(start2, stop2)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], f"counters {bench.counters()}"
    assert len(bench.close_events) == 2


@cocotb.test()
async def test_silent_frame(dut):
    """A frame with markers only still opens and closes."""
    bench = MergeBench(dut, seed=26, ready_rate=0.6, valid_rate=0.5)
    await bench.start()
    base = 0x0000_7000_0000
    model = MergeModel(base - 1000)
    start, stop = base + 30000, base + 60000
    bench.arm(start, stop)
    for lane in range(LINKS):
        for t in range(0, 100000, 4000 + 500 * (lane % 4)):
            bench.push(lane, ITEM_MARKER, base + t)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    assert any(o[1] == ITEM_MARKER for o in bench.outputs), "no marker inside the silent frame"
    assert bench.counters() == [0, 0, 0, 0]
    assert len(bench.close_events) == 1


@cocotb.test()
async def test_frame_between_floors(dut):
    """A frame shorter than the gap between two floors opens and closes with nothing inside."""
    bench = MergeBench(dut, seed=32, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    base = 0x0000_9000_0000
    model = MergeModel(base - 1000)
    start, stop = base + 20000, base + 30000
    bench.arm(start, stop)
    await bench.run(2)

    # Step every floor from before the start to past the stop, with singles only after the stop
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    await bench.run(40)
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base + 45000)
        if lane % 2 == 0:
            tag = lane * 10
            bench.push(lane, ITEM_SINGLE, base + 50000 + lane, tag)
            model.single(lane, base + 50000 + lane, tag)
        bench.push(lane, ITEM_MARKER, base + 60000)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    assert [o[1] for o in bench.outputs] == [ITEM_OPEN, ITEM_CLOSE], "frame between floors is not open then close"
    before, inside, after = model.gate(start, stop)
    assert not before and not inside and after
    assert bench.counters() == [0, len(after), 0, 0], f"counters {bench.counters()}, model {[0, len(after), 0, 0]}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    dut._log.info("empty frame opened and closed, %d singles after the stop counted", len(after))


@cocotb.test()
async def test_all_lanes_disabled(dut):
    """With every lane disabled the merge floor is infinite, so an armed frame opens and closes at once."""
    bench = MergeBench(dut, seed=33, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    base = 0x0000_A000_0000
    bench.enable = 0
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
        bench.push(lane, ITEM_SINGLE, base + 25000 + lane, lane)
    await bench.run(20)
    start, stop = base + 20000, base + 30000
    bench.log.info("arm a frame with every lane disabled")
    bench.arm(start, stop)
    await bench.drain()
    kinds = [KIND_NAMES[o[1]] for o in bench.outputs]
    assert kinds == [KIND_NAMES[ITEM_OPEN], KIND_NAMES[ITEM_CLOSE]], f"frame with no lane gave {kinds}"
    assert bench.outputs[0][2] == wrap(start) and bench.outputs[1][2] == wrap(stop)
    assert bench.counters() == [0, 0, 0, 0], f"counters {bench.counters()}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0

    # Enable the lanes again and run an ordinary frame
    bench.log.info("enable every lane and run a second frame")
    bench.enable = (1 << LINKS) - 1
    await bench.run(20)
    first = len(bench.outputs)
    model = MergeModel(base + 40000)
    start2, stop2 = base + 60000, base + 90000
    bench.arm(start2, stop2)
    load(bench, model, random_lanes(random.Random(34), base + 50000, 50000, 20))
    await bench.drain()
    check_frame_stream(bench, model, start2, stop2, bench.outputs[first:])
    assert len(bench.close_events) == 2


async def jump_past_stop(bench, model, base, parity):
    """Move every lane floor past a frame stop, with singles after it on the lanes of one parity."""
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base + 30000)
        if lane % 2 == parity:
            tag = lane * 10
            bench.push(lane, ITEM_SINGLE, base + 31000 + lane, tag)
            model.single(lane, base + 31000 + lane, tag)
        bench.push(lane, ITEM_MARKER, base + 40000)
    await bench.drain()


def check_jumped_frame(bench, model, start, stop, what):
    """Check that a frame no single fell into was opened and closed once, and its singles counted after the stop."""
    kinds = [KIND_NAMES[o[1]] for o in bench.outputs]
    assert kinds == [KIND_NAMES[ITEM_OPEN], KIND_NAMES[ITEM_CLOSE]], f"{what} gave {kinds}"
    before, inside, after = model.gate(start, stop)
    assert not before and not inside and after
    assert bench.counters() == [0, len(after), 0, 0], f"counters {bench.counters()}, model {[0, len(after), 0, 0]}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0


@cocotb.test()
async def test_first_item_past_stop(dut):
    """A frame whose first item after the arm is already past the stop opens and closes at that item."""
    bench = MergeBench(dut, seed=35, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    base = 0x0000_B000_0000
    model = MergeModel(base - 1000)
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    await bench.drain()
    start, stop = base + 20000, base + 20100
    bench.log.info("arm a frame of %d LSB that the next floor step jumps over", stop - start)
    bench.arm(start, stop)
    await bench.run(4)
    await jump_past_stop(bench, model, base, parity=1)
    check_jumped_frame(bench, model, start, stop, "frame jumped over")


@cocotb.test()
async def test_last_item_inside_frame(dut):
    """A frame whose last item before the arm is already inside it, and whose next item is past the stop, still
    opens and closes, and a step back to before the start after such an arm leaves the frame open for later singles."""
    bench = MergeBench(dut, seed=38, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    base = 0x0000_D000_0000

    # Move the merge floor inside the next frame before it is armed
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base + 20050)
    await bench.drain()
    model = MergeModel(base)
    start, stop = base + 20000, base + 20100
    bench.log.info("arm a frame of %d LSB with the merge floor %d LSB inside it", stop - start, 50)
    bench.arm(start, stop)
    await bench.run(4)

    # Jump every floor past the stop
    await jump_past_stop(bench, model, base, parity=0)
    check_jumped_frame(bench, model, start, stop, "frame armed with the floor inside")
    assert bench.outputs[0][2] == wrap(start) and bench.outputs[1][2] == wrap(stop)

    # Arm inside the floor again, then enable a lane whose first floor is before the start
    last = LINKS - 1
    bench.enable = (1 << last) - 1
    for lane in range(last):
        bench.push(lane, ITEM_MARKER, base + 60050)
    await bench.drain()
    first = len(bench.outputs)
    model = MergeModel(base + 50000)
    start, stop = base + 60000, base + 70000
    bench.log.info("arm a frame with the merge floor inside it and enable lane %d below its start", last)
    bench.enable = (1 << LINKS) - 1
    bench.arm(start, stop)
    await bench.run(3)
    bench.push(last, ITEM_MARKER, base + 59000)
    await bench.run(20)
    queue_singles(bench, model, base + 60100, 2000, base + 80000)
    await bench.drain()
    check_second_frame(bench, model, start, stop, first)


@cocotb.test()
async def test_enable_before_arm(dut):
    """A lane enabled before the arm may start below the last merge floor, and the frame still runs normally."""
    bench = MergeBench(dut, seed=36, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    base = 0x0000_C000_0000
    last = LINKS - 1
    bench.enable = (1 << last) - 1
    for lane in range(last):
        bench.push(lane, ITEM_MARKER, base + 10000)
    await bench.drain()
    bench.log.info("enable lane %d and arm at once, with its first floor below the merge floor", last)
    model = MergeModel(base)
    start, stop = base + 20000, base + 40000
    bench.enable = (1 << LINKS) - 1
    bench.arm(start, stop)
    await bench.run(3)
    bench.push(last, ITEM_MARKER, base + 5000)
    await bench.run(20)
    load(bench, model, random_lanes(random.Random(37), base + 15000, 30000, 10))
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert inside, "no single inside the frame"
    assert bench.counters() == [len(before), len(after), 0, len(inside)], f"counters {bench.counters()}"


@cocotb.test()
async def test_long_frame_near_wrap(dut):
    """A frame longer than 2^47 LSB that starts just before the time wraps."""
    bench = MergeBench(dut, seed=27, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    quarter = 1 << 45
    start = (1 << 48) - 5000
    stop = start + 5 * quarter + 1000000
    model = MergeModel(start - 100000)
    bench.arm(start, stop)
    phases = [start - 3000] + [start + 100 + k * quarter for k in range(6)] + [stop + 2000]
    for phase, t in enumerate(phases):
        for lane in range(LINKS):
            bench.push(lane, ITEM_MARKER, t)
            for i in range(2):
                tag = phase * 1000 + lane * 10 + i
                bench.push(lane, ITEM_SINGLE, t + 10 * i + (lane % 2), tag)
                model.single(lane, wrap(t + 10 * i + (lane % 2)), tag)
        # Keep the lanes within a phase of each other so that their times stay comparable
        while not bench.idle():
            await bench.step()
        await bench.run(20)
    bench.push(0, ITEM_MARKER, stop + 50000)
    for lane in range(1, LINKS):
        bench.push(lane, ITEM_MARKER, stop + 50000)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    late_inside = [s for s in inside if ((s[0] - start) & TIME_MASK) >= (1 << 47)]
    assert late_inside, "no single more than 2^47 LSB after start"
    assert bench.counters() == [len(before), len(after), 0, len(inside)], f"counters {bench.counters()}"
    dut._log.info("frame of %#x LSB: %d singles inside, %d of them past 2^47", (stop - start) & TIME_MASK,
                  len(inside), len(late_inside))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with lanes and output busy, then a frame whose first single is offered at once."""
    bench = MergeBench(dut, seed=28, ready_rate=0.5, valid_rate=0.9)
    await bench.start()
    base = 0x0123_4567_0000
    bench.arm(base, base + 10000)
    lanes = random_lanes(random.Random(29), base - 1000, 20000, 30)
    load(bench, MergeModel(base - 5000), lanes)
    await bench.run(120)
    assert bench.outputs, "nothing merged before the reset"
    bench.queues = [[] for _ in range(LINKS)]
    bench.outputs.clear()
    bench.close_events.clear()

    model = MergeModel(base)
    lanes = random_lanes(random.Random(30), base + 50000, 20000, 20)
    load(bench, model, lanes)
    bench.valid_rate = 1.0
    await bench.reset(cycles=2)
    assert bench.counters() == [0, 0, 0, 0], "counters not cleared by reset"
    accepted = sum(1 for lane in range(LINKS) if bench.offers[lane] is None and lanes[lane])
    assert accepted == sum(1 for items in lanes if items), "lane items not accepted in the first cycle after reset"
    bench.valid_rate = 0.6
    start, stop = base + 55000, base + 65000
    bench.arm(start, stop)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], f"counters {bench.counters()}"


@cocotb.test()
async def test_throughput(dut):
    """With every lane full and the output always ready, one single leaves per cycle."""
    bench = MergeBench(dut, seed=31, ready_rate=1.0, valid_rate=1.0)
    await bench.start()
    base = 0x0200_0000_0000
    model = MergeModel(base - 1000)
    bench.arm(base, base + 10_000_000)
    await bench.run(2)
    count = 120
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
        for i in range(count):
            t = base + 100 + i * LINKS * 7 + lane * 7
            bench.push(lane, ITEM_SINGLE, t, lane * 1000 + i)
            model.single(lane, t, lane * 1000 + i)
        bench.push(lane, ITEM_MARKER, base + 100 + count * LINKS * 7 + 100)
    await bench.drain()
    got = check_frame_stream(bench, model, base, base + 10_000_000, bench.outputs, expect_close=False)
    cycles = [c for c, kind, *_ in bench.outputs if kind == ITEM_SINGLE]
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    dut._log.info("%d singles in %d cycles: %.3f per cycle", len(got), cycles[-1] - cycles[0], rate)
    assert rate > 0.95, f"merge sustained only {rate:.3f} singles per cycle"


async def arm_at_floor(bench, base, start, stop):
    """Arm a frame, put every lane floor at base, and return an empty model ordered from just before base."""
    bench.arm(start, stop)
    await bench.step()
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    return MergeModel(base - 1000)


async def reenable_round(bench, base, gap):
    """Fill lane 0's FIFO behind a held floor, disable it for gap cycles, enable it with an earlier floor and check
    that only the singles sent after the enable are merged."""
    start, stop = base + 100, base + 40000

    # Hold the merge at base on lane 1 while lane 0 queues singles above it
    model = await arm_at_floor(bench, base, start, stop)
    for index in range(20):
        bench.push(0, ITEM_SINGLE, base + 1000 + 10 * index, 9000 + index)
    await bench.run(30)
    assert bench.idle(), "lane 0 did not take its singles before the disable"

    # Disable lane 0 with an item on offer, then enable it again
    bench.enable &= ~1
    bench.push(0, ITEM_SINGLE, base + 1500, 9100)
    await bench.run(gap)
    bench.enable |= 1

    # Restart lane 0 below its queued singles, as a reorder buffer does at the enable
    bench.push(0, ITEM_MARKER, base + 500)
    for lane in (0, 2, 3):
        for index in range(5):
            t = base + 600 + 10 * index + lane
            tag = lane * 100 + index
            bench.push(lane, ITEM_SINGLE, t, tag)
            model.single(lane, t, tag)
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base + 50000)

    first = len(bench.outputs)
    closes = len(bench.close_events)
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs[first:])
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], (
        f"gap {gap}: counters {bench.counters()}, model {[len(before), len(after), 0, len(inside)]}")
    assert len(bench.close_events) == closes + 1
    return len(got)


@cocotb.test()
async def test_reenable_discards_queued(dut):
    """Items queued in a lane FIFO when its lane is disabled are discarded, whatever the time until the enable."""
    bench = MergeBench(dut, seed=39, ready_rate=1.0, valid_rate=1.0)
    await bench.start()
    for round_index, gap in enumerate([1, 2, 3, 5, 8, 13, 17, 21, 26, 30, 34, 40]):
        base = 0x0000_E000_0000 + round_index * 0x10_0000
        bench.log.info("disable lane 0 for %d cycles with its FIFO holding singles", gap)
        merged = await reenable_round(bench, base, gap)
        bench.log.info("gap %d: %d singles merged in key order, none from before the disable", gap, merged)


async def quiet_past_half_range(bench, quiet):
    """Merge a frame with singles on every lane, step the time 2^47 + 2^44 LSB ahead while the lanes in quiet send
    heartbeats only, then merge a second frame with singles on every lane again."""
    step = 1 << 44
    base = 0x0000_3000_0000

    # Pass singles through every lane in a first frame
    start, stop = base + 1000, base + 20000
    model = await arm_at_floor(bench, base, start, stop)
    queue_singles(bench, model, base + 2000, 5000, base + 30000)
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    assert len(bench.close_events) == 1, "first frame did not close"
    bench.log.info("first frame merged %d singles from every lane", len(model.singles))

    # Step the time ahead with heartbeats on every lane and singles on the others
    now = base + 30000
    late = 0
    for index in range(9):
        now += step
        for lane in range(LINKS):
            bench.push(lane, ITEM_MARKER, now)
            if lane not in quiet:
                bench.push(lane, ITEM_SINGLE, now + 100 + lane, 5000 + 100 * index + lane)
                late += 1
            for beat in range(1, 8):
                bench.push(lane, ITEM_MARKER, now + 1000 * beat)
        now += 7000
        await bench.run(400)
        assert bench.idle(), f"lanes did not take step {index}'s items in 400 cycles"
    assert bench.counters()[COUNTER_AFTER_STOP] == late, (
        f"AFTER_STOP {bench.counters()[COUNTER_AFTER_STOP]}, sent {late} singles after the stop")
    assert len(bench.outputs) == len(model.singles) + 2, "gate emitted between frames"
    bench.log.info("time stepped %#x LSB past the first frame, %d singles after its stop", (now - base) & TIME_MASK,
                   late)

    # Arm 40,000 LSB ahead and send singles on every lane
    first = len(bench.outputs)
    model = MergeModel(now)
    start, stop = now + 40000, now + 60000
    bench.arm(start, stop)
    await bench.step()
    queue_singles(bench, model, now + 42000, 5000, now + 70000, tag_base=8000)
    await bench.drain()
    got = check_second_frame(bench, model, start, stop, first)
    bench.log.info("second frame merged %d singles, %d of them from the quiet lanes", len(got),
                   sum(1 for single in got if single[1] in quiet))


@cocotb.test()
async def test_quiet_lane_past_half_range(dut):
    """A lane that sends heartbeats only for more than 2^47 LSB merges its next singles in order."""
    bench = MergeBench(dut, seed=40, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    bench.log.info("lane 1 quiet while the time steps past half the range")
    await quiet_past_half_range(bench, quiet={1})


@cocotb.test()
async def test_quiet_lanes_past_half_range(dut):
    """With every lane sending heartbeats only for more than 2^47 LSB, the next singles merge in order."""
    bench = MergeBench(dut, seed=41, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    bench.log.info("every lane quiet while the time steps past half the range")
    await quiet_past_half_range(bench, quiet=set(range(LINKS)))


# Lane moves of 2^47 LSB or more in one item
JUMP = (1 << 47) + (1 << 44)
FAR_JUMP = (1 << 47) + (1 << 45)
JUMP_END = FAR_JUMP + 60000


def jump_lanes(base):
    """Lane streams after a floor at base. Lanes 0 mod 4 move their floor JUMP LSB past their last single, lanes
    3 mod 4 send a single FAR_JUMP LSB past their last one, lanes 1 mod 4 keep many singles near base and step by
    2^46 LSB at most, and lanes 2 mod 4 step by 2^44 LSB. Every lane ends with a floor at base + JUMP_END."""
    lanes = []
    for lane in range(LINKS):
        role = lane % 4
        if role == 0:
            times = [(ITEM_SINGLE, 2000), (ITEM_SINGLE, 6000), (ITEM_MARKER, JUMP), (ITEM_SINGLE, JUMP + 100),
                     (ITEM_SINGLE, JUMP + 5000)]
        elif role == 1:
            times = [(ITEM_SINGLE, 3000 + 2000 * index) for index in range(8)]
            for step in (1 << 46, (1 << 47) - (1 << 44), JUMP + 2000):
                times += [(ITEM_MARKER, step), (ITEM_SINGLE, step)]
        elif role == 2:
            times = [(ITEM_SINGLE, 4000)]
            for step in range(1, 10):
                times += [(ITEM_MARKER, step << 44), (ITEM_SINGLE, (step << 44) + 50)]
        else:
            times = [(ITEM_SINGLE, 2500), (ITEM_SINGLE, FAR_JUMP + 10)]
        items = [(kind, base + offset + (lane if kind == ITEM_SINGLE else 0), lane * 100 + index)
                 for index, (kind, offset) in enumerate(times)]
        items.append((ITEM_MARKER, base + JUMP_END, 0))
        lanes.append(items)
    return lanes


def check_markers_sent(bench, lanes):
    """Check that every marker of the output carries the time of an item some lane sent, so no floor that the
    merge raised on its own is emitted."""
    sent = {wrap(time) for items in lanes for _, time, _ in items}
    markers = [time for _, kind, time, _, _ in bench.outputs if kind == ITEM_MARKER]
    foreign = [hex(time) for time in markers if time not in sent]
    assert not foreign, f"{len(foreign)} markers at times no lane sent, first {foreign[:3]}"
    bench.log.info("%d markers, each at the time of a lane item", len(markers))
    return markers


async def floor_jump_round(bench, stop_offset, hold):
    """Merge jump_lanes in a frame from base + 1000 to base + stop_offset. With hold the output is held until every
    lane has queued its whole stream; without it lanes 1 mod 4 send their singles only once the other lanes have
    queued theirs. Return the singles merged and those the model places after the stop."""
    base = 0x0000_4000_0000
    start, stop = base + 1000, base + stop_offset
    model = await arm_at_floor(bench, base, start, stop)
    lanes = jump_lanes(base)
    waiting = [lane for lane in range(LINKS) if lane % 4 == 1 and not hold]
    load(bench, model, [[] if lane in waiting else items for lane, items in enumerate(lanes)])

    # Queue every lane behind a held output, or hold the merge floor at base on the waiting lanes
    ready = bench.ready_rate
    if hold:
        bench.ready_rate = 0.0
    await bench.run(200)
    assert all(not bench.queues[lane] for lane in range(LINKS)), "lanes did not queue their streams in 200 cycles"
    if hold:
        assert not bench.outputs, "merge emitted with its output held"
        bench.log.info("every lane queued behind the held output, releasing it")
    else:
        assert not any(o[1] == ITEM_SINGLE for o in bench.outputs), "a single left below the floor of lanes 1 mod 4"
        bench.log.info("lanes 1 mod 4 held the merge at base, sending their singles")

    # Release the output or send the waiting lanes
    bench.ready_rate = ready
    load(bench, model, [items if lane in waiting else [] for lane, items in enumerate(lanes)])
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], (
        f"counters {bench.counters()}, model {[len(before), len(after), 0, len(inside)]}")
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    check_markers_sent(bench, [items + [(ITEM_MARKER, base, 0)] for items in lanes])
    return got, after


@cocotb.test()
async def test_floor_jump_past_half_range(dut):
    """Lane floors and singles that move 2^47 LSB or more past the lane's last item merge in time order in a frame
    longer than 2^47 LSB, while other lanes still hold singles near the old time."""
    bench = MergeBench(dut, seed=42, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    got, after = await floor_jump_round(bench, JUMP_END - 10000, hold=False)
    assert not after, f"{len(after)} singles after the stop"
    far = sum(1 for single in got if ((single[0] - got[0][0]) & TIME_MASK) > (1 << 47))
    assert far, "no single merged 2^47 LSB or more after the first"
    bench.log.info("%d singles merged in time order, %d of them past 2^47 LSB from the first", len(got), far)


@cocotb.test()
async def test_floor_jump_with_output_held(dut):
    """As test_floor_jump_past_half_range, with every lane queued behind a held output, so the lane heads that
    have jumped meet the old singles of the other lanes in the tree."""
    bench = MergeBench(dut, seed=43, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    got, after = await floor_jump_round(bench, JUMP_END - 10000, hold=True)
    assert not after, f"{len(after)} singles after the stop"
    bench.log.info("%d singles merged in time order after the held output", len(got))


@cocotb.test()
async def test_floor_jump_after_short_frame(dut):
    """With the output held, singles near the old time inside a short frame all pass before a lane head that has
    moved 2^47 LSB or more closes it, and the singles after the jump count in AFTER_STOP."""
    bench = MergeBench(dut, seed=44, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    got, after = await floor_jump_round(bench, 20000, hold=True)
    assert after, "no single after the stop"
    bench.log.info("%d singles inside the frame, %d after its stop", len(got), len(after))


@cocotb.test()
async def test_floor_jump_inside_open_frame(dut):
    """Every lane moves 2^47 + 2^44 LSB in one marker inside an open frame longer than 2^47 LSB, with markers
    between its singles. The merge floor steps through the move, and the markers of the output carry lane times only."""
    bench = MergeBench(dut, seed=46, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    base = 0x0000_6000_0000
    start, stop = base + 1000, base + JUMP + 20000
    model = await arm_at_floor(bench, base, start, stop)
    lanes = []
    for lane in range(LINKS):
        items = [(ITEM_MARKER, base, 0)]
        items += [(ITEM_SINGLE, base + 2000 + 1000 * index + lane, lane * 10 + index) for index in range(3)]
        items += [(ITEM_MARKER, base + 6000, 0), (ITEM_MARKER, base + JUMP + 10 * lane, 0)]
        items += [(ITEM_SINGLE, base + JUMP + 1000 + 500 * index + lane, lane * 10 + 5 + index) for index in range(2)]
        items += [(ITEM_MARKER, base + JUMP + 4000, 0), (ITEM_MARKER, base + JUMP + 30000, 0)]
        lanes.append(items)
    load(bench, model, [items[1:] for items in lanes])
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert not before and not after and len(inside) == 5 * LINKS
    assert bench.counters() == [0, 0, 0, len(inside)], f"counters {bench.counters()}, model {[0, 0, 0, len(inside)]}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    markers = check_markers_sent(bench, lanes)
    assert any(((time - base) & TIME_MASK) > (1 << 47) for time in markers), "no marker after the move"
    bench.log.info("%d singles merged across the move", len(got))


@cocotb.test()
async def test_steps_with_output_held(dut):
    """Singles of an open frame wait behind a held output while every lane sends heartbeats across nine steps of
    2^44 LSB, then the output is released. Every single of the frame is merged before its close, and a frame armed
    after the steps merges normally."""
    bench = MergeBench(dut, seed=47, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    rng = random.Random(48)
    base = 0x0000_7000_0000
    start, stop = base + 40000, base + 240000
    model = await arm_at_floor(bench, base, start, stop)

    # Queue the frame's singles behind a held output
    bench.ready_rate = 0.0
    for lane in range(LINKS):
        times = sorted(rng.randrange(start - 5000, stop - 10000) for _ in range(6))
        previous = base
        for index, t in enumerate(times):
            bench.push(lane, ITEM_MARKER, max(previous, t - rng.randrange(0, 200)))
            bench.push(lane, ITEM_SINGLE, t, lane * 10 + index)
            model.single(lane, t, lane * 10 + index)
            previous = t
        bench.push(lane, ITEM_MARKER, stop - 5000)
    await bench.run(300)

    # Step the time with heartbeats only while the output stays held
    now = stop - 5000
    for index in range(9):
        now += 1 << 44
        for lane in range(LINKS):
            for beat in range(4):
                bench.push(lane, ITEM_MARKER, now + 3000 * beat)
        now += 9000
        await bench.run(100)
    assert len(bench.outputs) <= 1, "merge emitted more than the frame open with its output held"
    bench.log.info("time stepped %#x LSB with the output held, releasing it", (now - base) & TIME_MASK)

    # Release the output and check the frame
    bench.ready_rate = 0.8
    await bench.drain()
    check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert bench.counters() == [len(before), len(after), 0, len(inside)], (
        f"counters {bench.counters()}, model {[len(before), len(after), 0, len(inside)]}")
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0

    # Arm 40,000 LSB ahead and send singles on every lane
    first = len(bench.outputs)
    model = MergeModel(now)
    start, stop = now + 40000, now + 60000
    bench.arm(start, stop)
    await bench.step()
    queue_singles(bench, model, now + 42000, 5000, now + 70000, tag_base=500)
    await bench.drain()
    got = check_second_frame(bench, model, start, stop, first)
    bench.log.info("held frame merged %d singles, the frame after the steps %d", len(inside), len(got))


@cocotb.test()
async def test_frame_jumped_past_half_range(dut):
    """A frame armed 2^46 LSB ahead of the merge floor, which every lane then passes in one move of 2^47 LSB or more
    behind a held output, opens and closes at once, and the next frame merges normally."""
    bench = MergeBench(dut, seed=45, ready_rate=0.7, valid_rate=0.8)
    await bench.start()
    base = 0x0000_5000_0000
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    await bench.drain()

    # Arm a frame between the floor and its jump
    start, stop = base + (1 << 46), base + (1 << 46) + 20000
    model = MergeModel(base)
    bench.log.info("arm a frame 2^46 LSB ahead of the floor and move every lane 2^47 + 2^44 LSB at once")
    bench.arm(start, stop)
    await bench.run(4)
    bench.ready_rate = 0.0
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base + JUMP + 10 * lane)
        for index in range(2):
            t = base + JUMP + 1000 + 100 * index + lane
            bench.push(lane, ITEM_SINGLE, t, lane * 10 + index)
            model.single(lane, t, lane * 10 + index)
        bench.push(lane, ITEM_MARKER, base + JUMP + 5000)
    await bench.run(100)
    bench.ready_rate = 0.7
    await bench.drain()
    check_jumped_frame(bench, model, start, stop, "frame passed in one move")

    # Run a frame after the jump
    first = len(bench.outputs)
    model = MergeModel(base + JUMP + 5000)
    start, stop = base + JUMP + 10000, base + JUMP + 30000
    bench.arm(start, stop)
    await bench.step()
    queue_singles(bench, model, base + JUMP + 12000, 4000, base + JUMP + 40000, tag_base=500)
    await bench.drain()
    got = check_second_frame(bench, model, start, stop, first)
    bench.log.info("frame after the jump merged %d singles", len(got))


@cocotb.test()
async def test_single_an_era_before_start(dut):
    """A single of lane 1 waits behind the floors of the other lanes while a frame is armed whose start lies 20,000
    LSB before the single modulo 2^48 and almost 2^48 LSB after it on long times. The single is counted in
    BEFORE_START, and once every lane has stepped to the frame, the singles sent inside it are merged."""
    bench = MergeBench(dut, seed=49, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    base = 0x1000_0000_0000
    held_lane = 1
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    await bench.drain()

    # Hold one single behind the floors of the other lanes
    held = base + 3000
    bench.push(held_lane, ITEM_SINGLE, held, 999)
    await bench.run(40)
    assert bench.idle() and bench.counters() == [0, 0, 0, 0], "held single left the merge before the arm"

    # Arm a frame that reads as holding the single by elapsed time modulo 2^48
    start = held + (1 << TIME_W) - 20000
    stop = start + 100000
    model = MergeModel(start - 1000, long_times=True)
    model.single(held_lane, held, 999)
    bench.log.info("arm a frame from %#x to %#x, single of lane %d held at %#x", start, stop, held_lane, held)
    bench.arm(start, stop)
    await bench.step()

    # Step every lane to the frame by at most 2^46 LSB an item, then send singles inside it
    for lane in range(LINKS):
        for index in range(1, 4):
            bench.push(lane, ITEM_MARKER, base + index * STEP)
    queue_singles(bench, model, start + 2000, 3000, stop + 5000, tag_base=100)
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs)
    before, inside, after = model.gate(start, stop)
    assert len(before) == 1 and not after and len(inside) == 3 * LINKS
    assert bench.counters() == [1, 0, 0, len(inside)], f"counters {bench.counters()}, model {[1, 0, 0, len(inside)]}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    bench.log.info("held single counted before the start, %d singles merged in the frame", len(got))


@cocotb.test()
async def test_era_from_timebase_after_no_lane(dut):
    """Every lane is disabled, then enabled again with its first floor 2^47 + 2^45 LSB past the last item the gate
    took, so only the time base gives that floor's era. A frame armed just past the floor merges every single sent
    inside it."""
    bench = MergeBench(dut, seed=50, ready_rate=0.8, valid_rate=0.8)
    await bench.start()
    base = 0x2000_0000_0000
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, base)
    await bench.drain()

    # Disable every lane, then enable them far ahead
    bench.enable = 0
    await bench.run(10)
    bench.enable = (1 << LINKS) - 1
    far = base + FAR_JUMP
    for lane in range(LINKS):
        bench.push(lane, ITEM_MARKER, far)
    await bench.run(2)
    model = MergeModel(far)
    start, stop = far + 10000, far + 30000
    bench.log.info("lanes enabled at %#x, arm a frame from %#x", far, start)
    bench.arm(start, stop)
    await bench.step()
    queue_singles(bench, model, far + 12000, 4000, far + 40000, tag_base=200)
    await bench.drain()
    got = check_frame_stream(bench, model, start, stop, bench.outputs)
    assert len(got) == 3 * LINKS
    assert bench.counters() == [0, 0, 0, len(got)], f"counters {bench.counters()}, model {[0, 0, 0, len(got)]}"
    assert len(bench.close_events) == 1 and bench.open_levels[-1] == 0
    bench.log.info("frame after the enable merged %d singles", len(got))
