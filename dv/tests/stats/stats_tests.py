"""cocotb tests of bx_stats, dumping through bx_lmode into an AXI RAM."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam

from stats_model import (COUNTER_MASK, ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, ITEM_W, LINK_COUNTERS,
                         STAGE_COUNTERS, TIME_MASK, StatsModel, pack_era, pack_item)

STATS_BASE = 0x20000 + 0xEA0
FILL = 0xA5
LATENCY = 40


def pause_pattern(seed, ready_fraction):
    rng = random.Random(seed)
    while True:
        yield rng.random() >= ready_fraction


def pack_counters(values):
    word = 0
    for index, value in enumerate(values):
        word |= (value & COUNTER_MASK) << (32 * index)
    return word


class Env:
    """Clock, memory, lane driver and dump monitor around the harness."""

    def __init__(self, dut, seed, ready_fraction=0.6, cycle_limit=100_000):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.rng = random.Random(seed)
        self.links = int(dut.LINKS.value)
        self.crystals = int(dut.CRYSTALS.value)
        self.local_bits = self.crystals.bit_length() - 1
        self.model = StatsModel(self.links, self.crystals)
        self.ready_fraction = ready_fraction
        self.cycle_limit = cycle_limit
        self.cycle = 0
        self.done_pulses = 0
        self.done_cycle = None
        self.dump_beats_seen = 0
        self.link_values = [[0] * LINK_COUNTERS for _ in range(self.links)]
        self.stage_values = [0] * STAGE_COUNTERS
        self.start = 0
        self.stop = 0
        self.lane_last = [None] * self.links
        self.burst_offset = 0

    async def start_env(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        logging.getLogger(f"{dut._name}.m_axi").setLevel(logging.WARNING)
        logging.getLogger("cocotb.tb_stats.m_axi").setLevel(logging.WARNING)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=1 << 20)
        for interface in (self.ram.write_if, self.ram.read_if):
            interface.log.setLevel(logging.WARNING)
        self.ram.write_if.aw_channel.set_pause_generator(pause_pattern(self.seed + 1, self.ready_fraction))
        self.ram.write_if.w_channel.set_pause_generator(pause_pattern(self.seed + 2, self.ready_fraction))
        dut.lane_valid.value = 0
        dut.lane_ready.value = 0
        dut.lane_item.value = 0
        dut.lane_era.value = 0
        dut.frame_armed.value = 0
        dut.frame_start.value = 0
        dut.start_era.value = 0
        dut.frame_stop.value = 0
        dut.arm.value = 0
        dut.close_done.value = 0
        dut.stats_base.value = STATS_BASE
        dut.response_latency.value = LATENCY
        self.set_counters()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())

    def set_counters(self):
        self.dut.link_counters.value = pack_counters([v for lane in self.link_values for v in lane])
        self.dut.stage_counters.value = pack_counters(self.stage_values)

    def random_counters(self):
        self.link_values = [[self.rng.getrandbits(32) for _ in range(LINK_COUNTERS)] for _ in range(self.links)]
        self.stage_values = [self.rng.getrandbits(32) if k < 26 else 0 for k in range(STAGE_COUNTERS)]
        self.set_counters()

    def dump_end(self):
        return STATS_BASE + 32 * self.model.dump_beats()

    async def monitor(self):
        """Check every write burst, its beats and strobes, and that done follows the last response."""
        dut = self.dut
        writes, w_queue, w_beats, acked = [], [], [], 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < self.cycle_limit, f"cycle watchdog expired at {self.cycle} cycles"
            if not dut.rst_n.value:
                assert not dut.m_axi_awvalid.value and not dut.m_axi_wvalid.value, "write valid in reset"
                assert not dut.m_axi_bready.value and not dut.m_axi_arvalid.value, "bready or arvalid in reset"
                assert not dut.init_done.value and not dut.done.value, "status outputs high in reset"
                writes, w_queue, w_beats, acked = [], [], [], 0
                continue
            if dut.lm_bvalid.value and dut.lm_bready.value:
                assert acked < len(writes), "write response without a write"
                writes[acked]["acked"] = True
                acked += 1
            if dut.done.value:
                self.done_pulses += 1
                self.done_cycle = self.cycle
                assert all(w["acked"] for w in writes), "done before every dump write has its response"
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                address = int(dut.m_axi_awaddr.value)
                length = int(dut.m_axi_awlen.value) + 1
                assert int(dut.m_axi_awsize.value) == 5 and int(dut.m_axi_awburst.value) == 1
                assert int(dut.m_axi_awid.value) == 0 and int(dut.m_axi_awcache.value) == 0
                assert length <= 16, f"burst of {length} beats"
                assert address % 32 == 0, f"unaligned burst at {address:x}"
                assert (address & 0xFFF) + 32 * length <= 0x1000, f"burst at {address:x} crosses 4 KiB"
                assert STATS_BASE <= address and address + 32 * length <= self.dump_end(), \
                    f"write at {address:x} outside the dump region"
                entry = {"beats": length, "acked": False}
                writes.append(entry)
                w_queue.append(entry)
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value:
                assert int(dut.m_axi_wstrb.value) == (1 << 32) - 1, "dump beat without full strobes"
                w_beats.append(bool(dut.m_axi_wlast.value))
                self.dump_beats_seen += 1
            # Match beats to bursts in order; AXI lets a beat arrive ahead of its address
            while w_beats and w_queue:
                last = w_beats.pop(0)
                entry = w_queue[0]
                entry["beats"] -= 1
                assert last == (entry["beats"] == 0), "wlast misplaced"
                if entry["beats"] == 0:
                    w_queue.pop(0)

    def lane_time(self, category):
        """A true time of the category, relative to the true start (the stop follows it by the frame length)."""
        length = (self.stop - self.start) & TIME_MASK
        stop = self.start + length
        if category == "inside":
            return self.start + self.rng.randrange(length)
        if category == "before":
            return self.start - 1 - self.rng.randrange(50_000)
        if category == "after":
            return stop + self.rng.randrange(50_000)
        return self.rng.choice([self.start, self.start - 1, stop, stop - 1])

    async def traffic(self, cycles, valid=0.5, ready=0.7, single=0.85):
        """Random lane traffic with times before, inside, after and on the frame edges, in time order on each lane
        as the reorder buffer releases it. A lane transfers only while the statistics leave it room, as the merge
        does."""
        dut = self.dut
        categories = ["inside", "inside", "before", "after", "edge"]
        schedule = [self.in_order(lane, sorted(self.lane_time(self.rng.choice(categories)) for _ in range(cycles)))
                    for lane in range(self.links)]
        fired = 0
        for cycle in range(cycles):
            await ReadOnly()
            room = int(dut.u_stats.lane_room_o.value)
            await Timer(1, unit="ns")
            valid_bits = ready_bits = item_word = era_word = 0
            for lane in range(self.links):
                if self.rng.random() >= valid:
                    ready_bits |= int(self.rng.random() < ready and room >> lane & 1) << lane
                    continue
                kind = ITEM_SINGLE if self.rng.random() < single else self.rng.choice(
                    [ITEM_MARKER, ITEM_OPEN, ITEM_CLOSE])
                time = schedule[lane][cycle]
                local = self.rng.randrange(self.crystals)
                is_ready = self.rng.random() < ready and bool(room >> lane & 1)
                valid_bits |= 1 << lane
                ready_bits |= int(is_ready) << lane
                item_word |= pack_item(kind, time, lane, (lane << self.local_bits) | local,
                                       self.rng.randrange(1024)) << (ITEM_W * lane)
                era_word |= pack_era(time, lane)
                if is_ready and kind == ITEM_SINGLE:
                    self.model.single(lane, time, local)
                    fired += 1
            dut.lane_valid.value = valid_bits
            dut.lane_ready.value = ready_bits
            dut.lane_item.value = item_word
            dut.lane_era.value = era_word
            await RisingEdge(dut.clk)
        self.idle_lanes()
        return fired

    def in_order(self, lane, times):
        """Raise every time that would precede the lane's last one in serial order to it, because a lane never
        steps back."""
        ordered = []
        last = self.lane_last[lane]
        for time in times:
            if last is not None and ((time - last) & TIME_MASK) >> 47:
                time = last
            ordered.append(time)
            last = time
        self.lane_last[lane] = last
        return ordered

    async def burst(self, crystals, cycles):
        """Every lane releases one single per cycle inside the frame, cycling through the given locals, with the
        times running on from the last burst."""
        dut = self.dut
        base = self.start + 1000 + self.burst_offset
        self.burst_offset += cycles
        for step in range(cycles):
            item_word = era_word = 0
            for lane in range(self.links):
                local = crystals[(step + lane) % len(crystals)]
                time = base + step
                item_word |= pack_item(ITEM_SINGLE, time, lane, (lane << self.local_bits) | local) << (ITEM_W * lane)
                era_word |= pack_era(time, lane)
                self.model.single(lane, time, local)
            dut.lane_valid.value = (1 << self.links) - 1
            dut.lane_ready.value = (1 << self.links) - 1
            dut.lane_item.value = item_word
            dut.lane_era.value = era_word
            await RisingEdge(dut.clk)
        self.idle_lanes()

    def idle_lanes(self):
        self.dut.lane_valid.value = 0
        self.dut.lane_ready.value = 0

    async def wait_init(self, limit):
        for cycles in range(limit):
            if self.dut.init_done.value:
                return cycles
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"init not done after {limit} cycles")

    async def arm(self, start, stop):
        dut = self.dut
        self.start, self.stop = start, stop
        dut.frame_start.value = start & TIME_MASK
        dut.start_era.value = pack_era(start, 0)
        dut.frame_stop.value = stop & TIME_MASK
        dut.frame_armed.value = 1
        dut.arm.value = 1
        await RisingEdge(dut.clk)
        dut.arm.value = 0
        self.model.arm(start, stop)
        await RisingEdge(dut.clk)

    async def close(self):
        """Pulse close-done; the lanes are quiet, as they are once the frame close has passed."""
        dut = self.dut
        self.model.close()
        self.ram.write(STATS_BASE, bytes([FILL]) * (32 * self.model.dump_beats() + 32))
        self.dump_beats_seen = 0
        self.done_pulses = 0
        dut.close_done.value = 1
        await RisingEdge(dut.clk)
        dut.close_done.value = 0
        return self.cycle

    async def wait_done(self, limit=20_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.done_pulses:
                return
        raise AssertionError("dump done not seen")

    async def finish_frame(self, traffic_after=0):
        """Close, keep lanes busy outside the counting window, wait for done and check the dump."""
        close_cycle = await self.close()
        if traffic_after:
            await self.traffic(traffic_after)
        await self.wait_done()
        self.dut.frame_armed.value = 0
        await ClockCycles(self.dut.clk, 10)
        assert self.done_pulses == 1, f"{self.done_pulses} done pulses"
        assert self.dump_beats_seen == self.model.dump_beats(), \
            f"{self.dump_beats_seen} beats written, {self.model.dump_beats()} expected"
        expected = self.model.dump_words(self.link_values, self.stage_values)
        self.check_memory(expected)
        return close_cycle, expected

    def read_words(self, count):
        data = self.ram.read(STATS_BASE, 4 * count)
        return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(count)]

    def check_memory(self, expected, live=None):
        got = self.read_words(len(expected))
        crystal_words = self.links * self.crystals
        for index, (value, want) in enumerate(zip(got, expected)):
            if live is not None and index >= crystal_words:
                low, high = live[index - crystal_words]
                assert low <= value <= high, f"counter word {index} = {value}, outside {low}..{high}"
                continue
            if value != want:
                if index < crystal_words:
                    where = f"link {index // self.crystals} crystal {index % self.crystals}"
                elif index < crystal_words + 16 * self.links:
                    where = f"link counter {(index - crystal_words) // 16}.{(index - crystal_words) % 16}"
                else:
                    where = f"stage counter {index - crystal_words - 16 * self.links}"
                raise AssertionError(f"{where}: dumped {value}, expected {want}")
        tail = self.ram.read(STATS_BASE + 4 * len(expected), 32)
        assert tail == bytes([FILL]) * 32, "write past the dump region"


@cocotb.test()
async def test_counts_and_dump(dut):
    """Random singles on every lane over a frame that wraps 2^48, two frames, an arm refused during the sweep."""
    env = Env(dut, seed=5)
    await env.start_env()
    env.random_counters()

    # Offer an arm and singles from the first cycle after reset, while the sweep runs, with times before
    # the first frame that is armed after it
    env.start, env.stop = (1 << 48) - 206_000, (1 << 48) - 186_000
    dut.frame_start.value = env.start
    dut.frame_stop.value = env.stop
    dut.frame_armed.value = 1
    dut.arm.value = 1
    await RisingEdge(dut.clk)
    dut.arm.value = 0
    refused = await env.traffic(10, valid=1.0, ready=1.0, single=1.0)
    sweep = await env.wait_init(2 * env.crystals)
    env.log.info("init done %d cycles after reset, %d singles offered during the sweep", sweep + 11, refused)
    assert sweep + 11 <= env.crystals, "initialization sweep longer than C cycles"
    dut.frame_armed.value = 0
    await ClockCycles(dut.clk, 5)

    # First frame
    await env.arm((1 << 48) - 6000, 14000)
    fired = await env.traffic(1500)
    inside = sum(map(sum, env.model.counts))
    env.log.info("frame 1: %d singles released, %d inside the frame", fired, inside)
    assert inside > 0
    await env.finish_frame(traffic_after=200)
    env.log.info("frame 1 dump of %d beats checked", env.model.dump_beats())

    # Second frame starts from zero after the clearing dump
    env.random_counters()
    await env.arm(5_000_000, 5_000_000 + 30_000)
    fired = await env.traffic(800, valid=0.3)
    env.log.info("frame 2: %d singles released, %d inside", fired, sum(map(sum, env.model.counts)))
    await env.finish_frame()
    env.log.info("frame 2 dump checked")

    # A frame with no singles dumps zeros
    await env.arm(9_000_000, 9_001_000)
    await env.finish_frame()
    env.log.info("empty frame dump checked")


@cocotb.test()
async def test_back_to_back(dut):
    """Singles at one per cycle on every lane to one crystal, to neighbours in one word, and to two words."""
    env = Env(dut, seed=9, ready_fraction=0.8)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    env.random_counters()
    await env.arm(100_000, 200_000)
    patterns = [[17], [17, 18], [16, 23, 16], [3, 3, 200, 3], [255, 0], [40, 41, 42, 43, 44, 45, 46, 47]]
    for pattern in patterns:
        # A lane queue serves one increment per two cycles, so a burst of 30 stays within its 16 entries
        await env.burst(pattern, 30)
        await ClockCycles(dut.clk, 40)
        env.log.info("burst over crystals %s sent", pattern)
    await env.finish_frame()
    env.log.info("back-to-back counts checked")


@cocotb.test()
async def test_live_link_counters(dut):
    """Link and stage counters that move during the dump are taken between their close and done values."""
    env = Env(dut, seed=13)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    await env.arm(50_000, 90_000)
    await env.traffic(400)
    steps = [[(lane * 16 + j) % 5 + 1 for j in range(LINK_COUNTERS)] for lane in range(env.links)]
    stage_steps = [k % 3 + 1 for k in range(STAGE_COUNTERS)]
    running = True
    ticks = 0

    async def advance():
        nonlocal ticks
        while running:
            ticks += 1
            env.link_values = [[1000 + ticks * steps[lane][j] for j in range(LINK_COUNTERS)]
                               for lane in range(env.links)]
            env.stage_values = [2000 + ticks * stage_steps[k] for k in range(STAGE_COUNTERS)]
            env.set_counters()
            await RisingEdge(dut.clk)

    task = cocotb.start_soon(advance())
    await ClockCycles(dut.clk, 3)
    start_ticks = ticks
    env.model.close()
    env.ram.write(STATS_BASE, bytes([FILL]) * (32 * env.model.dump_beats() + 32))
    env.done_pulses = 0
    dut.close_done.value = 1
    await RisingEdge(dut.clk)
    dut.close_done.value = 0
    await env.wait_done()
    end_ticks = ticks
    running = False
    await task
    ranges = [(1000 + start_ticks * steps[lane][j], 1000 + end_ticks * steps[lane][j])
              for lane in range(env.links) for j in range(LINK_COUNTERS)]
    ranges += [(2000 + start_ticks * stage_steps[k], 2000 + end_ticks * stage_steps[k])
               for k in range(STAGE_COUNTERS)]
    expected = env.model.dump_words([[0] * LINK_COUNTERS] * env.links, [0] * STAGE_COUNTERS)
    env.check_memory(expected, live=ranges)
    env.log.info("moving counters dumped within their values at close (%d) and done (%d)", start_ticks, end_ticks)


@cocotb.test()
async def test_reset_mid_dump(dut):
    """Reset while the dump is half written; the sweep clears the rest and the next frame starts from zero."""
    env = Env(dut, seed=17)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    await env.arm(300_000, 340_000)
    await env.traffic(1200, valid=0.8, ready=0.9)
    assert sum(map(sum, env.model.counts)) > 0
    await env.close()
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if env.dump_beats_seen >= env.model.dump_beats() // 3:
            break
    env.log.info("resetting after %d of %d dump beats", env.dump_beats_seen, env.model.dump_beats())
    assert env.dump_beats_seen < env.model.dump_beats(), "dump finished before the reset"
    dut.rst_n.value = 0
    dut.frame_armed.value = 0
    await ClockCycles(dut.clk, 3)
    env.model = StatsModel(env.links, env.crystals)
    env.random_counters()

    # Arm and offer singles in the first cycle after reset; the sweep refuses both
    dut.frame_armed.value = 1
    dut.arm.value = 1
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.arm.value = 0
    await env.traffic(8, valid=1.0, ready=1.0, single=1.0)
    sweep = await env.wait_init(2 * env.crystals)
    env.log.info("init done again %d cycles after reset", sweep + 9)
    dut.frame_armed.value = 0
    await ClockCycles(dut.clk, 3)
    assert env.done_pulses == 0, "done pulse from the abandoned dump"

    await env.arm(400_000, 460_000)
    fired = await env.traffic(600, valid=0.4)
    env.log.info("new frame: %d singles, %d inside", fired, sum(map(sum, env.model.counts)))
    await env.finish_frame()
    env.log.info("dump after reset checked, counters started from zero")


@cocotb.test()
async def test_dump_duration(dut):
    """Without backpressure the dump writes one beat per cycle."""
    env = Env(dut, seed=21, ready_fraction=1.0)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    env.random_counters()
    await env.arm(700_000, 720_000)
    await env.traffic(300)
    close_cycle, _ = await env.finish_frame()
    beats = env.model.dump_beats()
    duration = env.done_cycle - close_cycle
    env.log.info("dump of %d beats took %d cycles with %d-cycle responses", beats, duration, LATENCY)
    assert duration <= beats + LATENCY + 20, f"dump took {duration} cycles for {beats} beats"


@cocotb.test()
async def test_lane_hold(dut):
    """Every lane offers a single in every cycle and transfers it only while the statistics leave it room, as the
    merge does. The lanes are slowed to the rate their queues serve, and no count is lost."""
    env = Env(dut, seed=25)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    env.random_counters()
    await env.arm(800_000, 900_000)
    cycles = 400
    taken = 0
    for step in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        room = int(dut.u_stats.lane_room_o.value)
        await Timer(1, unit="ns")
        item_word = era_word = 0
        for lane in range(env.links):
            local = (3, 3, 11, 200)[(step + lane) % 4]
            time = env.start + 1000 + step
            item_word |= pack_item(ITEM_SINGLE, time, lane, (lane << env.local_bits) | local) << (ITEM_W * lane)
            era_word |= pack_era(time, lane)
            if room >> lane & 1:
                env.model.single(lane, time, local)
                taken += 1
        dut.lane_valid.value = (1 << env.links) - 1
        dut.lane_ready.value = room
        dut.lane_item.value = item_word
        dut.lane_era.value = era_word
    await RisingEdge(dut.clk)
    env.idle_lanes()
    env.log.info("%d singles taken from %d offered in %d cycles", taken, cycles * env.links, cycles)
    assert taken >= cycles * env.links * 2 // 5, f"lanes held to {taken} singles in {cycles} cycles"
    # A queue serves one increment every two cycles and holds 16, with a few more on their way into it
    assert taken <= env.links * (cycles // 2 + 16 + 4), f"{taken} singles taken, more than the queues serve"
    await env.finish_frame()
    env.log.info("counts of the held lanes checked")


@cocotb.test()
async def test_frame_length_edges(dut):
    """Singles one LSB either side of the start and the stop, for the shortest frame, a frame across 2^48 and
    the longest frame an arm can take."""
    env = Env(dut, seed=29)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    frames = [(123_456_789, 1), ((1 << 48) - 3, 7), (5_000_000, (1 << 48) - (1 << 24) - 1024)]
    for start, length in frames:
        env.random_counters()
        await env.arm(start, start + length)
        times = [start - 1, start, start + length - 1, start + length]

        # Send every edge time on every lane, each lane to its own crystal
        for step, time in enumerate(times):
            item_word = era_word = 0
            for lane in range(env.links):
                local = (7 * lane + 3 * step) % env.crystals
                item_word |= pack_item(ITEM_SINGLE, time, lane, (lane << env.local_bits) | local) << (ITEM_W * lane)
                era_word |= pack_era(time, lane)
                env.model.single(lane, time, local)
            dut.lane_valid.value = (1 << env.links) - 1
            dut.lane_ready.value = (1 << env.links) - 1
            dut.lane_item.value = item_word
            dut.lane_era.value = era_word
            await RisingEdge(dut.clk)
        env.idle_lanes()

        # Expect the start and the last LSB inside, which a frame of one LSB sends twice
        counted = sum(map(sum, env.model.counts))
        assert counted == 2 * env.links, f"model counted {counted}"
        await env.finish_frame()
        env.log.info("frame of %d LSB from %#x: %d singles counted and dumped", length, start, counted)


@cocotb.test()
async def test_lanes_past_wrap(dut):
    """Lanes run 2^48 LSB and more past the start in steps below 2^47 before the close-out, as they can while the
    memories hold the close-out. Singles whose elapsed time wraps to inside the frame again are not counted, for a
    short frame and for the longest frame an arm can take."""
    env = Env(dut, seed=31)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    half = 1 << 47
    frames = [(3_000_000, 200_000), ((1 << 48) - 70_000, (1 << 48) - (1 << 24) - 1024)]
    for start, length in frames:
        env.random_counters()
        await env.arm(start, start + length)
        stop = start + length

        # Each lane walks from inside the frame to 2^48 past the start, singles on lanes 0 and 1 only at the points,
        # markers in between on lanes 2 and 3
        points = [start + 10, start + half - 7, stop + 5, start + half + 9, stop + half - 1,
                  start + (1 << 48) - 3, start + (1 << 48) + 20, start + (1 << 48) + length // 2]
        walk = sorted(set(points))
        for position, time in enumerate(walk):
            if position and time - walk[position - 1] >= half:
                raise AssertionError(f"walk step {time - walk[position - 1]:#x} not below 2^47")
        for position, time in enumerate(walk):
            item_word = era_word = 0
            for lane in range(env.links):
                local = (5 * lane + 3 * position) % env.crystals
                kind = ITEM_SINGLE if lane < 2 or position == 0 else ITEM_MARKER
                item_word |= pack_item(kind, time, lane, (lane << env.local_bits) | local) << (ITEM_W * lane)
                era_word |= pack_era(time, lane)
                if kind == ITEM_SINGLE:
                    env.model.single(lane, time, local)
            dut.lane_valid.value = (1 << env.links) - 1
            dut.lane_ready.value = (1 << env.links) - 1
            dut.lane_item.value = item_word
            dut.lane_era.value = era_word
            await RisingEdge(dut.clk)
        env.idle_lanes()
        counted = sum(map(sum, env.model.counts))
        env.log.info("frame of %#x LSB from %#x: %d of %d lane steps inside, model counts %d", length, start,
                     sum(1 for time in walk if 0 <= time - start < length), len(walk), counted)
        await env.finish_frame()
        env.log.info("dump checked")


async def send_walk(env, walk, kinds=None):
    """Send one item per cycle on every lane at each time of the walk, singles unless kinds says otherwise."""
    dut = env.dut
    for position, time in enumerate(walk):
        item_word = era_word = 0
        for lane in range(env.links):
            local = (11 * lane + 5 * position) % env.crystals
            kind = ITEM_SINGLE if kinds is None else kinds[position]
            item_word |= pack_item(kind, time, lane, (lane << env.local_bits) | local) << (ITEM_W * lane)
            era_word |= pack_era(time, lane)
            if kind == ITEM_SINGLE:
                env.model.single(lane, time, local)
        dut.lane_valid.value = (1 << env.links) - 1
        dut.lane_ready.value = (1 << env.links) - 1
        dut.lane_item.value = item_word
        dut.lane_era.value = era_word
        await RisingEdge(dut.clk)
    env.idle_lanes()


@cocotb.test()
async def test_start_far_ahead(dut):
    """Frames armed with the start more than 2^47 LSB ahead of the lanes, which carry singles and markers before the
    arm. The lanes then walk up to the start in steps below 2^47 and send singles inside the frame."""
    env = Env(dut, seed=37)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    half = 1 << 47
    base = 2_000_000
    frames = [(half + (1 << 40), 300_000), ((1 << 48) - (1 << 24) - 500_000, 400_000)]
    for start, length in frames:
        env.random_counters()

        # Give every lane its last items before the arm, far behind the start
        await send_walk(env, [base, base + 100], [ITEM_SINGLE, ITEM_MARKER])
        await ClockCycles(dut.clk, 3)
        await env.arm(base + start, base + start + length)

        # Walk up to the start, then singles inside, on the edges and past the stop
        middle = base + 100 + (start - 100) // 2
        walk = [base + 200, middle, base + start - 1, base + start, base + start + length // 3,
                base + start + length - 1, base + start + length, base + start + length + 50]
        assert all(b - a < half for a, b in zip(walk, walk[1:])), "walk step not below 2^47"
        await send_walk(env, walk)
        counted = sum(map(sum, env.model.counts))
        assert counted == 3 * env.links, f"model counted {counted}"
        env.log.info("start %#x LSB ahead of the lanes: model counts %d", start - 100, counted)
        await env.finish_frame()
        env.log.info("dump checked")
        base = (base + start + length + 1000) & TIME_MASK


@cocotb.test()
async def test_jump_over_frame(dut):
    """The first item of each lane after the arm jumps from before the start to past the stop of a short frame, with
    a single or a marker, and the later singles past the stop are not counted. A second short frame is then entered
    from inside, so the counts after a jump still start."""
    env = Env(dut, seed=41)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    start, length = 6_000_000, 2_000
    await send_walk(env, [start - 50_000])
    await ClockCycles(dut.clk, 3)
    env.random_counters()
    await env.arm(start, start + length)
    await send_walk(env, [start + length + 10, start + length + 20, start + (1 << 46), start + (1 << 47) - 1],
                    [ITEM_SINGLE, ITEM_MARKER, ITEM_SINGLE, ITEM_SINGLE])
    counted = sum(map(sum, env.model.counts))
    assert counted == 0, f"model counted {counted}"
    await env.finish_frame()
    env.log.info("jump over the frame: nothing counted, dump checked")

    # Enter the next frame with a jump onto its last LSB
    start2 = start + (1 << 47) + 5_000
    env.random_counters()
    await env.arm(start2, start2 + length)
    await send_walk(env, [start2 + length - 1, start2 + length - 1, start2 + length, start2 + (1 << 47) - 2])
    counted = sum(map(sum, env.model.counts))
    assert counted == 2 * env.links, f"model counted {counted}"
    await env.finish_frame()
    env.log.info("jump onto the last LSB: %d counted, dump checked", counted)


@cocotb.test()
async def test_eras_either_side(dut):
    """Singles whose 48-bit time lies inside the frame, or on its edges, in the era of the start, the era before it
    and the era after it. Only those of the start's own era are counted, also for a frame that crosses a wrap of
    the 16-bit era count."""
    env = Env(dut, seed=43)
    await env.start_env()
    await env.wait_init(2 * env.crystals)
    era = 1 << 48
    length = 30_000
    starts = [5 * era + 40_000_000, 0xFFFF * era + era - 10_000]
    for start in starts:
        env.random_counters()
        await env.arm(start, start + length)

        # Walk every lane from the era before the start to the era after it
        walk = [start - era, start - era + length // 2, start - era + length - 1, start - (era >> 1), start - 1,
                start, start + length // 2, start + length - 1, start + length, start + (era >> 1), start + era,
                start + era + length - 1]
        await send_walk(env, walk)
        counted = sum(map(sum, env.model.counts))
        assert counted == 3 * env.links, f"model counted {counted}"
        env.log.info("start in era %#x: model counts %d of %d singles", start >> 48, counted, len(walk) * env.links)
        await env.finish_frame()
        env.log.info("dump checked")
