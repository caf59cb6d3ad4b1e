"""cocotb tests of bx_lmode against the list-mode reference model."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam

from lmode_model import (CLASS_DELAYED, CLASS_OTHER, CLASS_PROMPT, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN,
                         ITEM_SINGLE, REC_CLOSE, REC_GATE_STATE, REC_GATE_TAG, REC_LOSS, REC_TIME_TAG, TAG_PERIOD,
                         TIME_MASK, Expected, Frame, Item, Model, check_host_levels, check_stream, close_record,
                         event_record, field_of, gate_state_record, gate_tag_record, inside, loss_record, open_record,
                         precedes, record_time, record_type, time_tag_record)

RING_BASE = 0x10000
PRODUCER_ADDRESS = 0x20014
BUFFER_REGION = 0x100000
LATENCY = 120
LEAD = 8
STATUS_DONE = 1 << 31
STATUS_FRAME_END = 1 << 24
STATUS_IDLE = 1 << 25
STATUS_LOSS_FIRST = 1 << 26


def buffer_size(length_word):
    """Buffer size in bytes from length bits 23:5, a length below 32 taken as 32."""
    return max(length_word & 0xFFFFE0, 32)


def pause_pattern(seed, ready_fraction):
    """Endless pause pattern with the given fraction of ready cycles."""
    rng = random.Random(seed)
    while True:
        yield rng.random() >= ready_fraction


class Env:
    """Clock, memory, host ring and monitors around the harness."""

    def __init__(self, dut, seed, ring_size=8, buffer_bytes=1024, ready_fraction=0.6,
                 idle_timeout=0, cycle_limit=200_000, clock_impl="py", buffer_offset=None):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.seed = seed
        self.ring_size = ring_size
        self.buffer_bytes = buffer_bytes
        self.buffer_offset = buffer_offset
        self.ready_fraction = ready_fraction
        self.idle_timeout = idle_timeout
        self.cycle_limit = cycle_limit
        self.clock_impl = clock_impl
        self.cycle = 0
        self.records = []
        self.statuses = []
        self.auto_return = True
        self.consumer = 0
        self.produced = 0
        self.edges = []
        self.levels = 0
        self.timebase = None
        self.done_pulses = 0
        self.loss_pulses = 0
        self.error_pulses = 0
        self.buffer_done_pulses = 0
        self.stall_cycles = 0
        self.close_pending = False
        self.bad_responses = 0
        self.stray_responses = 0
        self.stray_reads = 0
        self.reads_taken = 0
        self.reads_answered = 0
        self.reads_pending = 0
        self.buffers = {}
        self.ring_base = RING_BASE
        self.dump_region = None
        self.dump_done_pulses = 0
        self.peak_writes = 0
        self.consumer_offset = 0
        self.descriptor_words = None
        self.writes_pending = 0
        self.awake = Event()
        self.awake.set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl=self.clock_impl).start())
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=1 << 24)
        for interface in (self.ram.write_if, self.ram.read_if):
            interface.log.setLevel(logging.WARNING)
        self.ram.write_if.aw_channel.set_pause_generator(pause_pattern(self.seed + 1, self.ready_fraction))
        self.ram.write_if.w_channel.set_pause_generator(pause_pattern(self.seed + 2, self.ready_fraction))
        self.ram.read_if.ar_channel.set_pause_generator(pause_pattern(self.seed + 3, self.ready_fraction))
        dut.in_valid.value = 0
        dut.in_item.value = 0
        dut.ring_base.value = self.ring_base
        dut.ring_size.value = self.ring_size
        dut.producer_address.value = PRODUCER_ADDRESS
        dut.idle_timeout.value = self.idle_timeout
        dut.frame_start.value = 0
        dut.frame_stop.value = 0
        dut.frame_number.value = 0
        dut.consumer.value = 0
        dut.gate.value = 0
        dut.timebase.value = 0
        dut.counter_clear.value = 0
        dut.response_latency.value = LATENCY
        dut.b_error.value = 0
        dut.r_error.value = 0
        dut.b_stray.value = 0
        dut.r_stray.value = 0
        dut.r_stray_id.value = 0
        dut.dump_cmd_valid.value = 0
        dut.dump_cmd_address.value = 0
        dut.dump_cmd_len.value = 0
        dut.dump_cmd_final.value = 0
        dut.dump_beat_valid.value = 0
        dut.dump_beat_data.value = 0
        self.write_ring()
        await self.reset()
        cocotb.start_soon(self.monitor())

    def write_ring(self):
        """Give each descriptor slot its own buffer, some placed to straddle a 4 KiB page, or every one at
        buffer_offset into its page when that is set. descriptor_words, when set, gives each slot's raw address and
        length words, with bits the block ignores."""
        self.buffers = {}
        for slot in range(self.ring_size):
            if self.buffer_offset is None:
                address = BUFFER_REGION + slot * 0x4000 + (0x0 if slot % 2 == 0 else 0xE60)
            else:
                address = BUFFER_REGION + slot * 0x4000 + self.buffer_offset
            address_word, length_word = address, self.buffer_bytes
            if self.descriptor_words:
                high, length_word = self.descriptor_words[slot]
                address_word |= high << 40
            self.buffers[slot] = (address, buffer_size(length_word))
            descriptor = address_word.to_bytes(8, "little") + length_word.to_bytes(4, "little") + bytes(4)
            self.ram.write(self.ring_base + 16 * slot, descriptor)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        self.consumer = 0
        self.produced = 0
        dut.consumer.value = 0

    async def monitor(self):
        """Per-cycle checks of write ordering, strobes, producer and event pulses."""
        dut = self.dut
        writes = []
        w_queue = []
        w_beats = []
        acked = 0
        status_writes = []
        producer_writes = 0
        last_producer = 0
        done_before = False
        while True:
            if not self.awake.is_set():
                await self.awake.wait()
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < self.cycle_limit, f"cycle watchdog expired at {self.cycle} cycles"
            if not dut.rst_n.value:
                writes, w_queue, w_beats, acked, status_writes, producer_writes = [], [], [], 0, [], 0
                last_producer = 0
                self.reads_taken, self.reads_answered, self.reads_pending = 0, 0, 0
                continue
            if dut.in_valid.value and not dut.in_ready.value:
                self.stall_cycles += 1
            if dut.done.value:
                self.done_pulses += 1
            if dut.loss_event.value:
                self.loss_pulses += 1
            if dut.error_event.value:
                self.error_pulses += 1
            if dut.buffer_done_event.value:
                self.buffer_done_pulses += 1
            if dut.dump_done.value:
                self.dump_done_pulses += 1
                pending = [w for w in writes if w["kind"] == "dump" and not w["acked"]]
                assert not pending, f"dump done with {len(pending)} dump writes unanswered"
            # The producer register follows the buffer done pulse by one cycle, as an interrupt bit does
            producer = int(dut.producer.value)
            if producer != last_producer:
                assert producer == (last_producer + 1) & 0xFFFFFFFF, "producer moved by more than one"
                assert done_before, "producer moved without a buffer done pulse"
                last_producer = producer
            else:
                assert not done_before, "buffer done pulse without a producer move"
            done_before = bool(dut.buffer_done_event.value)
            if dut.lm_rvalid.value and dut.lm_rready.value and dut.r_stray.value:
                self.stray_reads += 1
            elif dut.lm_rvalid.value and dut.lm_rready.value:
                self.reads_answered += 1
                assert self.reads_answered <= self.reads_taken, "read data without a read"
                if int(dut.lm_rresp.value) & 2:
                    self.bad_responses += 1
            if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
                self.reads_taken += 1
            self.reads_pending = self.reads_taken - self.reads_answered
            if dut.lm_bvalid.value and dut.lm_bready.value and dut.b_stray.value:
                self.stray_responses += 1
            elif dut.lm_bvalid.value and dut.lm_bready.value:
                assert acked < len(writes), "write response without a write"
                if int(dut.lm_bresp.value) & 2:
                    self.bad_responses += 1
                writes[acked]["acked"] = True
                acked += 1
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                address = int(dut.m_axi_awaddr.value)
                length = int(dut.m_axi_awlen.value)
                assert int(dut.m_axi_awid.value) == 0 and int(dut.m_axi_awsize.value) == 5
                assert int(dut.m_axi_awburst.value) == 1 and int(dut.m_axi_awcache.value) == 0
                assert address % 32 == 0, f"unaligned write address {address:x}"
                ring_end = self.ring_base + 16 * self.ring_size
                if self.ring_base <= address < ring_end:
                    kind = "status"
                    assert length == 0
                elif address == PRODUCER_ADDRESS & ~31:
                    kind = "producer"
                    assert length == 0
                    index = producer_writes
                    assert index < len(status_writes), "producer write before any status write"
                    assert status_writes[index]["acked"], "producer write before its status response"
                    producer_writes += 1
                elif self.dump_region and self.dump_region[0] <= address < self.dump_region[1]:
                    kind = "dump"
                    assert length < 16, f"dump burst of {length + 1} beats"
                    assert (address & 0xFFF) + 32 * (length + 1) <= 0x1000, "dump burst crosses 4 KiB"
                    assert address + 32 * (length + 1) <= self.dump_region[1], "dump write past its region"
                else:
                    kind = "data"
                    assert length < 16, f"burst of {length + 1} beats"
                    assert (address & 0xFFF) + 32 * (length + 1) <= 0x1000, "burst crosses 4 KiB"
                    assert any(start <= address and address + 32 * (length + 1) <= start + size
                               for start, size in self.buffers.values()), f"data write at {address:x} outside buffers"
                entry = {"kind": kind, "address": address, "beats": length + 1, "acked": False}
                if kind == "status":
                    # Keep the writes still unanswered when the status address was issued
                    entry["unacked"] = [w for w in writes if w["kind"] == "data" and not w["acked"]]
                    status_writes.append(entry)
                writes.append(entry)
                w_queue.append(entry)
            self.writes_pending = len(writes) - acked
            self.peak_writes = max(self.peak_writes, self.writes_pending)
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value:
                w_beats.append((int(dut.m_axi_wstrb.value), bool(dut.m_axi_wlast.value)))
            # Match data beats to addresses in order; AXI lets a beat arrive ahead of its address
            while w_beats and w_queue:
                strobe, last = w_beats.pop(0)
                entry = w_queue[0]
                entry["beats"] -= 1
                if entry["kind"] in ("data", "dump"):
                    assert strobe == (1 << 32) - 1, "data beat without full strobes"
                elif entry["kind"] == "producer":
                    lane = (PRODUCER_ADDRESS & 31) // 4
                    assert strobe == 0xF << (4 * lane), f"producer strobes {strobe:x}"
                else:
                    assert strobe in (0xF << 12, 0xF << 28), f"status strobes {strobe:x}"
                    slot = ((entry["address"] - self.ring_base) >> 4) + (1 if strobe == 0xF << 28 else 0)
                    start, size = self.buffers[slot]
                    pending = [w for w in entry["unacked"] if start <= w["address"] < start + size]
                    assert not pending, f"status of slot {slot} issued before its data responses"
                assert last == (entry["beats"] == 0), "wlast misplaced"
                if entry["beats"] == 0:
                    w_queue.pop(0)

    async def host(self):
        """Collect completed buffers when the producer moves and return them while allowed."""
        dut = self.dut
        while True:
            if not self.awake.is_set():
                await self.awake.wait()
            await RisingEdge(dut.clk)
            if not dut.rst_n.value:
                continue
            producer = int(dut.producer.value)
            while self.produced != producer:
                slot = self.produced % self.ring_size
                address, size = self.buffers[slot]
                status = int.from_bytes(self.ram.read(self.ring_base + 16 * slot + 12, 4), "little")
                assert status & STATUS_DONE, f"buffer {self.produced} produced without done status"
                written = status & 0xFFFFFF
                assert written % 16 == 0 and 0 < written <= size
                data = self.ram.read(address, written)
                records = [int.from_bytes(data[k:k + 16], "little") for k in range(0, written, 16)]
                if written % 32:
                    pad = self.ram.read(address + written, 16)
                    assert pad == bytes(16), "padding record is not zero"
                self.statuses.append(status)
                self.records.extend(records)
                self.ram.write(self.ring_base + 16 * slot + 12, bytes(4))
                self.produced += 1
            target = (self.produced + self.consumer_offset) & 0xFFFFFFFF
            if self.auto_return and self.consumer != target:
                self.consumer = target
                dut.consumer.value = self.consumer

    def return_buffers(self):
        self.consumer = (self.produced + self.consumer_offset) & 0xFFFFFFFF
        self.dut.consumer.value = self.consumer

    async def fast_forward(self, cycles):
        """Let the harness run for a number of cycles with every per-cycle coroutine asleep, and fail if the
        block started a transfer on the memory port meanwhile, which those coroutines would have missed."""
        dut = self.dut
        channels = (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.read_if.ar_channel)
        for channel in channels:
            channel.clear_pause_generator()
            channel.pause = False

        # Wait for every response, because the monitor must see each one to match the later ones
        await self.wait_for(lambda: self.writes_pending == 0 and dut.r_head_q.value == dut.r_tail_q.value, 5000,
                            "every response before the fast-forward")
        await ReadOnly()
        assert not (dut.m_axi_awvalid.value or dut.m_axi_wvalid.value or dut.m_axi_arvalid.value), \
            "memory request pending at the start of a fast-forward"
        requests = int(dut.requests.value)
        self.awake.clear()
        await RisingEdge(dut.clk)
        await Timer(10 * cycles, unit="ns")
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.requests.value) == requests and not dut.m_axi_awvalid.value and \
            not dut.m_axi_wvalid.value and not dut.m_axi_arvalid.value, \
            "the block started a memory transfer during the fast-forward"
        await RisingEdge(dut.clk)
        self.awake.set()
        for offset, channel in enumerate(channels):
            channel.set_pause_generator(pause_pattern(self.seed + 11 + offset, self.ready_fraction))

    async def arm(self, frame):
        dut = self.dut
        dut.frame_start.value = frame.start
        dut.frame_stop.value = frame.stop
        dut.frame_number.value = frame.number
        dut.counter_clear.value = 1
        await RisingEdge(dut.clk)
        dut.counter_clear.value = 0
        # The frame start lies ahead of the time base, so the first record reaches the unit long after the arm
        await ClockCycles(dut.clk, 300)

    async def drive(self, items, gap=(0, 3), edge_every=0, stop_at=None):
        """Send items with random gaps, leading the time base and toggling gates as scheduled."""
        dut = self.dut
        for index, item in enumerate(items):
            if stop_at is not None and index == stop_at:
                return index
            ahead = items[min(index + LEAD, len(items) - 1)]
            candidate = (ahead.time + 1) & TIME_MASK
            if self.timebase is None or precedes(self.timebase, candidate):
                self.timebase = candidate
            dut.timebase.value = self.timebase
            if edge_every and index % edge_every == edge_every // 2:
                new_levels = self.rng.randrange(16)
                if new_levels != self.levels:
                    self.edges.append((self.timebase, new_levels, new_levels ^ self.levels))
                    self.levels = new_levels
                    dut.gate.value = new_levels
            dut.in_item.value = item.pack()
            dut.in_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if dut.in_ready.value:
                    break
            dut.in_valid.value = 0
            for _ in range(self.rng.randint(*gap)):
                await RisingEdge(dut.clk)
        return len(items)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"timed out waiting for {what}")

    def counters(self):
        value = int(self.dut.counters.value)
        return [(value >> (32 * k)) & 0xFFFFFFFF for k in range(6)]


def make_items(rng, frame, events, markers=True, before=2):
    """Open, events spread over the frame with floor markers between, close."""
    length = (frame.stop - frame.start) & TIME_MASK
    items = []
    for k in range(before):
        items.append(Item(ITEM_MARKER, (frame.start - 1000 * (before - k)) & TIME_MASK))
    items.append(Item(ITEM_OPEN, frame.start))
    offsets = sorted(rng.randrange(length) for _ in range(events))
    for offset in offsets:
        time = (frame.start + offset) & TIME_MASK
        if markers and rng.random() < 0.15:
            items.append(Item(ITEM_MARKER, time))
        items.append(Item(ITEM_SINGLE, time, pair_class=rng.randrange(2),
                          crystal_a=rng.randrange(1 << 18), crystal_b=rng.randrange(1 << 18),
                          energy_a=rng.randrange(1024), energy_b=rng.randrange(1024),
                          tof=rng.randint(-1000, 1000), tof_bin=rng.randrange(41)))
    if markers:
        items.append(Item(ITEM_MARKER, (frame.start + length + 10) & TIME_MASK))
    items.append(Item(ITEM_CLOSE, frame.stop))
    return items


def expected_events(items):
    counts = [0, 0]
    for item in items:
        if item.kind == ITEM_SINGLE:
            counts[item.pair_class] += 1
    return counts


async def finish_frame(env, limit=60_000):
    await env.wait_for(lambda: env.done_pulses > 0, limit, "frame done")
    await ClockCycles(env.dut.clk, 20)


@cocotb.test()
async def test_records_and_tags(dut):
    """Events, markers, gate edges and time tags over a frame that wraps the 48-bit time."""
    env = Env(dut, seed=11, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=(1 << 48) - 300_000_000, stop=((1 << 48) - 300_000_000 + 687_500_000) & TIME_MASK,
                  number=0x1234)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=400)
    env.log.info("sending %d items over %d time tags", len(items), 5)
    await env.drive(items, edge_every=37)
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    env.log.info("checking %d records against %d expected, %d gate edges", len(env.records),
                 len(expected), len(env.edges))
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 0 and lost == [0, 0, 0]
    tags = sum(1 for r in env.records if record_type(r) == 2)
    gates = sum(1 for r in env.records if record_type(r) == 3)
    assert tags == 5, f"{tags} time tags"
    assert gates > 0, "no gate tag written"
    counts = env.counters()
    assert counts[0:2] == expected_events(items), f"record counters {counts}"
    assert counts[2:6] == [0, 0, 0, 0]
    assert env.statuses[-1] & STATUS_FRAME_END and env.done_pulses == 1
    assert all(not (s & STATUS_FRAME_END) for s in env.statuses[:-1])
    assert env.buffer_done_pulses == env.produced
    producer_memory = int.from_bytes(env.ram.read(PRODUCER_ADDRESS, 4), "little")
    assert producer_memory == env.produced, f"producer in memory {producer_memory}, {env.produced} buffers"
    env.log.info("%d buffers, %d records, %d gate tags checked", env.produced, len(env.records), gates)


@cocotb.test()
async def test_sustained_rate(dut):
    """One record every 4 cycles with 120-cycle responses and random backpressure, no loss and no stall."""
    env = Env(dut, seed=23, ring_size=8, buffer_bytes=4096, ready_fraction=0.5)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=5_000_000, stop=5_000_000 + 200_000_000, number=7)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=3000, markers=False, before=0)
    start = env.cycle
    await env.drive(items, gap=(3, 3))
    cycles = env.cycle - start
    env.log.info("sent %d items in %d cycles, input stalled %d cycles", len(items), cycles, env.stall_cycles)
    await finish_frame(env)
    assert env.stall_cycles == 0, f"input stalled for {env.stall_cycles} cycles"
    assert env.loss_pulses == 0, "records lost at the rated rate"
    expected = Model().run(items, frame, env.edges)
    check_stream(env.records, expected, frame.number)
    assert env.counters()[2:5] == [0, 0, 0]


@cocotb.test()
async def test_idle_completion(dut):
    """A partly filled buffer is completed after IDLE_TIMEOUT quiet cycles and the next records start a new one."""
    env = Env(dut, seed=31, ring_size=4, buffer_bytes=4096, idle_timeout=300)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=1_000_000, stop=1_000_000 + 100_000_000, number=3)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=20, markers=False, before=0)
    await env.drive(items[:8])
    env.log.info("waiting for the idle completion")
    await env.wait_for(lambda: env.produced == 1, 2000, "idle completion")
    assert env.statuses[0] & STATUS_IDLE and not env.statuses[0] & STATUS_FRAME_END
    assert env.statuses[0] & 0xFFFFFF == 16 * 8, f"status {env.statuses[0]:x}"
    await env.drive(items[8:])
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    check_stream(env.records, expected, frame.number)
    assert env.statuses[-1] & STATUS_FRAME_END and not env.statuses[-1] & STATUS_IDLE
    assert env.produced == 2


@cocotb.test()
async def test_ring_full_mid_frame(dut):
    """The host stops returning buffers mid-frame, records are lost and counted, then writing resumes."""
    env = Env(dut, seed=47, ring_size=4, buffer_bytes=256)
    await env.start()
    env.auto_return = False
    cocotb.start_soon(env.host())
    frame = Frame(start=2_000_000, stop=2_000_000 + 400_000_000, number=9)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=300)
    sent = await env.drive(items, edge_every=23, stop_at=150)
    await env.wait_for(lambda: env.produced == 4, 5000, "four buffers")
    await ClockCycles(dut.clk, 500)
    env.log.info("ring full after %d buffers, %d losses so far", env.produced, env.loss_pulses)
    assert env.produced == 4 and env.loss_pulses > 0
    env.return_buffers()
    env.auto_return = True
    await env.drive(items[sent:], edge_every=23)
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("written %s, lost %s in %d loss records", written, lost, losses)
    assert losses >= 1 and sum(lost) > 0
    counts = env.counters()
    assert counts[0:2] == written, f"record counters {counts[0:2]}, written {written}"
    assert counts[2:5] == lost, f"loss counters {counts[2:5]}, loss records {lost}"
    assert env.loss_pulses == sum(lost)
    assert any(s & STATUS_LOSS_FIRST for s in env.statuses), "no buffer starts with a loss record"
    for status, first in zip(env.statuses, buffer_first_records(env)):
        assert bool(status & STATUS_LOSS_FIRST) == (record_type(first) == REC_LOSS)


def buffer_first_records(env):
    firsts = []
    position = 0
    for status in env.statuses:
        firsts.append(env.records[position])
        position += (status & 0xFFFFFF) // 16
    return firsts


@cocotb.test()
async def test_close_with_full_ring(dut):
    """Frame close meets a full ring: the close record waits, done waits, and a loss record leads."""
    env = Env(dut, seed=53, ring_size=2, buffer_bytes=128)
    await env.start()
    env.auto_return = False
    cocotb.start_soon(env.host())
    frame = Frame(start=3_000_000, stop=3_000_000 + 50_000_000, number=2)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=30, markers=False, before=0)
    cocotb.start_soon(env.drive(items))
    await env.wait_for(lambda: env.produced == 2, 20_000, "ring full")
    await ClockCycles(dut.clk, 2000)
    assert env.done_pulses == 0, "frame done before the close record was written"
    assert env.produced == 2 and record_type(env.records[-1]) != REC_CLOSE
    env.log.info("close held with %d losses, returning buffers", env.loss_pulses)
    env.return_buffers()
    env.auto_return = True
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 1 and lost[0] + lost[1] > 0
    assert record_type(env.records[-1]) == REC_CLOSE
    assert env.statuses[-1] & STATUS_LOSS_FIRST and env.statuses[-1] & STATUS_FRAME_END


@cocotb.test()
async def test_error_responses(dut):
    """Write and read error responses are counted and raised, and the data path carries on."""
    env = Env(dut, seed=61, ring_size=4, buffer_bytes=512)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=4_000_000, stop=4_000_000 + 90_000_000, number=4)
    await ClockCycles(dut.clk, 50)
    # The arm drops prefetched descriptors, so their second reads answer with errors after the counter clear
    dut.r_error.value = 1
    await env.arm(frame)
    dut.r_error.value = 0
    assert env.bad_responses > 0, "no read error response"
    reads = env.bad_responses
    items = make_items(env.rng, frame, events=120, markers=False, before=0)
    drive = cocotb.start_soon(env.drive(items))
    dut.b_error.value = 1
    await env.wait_for(lambda: env.bad_responses > reads, 5000, "a write error response")
    dut.b_error.value = 0
    await drive
    await finish_frame(env)
    errors = env.counters()[5]
    env.log.info("%d error responses seen, counter %d, pulses %d", env.bad_responses, errors, env.error_pulses)
    assert env.bad_responses > reads
    assert errors == env.bad_responses, f"{errors} errors counted, {env.bad_responses} error responses"
    assert env.error_pulses == env.bad_responses
    expected = Model().run(items, frame, env.edges)
    check_stream(env.records, expected, frame.number)


async def nothing_outstanding(env, valid, ready, pending, address_waiting, limit, what):
    """Wait for a cycle in which every address taken so far on one channel is answered (pending() is zero) and none
    is taken. With address_waiting, also wait for an address that the memory has not taken yet."""
    dut = env.dut
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        taken = valid.value and ready.value
        waiting = valid.value and not ready.value
        if pending() == 0 and not taken and (waiting or not address_waiting):
            return
    raise AssertionError(f"timed out waiting for a cycle with no {what} outstanding")


async def stray_response(env, address_waiting=False, limit=20_000):
    """Present one write response when no write is outstanding. With address_waiting, also wait for a write
    address that the memory has not taken yet."""
    dut = env.dut
    await nothing_outstanding(env, dut.m_axi_awvalid, dut.m_axi_awready, lambda: env.writes_pending,
                              address_waiting, limit, "write")

    # Present it in the next cycle, which the monitor samples, and no write can be answered by then
    await RisingEdge(dut.clk)
    dut.b_stray.value = 1
    await RisingEdge(dut.clk)
    dut.b_stray.value = 0
    env.log.info("stray write response at cycle %d%s", env.cycle,
                 " beside a waiting write address" if address_waiting else "")


@cocotb.test()
async def test_stray_write_response(dut):
    """Write responses with no write outstanding, before the first write, between writes, and while a write address
    waits for the memory, are dropped and counted in LMODE_ERRORS with an error pulse each. The frame completes
    with every record, status and producer write in order."""
    env = Env(dut, seed=157, ring_size=8, buffer_bytes=256, ready_fraction=0.7)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=7_000_000, stop=7_000_000 + 150_000_000, number=30)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=90, markers=False, before=0)

    # Answer no write before the first one
    await stray_response(env)

    # Answer no write between two runs of records
    await env.drive(items[:40])
    await stray_response(env)

    # Answer no write while the next write address waits for the memory
    aw_channel = env.ram.write_if.aw_channel
    aw_channel.clear_pause_generator()
    aw_channel.pause = True
    await env.drive(items[40:60])
    await stray_response(env, address_waiting=True)
    await ClockCycles(dut.clk, 20)
    aw_channel.pause = False
    aw_channel.set_pause_generator(pause_pattern(env.seed + 21, env.ready_fraction))
    await env.drive(items[60:])
    await finish_frame(env)

    errors = env.counters()[5]
    env.log.info("%d stray responses, counter %d, pulses %d, %d buffers", env.stray_responses, errors,
                 env.error_pulses, env.produced)
    assert env.stray_responses == 3 and env.bad_responses == 0
    assert errors == 3, f"{errors} errors counted for 3 stray write responses"
    assert env.error_pulses == 3, f"{env.error_pulses} error pulses for 3 stray write responses"
    assert env.done_pulses == 1
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert [written[k] + lost[k] for k in range(2)] == expected_events(items)
    assert env.counters()[0:2] == written


async def stray_read(env, address_waiting=False, read_id=0, limit=20_000):
    """Present the last read beat again when no descriptor read is outstanding. With address_waiting, also wait
    for a read address that the memory has not taken yet."""
    dut = env.dut
    await nothing_outstanding(env, dut.m_axi_arvalid, dut.m_axi_arready, lambda: env.reads_pending,
                              address_waiting, limit, "read")

    # Present it in the next cycle, which the monitor samples, and no read can be answered by then
    await RisingEdge(dut.clk)
    dut.r_stray_id.value = read_id
    dut.r_stray.value = 1
    await RisingEdge(dut.clk)
    dut.r_stray.value = 0
    dut.r_stray_id.value = 0
    env.log.info("stray read beat with ID %d at cycle %d after %d reads%s", read_id, env.cycle, env.reads_taken,
                 " beside a waiting read address" if address_waiting else "")


@cocotb.test()
async def test_stray_read_data(dut):
    """Read data with no descriptor read outstanding, before the first read, as a repeat of the last beat, and with an
    unknown ID while a read address waits for the memory, is dropped and counted in LMODE_ERRORS with an error pulse
    each. Every buffer is still taken from its own descriptor, and the frame completes with every record in order."""
    env = Env(dut, seed=163, ring_size=8, buffer_bytes=256, ready_fraction=0.7)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=8_000_000, stop=8_000_000 + 150_000_000, number=31)
    items = make_items(env.rng, frame, events=90, markers=False, before=0)

    # Send a beat before the first arm, which no descriptor read comes before
    await ClockCycles(dut.clk, 20)
    await stray_read(env)
    await ClockCycles(dut.clk, 4)
    assert env.reads_taken == 0
    errors = env.counters()[5]
    assert errors == 1 and env.error_pulses == 1, \
        f"{errors} errors and {env.error_pulses} pulses for a beat before any read"

    # Repeat the last descriptor beat once the reads after the arm are answered
    await env.arm(frame)
    await stray_read(env)
    assert env.reads_answered > 0, "no descriptor beat to repeat"

    # Send a beat of an unknown ID while the next read address waits for the memory
    await env.drive(items[:40])
    ar_channel = env.ram.read_if.ar_channel
    ar_channel.clear_pause_generator()
    ar_channel.pause = True
    await env.drive(items[40:70])
    await stray_read(env, address_waiting=True, read_id=0x13)
    await ClockCycles(dut.clk, 20)
    ar_channel.pause = False
    ar_channel.set_pause_generator(pause_pattern(env.seed + 23, env.ready_fraction))
    await env.drive(items[70:])
    await finish_frame(env)

    # Check counts, buffers and records
    errors = env.counters()[5]
    env.log.info("%d stray beats, counter %d after the arm, pulses %d, %d reads, %d buffers", env.stray_reads, errors,
                 env.error_pulses, env.reads_taken, env.produced)
    assert env.stray_reads == 3 and env.bad_responses == 0
    assert errors == 2, f"{errors} errors counted for 2 stray beats after the arm"
    assert env.error_pulses == 3, f"{env.error_pulses} error pulses for 3 stray beats"
    assert env.reads_pending == 0 and env.done_pulses == 1
    assert env.statuses[-1] & STATUS_FRAME_END
    assert all(not (s & STATUS_FRAME_END) for s in env.statuses[:-1])
    assert env.buffer_done_pulses == env.produced
    producer_memory = int.from_bytes(env.ram.read(PRODUCER_ADDRESS, 4), "little")
    assert producer_memory == env.produced, f"producer in memory {producer_memory}, {env.produced} buffers"
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 0 and lost == [0, 0, 0]
    assert env.counters()[0:2] == written == expected_events(items)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a frame, then a new frame whose open item is offered in the first cycle."""
    env = Env(dut, seed=71, ring_size=4, buffer_bytes=512)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=6_000_000, stop=6_000_000 + 300_000_000, number=5)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=200, markers=False, before=0)
    drive = cocotb.start_soon(env.drive(items))
    await ClockCycles(dut.clk, 500)
    drive.cancel()
    env.log.info("resetting after %d buffers", env.produced)
    dut.in_valid.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    assert not dut.in_ready.value and not dut.m_axi_awvalid.value and not dut.m_axi_arvalid.value
    assert not dut.m_axi_wvalid.value and not dut.m_axi_bready.value
    env.records, env.statuses, env.edges = [], [], []
    env.produced, env.consumer, env.done_pulses = 0, 0, 0
    env.write_ring()
    dut.consumer.value = 0
    frame2 = Frame(start=9_000_000_000, stop=9_000_000_000 + 260_000_000, number=6)
    dut.frame_start.value = frame2.start
    dut.frame_stop.value = frame2.stop
    dut.frame_number.value = frame2.number
    dut.counter_clear.value = 1
    items2 = make_items(env.rng, frame2, events=80, markers=False, before=0)
    dut.in_item.value = items2[0].pack()
    dut.in_valid.value = 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.counter_clear.value = 0
    assert dut.in_ready.value, "input not ready in the first cycle after reset"
    dut.in_valid.value = 0
    await env.drive(items2[1:])
    await finish_frame(env)
    expected = Model().run(items2, frame2, env.edges)
    check_stream(env.records, expected, frame2.number)
    assert env.counters()[0:2] == expected_events(items2)


@cocotb.test()
async def test_two_frames_new_ring(dut):
    """Two frames, the second with a smaller ring at a new base, so prefetched descriptors are dropped."""
    env = Env(dut, seed=83, ring_size=8, buffer_bytes=512)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=7_000_000, stop=7_000_000 + 130_000_000, number=10)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    await env.drive(items)
    await finish_frame(env)
    first = list(env.records)
    check_stream(first, Model().run(items, frame, env.edges), frame.number)
    produced = env.produced
    env.log.info("first frame used %d buffers; moving the ring", produced)
    env.ring_base = 0x30000
    env.ring_size = 4
    env.write_ring()
    dut.ring_base.value = env.ring_base
    dut.ring_size.value = 4
    env.records, env.statuses, env.done_pulses = [], [], 0
    frame2 = Frame(start=frame.stop + 1000, stop=frame.stop + 1000 + 140_000_000, number=11)
    await env.arm(frame2)
    # Keep the used buffers, so the block owns no descriptor to read ahead at the end of the frame
    env.auto_return = False
    items2 = make_items(env.rng, frame2, events=70, markers=False, before=0)
    await env.drive(items2)
    await finish_frame(env)
    check_stream(env.records, Model().run(items2, frame2, []), frame2.number)

    # Return the buffers and arm with a new ring while the descriptor reads they start are in flight
    env.log.info("second frame used %d buffers; arming with descriptor reads in flight", env.produced - produced)
    env.ring_base = RING_BASE
    env.ring_size = 8
    env.buffer_bytes = 256
    env.write_ring()
    dut.ring_base.value = env.ring_base
    dut.ring_size.value = env.ring_size
    env.records, env.statuses, env.done_pulses = [], [], 0
    env.auto_return = True
    env.return_buffers()
    await env.wait_for(lambda: dut.m_axi_arvalid.value, 50, "a descriptor read after the return")
    produced = env.produced
    frame3 = Frame(start=frame2.stop + 1000, stop=frame2.stop + 1000 + 120_000_000, number=12)
    await env.arm(frame3)
    items3 = make_items(env.rng, frame3, events=40, markers=False, before=0)
    await env.drive(items3)
    await finish_frame(env)
    check_stream(env.records, Model().run(items3, frame3, []), frame3.number)
    expected_buffers = -(-16 * len(env.records) // env.buffer_bytes)
    assert env.produced - produced == expected_buffers, \
        f"{env.produced - produced} buffers after the ring change, expected {expected_buffers} of 256 bytes"


@cocotb.test()
async def test_gate_edge_burst(dut):
    """Twenty gate edges in twenty cycles overrun the 16-entry edge FIFO, and the four dropped are reported at the
    last of them by a loss record and a gate state record with the levels after it."""
    env = Env(dut, seed=89, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=10_000_000, stop=10_000_000 + 150_000_000, number=13)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    sent = await env.drive(items, stop_at=30)

    # Toggle the gates every cycle ahead of the stream, so no edge leaves the FIFO during the burst
    burst, depth = 20, 16
    for index in range(burst):
        env.timebase = (env.timebase + 1) & TIME_MASK
        dut.timebase.value = env.timebase
        new_levels = (env.levels + 1 + index % 3) & 0xF
        env.edges.append((env.timebase, new_levels, new_levels ^ env.levels, index >= depth))
        env.levels = new_levels
        dut.gate.value = new_levels
        await RisingEdge(dut.clk)
    env.log.info("%d gate edges sent in %d cycles, %d kept", burst, burst, depth)

    # Send one more edge once the FIFO has room but the dropped edges still wait, so it is dropped too
    fifo = dut.u_dut.u_format
    late = None
    while sent < len(items):
        sent += await env.drive(items[sent:sent + 1])
        if late is None and int(fifo.gate_count.value) < depth and fifo.dropped_valid.value:
            env.timebase = (env.timebase + 1) & TIME_MASK
            dut.timebase.value = env.timebase
            late = env.levels ^ 0x5
            env.edges.append((env.timebase, late, late ^ env.levels, True))
            env.levels = late
            dut.gate.value = late
            await RisingEdge(dut.clk)
            env.log.info("late edge sent with %d edges in the FIFO", int(fifo.gate_count.value))
    assert late is not None, "the FIFO never had room while dropped edges waited"
    dropped = burst - depth + 1
    last_stamp, last_levels = env.edges[-1][:2]
    await finish_frame(env)

    # Expect the loss and gate state records where a gate tag of the last dropped edge would go
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    positions = [k for k, r in enumerate(env.records) if record_type(r) == REC_LOSS]
    assert losses == 1 and len(positions) == 1, f"{len(positions)} loss records"
    position = positions[0]
    assert env.records[position] == loss_record(0, 0, dropped, frame.number), \
        f"loss record {env.records[position]:032x}"
    assert env.records[position + 1] == gate_state_record(last_stamp, last_levels), \
        f"gate state record {env.records[position + 1]:032x}"
    gates = sum(1 for r in env.records if record_type(r) == REC_GATE_TAG)
    assert gates == depth, f"{gates} gate tags written, {depth} kept"
    assert lost == [0, 0, dropped], f"lost {lost}"
    counts = env.counters()
    assert counts[0:2] == expected_events(items) == written, f"record counters {counts[0:2]}"
    assert counts[2:5] == [0, 0, dropped], f"loss counters {counts[2:5]}"
    assert env.loss_pulses == dropped, f"{env.loss_pulses} loss pulses"
    env.log.info("%d records checked with %d gate tags, loss record at %d", len(env.records), gates, position)


@cocotb.test()
async def test_gate_edge_burst_ring_full(dut):
    """Dropped gate edges reach placement while the ring is full, so their count is carried into the loss record
    written when the host returns buffers, and its gate state record has the levels after them."""
    env = Env(dut, seed=91, ring_size=4, buffer_bytes=256)
    await env.start()
    env.auto_return = False
    cocotb.start_soon(env.host())
    frame = Frame(start=11_000_000, stop=11_000_000 + 150_000_000, number=14)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=200, markers=False, before=0)
    sent = await env.drive(items, stop_at=120)
    await env.wait_for(lambda: env.produced == 4, 5000, "four buffers")
    assert env.loss_pulses > 0, "ring full without loss"

    # Overrun the edge FIFO ahead of the stream
    burst, depth = 20, 16
    for index in range(burst):
        env.timebase = (env.timebase + 1) & TIME_MASK
        dut.timebase.value = env.timebase
        new_levels = (env.levels + 1 + index % 3) & 0xF
        env.edges.append((env.timebase, new_levels, new_levels ^ env.levels, index >= depth))
        env.levels = new_levels
        dut.gate.value = new_levels
        await RisingEdge(dut.clk)
    last_stamp, last_levels = env.edges[-1][:2]

    # Pass the burst stamps with the ring still full, then return the buffers
    sent += await env.drive(items[sent:sent + 20])
    await ClockCycles(dut.clk, 200)
    env.log.info("burst passed with the ring full, %d losses so far; returning buffers", env.loss_pulses)
    env.return_buffers()
    env.auto_return = True
    await env.drive(items[sent:])
    await finish_frame(env)

    # Expect the dropped edges inside one loss record, with no report of their own
    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("written %s, lost %s in %d loss records", written, lost, losses)
    assert gate_state_record(last_stamp, last_levels) not in env.records, "dropped edges reported into a full ring"
    assert lost[2] >= burst, f"{lost[2]} other records lost, the burst alone loses {burst}"
    counts = env.counters()
    assert counts[0:2] == written, f"record counters {counts[0:2]}, written {written}"
    assert counts[2:5] == lost, f"loss counters {counts[2:5]}, loss records {lost}"
    assert env.loss_pulses == sum(lost), f"{env.loss_pulses} loss pulses"



GATE_DEPTH = 16


async def toggle_gates(env, first_stamp, cycles, arm_frame=None, arm_index=None):
    """Change the gate levels on every cycle with the time base counting up from first_stamp, and arm a frame on
    the way when asked. Returns the fullest the gate-edge FIFO was before the arm and from it on."""
    dut = env.dut
    fifo = dut.u_dut.u_format
    peak = [0, 0]
    for index in range(cycles):
        env.timebase = (first_stamp + index) & TIME_MASK
        dut.timebase.value = env.timebase
        new_levels = (env.levels + 1 + index % 3) & 0xF
        env.edges.append((env.timebase, new_levels, new_levels ^ env.levels, False))
        env.levels = new_levels
        dut.gate.value = new_levels
        if arm_frame is not None and index == arm_index:
            dut.frame_start.value = arm_frame.start
            dut.frame_stop.value = arm_frame.stop
            dut.frame_number.value = arm_frame.number
            dut.counter_clear.value = 1
        await RisingEdge(dut.clk)
        dut.counter_clear.value = 0
        after_arm = arm_index is not None and index >= arm_index
        peak[after_arm] = max(peak[after_arm], int(fifo.gate_count.value))
    return peak


def check_frame_losses(env):
    """Require the loss records, the frame close record and the LOST_* counters of one frame to agree."""
    losses = [r for r in env.records if record_type(r) == REC_LOSS]
    sums = [sum(field_of(r, 32 * k, 32) for r in losses) for k in range(3)]
    closes = [r for r in env.records if record_type(r) == REC_CLOSE]
    assert len(closes) == 1, f"{len(closes)} frame close records"
    totals = [field_of(closes[0], 64, 24), field_of(closes[0], 88, 24)]
    counts = env.counters()
    assert counts[2:5] == sums, f"LOST_* counters {counts[2:5]}, loss records add up to {sums}"
    assert totals == sums[:2], f"frame close totals {totals}, loss records add up to {sums[:2]}"
    env.log.info("%d loss records add up to %s, equal to the LOST_* counters", len(losses), sums)
    return sums


@cocotb.test()
async def test_gate_drops_across_arm(dut):
    """A run of dropped gate edges starts before the arm and ends inside the frame. Only the edges stamped inside
    the frame are other records lost, in LOST_OTHER and in the loss record written at the last of them."""
    env = Env(dut, seed=101, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=12_000_000, stop=12_000_000 + 130_000_000, number=15)

    # Toggle from 250 stamps before the start to 50 after it, arming 150 stamps before the start
    env.log.info("toggling the gates on every cycle across the arm and the frame start")
    peak = await toggle_gates(env, frame.start - 250, 300, arm_frame=frame, arm_index=100)
    assert peak[0] == GATE_DEPTH, f"the gate-edge FIFO held at most {peak[0]} edges before the arm, so none dropped"

    # Every edge after the FIFO filled is dropped, and only those inside the frame change the records
    env.edges = [(*edge[:3], inside(edge[0], frame)) for edge in env.edges]
    dropped = sum(1 for edge in env.edges if edge[3])
    last_stamp, last_levels = env.edges[-1][:2]
    assert dropped == 50
    await ClockCycles(dut.clk, 100)
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    await env.drive(items, edge_every=37)
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 1 and lost == [0, 0, dropped], f"{losses} loss records, lost {lost}"
    position = next(k for k, r in enumerate(env.records) if record_type(r) == REC_LOSS)
    assert env.records[position + 1] == gate_state_record(last_stamp, last_levels), \
        f"gate state record {env.records[position + 1]:032x}"
    check_frame_losses(env)
    assert env.loss_pulses == dropped, f"{env.loss_pulses} loss pulses, {dropped} edges dropped inside the frame"
    checked = check_host_levels(env.records, env.edges, frame)
    assert checked > 0, "no record followed a gate record"
    env.log.info("%d records checked, host gate levels right at %d of them", len(env.records), checked)


@cocotb.test()
async def test_gate_drops_across_stop(dut):
    """A run of dropped gate edges starts inside the frame and ends after its stop. The edges inside are reported
    by a loss record and a gate state record at the last of them ahead of the frame close record, and those after
    the stop are neither counted nor reported."""
    env = Env(dut, seed=103, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=13_000_000, stop=13_000_000 + 150_000_000, number=16)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    sent = await env.drive(items, edge_every=13, stop_at=30)
    await ClockCycles(dut.clk, 20)

    # Toggle from 25 stamps before the stop to 10 after it, ahead of the stream
    first = (frame.stop - 25) & TIME_MASK
    assert precedes(env.timebase, first), "the stream has reached the end of the frame"
    fifo = dut.u_dut.u_format
    kept = GATE_DEPTH - int(fifo.gate_count.value)
    start = len(env.edges)
    env.log.info("toggling the gates on every cycle across the frame stop, %d edges fit in the FIFO", kept)
    await toggle_gates(env, first, 36)
    env.edges[start:] = [(*edge[:3], n >= kept) for n, edge in enumerate(env.edges[start:])]
    reported = [edge for edge in env.edges[start:] if edge[3] and inside(edge[0], frame)]
    assert len(reported) == 25 - kept, f"{len(reported)} edges dropped inside the frame"
    sent += await env.drive(items[sent:])
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 1 and lost == [0, 0, len(reported)], f"{losses} loss records, lost {lost}"
    position = next(k for k, r in enumerate(env.records) if record_type(r) == REC_LOSS)
    assert env.records[position + 1] == gate_state_record(*reported[-1][:2]), \
        f"gate state record {env.records[position + 1]:032x}"
    check_frame_losses(env)
    assert env.loss_pulses == len(reported), f"{env.loss_pulses} loss pulses, {len(reported)} edges dropped inside"
    checked = check_host_levels(env.records, env.edges, frame)
    assert checked > 0, "no record followed a gate record"
    assert int(fifo.levels_q.value) == env.levels, "gate levels after the frame miss the edges past its stop"
    env.log.info("%d records checked, host gate levels right at %d of them", len(env.records), checked)


@cocotb.test()
async def test_gate_drops_between_frames(dut):
    """A run of dropped gate edges wholly between two frames counts nothing and writes nothing, and the second
    frame starts from the gate levels after it."""
    env = Env(dut, seed=107, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=14_000_000, stop=14_000_000 + 130_000_000, number=17)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=40, markers=False, before=0)
    await env.drive(items, edge_every=11)
    await finish_frame(env)
    check_stream(env.records, Model().run(items, frame, env.edges), frame.number)
    assert check_frame_losses(env) == [0, 0, 0]
    assert check_host_levels(env.records, env.edges, frame) > 0, "no record followed a gate record"
    counts = env.counters()

    # Toggle on every cycle after the frame, so the FIFO fills while it drains one edge in two cycles
    env.log.info("toggling the gates on every cycle between the frames")
    fifo = dut.u_dut.u_format
    peak = await toggle_gates(env, (frame.stop + 1000) & TIME_MASK, 80)
    assert peak[0] == GATE_DEPTH, f"the gate-edge FIFO held at most {peak[0]} edges, so none dropped"
    await ClockCycles(dut.clk, 100)
    assert env.counters() == counts, f"counters moved between frames: {env.counters()} after {counts}"
    assert env.loss_pulses == 0, f"{env.loss_pulses} loss pulses between frames"
    assert int(fifo.levels_q.value) == env.levels, "gate levels miss the edges dropped between frames"

    env.records, env.statuses, env.done_pulses = [], [], 0
    frame2 = Frame(start=(frame.stop + 100_000) & TIME_MASK, stop=(frame.stop + 120_100_000) & TIME_MASK,
                   number=18)
    await env.arm(frame2)
    items2 = make_items(env.rng, frame2, events=40, markers=False, before=0)
    await env.drive(items2, edge_every=11)
    await finish_frame(env)
    written, lost, losses = check_stream(env.records, Model().run(items2, frame2, env.edges), frame2.number)
    assert losses == 0 and lost == [0, 0, 0], f"{losses} loss records, lost {lost}"
    assert check_frame_losses(env) == [0, 0, 0]
    checked = check_host_levels(env.records, env.edges, frame2)
    assert checked > 0, "no record followed a gate record"
    env.log.info("second frame: %d records checked, host gate levels right at %d of them", len(env.records),
                 checked)



@cocotb.test()
async def test_gate_edges_queued_at_open(dut):
    """Gate edges stamped just before the start still fill the FIFO when the frame open item arrives. They only
    update the gate levels, and the edges of the frame behind them are written as gate tags."""
    env = Env(dut, seed=109, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=15_000_000, stop=15_000_000 + 130_000_000, number=19)
    await env.arm(frame)

    # Toggle on every cycle up to the stamp before the start, then send the open item at once
    await toggle_gates(env, frame.start - 40, 40)
    queued = int(dut.u_dut.u_format.gate_count.value)
    assert queued >= GATE_DEPTH // 2, f"only {queued} edges queued at the frame open"
    env.log.info("%d edges stamped before the start queued at the frame open", queued)
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    await env.drive(items, edge_every=11)
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 0 and lost == [0, 0, 0], f"{losses} loss records, lost {lost}"
    gates = sum(1 for r in env.records if record_type(r) == REC_GATE_TAG)
    edges_inside = sum(1 for edge in env.edges if inside(edge[0], frame))
    assert gates == edges_inside > 0, f"{gates} gate tags written for {edges_inside} edges inside the frame"
    assert check_frame_losses(env) == [0, 0, 0]
    checked = check_host_levels(env.records, env.edges, frame)
    assert checked > 0, "no record followed a gate record"
    env.log.info("%d records checked with %d gate tags, host gate levels right at %d of them", len(env.records),
                 gates, checked)


def dump_bursts(address, beats, longest=16):
    """Split a dump into bursts of up to longest beats that never cross 4 KiB."""
    bursts = []
    while beats:
        length = min(longest, beats, (0x1000 - (address & 0xFFF)) // 32)
        bursts.append((address, length))
        address += 32 * length
        beats -= length
    return bursts


async def drive_dump(env, address, data, valid_fraction=0.7, longest=16):
    """Offer the dump commands and beats on their own streams with random gaps."""
    dut = env.dut
    rng = random.Random(env.seed + 5)
    bursts = dump_bursts(address, len(data), longest)

    async def commands():
        for index, (start, length) in enumerate(bursts):
            while rng.random() > valid_fraction:
                dut.dump_cmd_valid.value = 0
                await RisingEdge(dut.clk)
            dut.dump_cmd_valid.value = 1
            dut.dump_cmd_address.value = start
            dut.dump_cmd_len.value = length - 1
            dut.dump_cmd_final.value = int(index == len(bursts) - 1)
            while True:
                await RisingEdge(dut.clk)
                if dut.dump_cmd_ready.value:
                    break
        dut.dump_cmd_valid.value = 0

    async def beats():
        for word in data:
            while rng.random() > valid_fraction:
                dut.dump_beat_valid.value = 0
                await RisingEdge(dut.clk)
            dut.dump_beat_valid.value = 1
            dut.dump_beat_data.value = word
            while True:
                await RisingEdge(dut.clk)
                if dut.dump_beat_ready.value:
                    break
        dut.dump_beat_valid.value = 0

    command_task = cocotb.start_soon(commands())
    await beats()
    await command_task
    return bursts


@cocotb.test()
async def test_dump_beside_records(dut):
    """A statistics dump shares the write channels with a frame's records and signals done after its responses."""
    env = Env(dut, seed=97, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    dump_base = 0x400000 + 0xE40
    beats = 300
    env.dump_region = (dump_base, dump_base + 32 * beats)
    data = [env.rng.getrandbits(256) for _ in range(beats)]
    frame = Frame(start=8_000_000, stop=8_000_000 + 150_000_000, number=12)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=400)
    env.log.info("dumping %d beats from %x while %d items flow", beats, dump_base, len(items))
    dump_task = cocotb.start_soon(drive_dump(env, dump_base, data))
    await env.drive(items, edge_every=41)
    bursts = await dump_task
    await finish_frame(env)
    await env.wait_for(lambda: env.dump_done_pulses > 0, 5000, "dump done")
    await ClockCycles(dut.clk, 50)
    assert env.dump_done_pulses == 1, f"{env.dump_done_pulses} dump done pulses"
    for index, word in enumerate(data):
        got = int.from_bytes(env.ram.read(dump_base + 32 * index, 32), "little")
        assert got == word, f"dump beat {index} wrong"
    check_stream(env.records, Model().run(items, frame, env.edges), frame.number)
    env.log.info("dump of %d bursts and %d records checked", len(bursts), len(env.records))

    # Run a second dump alone, right after the first, to see done again
    env.dump_done_pulses = 0
    second = [env.rng.getrandbits(256) for _ in range(40)]
    await drive_dump(env, dump_base, second, valid_fraction=1.0)
    await env.wait_for(lambda: env.dump_done_pulses > 0, 5000, "second dump done")
    for index, word in enumerate(second):
        assert int.from_bytes(env.ram.read(dump_base + 32 * index, 32), "little") == word
    env.log.info("second dump checked")

    # Run a dump of single-beat bursts at a long response latency, so the writes in flight reach their limit
    env.dump_done_pulses = 0
    env.peak_writes = 0
    dut.response_latency.value = 250
    third = [env.rng.getrandbits(256) for _ in range(64)]
    await drive_dump(env, dump_base, third, valid_fraction=1.0, longest=1)
    await env.wait_for(lambda: env.dump_done_pulses > 0, 5000, "third dump done")
    dut.response_latency.value = LATENCY
    for index, word in enumerate(third):
        assert int.from_bytes(env.ram.read(dump_base + 32 * index, 32), "little") == word, f"third dump beat {index}"
    env.log.info("third dump of %d single-beat bursts checked, at most %d writes in flight", len(third),
                 env.peak_writes)


async def error_trace(env, frame, clear_at, cycles):
    """From reset, arm a frame in cycle 0 with every read answered with an error, pulse the counter clear again in
    cycle clear_at and sample the counters in every cycle."""
    dut = env.dut
    await env.reset()
    env.bad_responses = 0
    dut.r_error.value = 1
    dut.frame_start.value = frame.start
    dut.frame_stop.value = frame.stop
    dut.frame_number.value = frame.number
    trace = []
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        dut.counter_clear.value = int(cycle in (0, clear_at))
        await ReadOnly()
        trace.append(env.counters())
    await RisingEdge(dut.clk)
    dut.counter_clear.value = 0
    dut.r_error.value = 0
    return trace


@cocotb.test()
async def test_clear_cut(dut):
    """An error response counted in the cycle of a counter clear is cleared and one in the next cycle is
    counted."""
    env = Env(dut, seed=109, ring_size=8, buffer_bytes=1024, ready_fraction=1.0)
    await env.start()
    frame = Frame(start=16_000_000, stop=16_000_000 + 130_000_000, number=19)
    cycles = LATENCY + 100

    # Time the error responses without a second clear
    reference = await error_trace(env, frame, None, cycles)
    await ClockCycles(dut.clk, 2 * LATENCY)
    total = env.counters()[5]
    assert total == env.bad_responses > 1, f"LMODE_ERRORS {total}, {env.bad_responses} error responses"
    assert reference[-1][5] == total, "errors counted after the sampled cycles"
    # An error belongs to the cycle before the counter first shows it
    events = {t - 1: reference[t][5] - reference[t - 1][5] for t in range(1, cycles)
              if reference[t][5] != reference[t - 1][5]}
    env.log.info("reference error responses counted in cycles %s", sorted(events))

    # Sweep the clear across the error responses
    pairs_seen = 0
    for clear_at in range(min(events) - 1, max(events) + 2):
        trace = await error_trace(env, frame, clear_at, cycles)
        await ClockCycles(dut.clk, 2 * LATENCY)
        assert [row[5] for row in trace[:clear_at + 1]] == [row[5] for row in reference[:clear_at + 1]], \
            f"clear in cycle {clear_at}: error responses not repeated"
        expected = sum(count for cycle, count in events.items() if cycle > clear_at)
        # Read the counter before the reads issued again after the second arm are answered
        seen = trace[-1][5]
        env.log.info("clear in cycle %d: LMODE_ERRORS %d, expected %d", clear_at, seen, expected)
        assert seen == expected, f"clear in cycle {clear_at}: LMODE_ERRORS {seen}, expected {expected}"
        if clear_at in events and clear_at + 1 in events:
            pairs_seen += 1
    assert pairs_seen, "no clear placed with error responses in its own cycle and the next"


LOSS_FIELD_MAX = (1 << 24) - 1


def event_item(rng, time, pair_class):
    return Item(ITEM_SINGLE, time, pair_class=pair_class, crystal_a=rng.randrange(1 << 18),
                crystal_b=rng.randrange(1 << 18), energy_a=rng.randrange(1024), energy_b=rng.randrange(1024),
                tof=rng.randint(-1000, 1000), tof_bin=rng.randrange(41))


async def hold_event(env, item, count, margin=2000):
    """Offer one event item until exactly count have been taken, fast-forwarding all but the last margin, and
    return the item as a run of that many records."""
    dut = env.dut
    taken = int(dut.in_accepted.value)
    dut.timebase.value = env.timebase = (item.time + 1) & TIME_MASK
    dut.in_item.value = item.pack()
    dut.in_valid.value = 1
    await env.fast_forward(count - margin)
    dut.in_valid.value = 0
    await ClockCycles(dut.clk, 2)
    held = int(dut.in_accepted.value) - taken
    env.log.info("%d of %d records taken in a fast-forward of %d cycles", held, count, count - margin)
    assert 0 < held <= count, f"{held} records taken for a run of {count}"
    await env.drive([item] * (count - held), gap=(0, 0))
    await ClockCycles(dut.clk, 2)
    assert int(dut.in_accepted.value) - taken == count, f"{int(dut.in_accepted.value) - taken} records taken"
    item.repeat = count
    return item


@cocotb.test()
async def test_close_loss_saturation(dut):
    """Prompt events lost past 2^24 - 1 in one frame saturate the frame close record's prompt total, while a
    delayed total one below the limit is written as it is. The loss record and LOST_* keep the full counts."""
    # Run the clock in the simulator, because a Python clock would wake the test on every edge of the runs
    env = Env(dut, seed=113, ring_size=2, buffer_bytes=64, ready_fraction=1.0, clock_impl="gpi")
    await env.start()
    env.auto_return = False
    cocotb.start_soon(env.host())
    frame = Frame(start=17_000_000, stop=17_000_000 + 150_000_000, number=22)
    await env.arm(frame)

    # Fill both buffers with prompt events, so every delayed event of the frame falls in the run below
    rng = env.rng
    items = [Item(ITEM_OPEN, frame.start)]
    items += [event_item(rng, frame.start + 1000 * (k + 1), CLASS_PROMPT) for k in range(12)]
    await env.drive(items)
    await env.wait_for(lambda: env.produced == 2, 5000, "ring full")
    env.log.info("ring full after %d buffers, holding the input for %d prompt and %d delayed events",
                 env.produced, LOSS_FIELD_MAX + 1000, LOSS_FIELD_MAX - 1)

    # Hold the ring full through both runs
    prompt_run = await hold_event(env, event_item(rng, frame.start + 20_000, CLASS_PROMPT), LOSS_FIELD_MAX + 1000)
    delayed_run = await hold_event(env, event_item(rng, frame.start + 30_000, CLASS_DELAYED), LOSS_FIELD_MAX - 1)
    items += [prompt_run, delayed_run]
    await ClockCycles(dut.clk, 20)
    env.return_buffers()
    env.auto_return = True
    tail = [event_item(rng, frame.start + 40_000 + 1000 * k, CLASS_PROMPT) for k in range(12)]
    tail.append(Item(ITEM_CLOSE, frame.stop))
    await env.drive(tail)
    items += tail
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("written %s, lost %s in %d loss records", written, lost, losses)
    assert lost[0] > LOSS_FIELD_MAX and lost[1] == LOSS_FIELD_MAX - 1, f"lost {lost}"
    close = env.records[-1]
    assert record_type(close) == REC_CLOSE, f"last record {close:032x}"
    totals = [field_of(close, 64, 24), field_of(close, 88, 24)]
    assert totals == [LOSS_FIELD_MAX, LOSS_FIELD_MAX - 1], f"frame close totals {totals}"
    counts = env.counters()
    assert counts[0:2] == written and counts[2:5] == lost, f"counters {counts}, written {written}, lost {lost}"


async def watch_descriptor_reads(env, reads):
    """Require every descriptor read to be the next index in order, at its slot, and owned by the block under the
    RING_CONSUMER value of its cycle, modulo 2^32."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not (dut.rst_n.value and dut.m_axi_arvalid.value and dut.m_axi_arready.value):
            continue
        index = len(reads)
        consumer = int(dut.consumer.value)
        address = int(dut.m_axi_araddr.value)
        expected = (env.ring_base + 16 * (index % env.ring_size)) & ~31
        assert address == expected, f"descriptor {index} read at {address:x}, expected {expected:x}"
        assert (index - consumer) % (1 << 32) < env.ring_size, \
            f"descriptor {index} read while RING_CONSUMER is {consumer:#x}"
        reads.append(consumer)


@cocotb.test()
async def test_consumer_wrap(dut):
    """RING_CONSUMER starts three below 2^32 and the host keeps three buffers back, so the block owns one
    descriptor at a time, and ownership is decided modulo 2^32 while the consumer wraps to zero."""
    env = Env(dut, seed=127, ring_size=4, buffer_bytes=256)
    await env.start()
    env.consumer_offset = -3
    env.return_buffers()
    reads = []
    cocotb.start_soon(watch_descriptor_reads(env, reads))
    cocotb.start_soon(env.host())
    frame = Frame(start=18_000_000, stop=18_000_000 + 130_000_000, number=23)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=160, markers=False, before=0)
    await env.drive(items, gap=(20, 40))
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("%d buffers, %d descriptor reads, consumer %#x to %#x, written %s, lost %s in %d loss records",
                 env.produced, len(reads), reads[0], env.consumer, written, lost, losses)
    assert env.produced >= 6 and env.consumer == env.produced - 3, \
        f"{env.produced} buffers, RING_CONSUMER {env.consumer:#x} has not wrapped past zero"
    assert len(reads) in (env.produced, env.produced + 1), f"{len(reads)} descriptor reads, {env.produced} buffers"
    counts = env.counters()
    assert counts[0:2] == written and counts[2:5] == lost, f"counters {counts}, written {written}, lost {lost}"
    producer_memory = int.from_bytes(env.ram.read(PRODUCER_ADDRESS, 4), "little")
    assert producer_memory == env.produced == int(dut.producer.value), \
        f"producer in memory {producer_memory}, port {int(dut.producer.value)}, {env.produced} buffers"


@cocotb.test()
async def test_descriptor_ignored_bits(dut):
    """Descriptors with address bits 63:40, length bits 31:24 and length bits 4:0 set, and lengths below 32. Each
    buffer is filled to its size from length bits 23:5, with a length below 32 taken as 32."""
    env = Env(dut, seed=131, ring_size=4, buffer_bytes=64)
    rng = env.rng
    env.descriptor_words = [(rng.randrange(1, 1 << 24), (rng.randrange(1, 256) << 24) | 160 | rng.randrange(1, 32)),
                            (rng.randrange(1, 1 << 24), (rng.randrange(1, 256) << 24) | 16),
                            (rng.randrange(1, 1 << 24), (rng.randrange(1, 256) << 24) | 64 | rng.randrange(1, 32)),
                            (rng.randrange(1, 1 << 24), rng.randrange(1, 256) << 24)]
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=19_000_000, stop=19_000_000 + 130_000_000, number=24)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=80, markers=False, before=0)
    await env.drive(items, gap=(2, 8))
    await finish_frame(env)

    check_stream(env.records, Model().run(items, frame, env.edges), frame.number)
    sizes = [env.buffers[k % env.ring_size][1] for k in range(len(env.statuses))]
    filled = [status & 0xFFFFFF for status in env.statuses]
    env.log.info("buffer sizes %s, bytes written %s", sizes[:env.ring_size], filled)
    assert filled[:-1] == sizes[:-1], f"bytes written {filled}, buffer sizes {sizes}"
    assert env.statuses[-1] & STATUS_FRAME_END and 0 < filled[-1] <= sizes[-1]


async def start_write_stall(env, frame, events):
    """Start the bench with a write response latency of 8 cycles, arm the frame and hold the write address channel.
    Return the channel and the frame open item followed by that many event items, 1000 LSB apart."""
    await env.start()
    cocotb.start_soon(env.host())
    env.dut.response_latency.value = 8
    await env.arm(frame)

    # Hold the write address channel
    aw_channel = env.ram.write_if.aw_channel
    aw_channel.clear_pause_generator()
    aw_channel.pause = True

    # Build the open and the events
    rng = env.rng
    items = [Item(ITEM_OPEN, frame.start)]
    items += [event_item(rng, frame.start + 1000 * (k + 1), rng.randrange(2)) for k in range(events)]
    return aw_channel, items


async def end_write_stall(env, aw_channel, items, frame):
    """Release the write address channel, close the frame and require every record written with none lost."""
    aw_channel.pause = False
    items.append(Item(ITEM_CLOSE, frame.stop))
    await env.drive(items[-1:])
    await finish_frame(env)

    expected = Model().run(items, frame, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("written %s, lost %s in %d loss records", written, lost, losses)
    assert lost == [0, 0, 0] and losses == 0 and env.loss_pulses == 0, f"lost {lost} with room in the queue"
    assert env.counters()[0:5] == expected_events(items) + [0, 0, 0]


@cocotb.test()
async def test_write_stall_small_buffers(dut):
    """The memory holds off write addresses while 40 events arrive back to back for 32-byte buffers. The ring owns
    enough buffers and the 64-record queue has room for every record, so none is lost."""
    env = Env(dut, seed=149, ring_size=32, buffer_bytes=32, ready_fraction=1.0)
    frame = Frame(start=50_000_000, stop=50_000_000 + 100_000_000, number=28)
    aw_channel, items = await start_write_stall(env, frame, 40)

    # Offer the burst with the write address channel held
    await env.drive(items, gap=(0, 0))
    await ClockCycles(dut.clk, 200)
    env.log.info("%d events offered with the write address channel held, %d lost so far", 40, env.loss_pulses)
    await end_write_stall(env, aw_channel, items, frame)


@cocotb.test()
async def test_write_stall_idle_page_ends(dut):
    """Every 64-byte buffer starts on the last beat of a 4 KiB page, so its first beat ends a burst, and the idle
    timeout then completes it with no data left to write. The memory holds off write addresses while each of the 32
    owned buffers takes two records and goes idle, so nearly two burst commands wait for every queued beat. All 64
    records fit the 64-record queue, so none is lost."""
    idle_timeout = 16
    env = Env(dut, seed=151, ring_size=32, buffer_bytes=64, ready_fraction=1.0, idle_timeout=idle_timeout,
              buffer_offset=0xFE0)
    frame = Frame(start=60_000_000, stop=60_000_000 + 100_000_000, number=29)
    aw_channel, items = await start_write_stall(env, frame, 63)

    # Let each buffer fill and go idle with the write address channel held
    commands = dut.u_dut.cmd_count
    peak = 0
    for pair in range(32):
        await env.drive(items[2 * pair:2 * pair + 2], gap=(0, 0))
        for _ in range(idle_timeout + 40):
            await RisingEdge(dut.clk)
            peak = max(peak, int(commands.value))
    env.log.info("64 records offered with the write address channel held, %d lost so far, up to %d burst commands "
                 "waiting", env.loss_pulses, peak)
    await end_write_stall(env, aw_channel, items, frame)

    idle = sum(1 for status in env.statuses if status & STATUS_IDLE)
    env.log.info("%d idle completions", idle)
    assert idle == 32, f"{idle} of 32 buffers completed by the idle timeout"
    assert all(status & 0xFFFFFF == 32 for status in env.statuses[:32]), "idle buffers hold two records each"


@cocotb.test()
async def test_tags_back_to_back(dut):
    """Items offered back to back that pass several time tags at once. A frame armed with no link enabled opens and
    closes at once and still gets every tag inside it, and an event two tag periods after the one before it follows
    both tags."""
    env = Env(dut, seed=139, ring_size=8, buffer_bytes=256)
    await env.start()
    cocotb.start_soon(env.host())

    # Open and close a frame of three tags with nothing between
    frame = Frame(start=40_000_000, stop=40_000_000 + 3 * TAG_PERIOD + 1000, number=26)
    await env.arm(frame)
    items = [Item(ITEM_OPEN, frame.start), Item(ITEM_CLOSE, frame.stop)]
    await env.drive(items, gap=(0, 0))
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    env.log.info("frame with no item: %d records, %d expected", len(env.records), len(expected))
    check_stream(env.records, expected, frame.number)

    # Step the stream over two tags at once, right after the open and again in the middle of the frame, with a gate
    # edge between the second tag and the event after it
    env.records, env.statuses, env.done_pulses = [], [], 0
    frame = Frame(start=frame.stop + 1000, stop=frame.stop + 1000 + 5 * TAG_PERIOD + 1000, number=27)
    await env.arm(frame)
    env.timebase = frame.start + 2 * TAG_PERIOD + 50
    dut.timebase.value = env.timebase
    env.edges.append((env.timebase, 0x3, 0x3 ^ env.levels))
    env.levels = 0x3
    dut.gate.value = env.levels
    await ClockCycles(dut.clk, 4)
    rng = env.rng
    items = [Item(ITEM_OPEN, frame.start),
             event_item(rng, frame.start + 2 * TAG_PERIOD + 100, CLASS_PROMPT),
             event_item(rng, frame.start + 2 * TAG_PERIOD + 200, CLASS_DELAYED),
             Item(ITEM_MARKER, frame.start + 4 * TAG_PERIOD + 300),
             event_item(rng, frame.start + 4 * TAG_PERIOD + 400, CLASS_PROMPT),
             Item(ITEM_CLOSE, frame.stop)]
    await env.drive(items, gap=(0, 0))
    await finish_frame(env)
    expected = Model().run(items, frame, env.edges)
    env.log.info("frame with steps of two tags: %d records, %d expected", len(env.records), len(expected))
    check_stream(env.records, expected, frame.number)
    assert env.counters()[0:2] == expected_events(items)

@cocotb.test()
async def test_last_tag_near_full_range(dut):
    """A frame 2^48 - 20,000,000 LSB long, which the arm check allows with a lead below 3,222,784. Its last time tag
    is 2,251,799 at elapsed time 2^48 - 101,710,656, and the next multiple of the tag period lies past 2^48. Every
    tag after the few that fill the ring is lost, then the event after the last tag, and the frame closes."""
    # Run the clock in the simulator, because the tags of the frame take about 4.5 million cycles
    env = Env(dut, seed=137, ring_size=2, buffer_bytes=64, ready_fraction=1.0, clock_impl="gpi")
    await env.start()
    env.auto_return = False
    cocotb.start_soon(env.host())
    length = (1 << 48) - 20_000_000
    frame = Frame(start=30_000_000, stop=(30_000_000 + length) & TIME_MASK, number=25)
    tags = (length - 1) // TAG_PERIOD
    await env.arm(frame)

    # Offer an event after the last tag, so every tag of the frame is due ahead of it
    event = event_item(env.rng, (frame.start + tags * TAG_PERIOD + 50_000_000) & TIME_MASK, CLASS_PROMPT)
    await env.drive([Item(ITEM_OPEN, frame.start)])
    await ClockCycles(dut.clk, 20)
    await env.drive([event])
    await env.wait_for(lambda: env.produced == 2, 5000, "ring full")
    written = sum(1 for r in env.records if record_type(r) == REC_TIME_TAG)
    env.log.info("ring full with %d of %d time tags written, running through the rest", written, tags)
    await env.fast_forward(2 * tags + 20_000)
    counts = env.counters()
    env.log.info("LOST_PROMPT %d, LOST_OTHER %d after the run", counts[2], counts[4])
    assert counts[2:5] == [1, 0, tags - written], \
        f"loss counters {counts[2:5]}, expected [1, 0, {tags - written}] for {tags} tags"

    # Return the buffers and close the frame
    env.return_buffers()
    env.auto_return = True
    await env.drive([Item(ITEM_CLOSE, frame.stop)])
    await finish_frame(env, limit=20_000)

    # Stand the lost tags in one run, which a loss record must account for whole
    expected = [Expected(open_record(frame), 0, CLASS_OTHER)]
    expected += [Expected(time_tag_record(frame.start + k * TAG_PERIOD, frame.number, k), 0, CLASS_OTHER)
                 for k in range(1, 21)]
    expected.append(Expected(time_tag_record(frame.start + 21 * TAG_PERIOD, frame.number, 21), 0, CLASS_OTHER,
                             repeat=tags - 20))
    expected.append(Expected(event_record(event), 0, CLASS_PROMPT))
    expected.append(Expected(close_record(frame), 0, CLASS_OTHER))
    written_events, lost, losses = check_stream(env.records, expected, frame.number)
    env.log.info("%d records written, lost %s in %d loss records", len(env.records), lost, losses)
    assert losses == 1 and lost == [1, 0, tags - written], f"lost {lost} in {losses} loss records"
    assert record_type(env.records[-1]) == REC_CLOSE and env.done_pulses == 1
    assert env.counters()[2:5] == lost


async def send_held(env, items):
    """Send items without moving the time base."""
    dut = env.dut
    for item in items:
        dut.in_item.value = item.pack()
        dut.in_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.in_ready.value:
                break
        dut.in_valid.value = 0


def set_gates(env, levels):
    env.edges.append((env.timebase, levels, levels ^ env.levels))
    env.levels = levels
    env.dut.gate.value = levels


def check_gate_tags(env, items, frame, armed_at=None):
    """Compare the frame's records with the model and require a gate tag for every edge inside the frame."""
    expected = Model().run(items, frame, env.edges, armed_at)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    assert losses == 0 and lost == [0, 0, 0], f"{losses} loss records, lost {lost}"
    gates = sum(1 for r in env.records if record_type(r) == REC_GATE_TAG)
    edges_inside = sum(1 for edge in env.edges if inside(edge[0], frame))
    assert gates == edges_inside > 0, f"{gates} gate tags written for {edges_inside} edges inside the frame"
    checked = check_host_levels(env.records, env.edges, frame)
    env.log.info("%d records with %d gate tags, host gate levels right at %d of them", len(env.records), gates,
                 checked)


@cocotb.test()
async def test_gate_edge_before_far_start(dut):
    """A frame armed with its start 2^47 + 2^30 LSB ahead of the time base, and a gate edge just after the arm.
    The edge is stamped before the start, so it only updates the gate levels, and the edges of the frame are
    written as gate tags."""
    env = Env(dut, seed=131, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    armed_at = 5_000_000
    env.timebase = armed_at
    dut.timebase.value = armed_at
    start = (armed_at + (1 << 47) + (1 << 30)) & TIME_MASK
    frame = Frame(start=start, stop=(start + 130_000_000) & TIME_MASK, number=23)
    await env.arm(frame)

    # Change the gates just after the arm
    env.timebase = armed_at + 1000
    dut.timebase.value = env.timebase
    set_gates(env, 0x5)
    await ClockCycles(dut.clk, 20)
    env.log.info("edge stamped 0x%x LSB before the start", (start - env.timebase) & TIME_MASK)

    # Run the frame with the time base just before its start
    env.timebase = (start - 5000) & TIME_MASK
    dut.timebase.value = env.timebase
    items = make_items(env.rng, frame, events=60, markers=False)
    await env.drive(items, edge_every=11)
    await finish_frame(env)
    check_gate_tags(env, items, frame, armed_at)


@cocotb.test()
async def test_gate_edge_after_early_open(dut):
    """The time base is held 500 LSB before the start while items at and after the start open the frame, and a gate
    edge is stamped in that held time. The edge only updates the gate levels, and the edges stamped inside the
    frame once the time base runs again are written as gate tags."""
    env = Env(dut, seed=133, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=15_000_000, stop=15_000_000 + 130_000_000, number=29)
    env.timebase = frame.start - 2000
    dut.timebase.value = env.timebase
    await env.arm(frame)

    # Open the frame with the time base held before the start
    env.timebase = frame.start - 500
    dut.timebase.value = env.timebase
    items = make_items(env.rng, frame, events=60, markers=False, before=0)
    await send_held(env, items[:4])
    await ClockCycles(dut.clk, 20)
    assert int(dut.u_dut.u_format.frame_state_q.value) == 2, "frame not open on the early items"

    # Change the gates in the held time, then run the rest of the frame
    set_gates(env, 0x9)
    await ClockCycles(dut.clk, 20)
    env.log.info("edge stamped 500 LSB before the start after the frame open")
    await env.drive(items[4:], edge_every=11)
    await finish_frame(env)
    check_gate_tags(env, items, frame)


@cocotb.test()
async def test_gate_edge_at_tag_time(dut):
    """Gate edges stamped exactly at the first and third time tags of a frame and one LSB before the second. At equal
    elapsed times the time tag goes first, and the earlier edge goes ahead of its tag."""
    env = Env(dut, seed=157, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=20_000_000, stop=20_000_000 + 3 * TAG_PERIOD + 1000, number=30)
    env.timebase = frame.start - 2000
    dut.timebase.value = env.timebase
    await env.arm(frame)

    # Open the frame with the time base held before the start
    rng = env.rng
    items = [Item(ITEM_OPEN, frame.start), event_item(rng, frame.start + 100, CLASS_PROMPT),
             event_item(rng, frame.start + TAG_PERIOD - 50, CLASS_DELAYED)]
    await send_held(env, items)

    # Change the gates at each edge time, then send the events just after it
    for stamp, levels in ((TAG_PERIOD, 0x3), (2 * TAG_PERIOD - 1, 0x6), (3 * TAG_PERIOD, 0xC)):
        env.timebase = (frame.start + stamp) & TIME_MASK
        dut.timebase.value = env.timebase
        set_gates(env, levels)
        await ClockCycles(dut.clk, 20)
        env.log.info("gate edge stamped %d LSB after the start", stamp)
        after = [event_item(rng, (frame.start + stamp + 50 + 10 * k) & TIME_MASK, k % 2) for k in range(2)]
        env.timebase = (after[-1].time + 1) & TIME_MASK
        dut.timebase.value = env.timebase
        await send_held(env, after)
        items += after

    # Close the frame and compare the order with the model
    items.append(Item(ITEM_CLOSE, frame.stop))
    await send_held(env, items[-1:])
    await finish_frame(env)
    check_gate_tags(env, items, frame)
    kinds = [record_type(r) for r in env.records if record_type(r) in (REC_TIME_TAG, REC_GATE_TAG)]
    assert kinds == [REC_TIME_TAG, REC_GATE_TAG, REC_GATE_TAG, REC_TIME_TAG, REC_TIME_TAG, REC_GATE_TAG], \
        f"tag order {kinds}"


@cocotb.test()
async def test_gate_edges_between_frames_free(dut):
    """Twenty-four gate edges spread over the dead time between two frames, then an arm and a gate edge stamped just
    after the second frame opens. The edges between the frames only update the gate levels and hold no room, so
    the edge inside the frame is written as a gate tag. The ring then runs full, and the gate state record behind
    the loss carries the levels after the last edge passed."""
    env = Env(dut, seed=163, ring_size=4, buffer_bytes=256)
    await env.start()
    cocotb.start_soon(env.host())
    frame = Frame(start=16_000_000, stop=16_000_000 + 130_000_000, number=31)
    await env.arm(frame)
    items = make_items(env.rng, frame, events=40, markers=False, before=0)
    await env.drive(items, edge_every=11)
    await finish_frame(env)
    check_gate_tags(env, items, frame)

    # Toggle the gates every 40 cycles between the frames
    fifo = dut.u_dut.u_format
    between = 24
    env.log.info("toggling the gates %d times between the frames", between)
    for index in range(between):
        env.timebase = (frame.stop + 1000 + 40 * index) & TIME_MASK
        dut.timebase.value = env.timebase
        set_gates(env, (env.levels + 1 + index % 3) & 0xF)
        await ClockCycles(dut.clk, 40)
    levels_between = env.levels
    env.log.info("%d edges held in the gate-edge FIFO after the dead time", int(fifo.gate_count.value))

    # Arm the second frame with no buffer returned from now on
    env.records, env.statuses, env.done_pulses = [], [], 0
    counts = env.counters()
    assert counts[2:5] == [0, 0, 0], f"loss counters {counts[2:5]} after the first frame"
    env.auto_return = False
    produced = env.produced
    frame2 = Frame(start=(frame.stop + 200_000) & TIME_MASK, stop=(frame.stop + 400_200_000) & TIME_MASK,
                   number=32)
    await env.arm(frame2)

    # Open the frame and change the gates 30 LSB after its start
    items2 = make_items(env.rng, frame2, events=240, markers=False, before=0)
    env.timebase = (frame2.start + 30) & TIME_MASK
    dut.timebase.value = env.timebase
    await send_held(env, items2[:1])
    set_gates(env, levels_between ^ 0xA)
    await ClockCycles(dut.clk, 20)
    assert env.loss_pulses == 0, f"{env.loss_pulses} loss pulses for the edge just after the start"
    env.log.info("edge stamped 30 LSB after the start with %d edges in the FIFO", int(fifo.gate_count.value))

    # Fill the ring, then return the buffers
    sent = 1 + await env.drive(items2[1:], edge_every=11, stop_at=150)
    await env.wait_for(lambda: env.produced == produced + 4, 5000, "four buffers")
    await ClockCycles(dut.clk, 500)
    assert env.loss_pulses > 0, "ring full without loss"
    env.log.info("ring full with %d losses, returning buffers", env.loss_pulses)
    env.return_buffers()
    env.auto_return = True
    await env.drive(items2[sent:], edge_every=11)
    await finish_frame(env)

    # Expect a gate tag for the early edge with the levels after the dead time in front of it
    expected = Model().run(items2, frame2, env.edges)
    written, lost, losses = check_stream(env.records, expected, frame2.number)
    assert losses >= 1, "no loss record"
    tags = [r for r in env.records if record_type(r) == REC_GATE_TAG]
    assert tags and tags[0] == gate_tag_record((frame2.start + 30) & TIME_MASK, levels_between ^ 0xA, 0xA), \
        f"first gate tag {tags[0]:032x}" if tags else "no gate tag written"
    assert check_frame_losses(env) == lost

    # Check the first gate state record against the levels after the edges up to its time
    state = next(r for r in env.records if record_type(r) == REC_GATE_STATE)
    passed = [edge for edge in env.edges if not precedes(record_time(state), edge[0])]
    assert field_of(state, 48, 4) == passed[-1][1], \
        f"first gate state record {state:032x}, levels after the edges passed {passed[-1][1]:x}"
    env.log.info("%d records, %d gate tags, lost %s in %d loss records", len(env.records), len(tags), lost, losses)


@cocotb.test()
async def test_gate_edges_after_long_hold(dut):
    """While the stream waits inside the frame, the time base runs 2^47 and then 2^48 LSB past the start in steps
    below 2^47. A gate edge stamped then is past the stop: it leaves the FIFO only after the frame close record
    and is never written, although its elapsed time reads as before the start or inside the frame."""
    env = Env(dut, seed=151, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    start = 21_000_000
    frame = Frame(start=start, stop=start + 100_000, number=21)
    await env.arm(frame)
    fifo = dut.u_dut.u_format

    def event(time):
        return Item(ITEM_SINGLE, time, pair_class=time & 1, crystal_a=time & 0x3FFFF, crystal_b=3,
                    energy_a=100, energy_b=200, tof=5, tof_bin=3)

    edges = []
    now = None

    async def edge_at(time):
        nonlocal now
        now = time
        env.timebase = time & TIME_MASK
        levels = (env.levels + 1) & 0xF
        edges.append((time, levels, levels ^ env.levels))
        env.levels = levels
        dut.timebase.value = env.timebase
        dut.gate.value = levels
        await ClockCycles(dut.clk, 12)
        env.log.info("gate edge stamped %#x LSB past the start", time - start)

    # Events up to 9,000 LSB into the frame, an edge at 30,000 and a marker that passes it
    items = [Item(ITEM_OPEN, start)] + [event(start + offset) for offset in (1_000, 5_000, 9_000)]
    await env.drive(items)
    await edge_at(start + 30_000)
    passing = [Item(ITEM_MARKER, start + 35_000)]
    await env.drive(passing)
    await ClockCycles(dut.clk, 20)
    assert int(fifo.levels_q.value) == edges[0][1], "the stream has not passed the edge at 30,000"

    # Step the time base 2^47 past the start and toggle; the edge must wait for the frame close
    await edge_at(start + 35_001 + (1 << 47) - 1)
    await ClockCycles(dut.clk, 20)
    levels = int(fifo.levels_q.value)
    env.log.info("gate levels at the stream position %x, before the edge %x", levels, edges[0][1])
    assert levels == edges[0][1], "an edge stamped after the stop left the FIFO ahead of the frame close"

    # Step again to 2^48 past the start, where the elapsed time reads inside the frame
    now += (1 << 47) - 1
    dut.timebase.value = now & TIME_MASK
    await ClockCycles(dut.clk, 5)
    await edge_at(start + (1 << 48) + 40_000)

    # The rest of the frame
    rest = [event(start + 50_000), event(start + 70_000), Item(ITEM_MARKER, start + 100_010),
            Item(ITEM_CLOSE, frame.stop)]
    await env.drive(rest)
    await finish_frame(env)
    items += passing + rest
    expected = Model().run(items, frame, edges, start_true=start)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    gates = sum(1 for r in env.records if record_type(r) == REC_GATE_TAG)
    env.log.info("%d records, %d gate tags, gate levels after the frame %x", len(env.records), gates,
                 int(fifo.levels_q.value))
    assert gates == 1 and losses == 0
    assert int(fifo.levels_q.value) == env.levels, "gate levels after the frame miss the edges past its stop"


@cocotb.test()
async def test_gate_edges_queued_across_near_wrap(dut):
    """The gates change on 16 cycles in a row, the time base then steps forward by 2^48 - 100,000 LSB, and a frame
    is armed in the next cycle, 40,000 LSB ahead of it. The edges still in the FIFO at the arm lie almost 2^48 LSB
    before the start, although their elapsed time modulo 2^48 reads as inside the frame, so they only update the gate
    levels and no gate tag is written."""
    env = Env(dut, seed=163, ring_size=8, buffer_bytes=1024)
    await env.start()
    cocotb.start_soon(env.host())
    fifo = dut.u_dut.u_format
    base = 7_000_000

    def event(time):
        return Item(ITEM_SINGLE, time & TIME_MASK, pair_class=time & 1, crystal_a=time & 0x3FFFF, crystal_b=5,
                    energy_a=120, energy_b=180, tof=4, tof_bin=2)

    # Change the gates on 16 cycles in a row
    edges = []
    for index in range(16):
        time = base + index
        levels = env.rng.choice([value for value in range(16) if value != env.levels])
        edges.append((time, levels, levels ^ env.levels))
        env.levels = levels
        dut.timebase.value = time
        dut.gate.value = levels
        await RisingEdge(dut.clk)
    env.log.info("gate edges stamped from 0x%x to 0x%x", edges[0][0], edges[-1][0])

    # Step the time base and arm right behind the step
    now = base + 16 + (1 << 48) - 100_000
    env.timebase = now & TIME_MASK
    dut.timebase.value = env.timebase
    await RisingEdge(dut.clk)
    start = now + 40_000
    frame = Frame(start=start & TIME_MASK, stop=(start + 100_000) & TIME_MASK, number=9)
    dut.frame_start.value = frame.start
    dut.frame_stop.value = frame.stop
    dut.frame_number.value = frame.number
    dut.counter_clear.value = 1
    await RisingEdge(dut.clk)
    dut.counter_clear.value = 0
    queued = int(fifo.gate_count.value)
    env.log.info("frame armed 40,000 LSB ahead of the stepped time base, %d edges queued, elapsed time of the last "
                 "modulo 2^48 %d LSB", queued, (edges[-1][0] - start) & TIME_MASK)
    assert queued > 0, "no gate edge was left in the FIFO at the arm"

    # Run the frame
    items = [Item(ITEM_OPEN, frame.start)] + [event(start + offset) for offset in (2_000, 45_000, 61_000, 90_000)]
    items += [Item(ITEM_MARKER, (start + 100_010) & TIME_MASK), Item(ITEM_CLOSE, frame.stop)]
    await env.drive(items)
    await finish_frame(env)

    # Compare with the model on true times
    expected = Model().run(items, frame, edges, start_true=start)
    written, lost, losses = check_stream(env.records, expected, frame.number)
    gates = sum(1 for r in env.records if record_type(r) == REC_GATE_TAG)
    env.log.info("%d records, %d gate tags, gate levels after the frame %x", len(env.records), gates,
                 int(fifo.levels_q.value))
    assert gates == 0 and losses == 0
    assert int(fifo.levels_q.value) == env.levels, "gate levels after the frame miss the edges before the start"
