"""bx_hist against a dictionary of saturating counters and an out-of-order AXI memory."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

COUNTER_MAX = 0xFFFF
LINE_BYTES = 32
COUNTERS = 16
MASK40 = (1 << 40) - 1
SETS = int(os.environ.get("HIST_SETS", "16"))
MSHRS = int(os.environ.get("HIST_MSHRS", "32"))

# A build with few MSHRs runs shorter latencies and fewer lines, to keep its runs near the default build's length
SMALL = MSHRS < 8

# Marks a write response that answers no write
STRAY_RESPONSE = object()


class HistModel:
    """Expected histogram: a dictionary of counters per address, saturating at 65,535."""

    def __init__(self):
        self.counts = {}
        self.saturated = [0, 0]

    def increment(self, bin_class, address, initial):
        value = self.counts.get(address, initial(address))
        if value == COUNTER_MAX:
            self.saturated[bin_class] += 1
        else:
            value += 1
        self.counts[address] = value


class Memory:
    """AXI slave with read data out of order, writes answered in order, and backpressure."""

    def __init__(self, dut, rng, read_latency=120, read_jitter=40, write_latency=(20, 120),
                 ready_probability=0.7, read_error_rate=0.0, write_error_rate=0.0):
        self.dut = dut
        self.rng = rng
        if SMALL:
            read_latency = min(read_latency, 16)
            read_jitter = min(read_jitter, 16)
            write_latency = (min(write_latency[0], 8), min(write_latency[1], 24))
        self.read_latency = read_latency
        self.read_jitter = read_jitter
        self.write_latency = write_latency
        self.ready_probability = ready_probability
        self.read_error_rate = read_error_rate
        self.write_error_rate = write_error_rate
        self.lines = {}
        self.written = set()
        self.log = []
        self.reset()

    def reset(self):
        """Drop every transaction in flight, as a slave reset with the block does."""
        self.reads = {}
        self.read_out = None
        self.write_addresses = []
        self.write_data = []
        self.writes = []
        self.responses = []
        self.response_out = None
        self.pending_lines = {}
        self.strays = []
        self.stray_out = False
        self.stray_id = None
        self.withheld = set()
        self.hold_reads = False
        self.hold_writes = False
        self.stray_responses = 0
        self.errors_sent = 0
        self.read_count = 0
        self.write_count = 0

    def read_line(self, line):
        return self.lines.get(line, bytes(LINE_BYTES))

    def counter(self, address):
        line = self.read_line(address // LINE_BYTES)
        offset = address % LINE_BYTES
        return line[offset] | (line[offset + 1] << 8)

    def set_counter(self, address, value):
        line = bytearray(self.read_line(address // LINE_BYTES))
        offset = address % LINE_BYTES
        line[offset] = value & 0xFF
        line[offset + 1] = value >> 8
        self.lines[address // LINE_BYTES] = bytes(line)

    def idle(self):
        return not (self.reads or self.read_out or self.strays or self.stray_out or self.write_addresses or self.write_data or self.writes
                    or self.responses or self.response_out or self.stray_responses)

    def drive_ready(self):
        """Drive random ready; keep the values, because a written signal reads back its old value until the
        next edge."""
        dut = self.dut
        p = self.ready_probability
        self.arready = int(self.rng.random() < p)
        self.awready = int(self.rng.random() < p)
        self.wready = int(self.rng.random() < p)
        if self.hold_writes:
            self.awready = 0
            self.wready = 0
        dut.m_axi_hist_arready.value = self.arready
        dut.m_axi_hist_awready.value = self.awready
        dut.m_axi_hist_wready.value = self.wready

    def step(self, cycle):
        """Sample the requests of this cycle and drive the responses for the next edge."""
        dut = self.dut
        self.drive_ready()

        # Hold the read address while a test asks, or while a stray beat with its ID waits to be taken
        if int(dut.m_axi_hist_arvalid.value) and self.arready:
            stray_ids = set(self.strays) | ({self.stray_id} if self.stray_out else set())
            if self.hold_reads or int(dut.m_axi_hist_arid.value) in stray_ids:
                self.arready = 0
                dut.m_axi_hist_arready.value = 0

        # Read address
        if int(dut.m_axi_hist_arvalid.value) and self.arready:
            arid = int(dut.m_axi_hist_arid.value)
            address = int(dut.m_axi_hist_araddr.value)
            assert arid < MSHRS, f"read ID {arid} beyond the MSHRs"
            assert arid not in self.reads, f"second read with ID {arid} outstanding"
            assert int(dut.m_axi_hist_arlen.value) == 0 and int(dut.m_axi_hist_arsize.value) == 5
            assert address % LINE_BYTES == 0, f"unaligned read {address:#x}"
            line = address // LINE_BYTES
            assert line not in self.pending_lines, f"read of line {address:#x} while its write awaits its response"
            due = cycle + self.read_latency + self.rng.randrange(self.read_jitter + 1)
            self.reads[arid] = [due, line, None]
            self.log.append((cycle, "ar", arid, hex(address)))
            self.read_count += 1

        # Write address and data
        if int(dut.m_axi_hist_awvalid.value) and self.awready:
            assert int(dut.m_axi_hist_awid.value) == 0 and int(dut.m_axi_hist_awlen.value) == 0
            assert int(dut.m_axi_hist_awsize.value) == 5
            address = int(dut.m_axi_hist_awaddr.value)
            assert address % LINE_BYTES == 0
            self.write_addresses.append(address // LINE_BYTES)
        if int(dut.m_axi_hist_wvalid.value) and self.wready:
            assert int(dut.m_axi_hist_wstrb.value) == (1 << 32) - 1, "partial write strobe"
            assert int(dut.m_axi_hist_wlast.value) == 1
            data = int(dut.m_axi_hist_wdata.value).to_bytes(LINE_BYTES, "little")
            self.write_data.append(data)
        while self.write_addresses and self.write_data:
            line = self.write_addresses.pop(0)
            data = self.write_data.pop(0)
            assert line not in self.pending_lines, f"second write of line {line * LINE_BYTES:#x} in flight"
            self.pending_lines[line] = True
            due = cycle + self.rng.randrange(self.write_latency[0], self.write_latency[1] + 1)
            self.writes.append([due, line, data])
            self.write_count += 1

        # Apply writes in order and queue their responses
        while self.writes and self.writes[0][0] <= cycle:
            _, line, data = self.writes.pop(0)
            self.lines[line] = data
            self.written.add(line)
            self.responses.append(line)

        # Serve reads when due, capturing memory then
        for entry in self.reads.values():
            if entry[2] is None and entry[0] <= cycle:
                entry[2] = self.read_line(entry[1])

        # Read data: a stray beat first, else any served read, held until accepted
        if self.read_out is None and not self.stray_out and self.strays:
            self.stray_out = True
            self.stray_id = self.strays.pop(0)
            dut.m_axi_hist_rid.value = self.stray_id
            dut.m_axi_hist_rdata.value = (1 << 256) - 1
            dut.m_axi_hist_rresp.value = 0
            dut.m_axi_hist_rlast.value = 1
        if self.stray_out:
            dut.m_axi_hist_rvalid.value = 1
            if int(dut.m_axi_hist_rready.value):
                self.log.append((cycle, "stray r"))
                self.stray_out = False
        else:
            if self.read_out is None:
                ready = [i for i, e in self.reads.items() if e[2] is not None and i not in self.withheld]
                if ready and self.rng.random() < self.ready_probability:
                    self.read_out = self.rng.choice(ready)
                    entry = self.reads[self.read_out]
                    error = self.rng.random() < self.read_error_rate
                    self.errors_sent += int(error)
                    dut.m_axi_hist_rid.value = self.read_out
                    dut.m_axi_hist_rdata.value = int.from_bytes(entry[2], "little")
                    dut.m_axi_hist_rresp.value = 2 if error else 0
                    dut.m_axi_hist_rlast.value = 1
            dut.m_axi_hist_rvalid.value = int(self.read_out is not None)
            if self.read_out is not None and int(dut.m_axi_hist_rready.value):
                self.log.append((cycle, "r", self.read_out))
                del self.reads[self.read_out]
                self.read_out = None

        # Write response: a stray response first, else the oldest write applied, one at a time
        if self.response_out is None and self.stray_responses:
            self.stray_responses -= 1
            self.response_out = STRAY_RESPONSE
            dut.m_axi_hist_bid.value = 0
            dut.m_axi_hist_bresp.value = 0
        if self.response_out is None and self.responses and self.rng.random() < self.ready_probability:
            self.response_out = self.responses.pop(0)
            error = self.rng.random() < self.write_error_rate
            self.errors_sent += int(error)
            dut.m_axi_hist_bid.value = 0
            dut.m_axi_hist_bresp.value = 2 if error else 0
        dut.m_axi_hist_bvalid.value = int(self.response_out is not None)
        if self.response_out is not None and int(dut.m_axi_hist_bready.value):
            if self.response_out is STRAY_RESPONSE:
                self.log.append((cycle, "stray b"))
            else:
                self.log.append((cycle, "b", self.response_out))
                del self.pending_lines[self.response_out]
            self.response_out = None


class Bench:
    """Clock, reset, input driver, memory and the checks that tie them together."""

    def __init__(self, dut, seed, **memory_options):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory(dut, self.rng, **memory_options)
        self.model = HistModel()
        self.cycle = 0
        self.items = []
        self.offered = None
        self.valid_probability = 1.0
        self.done_count = 0
        self.error_events = 0
        self.accepted = 0
        self.stall_cycles = 0
        self.reset_cycles = 3
        self.initial = {}

    def initial_value(self, address):
        return self.initial.get(address, 0)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        for name in ("in_valid", "in_close", "in_class", "in_address", "counter_clear", "m_axi_hist_awready",
                     "m_axi_hist_wready", "m_axi_hist_bvalid", "m_axi_hist_bid", "m_axi_hist_bresp",
                     "m_axi_hist_arready", "m_axi_hist_rvalid", "m_axi_hist_rid", "m_axi_hist_rdata",
                     "m_axi_hist_rresp", "m_axi_hist_rlast"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(self.run())
        await self.wait_for(lambda: self.reset_cycles == 0, 100, "reset release")

    async def reset(self, cycles=3):
        """Hold reset for some cycles; the input and memory restart in the edge that releases it."""
        self.reset_cycles = cycles
        await self.wait_for(lambda: self.reset_cycles == 0, 100, "reset release")

    async def run(self):
        """One step per falling edge: every output is registered, so the next edge's transfers are known."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.reset_cycles > 0:
                self.reset_cycles -= 1
                dut.rst_n.value = 0
                dut.in_valid.value = 0
                dut.m_axi_hist_rvalid.value = 0
                dut.m_axi_hist_bvalid.value = 0
                self.memory.reset()
                self.offered = None
                continue
            dut.rst_n.value = 1
            if int(dut.error_event.value):
                self.error_events += 1
            if int(dut.done.value):
                self.done_count += 1

            # Input: keep an offered item until it is taken
            if self.offered is None and self.items and self.rng.random() < self.valid_probability:
                self.offered = self.items.pop(0)
            if self.offered is not None:
                close, bin_class, address = self.offered
                dut.in_valid.value = 1
                dut.in_close.value = close
                dut.in_class.value = bin_class
                dut.in_address.value = address
                if int(dut.in_ready.value):
                    if not close:
                        self.model.increment(bin_class, address, self.initial_value)
                    self.accepted += 1
                    self.offered = None
                else:
                    self.stall_cycles += 1
            else:
                dut.in_valid.value = 0
            self.memory.step(self.cycle)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"watchdog: {what} not reached within {limit} cycles; {self.status()}")

    def status(self):
        """Internal state for a watchdog message."""
        hist = self.dut.u_hist
        names = (("", "phase_q"), ("", "sweep_q"), ("", "mshr_busy"), ("u_lookup", "mshr_free_count"),
                 ("", "pending_count"), ("", "write_count"), ("", "data_valid"), ("u_lookup", "lookup_kind_q"),
                 ("", "access_kind"), ("", "update_kind"))
        try:
            state = {name: int(getattr(getattr(hist, scope) if scope else hist, name).value)
                     for scope, name in names}
        except (AttributeError, ValueError):
            state = {}
        state["mshr_states"] = str(hist.u_lookup.u_mshr.state_q.value)
        state["errors"] = int(self.dut.hist_errors.value)
        state["read_count"] = self.memory.read_count
        state["log"] = self.memory.log[-12:]
        return (f"items left {len(self.items)}, offered {self.offered}, reads {len(self.memory.reads)}, "
                f"writes {len(self.memory.writes)}, state {state}")

    async def frame(self, increments, limit=60_000):
        """Send increments and a frame close, then wait for done."""
        done_before = self.done_count
        self.items += [(0, c, a) for c, a in increments] + [(1, 0, 0)]
        await self.wait_for(lambda: self.done_count > done_before, limit, "frame done")
        await self.wait_for(self.memory.idle, 1000, "memory idle after done")
        assert self.done_count == done_before + 1, "more than one done pulse"

    def check_memory(self, label):
        mismatches = []
        for address, value in self.model.counts.items():
            got = self.memory.counter(address)
            if got != value:
                mismatches.append((address, value, got))
        assert not mismatches, f"{label}: {len(mismatches)} counters differ, first {mismatches[:4]}"
        expected_total = sum(self.model.counts.values())
        lines = {a // LINE_BYTES for a in self.model.counts}
        extra = sum(self.memory.counter(line * LINE_BYTES + 2 * i) for line in self.memory.written
                    if line not in lines for i in range(COUNTERS))
        assert extra == 0, f"{label}: {extra} counts in lines never incremented"
        self.dut._log.info("%s: %d counters match, total %d", label, len(self.model.counts), expected_total)

    def check_counters(self, label, errors=0):
        dut = self.dut
        assert int(dut.saturated_prompt.value) == self.model.saturated[0], \
            f"{label}: SATURATED_PROMPT {int(dut.saturated_prompt.value)}, model {self.model.saturated[0]}"
        assert int(dut.saturated_delayed.value) == self.model.saturated[1], \
            f"{label}: SATURATED_DELAYED {int(dut.saturated_delayed.value)}, model {self.model.saturated[1]}"
        assert int(dut.hist_errors.value) == errors, f"{label}: HIST_ERRORS {int(dut.hist_errors.value)}, sent {errors}"

    async def finish_with_errors(self, done_before, label, errors):
        """Wait for the frame to complete and the memory to go idle, then check the memory, the counters and one
        error event for each dropped beat or response."""
        await self.wait_for(lambda: self.done_count > done_before, 60_000, "frame done")
        await self.wait_for(self.memory.idle, 1000, "memory idle after done")
        self.check_memory(label)
        self.check_counters(label, errors=errors)
        assert self.error_events == errors, f"{label}: {self.error_events} error events, {errors} expected"

    def zero_memory(self):
        """Host zeroes the histograms before arming the next frame."""
        self.memory.lines = {}
        self.memory.written = set()
        self.model = HistModel()
        self.initial = {}

    async def clear_counters(self):
        self.dut.counter_clear.value = 1
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.counter_clear.value = 0


BASES = (0x10_0000_0000, 0x20_0004_0000)


def random_increments(rng, count, lines=600, hot=8, hot_share=0.3, runs=0.1):
    """Random increments over two classes with hot bins and back-to-back runs to one bin."""
    if SMALL:
        lines = min(lines, 48)
    hot_bins = [(rng.randrange(2), rng.randrange(lines * COUNTERS)) for _ in range(hot)]
    items = []
    while len(items) < count:
        draw = rng.random()
        if draw < hot_share:
            bin_class, index = rng.choice(hot_bins)
        else:
            bin_class, index = rng.randrange(2), rng.randrange(lines * COUNTERS)
        address = (BASES[bin_class] + 2 * index) & MASK40
        repeat = rng.randrange(2, 12) if rng.random() < runs else 1
        items += [(bin_class, address)] * repeat
    return items[:count]


@cocotb.test()
async def test_random_two_frames(dut):
    """Random traffic with hot bins, then a second frame with the same bases."""
    bench = Bench(dut, seed=11)
    bench.valid_probability = 0.8
    await bench.start()
    await RisingEdge(dut.clk)
    for frame in range(2):
        dut._log.info("frame %d: sending increments", frame)
        await bench.frame(random_increments(bench.rng, 3000))
        bench.check_memory(f"frame {frame}")
        bench.check_counters(f"frame {frame}")
        dut._log.info("frame %d: %d reads, %d writes, %d input stall cycles", frame, bench.memory.read_count,
                      bench.memory.write_count, bench.stall_cycles)
        bench.zero_memory()
        await bench.clear_counters()


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """An increment offered in the first cycle after reset ends, into a small hot set."""
    bench = Bench(dut, seed=12)
    bench.items = [(0, 0, BASES[0] + 6)] * 5
    await bench.start()
    await bench.frame(random_increments(bench.rng, 400, lines=4, hot=2, hot_share=0.5, runs=0.5))
    bench.check_memory("first cycle")
    bench.check_counters("first cycle")


@cocotb.test()
async def test_back_to_back_forwarding(dut):
    """Back-to-back increments to one counter: on a line in flight, across its refill, and on a hit line."""
    bench = Bench(dut, seed=13, read_latency=30, read_jitter=0, ready_probability=1.0)
    await bench.start()
    address = BASES[0] + 2 * 5
    other = BASES[1] + 2 * 40
    items = [(0, address)] * 200 + [(1, other), (0, address)] * 40 + [(0, address + 2)] * 50
    await bench.frame(items)
    bench.check_memory("back to back")
    bench.check_counters("back to back")


@cocotb.test()
async def test_set_thrash_short_latency(dut):
    """Six lines in one set with short, varied latency: victims hit just before eviction and misses that
    meet the write response of their own write-back."""
    bench = Bench(dut, seed=14, read_latency=2, read_jitter=12, write_latency=(1, 16), ready_probability=0.8)
    await bench.start()
    stride = SETS * LINE_BYTES
    lines = [BASES[0] + stride * i for i in range(6)]
    hits = {"held": 0, "released same cycle": 0}

    async def cover():
        lookup = dut.u_hist.u_lookup
        while True:
            await RisingEdge(dut.clk)
            try:
                if int(lookup.allocate.value) and int(lookup.pending_match.value):
                    hits["held"] += 1
                if (int(lookup.lookup_increment.value) and int(lookup.response_i.value)
                        and int(lookup.allocate.value) and not int(lookup.pending_match.value)):
                    hits["released same cycle"] += 1
            except AttributeError:
                return

    cocotb.start_soon(cover())
    for frame in range(2):
        items = [(0, bench.rng.choice(lines) + 2 * bench.rng.randrange(COUNTERS)) for _ in range(3000)]
        await bench.frame(items)
        bench.check_memory(f"thrash frame {frame}")
        bench.check_counters(f"thrash frame {frame}")
        bench.zero_memory()
        await bench.clear_counters()
    dut._log.info("thrash coverage: %s", hits)
    assert hits["held"] > 0, "no miss was held behind its write-back"


@cocotb.test()
async def test_mshr_exhaustion(dut):
    """More distinct lines than MSHRs back to back at 120-cycle latency, then a close right behind them."""
    bench = Bench(dut, seed=15, read_latency=120, read_jitter=60, ready_probability=0.6)
    await bench.start()
    items = [(i % 2, BASES[i % 2] + LINE_BYTES * i + 2 * (i % COUNTERS)) for i in range(3 * MSHRS)]
    await bench.frame(items)
    bench.check_memory("exhaustion")
    assert bench.stall_cycles > 0, "input never stalled with every MSHR busy"


@cocotb.test()
async def test_write_backpressure(dut):
    """Heavy backpressure on every channel while most refills evict a dirty line."""
    bench = Bench(dut, seed=16, read_latency=40, read_jitter=40, write_latency=(60, 160), ready_probability=0.25)
    await bench.start()
    await bench.frame(random_increments(bench.rng, 2500, lines=2000, hot=0, hot_share=0.0, runs=0.05))
    bench.check_memory("backpressure")
    bench.check_counters("backpressure")


@cocotb.test()
async def test_saturation(dut):
    """Counters that start near the limit saturate on a hit and on a refill, each class counted apart."""
    bench = Bench(dut, seed=17, read_latency=60, read_jitter=20)
    await bench.start()
    targets = []
    for bin_class in range(2):
        for i in range(6):
            address = BASES[bin_class] + LINE_BYTES * (7 * i) + 2 * i
            start = COUNTER_MAX - bench.rng.randrange(0, 20)
            bench.memory.set_counter(address, start)
            bench.initial[address] = start
            targets.append((bin_class, address))
    items = [bench.rng.choice(targets) for _ in range(1500)]
    await bench.frame(items)
    bench.check_memory("saturation")
    bench.check_counters("saturation")
    assert bench.model.saturated[0] > 0 and bench.model.saturated[1] > 0


@cocotb.test()
async def test_error_responses(dut):
    """Error responses on reads and writes are counted, raise the event, and their data is used."""
    bench = Bench(dut, seed=18, read_error_rate=0.05, write_error_rate=0.05)
    await bench.start()
    await bench.frame(random_increments(bench.rng, 2000, lines=300))
    bench.check_memory("errors")
    errors = bench.memory.errors_sent
    dut._log.info("errors sent %d, events %d", errors, bench.error_events)
    assert errors > 0
    bench.check_counters("errors", errors=errors)
    assert 0 < bench.error_events <= errors


@cocotb.test()
async def test_unexpected_read_data(dut):
    """A read data beat for an ID with no read outstanding is dropped and counted, and traffic goes on."""
    bench = Bench(dut, seed=20, read_latency=40, read_jitter=20)
    await bench.start()
    await bench.frame(random_increments(bench.rng, 300, lines=40))
    bench.check_memory("before the stray beat")
    bench.check_counters("before the stray beat")
    events = bench.error_events
    stray_id = MSHRS - 1
    assert stray_id not in bench.memory.reads
    dut._log.info("sending read data with ID %d and no read outstanding", stray_id)
    bench.memory.strays.append(stray_id)
    await bench.wait_for(bench.memory.idle, 200, "stray beat accepted")
    for _ in range(10):
        await RisingEdge(dut.clk)
    bench.check_counters("stray beat", errors=1)
    assert bench.error_events == events + 1, f"{bench.error_events - events} error events for one stray beat"
    await bench.frame(random_increments(bench.rng, 300, lines=40))
    bench.check_memory("after the stray beat")
    bench.check_counters("after the stray beat", errors=1)
    assert bench.error_events == events + 1


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a frame, then a clean frame from zeroed memory."""
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.items = [(0, c, a) for c, a in random_increments(bench.rng, 1500)]
    await bench.wait_for(lambda: bench.memory.write_count > 10 and len(bench.memory.reads) >= min(4, MSHRS), 200_000,
                         "traffic in flight")
    dut._log.info("resetting with %d reads and %d writes in flight", len(bench.memory.reads),
                  len(bench.memory.writes))
    bench.items = []
    bench.zero_memory()
    bench.items = [(0, 0, BASES[1] + 8)] * 3
    await bench.reset()
    assert int(dut.saturated_prompt.value) == 0 and int(dut.hist_errors.value) == 0
    await bench.frame(random_increments(bench.rng, 1500))
    bench.check_memory("after reset")
    bench.check_counters("after reset")


@cocotb.test()
async def test_stray_beside_reads(dut):
    """Stray read data while reads are outstanding, with an ID above the MSHRs whose low bits name one of them
    where the build has fewer than 32 MSHRs. Each stray is dropped and counted, and the read it aliases completes."""
    bench = Bench(dut, seed=22, read_latency=60, read_jitter=30)
    await bench.start()
    memory = bench.memory
    done_before = bench.done_count
    bench.items += [(0, c, a) for c, a in random_increments(bench.rng, 600, lines=200, hot=2)] + [(1, 0, 0)]
    sent = 0
    for _ in range(4):
        # Find a read whose data has not been offered yet
        target = None
        for _ in range(20_000):
            await FallingEdge(dut.clk)
            waiting = sorted(i for i in memory.reads if i != memory.read_out)
            if waiting and not memory.strays and not memory.stray_out:
                target = bench.rng.choice(waiting)
                break
        assert target is not None, f"no read outstanding to send a stray beside; {bench.status()}"
        if MSHRS < 32:
            stray_id = MSHRS + target
        else:
            arid = int(dut.m_axi_hist_arid.value) if int(dut.m_axi_hist_arvalid.value) else None
            stray_id = max(i for i in range(32) if i not in memory.reads and i != arid)
        dut._log.info("stray beat with ID %d while the read with ID %d is outstanding", stray_id, target)
        memory.withheld = {target}
        memory.strays.append(stray_id)
        sent += 1
        await bench.wait_for(lambda: not memory.strays and not memory.stray_out, 2000, "stray beat accepted")
        memory.withheld = set()
    await bench.finish_with_errors(done_before, "strays beside reads", sent)


@cocotb.test()
async def test_read_data_before_address(dut):
    """Read data with the ID of a read address still waiting for arready. No read with that ID is outstanding,
    so the beat is dropped and counted, and the read completes once its address is taken."""
    bench = Bench(dut, seed=23, read_latency=30, read_jitter=10)
    await bench.start()
    memory = bench.memory
    done_before = bench.done_count
    bench.items += [(0, c, a) for c, a in random_increments(bench.rng, 400, lines=40, hot=2)] + [(1, 0, 0)]
    for _ in range(100):
        await FallingEdge(dut.clk)
    memory.hold_reads = True
    stray_id = None
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if int(dut.m_axi_hist_arvalid.value) and memory.read_out is None:
            stray_id = int(dut.m_axi_hist_arid.value)
            break
    assert stray_id is not None, f"no read address waiting; {bench.status()}"
    assert stray_id not in memory.reads
    dut._log.info("read data with ID %d while its read address waits", stray_id)
    memory.strays.append(stray_id)
    await bench.wait_for(lambda: not memory.strays and not memory.stray_out, 2000, "stray beat accepted")
    for _ in range(4):
        await RisingEdge(dut.clk)
    memory.hold_reads = False
    await bench.finish_with_errors(done_before, "read data before address", 1)


@cocotb.test()
async def test_duplicate_read_data(dut):
    """A second beat with the ID of read data just taken, sent in the next cycle or a few cycles later. The read
    ended with the first beat, so the second is dropped and counted."""
    bench = Bench(dut, seed=24, read_latency=30, read_jitter=10)
    await bench.start()
    memory = bench.memory
    done_before = bench.done_count
    bench.items += [(0, c, a) for c, a in random_increments(bench.rng, 600, lines=200, hot=2)] + [(1, 0, 0)]
    sent = 0
    for gap in (0, 0, 3, 6):
        # Wait for a read data beat to be taken, then repeat it
        repeated = None
        seen = len(memory.log)
        for _ in range(20_000):
            await FallingEdge(dut.clk)
            beats = [entry for entry in memory.log[seen:] if entry[1] == "r"]
            seen = len(memory.log)
            if beats:
                repeated = beats[-1][2]
                break
        assert repeated is not None, f"no read data to repeat; {bench.status()}"
        for _ in range(gap):
            await RisingEdge(dut.clk)
        dut._log.info("repeating read data with ID %d after %d more cycles", repeated, gap)
        memory.strays.append(repeated)
        sent += 1
        await bench.wait_for(lambda: not memory.strays and not memory.stray_out, 2000, "repeated beat accepted")
    await bench.finish_with_errors(done_before, "duplicate read data", sent)


@cocotb.test()
async def test_stray_write_response(dut):
    """A write response while no write is outstanding, sent between frames. It is dropped and counted, and the
    next frame completes with every write answered."""
    bench = Bench(dut, seed=25, read_latency=40, read_jitter=20)
    await bench.start()
    memory = bench.memory
    await bench.frame(random_increments(bench.rng, 400, lines=120))
    bench.check_memory("before the stray response")
    bench.check_counters("before the stray response")
    events = bench.error_events
    writes = memory.write_count
    dut._log.info("sending a write response with no write outstanding after %d writes", writes)
    memory.stray_responses += 1
    await bench.wait_for(memory.idle, 200, "stray response accepted")
    for _ in range(10):
        await RisingEdge(dut.clk)
    bench.check_counters("stray response", errors=1)
    assert bench.error_events == events + 1, f"{bench.error_events - events} error events for one stray response"
    await bench.frame(random_increments(bench.rng, 400, lines=120))
    dut._log.info("second frame: %d writes answered", memory.write_count - writes)
    assert memory.write_count > writes, "the second frame wrote nothing back"
    bench.check_memory("after the stray response")
    bench.check_counters("after the stray response", errors=1)
    assert bench.error_events == events + 1


@cocotb.test()
async def test_duplicate_write_response(dut):
    """A write response repeated right after, or a few cycles after, the last write outstanding is answered, while
    the next write-backs wait for awready and wready. Writes are pending in the block but none has been sent, so the
    repeat answers no write. It is dropped and counted, and every write and the flush complete."""
    bench = Bench(dut, seed=26, read_latency=30, read_jitter=10, write_latency=(4, 40))
    await bench.start()
    memory = bench.memory
    done_before = bench.done_count
    bench.items += [(0, c, a) for c, a in random_increments(bench.rng, 1500, lines=400, hot=2)] + [(1, 0, 0)]
    sent = 0
    for gap in (0, 0, 3, 8):
        repeated = False
        for _ in range(50):
            # Wait for a write in flight while the block offers the next one
            for _ in range(20_000):
                await FallingEdge(dut.clk)
                if (memory.writes or memory.responses) and int(dut.m_axi_hist_awvalid.value):
                    break
            else:
                raise AssertionError(f"no write offered behind one in flight; {bench.status()}")
            memory.hold_writes = True

            # Wait for the last write in flight to be answered
            await bench.wait_for(lambda: not (memory.writes or memory.responses) and memory.response_out is None, 2000,
                                 "writes in flight answered")
            for _ in range(gap):
                await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if int(dut.m_axi_hist_awvalid.value) or int(dut.m_axi_hist_wvalid.value):
                repeated = True
                break
            memory.hold_writes = False
        assert repeated, f"no write left waiting behind the held channels; {bench.status()}"
        dut._log.info("repeating the last write response after %d more cycles, with a write-back waiting", gap)
        memory.stray_responses += 1
        sent += 1
        await bench.wait_for(lambda: not memory.stray_responses and memory.response_out is None, 200,
                             "repeated response accepted")
        for _ in range(4):
            await RisingEdge(dut.clk)
        memory.hold_writes = False
    await bench.finish_with_errors(done_before, "duplicate write response", sent)
    dut._log.info("%d writes answered, %d repeated responses", memory.write_count, sent)
