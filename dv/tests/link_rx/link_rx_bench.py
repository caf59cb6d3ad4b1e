"""Drivers, monitors and checks for the link receiver testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from link_rx_model import (COUNTER_NAMES, ERA_MASK, ITEM_MARKER, ITEM_SINGLE, MASK36, MASK48, MASK64, TREADY_LOW,
                           TYPE_EPOCH, TYPE_HEARTBEAT, TYPE_SINGLES, WATCHDOG, Item, LinkRxModel,
                           build_packet, single_word)

LINK_INDEX = 5
LOCAL_BITS = 13
DEFAULT_LIMIT = 250_000
DEFAULT_HORIZON = 10_240
TIMEBASE_STEP = 325
SYNTH_LAG = range(0, 8)


class LinkRxBench:
    """One coroutine drives the link, the time base and output ready, and samples every output."""

    def __init__(self, dut, seed, timebase, limit=DEFAULT_LIMIT, horizon=DEFAULT_HORIZON):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.timebase = timebase & MASK48
        self.era = 0
        self.driven = self.timebase
        self.timebase_step = TIMEBASE_STEP
        self.limit = limit
        self.horizon = horizon
        self.model = LinkRxModel(LINK_INDEX, LOCAL_BITS, limit, self.timebase)
        self.pending = deque()
        self.idle_probability = 0.0
        self.ready_probability = 1.0
        self.ready_burst = 0
        self.hold_output = False
        self.source = None
        self.out_valid = 0
        self.cycle = 0
        self.in_reset = False
        self.enable = 1
        self.transferred = False
        self.sequence = self.rng.randrange(1 << 16)
        self.history = deque(maxlen=len(SYNTH_LAG))
        self.clear_observations()

    def clear_observations(self):
        self.outputs = []
        self.tready_low = 0
        self.error_events = 0
        self.watchdog_events = 0
        self.stalled_cycles = []
        self.payload_accepted = 0
        self.low_checks = 0
        self.singles_accepted = 0

    # Setup

    async def start(self):
        dut = self.dut
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        dut.link_tvalid.value = 0
        dut.link_tdata.value = 0
        dut.link_tlast.value = 0
        dut.enable.value = self.enable
        dut.timebase.value = self.timebase
        dut.watchdog_limit.value = self.limit
        dut.horizon.value = self.horizon
        dut.out_ready.value = 0
        # Hold reset before the first clock edge, so no assertion sees unreset state
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        self.in_reset = True
        for _ in range(4):
            await self.step()
        await self.release_reset()

    async def release_reset(self, first_packet=None):
        """Leave reset at a falling edge; a given packet starts in the first cycle after reset."""
        await FallingEdge(self.dut.clk_i)
        self.era = 0
        self.model.reset(self.timebase)
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        self.in_reset = False
        if first_packet:
            self.send(first_packet)
        tready = int(self.dut.link_tready.value)
        await self.step(edge=False)
        return tready

    async def reset(self, cycles=3):
        """Assert reset at a falling edge; the link source is reset too and loses its words."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        self.in_reset = True
        self.pending.clear()
        await self.step(edge=False)
        for _ in range(cycles - 1):
            await self.step()

    # Per-cycle work

    @property
    def long_timebase(self):
        """The time base driven in this cycle with its era, counted from the sample R takes at reset."""
        return (self.era << 48) | self.timebase

    def advance_timebase(self):
        self.timebase = (self.timebase + self.timebase_step) & MASK48
        if self.timebase < self.driven:
            self.era = (self.era + 1) & ERA_MASK
        self.driven = self.timebase
        self.dut.timebase.value = self.timebase
        self.history.append(self.long_timebase)

    def choose_ready(self):
        if self.hold_output:
            return 0
        if self.ready_burst > 0:
            self.ready_burst -= 1
            return 0
        if self.rng.random() >= self.ready_probability:
            self.ready_burst = self.rng.randrange(0, 12)
            return 0
        return 1

    async def step(self, edge=True):
        dut = self.dut
        if edge:
            await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.advance_timebase()
        if self.in_reset:
            dut.link_tvalid.value = 0
            dut.out_ready.value = 0
            assert int(dut.link_tready.value) == 0, "tready high in reset"
            return

        tready = int(dut.link_tready.value)
        if int(dut.error_event.value):
            self.error_events += 1
        if int(dut.watchdog_event.value):
            self.watchdog_events += 1
        if int(dut.stalled.value):
            self.stalled_cycles.append(self.cycle)

        # Output side
        ready = self.choose_ready()
        dut.out_ready.value = ready
        self.out_valid = int(dut.out_valid.value)
        if ready and self.out_valid:
            item = Item(int(dut.out_kind.value), int(dut.out_timestamp.value),
                        int(dut.out_link.value), int(dut.out_crystal.value),
                        int(dut.out_energy.value), int(dut.out_era.value))
            synthetic = {(time - self.limit + self.horizon) & MASK64 for time in self.history}
            self.outputs.append((self.cycle, item, synthetic))

        # Link side
        self.transferred = False
        if not self.pending and self.source is not None:
            packet = self.source()
            if packet:
                self.send(packet)
        if self.pending and self.rng.random() >= self.idle_probability:
            data, last, payload = self.pending[0]
            dut.link_tvalid.value = 1
            dut.link_tdata.value = data
            dut.link_tlast.value = int(last)
            if tready:
                self.pending.popleft()
                self.transferred = True
                if self.enable:
                    self.model.word(data, last, self.long_timebase)
                    self.payload_accepted += int(payload)
                else:
                    self.model.disabled_word(last)
        else:
            dut.link_tvalid.value = 0

        if self.enable and not tready:
            self.tready_low += 1
        if self.enable:
            self.model.watchdog(self.long_timebase)
        else:
            self.model.load_timebase(self.long_timebase)

    async def set_enable(self, enable):
        """Change the link enable at a falling edge, ahead of any word sent in this cycle."""
        await FallingEdge(self.dut.clk_i)
        # The word taken in the cycle before is parsed under the new enable, which the model cannot follow
        assert not self.transferred, "enable changed right after a link transfer"
        self.enable = int(enable)
        self.dut.enable.value = self.enable
        if not self.enable:
            self.model.disable()
        await self.step(edge=False)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, idle_cycles=60, max_cycles=20_000):
        """Run until every word is sent and the output has been idle for a while."""
        start = self.cycle
        quiet = 0
        while quiet < idle_cycles:
            await self.step()
            assert self.cycle - start < max_cycles, f"cycle watchdog: no drain after {max_cycles} cycles"
            if self.pending or self.source is not None or self.out_valid:
                quiet = 0
            else:
                quiet += 1

    # Stimulus

    def next_sequence(self):
        sequence = self.sequence
        self.sequence = (self.sequence + 1) & 0xFFFF
        return sequence

    def module_time(self, spread=20_000):
        """A plausible module time just behind the time base."""
        return (self.timebase - self.rng.randrange(0, spread)) & MASK48

    def singles_payload(self, count, spread=20_000, link=LINK_INDEX):
        words = []
        for _ in range(count):
            crystal = (link << LOCAL_BITS) | self.rng.randrange(1 << LOCAL_BITS)
            time = self.module_time(spread)
            words.append(single_word(crystal, self.rng.randrange(1024), time & MASK36))
        return words

    def singles_packet(self, count, **defects):
        return build_packet(TYPE_SINGLES, self.next_sequence(), self.singles_payload(count), **defects)

    def heartbeat_packet(self, time=None, **defects):
        time = self.module_time(8_000) if time is None else time
        return build_packet(TYPE_HEARTBEAT, self.next_sequence(), [time & MASK48], **defects)

    def epoch_packet(self, epoch=None, **defects):
        epoch = (self.timebase >> 36) & 0xFFF if epoch is None else epoch
        return build_packet(TYPE_EPOCH, self.next_sequence(), [epoch], **defects)

    def send(self, words):
        """Queue a packet's words, marking the payload words between header and trailer."""
        for index, (data, last) in enumerate(words):
            self.pending.append((data, last, 0 < index < len(words) - 1))

    def random_packet(self):
        """A good packet: Poisson-like singles counts with occasional heartbeats."""
        if self.rng.random() < 0.15:
            return self.heartbeat_packet()
        count = min(30, int(self.rng.expovariate(1 / 8)))
        return self.singles_packet(count)

    # Checks

    def read_counters(self):
        value = int(self.dut.counters.value)
        return [(value >> (32 * index)) & 0xFFFF_FFFF for index in range(len(COUNTER_NAMES))]

    def check_counters(self, expected=None):
        expected = list(self.model.counters if expected is None else expected)
        expected[TREADY_LOW] = self.tready_low
        actual = self.read_counters()
        for name, want, got in zip(COUNTER_NAMES, expected, actual):
            self.log.info("counter %-15s model %8d  design %8d", name, want, got)
        mismatches = [name for name, want, got in zip(COUNTER_NAMES, expected, actual) if want != got]
        assert not mismatches, f"counter mismatch: {mismatches}"

    def check_outputs(self, expected, allow_synthetic=False, prefix_only=False, outputs=None):
        """Compare outputs with the model; returns the cycles of synthetic heartbeats."""
        outputs = self.outputs if outputs is None else outputs
        synthetic_cycles = []
        index = 0
        for cycle, item, synthetic in outputs:
            if index < len(expected) and item == expected[index]:
                index += 1
                continue
            if (allow_synthetic and item.kind == ITEM_MARKER and item.link == LINK_INDEX
                    and item.long() in synthetic):
                synthetic_cycles.append(cycle)
                continue
            want = expected[index] if index < len(expected) else None
            for position in range(max(0, index - 3), min(len(expected), index + 4)):
                self.log.info("model item %d: %s", position, expected[position])
            raise AssertionError(f"cycle {cycle}: output {item}, model expects {want} (item {index})")
        if not prefix_only:
            assert index == len(expected), f"{len(expected) - index} model items never came out"
        singles = sum(1 for item in expected[:index] if item.kind == ITEM_SINGLE)
        self.log.info("%d items matched (%d singles), %d synthetic heartbeats", index, singles,
                      len(synthetic_cycles))
        return synthetic_cycles

    def check_events(self):
        if self.model.errors:
            assert self.error_events > 0, "errors counted but no error event"
        else:
            assert self.error_events == 0, "error event without an error"
        assert self.watchdog_events == self.model.counters[WATCHDOG], \
            f"{self.watchdog_events} watchdog events, model {self.model.counters[WATCHDOG]}"


__all__ = ["LinkRxBench", "LINK_INDEX", "LOCAL_BITS", "TYPE_EPOCH", "TYPE_HEARTBEAT",
           "TYPE_SINGLES", "ITEM_MARKER", "ITEM_SINGLE"]
