"""Histogram cache and master tests of bx_top at 4 links"""

import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import coinc, lmode, lor, regs, stimulus
from top_support import (Clusters, IDX, PlacedHistograms, ReadWatch, bench_up, frame_check, full_check, in_region,
                         point_and_line, settle)
from top_support import DIRECTED_ENERGY, Directed, HIST_MSHRS, give_plain_calibration


async def stray_read_beat(env, pick):
    """Present one histogram R beat whose ID has no read outstanding; return the ID.

    Every ready of the bench memory is held low meanwhile, so no read address can take the ID before the beat
    has gone.
    """
    slave = env.hist
    env.dut.mem_busy_percent.value = 100
    await env.wait_cycles(3)
    while True:
        await settle(env)
        if slave.read_current is None and not slave.r_on:
            break
    pending = {entry[1] for entry in slave.reads_pending}
    ident = pick(slave, pending)
    data = int.from_bytes(bytes((17 * i + 3) & 0xFF for i in range(32)), "little")
    entry = [env.cycle, ident, [data], 0, 0]
    slave.reads_pending.append(entry)
    slave.read_current = entry
    start = env.cycle
    while entry in slave.reads_pending:
        if env.cycle - start > 500:
            raise AssertionError(f"stray R beat with ID {ident} not taken within 500 cycles")
        await settle(env)
    await RisingEdge(env.dut.clk)
    env.dut.mem_busy_percent.value = slave.busy
    env.log.info("stray R beat with ID %d taken at cycle %d beside %d reads in flight", ident, env.cycle,
                 len(slave.reads_pending))
    return ident


def free_id(slave, pending):
    return next(i for i in range(32) if i not in pending)


def last_used_id(slave, pending):
    """The ID whose read data came most recently, and which has no read outstanding now."""
    used = [i for i in slave.last_ready if i not in pending]
    return max(used, key=lambda i: slave.last_ready[i]) if used else free_id(slave, pending)


# Bases above 4 GiB: the delayed histogram wraps at 2^40, the ring and the statistics dump cross 4 KiB
# boundaries, and every buffer starts 416 bytes short of one
HIGH_PROMPT = 0x9A_0010_0000
HIGH_DELAYED = (1 << 40) - 0x4000
HIGH_RING = 0x5C_3F00_0FC0
HIGH_PRODUCER = 0x5C_3F00_2014
HIGH_BUFFERS = 0x71_2345_0000
HIGH_STATS = 0x45_6789_0FE0
BUFFER_STRIDE = 0x2000
BUFFER_OFFSET = 0x1E60


class HighRing(sc.RingHost):
    """Descriptor ring above 4 GiB whose descriptors carry buffer addresses with bits 4:0 set."""

    ring_base = HIGH_RING
    producer_address = HIGH_PRODUCER

    def buffer_address(self, index):
        return HIGH_BUFFERS + (index % self.size) * BUFFER_STRIDE + BUFFER_OFFSET + 0x15

    def beats(self):
        """Lines the block may write as buffer data."""
        lines = set()
        for i in range(self.size):
            first = (self.buffer_address(i) & ~0x1F) >> 5
            lines.update(range(first, first + self.length // 32))
        return lines


class HighBench(PlacedHistograms, sc.Bench):
    """Bench with every memory base above 4 GiB and the low address bits of each base register set."""

    hist_bases = {sc.HIST_BASE_PROMPT: HIGH_PROMPT, sc.HIST_BASE_DELAYED: HIGH_DELAYED}

    def __init__(self, env, cfg=None):
        super().__init__(env, cfg)
        self.settings.hist_base_prompt = HIGH_PROMPT
        self.settings.hist_base_delayed = HIGH_DELAYED
        self.ring = HighRing(env, self.cfg.ring_size, self.cfg.buffer_length)

    async def program(self):
        await super().program()
        for low, high, value, ignored in ((regs.HIST_BASE_P_LO, regs.HIST_BASE_P_HI, HIGH_PROMPT, 0x1F),
                                          (regs.HIST_BASE_D_LO, regs.HIST_BASE_D_HI, HIGH_DELAYED, 0x1F),
                                          (regs.RING_BASE_LO, regs.RING_BASE_HI, HIGH_RING, 0x1F),
                                          (regs.PRODUCER_ADDR_LO, regs.PRODUCER_ADDR_HI, HIGH_PRODUCER, 0x3),
                                          (regs.STATS_BASE_LO, regs.STATS_BASE_HI, HIGH_STATS, 0x1F)):
            await self.env.write(low, (value | ignored) & 0xFFFFFFFF)
            await self.env.write(high, value >> 32)

    def stats_dump(self):
        return sc.stats.Dump(self.env.memory.read, HIGH_STATS, self.scanner.links, self.scanner.crystals_per_link)


def writes_open(slave):
    """Writes the memory has taken part of, or whose response it has not given yet."""
    return len(slave.aw_queue) + len(slave.w_beats) + len(slave.b_pending) + (slave.b_current is not None)


class ReadyHold:
    """Every memory ready held low from the next handshake edge on while any caller holds them."""

    def __init__(self, env):
        self.env = env
        self.count = 0

    async def hold(self):
        await cocotb.triggers.RisingEdge(self.env.dut.clk)
        self.count += 1
        self.env.dut.mem_stall.value = 1

    async def release(self):
        await cocotb.triggers.RisingEdge(self.env.dut.clk)
        self.count -= 1
        self.env.dut.mem_stall.value = int(self.count > 0)


async def take_stray(env, slave, limit=400):
    """Wait for the queued stray response to be taken; return the cycle of its handshake."""
    given = slave.strays_given
    start = env.cycle
    while slave.strays_given == given:
        if env.cycle - start > limit:
            raise AssertionError(f"{slave.prefix}: stray write response not taken within {limit} cycles")
        await settle(env)
    return next(cycle for cycle, stray in reversed(slave.response_log) if stray)


async def stray_when_idle(env, readies, slave, writes_before):
    """Give one write response to a master that has issued no write since writes_before; return its cycle."""
    await readies.hold()
    await settle(env)
    await settle(env)
    if slave.writes != writes_before or writes_open(slave):
        raise AssertionError(f"{slave.prefix}: {slave.writes - writes_before} writes issued and {writes_open(slave)} "
                             "open before the idle stray response")
    slave.stray_response()
    cycle = await take_stray(env, slave)
    await readies.release()
    env.log.info("%s: stray write response at cycle %d with no write issued", slave.prefix, cycle)
    return cycle


async def stray_after_response(env, readies, slave, awvalid, limit=20000):
    """Repeat the response of the last write the memory has taken, in the next cycle, while a further write waits
    at the port; return the cycles of the true response and of the repeat.

    The readies and responses are held until every write taken has its address and data in, one response is still
    due and the master presents a further write address. Otherwise both are let go for a few cycles and held again.
    """
    start = env.cycle
    while True:
        if env.cycle - start > limit:
            raise AssertionError(f"{slave.prefix}: no write queued behind a due response within {limit} cycles")
        await readies.hold()
        slave.hold_responses = True
        ready = False
        for _ in range(64):
            await settle(env)
            if slave.aw_queue or slave.w_beats:
                break
            due = len(slave.b_pending) + (slave.b_current is not None)
            if due and int(awvalid.value):
                ready = True
                break
        if ready:
            break
        slave.hold_responses = False
        await readies.release()
        await env.wait_cycles(3)

    # Let the due responses go with the repeat behind them
    # The readies stay low and every write taken is whole, so no write is outstanding by either master's rule from
    # the cycle after the last due response until the readies are let go.
    slave.stray_response()
    slave.hold_responses = False
    cycle = await take_stray(env, slave)
    held_awvalid = int(awvalid.value)
    await readies.release()
    position = next(i for i in range(len(slave.response_log) - 1, -1, -1) if slave.response_log[i][1])
    previous = slave.response_log[position - 1] if position else (None, True)
    env.log.info("%s: true write response at cycle %s and its repeat at cycle %d, %d due when held, write address "
                 "still waiting %d", slave.prefix, previous[0], cycle, due, held_awvalid)
    return previous, cycle, held_awvalid


@cocotb.test()
async def test_back_to_back_bin(dut):
    """Consecutive increments to one counter, and increments into a counter near saturation."""
    env = Env(dut, seed=16)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(16)
        cpl = bench.scanner.crystals_per_link
        w = bench.cfg.window
        # crystal pairs across the ring: (link 0 local 5, link 2 local 37) and (link 1 local 9, link 3 local 25)
        pairs = [((0, 5), (2, 37), 40), ((1, 9), (3, 25), 12)]

        def binned(pair):
            (la, ka), (lb, kb), _ = pair
            a = stimulus.Event(0, la * cpl + ka, 420)
            b = stimulus.Event(0, lb * cpl + kb, 420)
            p = coinc.Pair(0, 0, sc.stream.Single(0, la, a.crystal, 420, 0), sc.stream.Single(10, lb, b.crystal, 420, 0))
            return lor.bin_pair(bench.settings.geometry, p, [0, 0])

        near = lor.address(sc.HIST_BASE_PROMPT, binned(pairs[1]).index)
        env.memory.write(near, (65530).to_bytes(2, "little"))
        bench.hist_initial = {0: {near: 65530}, 1: {}}

        def make(start, stop, first_time):
            events = []
            t = start + 10000
            for (la, ka), (lb, kb), count in pairs:
                for _ in range(count):
                    events.append(stimulus.Event(bench.raw_for(la, ka, t), la * cpl + ka, 420))
                    events.append(stimulus.Event(bench.raw_for(lb, kb, t + 10), lb * cpl + kb, 420))
                    t += w + 11
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=1500)
        check, prediction, stage, _ = await full_check(bench, frame)
        check.eq("SATURATED_PROMPT", stage[IDX["SATURATED_PROMPT"]], 7)
        check.eq("counter near saturation", int.from_bytes(env.memory.read(near, 2), "little"), 65535)
        check.finish()

    await watchdog(body(), 35000, "test_back_to_back_bin")


@cocotb.test()
async def test_two_frames_same_histogram_base(dut):
    """Two frames on one histogram base; the host edits the histogram between them."""
    env = Env(dut, seed=20)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(20)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=4000)
        check, prediction, _, _ = await full_check(bench, frame)
        # edit the histogram: clear every other counter line and set a few counters
        initial = dict(prediction.hist_prompt.counts)
        for i, address in enumerate(sorted(initial)):
            if i % 2:
                env.memory.write(address, (0).to_bytes(2, "little"))
                del initial[address]
            elif i % 5 == 0:
                env.memory.write(address, (1000 + i).to_bytes(2, "little"))
                initial[address] = 1000 + i
        # the delayed histogram of the first frame stays in memory
        bench.hist_initial = {0: initial, 1: dict(prediction.hist_delayed.counts)}
        env.log.info("host edited %d counters between the frames", len(prediction.hist_prompt.counts))
        frame2 = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=4000)
        check2, prediction2, _, _ = await full_check(bench, frame2)
        check.errors += check2.errors
        check.finish()

    await watchdog(body(), 60000, "test_two_frames_same_histogram_base")


@cocotb.test()
async def test_memory_stall_no_deadlock(dut):
    """Long stalls of both memories while pairs are held; the frame completes and stays exact."""
    env = Env(dut, seed=21)

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=500000))
        await bench.bring_up()
        env.set_busy(30)
        rng = np.random.default_rng(21)
        stalls = {"n": 0}

        async def staller():
            while stalls["n"] < 4:
                await env.wait_cycles(1500)
                env.stall_memory(True)
                await env.wait_cycles(1000)
                env.stall_memory(False)
                stalls["n"] += 1
                env.log.info("memory stall %d ended at cycle %d", stalls["n"], env.cycle)

        cocotb.start_soon(staller())
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=12e6), rng, lead_cycles=900,
                                      frame_cycles=7000)
        check, _, _, _ = await full_check(bench, frame)
        check.true("memory was never stalled during the frame", stalls["n"] >= 2)
        check.finish()

    await watchdog(body(), 50000, "test_memory_stall_no_deadlock")


@cocotb.test()
async def test_axi_error_responses(dut):
    """Error responses on both masters are counted, raise their interrupts, and their data are used."""
    env = Env(dut, seed=30)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(10)
        rng = np.random.default_rng(30)
        picks = random.Random(30)
        env.hist.error_filter = lambda kind, addr: picks.random() < 0.08
        env.lmode.error_filter = lambda kind, addr: kind == "B" and picks.random() < 0.05
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=4000)
        env.hist.error_filter = env.lmode.error_filter = None
        check, prediction, stage, _ = await full_check(bench, frame)
        check.true("no histogram error response was given", prediction.stage[IDX["HIST_ERRORS"]] > 0)
        check.true("no list-mode error response was given", prediction.stage[IDX["LMODE_ERRORS"]] > 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"HIST_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_HIST_ERROR)
        check.true(f"LMODE_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_ERROR)
        env.log.info("%d histogram and %d list-mode error responses given", prediction.stage[IDX["HIST_ERRORS"]],
                     prediction.stage[IDX["LMODE_ERRORS"]])
        check.finish()

    await watchdog(body(), 40000, "test_axi_error_responses")


@cocotb.test()
async def test_stray_histogram_read_data(dut):
    """Three histogram R beats with no read outstanding for their IDs, in the middle of a frame's misses: each is
    dropped and counted in HIST_ERRORS, HIST_ERROR is raised, and the histograms equal the model."""
    env = Env(dut, seed=60)

    async def body():
        bench, _, rng = await bench_up(env, 60)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        strays = []

        async def inject():
            await env.wait_until(lambda: len(env.hist.reads_pending) >= 4, 6000, "histogram reads in flight", step=4)
            status = await env.read(regs.INT_STATUS)
            assert not status & regs.IRQ_HIST_ERROR, f"HIST_ERROR raised before any stray beat (0x{status:x})"
            for pick in (free_id, last_used_id, free_id):
                await env.wait_until(lambda: len(env.hist.reads_pending) >= 2, 3000, "histogram reads in flight",
                                     step=4)
                strays.append(await stray_read_beat(env, pick))
                await env.wait_cycles(300)

        task = cocotb.start_soon(inject())
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=12e6), rng, lead_cycles=900,
                                      frame_cycles=4000)
        await task
        check, prediction, stage, _ = await frame_check(bench, frame, skip_stage=("HIST_ERRORS",))
        check.eq("stray beats given", len(strays), 3)
        check.eq("HIST_ERRORS with no error response and three stray beats", stage[IDX["HIST_ERRORS"]],
                 prediction.stage[IDX["HIST_ERRORS"]] + len(strays))
        status = await env.read(regs.INT_STATUS)
        check.true(f"HIST_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_HIST_ERROR)
        env.log.info("stray IDs %s, HIST_ERRORS %d, %d histogram reads", strays, stage[IDX["HIST_ERRORS"]],
                     env.hist.reads)
        check.finish()

    await watchdog(body(), 40000, "test_stray_histogram_read_data")


@cocotb.test()
async def test_addresses_above_4gib(dut):
    """Every memory base above 4 GiB with its ignored low bits set, the delayed histogram wrapping at 2^40, and
    the ring, the buffers and the statistics dump crossing 4 KiB boundaries: both histograms, list mode and the
    dump equal the model, bursts split at each boundary, and status and producer writes strobe only their word."""
    env = Env(dut, seed=73)

    async def body():
        bench = HighBench(env, sc.Config(ring_size=8, buffer_length=512))
        watch = ReadWatch(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(73)
        for address, value in ((regs.HIST_BASE_P_HI, HIGH_PROMPT >> 32),
                               (regs.HIST_BASE_D_LO, HIGH_DELAYED & 0xFFFFFFFF),
                               (regs.PRODUCER_ADDR_LO, HIGH_PRODUCER & 0xFFFFFFFF),
                               (regs.STATS_BASE_HI, HIGH_STATS >> 32)):
            check.eq(f"register 0x{address:x}", await env.read(address), value)

        hist_start, lmode_start = len(env.hist.write_log), len(env.lmode.write_log)
        frame = await bench.run_frame(lambda start, stop, first: bench.phantom(rng, max(first, start - 200_000),
                                                                               stop + 200_000, 12e6, 2e6)[0],
                                      rng, lead_cycles=900, frame_cycles=6000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        watch.stop()
        check.eq("stage counters 26 to 31", stage[26:32], [0] * 6)
        wrapped = [a for a in prediction.hist_delayed.counts if a < HIGH_DELAYED]
        check.true("no model delayed counter past the 2^40 wrap", len(wrapped) > 0)
        check.true(f"only {len(prediction.hist_prompt.counts)} prompt counters",
                   len(prediction.hist_prompt.counts) > 20)

        # Check every histogram access lands in its class's region, with an MSHR index as the read ID
        check.true("no histogram read seen", len(watch.hist) > 0)
        check.true("no descriptor read seen", len(watch.lmode) > 0)
        for cycle, ident, address in watch.hist:
            check.true(f"histogram read ID {ident} at cycle {cycle}", ident < 32)
            check.true(f"histogram read of 0x{address:x} at cycle {cycle} outside both histograms",
                       in_region(address, HIGH_PROMPT, sc.HIST_SPAN) or in_region(address, HIGH_DELAYED, sc.HIST_SPAN))
        for cycle, address, line, _ in env.hist.write_log[hist_start:]:
            check.true(f"histogram write of 0x{line << 5:x} outside both histograms",
                       in_region(line << 5, HIGH_PROMPT, sc.HIST_SPAN) or in_region(line << 5, HIGH_DELAYED,
                                                                                   sc.HIST_SPAN))

        # Check every list-mode beat by region and strobes
        buffer_lines = bench.ring.beats()
        ring_lines = set(range(HIGH_RING >> 5, (HIGH_RING + 16 * bench.ring.size + 31) >> 5))
        beats = sc.stats.dump_beats(4, bench.scanner.crystals_per_link)
        stats_lines = set(range(HIGH_STATS >> 5, (HIGH_STATS >> 5) + beats))
        starts = {"buffer": set(), "stats": set()}
        for cycle, address, line, strobe in env.lmode.write_log[lmode_start:]:
            if line in buffer_lines or line in stats_lines:
                kind = "buffer" if line in buffer_lines else "stats"
                check.eq(f"{kind} beat 0x{line << 5:x} strobes", strobe, tb_env.FULL_STRB)
                if address & 0xFFF == 0:
                    starts[kind].add(address)
            elif line in ring_lines:
                check.true(f"status beat 0x{line << 5:x} strobes 0x{strobe:x}", strobe in (0xF << 12, 0xF << 28))
            elif line == HIGH_PRODUCER >> 5:
                check.eq("producer beat strobes", strobe, 0xF << (HIGH_PRODUCER & 31))
            else:
                check.true(f"list-mode write of 0x{line << 5:x} at cycle {cycle} outside every region", False)
        for cycle, address in watch.lmode:
            check.true(f"descriptor read of 0x{address:x} at cycle {cycle} outside the ring",
                       address >> 5 in ring_lines)
        for kind, found in starts.items():
            check.true(f"no {kind} burst starts at a 4 KiB boundary", len(found) > 0)

        # Check the frame's dump runs in address order at one beat a cycle, with the memory always ready
        dump = [(cycle, line) for cycle, _, line, _ in env.lmode.write_log[lmode_start:] if line in stats_lines]
        check.eq("dump beats in address order", [line for _, line in dump], sorted(stats_lines))
        span = dump[-1][0] - dump[0][0] + 1 if dump else 0
        check.eq(f"cycles from the first to the last of {beats} dump beats", span, beats)
        env.log.info("%d histogram reads, %d descriptor reads, bursts from 4 KiB boundaries: %d buffer, %d dump; "
                     "%d delayed counters past the wrap; dump of %d beats in %d cycles", len(watch.hist),
                     len(watch.lmode), len(starts["buffer"]), len(starts["stats"]), len(wrapped), beats, span)
        check.finish()

    await watchdog(body(), 60000, "test_addresses_above_4gib")


@cocotb.test()
async def test_saturation_while_merging(dut):
    """Counters one to six counts short of 65,535 and counters already at it, each hit several times while its line
    waits 400 cycles for its read, so increments merge into MSHRs and saturate in the refill, and hit again once
    the line is cached, for both classes."""
    env = Env(dut, seed=404)

    async def body():
        bench, check, rng = await bench_up(env, 404, sc.Config(tof_bins=7, tof_width=40))
        s = bench.settings
        columns = bench.scanner.columns
        cpl = bench.scanner.crystals_per_link
        await env.write(regs.DELAY, 125000)
        s.delay = 125000
        env.hist.latency = 400
        env.set_busy(30)
        tofs = (-120, -80, -40, 0, 40, 80, 120)
        waves = 2

        # Pick two prompt lines of rays and one delayed ray
        rays = (((0, 5, 1), (2, 5, 1), lambda j: 65535 - j, 5), ((1, 9, 1), (3, 9, 1), lambda j: 65535, 3))
        delayed_hits = {0: (65534, 4), 40: (65534, 4), 80: (65000, 2)}

        def address(pair_class, low, high, tof):
            (la, ca, ra), (lb, cb, rb) = low, high
            first = sc.stream.Single(0, la, la * cpl + ra * columns + ca, 420, 0)
            second = sc.stream.Single(tof, lb, lb * cpl + rb * columns + cb, 420, 0)
            binned = lor.bin_pair(s.geometry, coinc.Pair(pair_class, 0, first, second), [0, 0])
            base = sc.HIST_BASE_DELAYED if pair_class else sc.HIST_BASE_PROMPT
            return lor.address(base, binned.index)

        # Preload the counters and work out each one's end value
        bench.zero_histograms()
        final = {}
        saturated = [0, 0]
        for low, high, preload, hits in rays:
            for j, tof in enumerate(tofs):
                where = address(0, low, high, tof)
                env.memory.write(where, preload(j).to_bytes(2, "little"))
                bench.hist_initial[0][where] = preload(j)
                final[where] = min(preload(j) + waves * hits, 65535)
                saturated[0] += max(preload(j) + waves * hits - 65535, 0)
        for tof, (preload, hits) in delayed_hits.items():
            where = address(1, rays[0][0], rays[0][1], tof)
            env.memory.write(where, preload.to_bytes(2, "little"))
            bench.hist_initial[1][where] = preload
            final[where] = min(preload + hits, 65535)
            saturated[1] += max(preload + hits - 65535, 0)
        lines = {where >> 5 for where in final}
        env.log.info("%d counters on %d lines preloaded, %s increments past 65,535 expected", len(final), len(lines),
                     saturated)

        def make(start, stop, first_time):
            clusters = Clusters(bench)
            t = start + 20000

            # Hit the prompt counters round robin, 700 LSB apart, the second wave after the refills
            for _ in range(waves):
                for low, high, _, hits in rays:
                    for _ in range(hits):
                        for tof in tofs:
                            opener, partner = (low, high) if tof >= 0 else (high, low)
                            clusters.add(opener[0], opener[2] * columns + opener[1], t, 430)
                            clusters.add(partner[0], partner[2] * columns + partner[1], t + abs(tof), 430)
                            t += 700
                t += 250000

            # Hit the delayed counters from copies of the low crystal
            t += 40000
            low, high = rays[0][0], rays[0][1]
            for tof, (_, hits) in delayed_hits.items():
                for _ in range(hits):
                    clusters.add(low[0], low[2] * columns + low[1], t, 430)
                    clusters.add(high[0], high[2] * columns + high[1], t + s.delay + tof, 430)
                    t += 700
            return clusters.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2400)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.eq("SATURATED_PROMPT", stage[IDX["SATURATED_PROMPT"]], saturated[0])
        check.eq("SATURATED_DELAYED", stage[IDX["SATURATED_DELAYED"]], saturated[1])
        for where, value in sorted(final.items()):
            check.eq(f"counter at 0x{where:x}", int.from_bytes(env.memory.read(where, 2), "little"), value)
        check.true(f"peak histogram reads in flight {env.hist.max_reads_in_flight}, so no two lines waited at once",
                   env.hist.max_reads_in_flight >= 2)
        env.log.info("peak histogram reads in flight %d", env.hist.max_reads_in_flight)
        check.finish()

    await watchdog(body(), 40000, "test_saturation_while_merging")


@cocotb.test()
async def test_stray_write_responses(dut):
    """Write responses that answer no write, two on each master, are dropped and counted in HIST_ERRORS and
    LMODE_ERRORS and raise HIST_ERROR and LMODE_ERROR, while the frame around them completes exactly as the model
    predicts.

    The first stray response of each master comes after the frame arm and before the frame opens, when neither
    master has issued a write since the last frame done. The repeat comes in the cycle after the response of the
    last write the memory has taken. Every memory ready has then been held low since before that write's response
    was given, and the write has its address and data in, so in the repeat's cycle the histogram master has no write
    between its last handshake and its response and the list-mode master has no write between its address handshake
    and its response. A further write address waits at the port throughout, so writes are queued behind it."""
    env = Env(dut, seed=84)
    ring_size, length = 8, 256
    per_buffer = length // lmode.RECORD_BYTES

    async def body():
        bench, check, rng = await bench_up(env, 84, sc.Config(ring_size=ring_size, buffer_length=length))
        masters = ((env.hist, dut.m_axi_hist_awvalid, "HIST_ERRORS", regs.IRQ_HIST_ERROR),
                   (env.lmode, dut.m_axi_lmode_awvalid, "LMODE_ERRORS", regs.IRQ_LMODE_ERROR))

        # Note where the frame starts in the ring
        await bench.ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        taken = len(bench.ring.buffers)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        status = await env.read(regs.INT_STATUS)
        check.eq("HIST_ERROR and LMODE_ERROR before any stray response",
                 status & (regs.IRQ_HIST_ERROR | regs.IRQ_LMODE_ERROR), 0)
        writes_before = [slave.writes for slave, *_ in masters]
        strays_before = [slave.strays_given for slave, *_ in masters]
        placements = []
        readies = ReadyHold(env)

        async def repeat(slave, awvalid, writes):
            await env.wait_until(lambda: slave.writes > writes + 1, 30000, f"{slave.prefix} writes of the frame",
                                 step=1)
            placements.append((slave, *await stray_after_response(env, readies, slave, awvalid)))

        async def inject():
            # Answer no write on both masters between the arm and the frame open
            await env.wait_until(lambda: bench.marks is not None, 20000, "frame arm", step=1)
            for (slave, _, _, _), writes in zip(masters, writes_before):
                await stray_when_idle(env, readies, slave, writes)
            check.eq("STATUS.OPEN at the idle stray responses", await env.read(regs.STATUS) & regs.ST_OPEN, 0)
            for _, _, counter, _ in masters:
                check.eq(f"{counter} after the idle stray response", await env.read(regs.stage_counter(IDX[counter])),
                         1)
            status = await env.read(regs.INT_STATUS)
            check.eq("HIST_ERROR and LMODE_ERROR after the idle stray responses",
                     status & (regs.IRQ_HIST_ERROR | regs.IRQ_LMODE_ERROR), regs.IRQ_HIST_ERROR | regs.IRQ_LMODE_ERROR)

            # Repeat a response on each master once it has written twice in the frame
            tasks = [cocotb.start_soon(repeat(slave, awvalid, writes))
                     for (slave, awvalid, _, _), writes in zip(masters, writes_before)]
            for task in tasks:
                await task

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 12e6, 2e6)[0]

        bench.marks = None
        task = cocotb.start_soon(inject())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000)
        await task

        # Check the frame against the model, the stray counts aside
        errors = ("HIST_ERRORS", "LMODE_ERRORS")
        sub, prediction, stage, links = await full_check(bench, frame, skip_stage=errors)
        check.errors += sub.errors
        strays = [slave.strays_given - before for (slave, *_), before in zip(masters, strays_before)]
        check.eq("stray write responses taken by the histogram and list-mode masters", strays, [2, 2])
        for (slave, _, counter, _), count in zip(masters, strays):
            check.eq(f"{counter}: error responses of the model plus stray responses", stage[IDX[counter]],
                     prediction.stage[IDX[counter]] + count)
            check.eq(f"error responses given by {slave.prefix}", prediction.stage[IDX[counter]], 0)
        status = await env.read(regs.INT_STATUS)
        for _, _, counter, source in masters:
            check.true(f"{counter[:-1]} not raised (INT_STATUS 0x{status:x})", status & source)

        # Check the repeats came right behind a true response with a write waiting
        for slave, (previous_cycle, previous_stray), cycle, waiting in placements:
            check.true(f"{slave.prefix}: repeat at cycle {cycle} not behind a true response",
                       previous_cycle is not None and not previous_stray)
            check.eq(f"{slave.prefix}: write address waiting at the repeat", waiting, 1)

        # Check the buffers of the frame against the ring model
        ring = lmode.DescriptorRing(ring_size, first)
        ring.fill(prediction.records, per_buffer, frame_end=True)
        check.eq("buffer indices and status words of the frame",
                 [(b.index, b.status) for b in bench.ring.buffers[taken:]],
                 [(index, status) for index, status, _ in ring.completed])
        check.eq("RING_PRODUCER after frame done", await env.read(regs.RING_PRODUCER), ring.producer)
        check.eq("producer index in memory after frame done", bench.ring.produced(), ring.producer)
        env.log.info("HIST_ERRORS %d, LMODE_ERRORS %d, %d records in %d buffers, %d histogram writes",
                     stage[IDX["HIST_ERRORS"]], stage[IDX["LMODE_ERRORS"]], len(prediction.records),
                     len(ring.completed), env.hist.writes - writes_before[0])
        check.finish()

    await watchdog(body(), 45000, "test_stray_write_responses")


class HistPort:
    """Handshakes of the histogram master, logged from the bench memory's own view of each cycle."""

    def __init__(self, env):
        self.env = env
        slave = env.hist
        self.slave = slave
        self.reads = []       # (cycle, id, line)
        self.data = []        # (cycle, id)
        self.addresses = []   # (cycle, line)
        self.responses = []   # (cycle, line or None)
        self.open_reads = {}  # id -> line of each read between its AR and R handshakes
        # beats the bench injected, which answer no read
        self.injected = []
        self.problems = []
        self.peak = 0
        original = slave.step

        def step(cycle, fire):
            if fire & 4:
                ident, line = int(slave.ar[0].value), int(slave.ar[1].value) >> 5
                if ident in self.open_reads:
                    self.problems.append(f"cycle {cycle}: read ID {ident} issued while its read of line "
                                         f"0x{self.open_reads[ident] << 5:x} is outstanding")
                if line in self.open_reads.values():
                    self.problems.append(f"cycle {cycle}: second read of line 0x{line << 5:x} while one is "
                                         "outstanding")
                if ident >= HIST_MSHRS:
                    self.problems.append(f"cycle {cycle}: read ID {ident} at or above {HIST_MSHRS}")
                self.open_reads[ident] = line
                self.peak = max(self.peak, len(self.open_reads))
                self.reads.append((cycle, ident, line))
            if fire & 1:
                self.addresses.append((cycle, int(slave.aw[1].value) >> 5))
            if fire & 8 and slave.b_on:
                self.responses.append((cycle, slave.b_current[2]))
            if fire & 16 and slave.r_on:
                ident = slave.read_current[1]
                self.data.append((cycle, ident))
                if not any(slave.read_current is entry for entry in self.injected):
                    self.open_reads.pop(ident, None)
            original(cycle, fire)

        slave.step = step


# Directed lines of rays on the default geometry
def ray_pairs(bench, count):
    """Crystal pairs of link 0 and link 2 that fall on count distinct sinogram lines."""
    columns = bench.scanner.columns
    rings = bench.scanner.rings
    out = []
    for ring in range(rings):
        for column in range(columns):
            for offset in range(columns):
                out.append(((0, ring * columns + column), (2, ring * columns + offset)))
    seen, picked = set(), []
    geometry = bench.settings.geometry
    cpl = bench.scanner.crystals_per_link
    for (la, ka), (lb, kb) in out:
        first = sc.stream.Single(0, la, la * cpl + ka, DIRECTED_ENERGY, 0)
        second = sc.stream.Single(0, lb, lb * cpl + kb, DIRECTED_ENERGY, 0)
        item = lor.bin_pair(geometry, coinc.Pair(coinc.PROMPT, 0, first, second), [0, 0])
        if item is None:
            continue
        line = lor.address(sc.HIST_BASE_PROMPT, item.index) >> 5
        if line in seen:
            continue
        seen.add(line)
        picked.append(((la, ka), (lb, kb), line))
        if len(picked) == count:
            return picked
    raise AssertionError(f"only {len(picked)} distinct lines of rays, {count} wanted")


def prompt_address(bench, low, high, tof=0):
    cpl = bench.scanner.crystals_per_link
    first = sc.stream.Single(0, low[0], low[0] * cpl + low[1], DIRECTED_ENERGY, 0)
    second = sc.stream.Single(tof, high[0], high[0] * cpl + high[1], DIRECTED_ENERGY, 0)
    item = lor.bin_pair(bench.settings.geometry, coinc.Pair(coinc.PROMPT, 0, first, second), [0, 0])
    return lor.address(sc.HIST_BASE_PROMPT, item.index)


async def plain_bench(env, seed, cfg=None):
    bench = sc.Bench(env, cfg or sc.Config(watchdog_limit=500000))
    give_plain_calibration(bench, bench.scanner.locals())
    await bench.bring_up()
    return bench, sc.Checker(env.log), np.random.default_rng(seed)


@cocotb.test()
async def test_mshr_limit_and_merges(dut):
    """MSHRs (Histogram cache protocol, Pipeline and Stalls): 48 pairs on 48 distinct lines arrive within about
    150 cycles while every read takes 500 cycles. The first 32 reads of the frame carry IDs 0 to 31 (the lowest
    free MSHR each), the reads in flight peak at exactly 32, no ID or line is read twice while outstanding, and
    the input waits instead of losing increments. Two more waves hit the same counters while their lines are
    still being read, so increments merge into MSHRs, and a run of 24 pairs on one counter queues behind the
    full MSHRs and then enters back to back. Every counter equals the pairs sent to it and the model."""
    env = Env(dut, seed=502)

    async def body():
        bench, check, rng = await plain_bench(env, 502)
        window = bench.settings.window

        # Put every delayed copy past the last single, so only prompt lines are read
        await env.write(regs.DELAY, 125000)
        bench.settings.delay = 125000
        port = HistPort(env)
        env.hist.latency = 500
        env.hist.reorder = True
        rays = ray_pairs(bench, 48)
        hot = rays[0]
        expected = {}

        def make(start, stop, first_time):
            placed = Directed(bench)
            t = start + 20000
            for wave in range(3):
                for low, high, _ in rays:
                    placed.add(low[0], low[1], t)
                    placed.add(high[0], high[1], t + 40)
                    where = prompt_address(bench, low, high, 40)
                    expected[where] = expected.get(where, 0) + 1
                    t += window + 101
                if wave == 0:
                    for _ in range(24):
                        placed.add(hot[0][0], hot[0][1], t)
                        placed.add(hot[1][0], hot[1][1], t + 40)
                        where = prompt_address(bench, hot[0], hot[1], 40)
                        expected[where] += 1
                        t += window + 101
            return placed.events

        reads_before = len(port.reads)
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3000)
        sub, prediction, stage, _ = await frame_check(bench, frame)
        check.errors += sub.errors

        # Check the reads against the MSHR rules
        for problem in port.problems[:10]:
            check.true(problem, False)
        first = [ident for _, ident, _ in port.reads[reads_before:reads_before + HIST_MSHRS]]
        check.eq("IDs of the first 32 reads of the frame", sorted(first), list(range(HIST_MSHRS)))
        check.eq("peak histogram reads in flight", port.peak, HIST_MSHRS)
        lines = {line for _, _, line in port.reads[reads_before:]}
        check.eq("lines read in the frame", len(lines), len(rays))

        # Check every counter against the pairs sent to it
        for where, count in sorted(expected.items()):
            check.eq(f"counter 0x{where:x}", int.from_bytes(env.memory.read(where, 2), "little"), count)
        check.eq("prompt increments", stage[IDX["RECORDS_PROMPT"]], sum(expected.values()))
        env.log.info("%d histogram reads in the frame, peak %d in flight, first IDs %s", len(port.reads) - reads_before,
                     port.peak, first[:8])
        check.finish()

    await watchdog(body(), 40000, "test_mshr_limit_and_merges")


async def read_beat_before_arready(env, port, limit=4000):
    """Hold every memory ready until the master presents a read address, answer its ID with one R beat while the
    address still waits, and return the ID and line. The pattern in the beat would spoil any counter it reached."""
    slave = env.hist
    dut = env.dut
    dut.mem_busy_percent.value = 100
    await env.wait_cycles(3)
    start = env.cycle
    while True:
        await settle(env)
        if int(dut.m_axi_hist_arvalid.value) and slave.read_current is None and not slave.r_on:
            break
        if env.cycle - start > limit:
            raise AssertionError(f"no histogram read address waited within {limit} cycles")
    ident = int(dut.m_axi_hist_arid.value)
    line = int(dut.m_axi_hist_araddr.value) >> 5
    data = int.from_bytes(bytes((29 * i + 7) & 0xFF for i in range(32)), "little")
    entry = [env.cycle, ident, [data], 0, 0]
    port.injected.append(entry)
    slave.reads_pending.append(entry)
    slave.read_current = entry

    # Keep the address waiting until the beat has gone
    while entry in slave.reads_pending:
        if env.cycle - start > limit:
            raise AssertionError(f"R beat with ID {ident} not taken within {limit} cycles")
        await settle(env)
        if not int(dut.m_axi_hist_arvalid.value) or int(dut.m_axi_hist_arid.value) != ident:
            raise AssertionError(f"read address with ID {ident} withdrawn while arready was low")
    await RisingEdge(dut.clk)
    dut.mem_busy_percent.value = slave.busy
    env.log.info("R beat with ID %d for line 0x%x taken at cycle %d before its address", ident, line << 5, env.cycle)
    return ident, line


@cocotb.test()
async def test_read_beat_before_arready(dut):
    """Stray read data (Histogram, and Saturation and errors of the histogram cache protocol): a read is
    outstanding only from its address handshake. Three times in a frame, an R beat with the ID of a read address
    that is still waiting for arready is dropped and counted in HIST_ERRORS, and the read it seems to answer is
    then issued and served as usual. HIST_ERROR is raised and both histograms equal the model."""
    env = Env(dut, seed=503)

    async def body():
        bench, check, rng = await plain_bench(env, 503)
        port = HistPort(env)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        injected = []

        async def inject():
            await env.wait_until(lambda: len(port.reads) >= 8, 20000, "histogram reads of the frame", step=4)
            for _ in range(3):
                injected.append((*await read_beat_before_arready(env, port), env.cycle))
                await env.wait_cycles(400)

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 12e6, 2e6)[0]

        task = cocotb.start_soon(inject())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=5000)
        await task
        sub, prediction, stage, _ = await frame_check(bench, frame, skip_stage=("HIST_ERRORS",))
        check.errors += sub.errors
        check.eq("R beats given before their read address", len(injected), 3)
        check.eq("HIST_ERRORS with no error response", stage[IDX["HIST_ERRORS"]],
                 prediction.stage[IDX["HIST_ERRORS"]] + len(injected))
        check.eq("error responses given", prediction.stage[IDX["HIST_ERRORS"]], 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"HIST_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_HIST_ERROR)

        # Check each waiting address was issued afterwards with its own ID and line
        for ident, line, cycle in injected:
            check.true(f"read of line 0x{line << 5:x} with ID {ident} not issued after the early beat",
                       any(c >= cycle - 2 and i == ident and l == line for c, i, l in port.reads))
        for problem in port.problems[:10]:
            check.true(problem, False)
        check.finish()

    await watchdog(body(), 50000, "test_read_beat_before_arready")


def touched_lines(prediction):
    return {a >> 5 for a in prediction.hist_prompt.counts} | {a >> 5 for a in prediction.hist_delayed.counts}


@cocotb.test()
async def test_error_responses_use_data(dut):
    """Error responses (Histogram, and Saturation and errors of the histogram cache protocol): the data of a read
    answered with SLVERR or DECERR is used. A first frame finds the lines its singles reach, the host then fills
    every counter of those lines with counts up to 65,535, and in a second frame with the same singles half of the
    histogram reads and writes are answered with SLVERR or DECERR. Each error response counts once in
    HIST_ERRORS, HIST_ERROR is raised, and both histograms equal the preloaded counts plus the frame's pairs,
    saturated, as the model gives them."""
    env = Env(dut, seed=504)

    async def body():
        bench, check, rng = await plain_bench(env, 504)
        preload = random.Random(504)

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 12e6, 2e6)[0]

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000)
        sub, prediction, _, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        first_events, first_start = bench.last_events, frame.start

        # Fill every counter of the lines the first frame reached
        initial = {0: {}, 1: {}}
        for line in touched_lines(prediction):
            counts = [preload.choice((65535, 65534, 65520)) if preload.random() < 0.1 else preload.randrange(1, 60000)
                      for _ in range(16)]
            env.memory.write_line(line, sum(c << (16 * i) for i, c in enumerate(counts)))
            pair_class = 0 if line << 5 < sc.HIST_BASE_DELAYED else 1
            for i, count in enumerate(counts):
                initial[pair_class][(line << 5) + 2 * i] = count
        bench.hist_initial = initial
        env.log.info("%d lines preloaded", len(touched_lines(prediction)))

        # Answer half of the reads and writes with an error
        codes = random.Random(5040)
        given = {("R", 2): 0, ("R", 3): 0, ("B", 2): 0, ("B", 3): 0}
        filled = {"reads": 0}

        def error(kind, address):
            code = codes.choice((0, 0, 2, 3))
            if code:
                given[(kind, code)] += 1
                if kind == "R" and env.memory.read_line(address >> 5):
                    filled["reads"] += 1
            return code

        # Send the first frame's singles again, so the second frame reads the lines just filled
        def again(start, stop, first_time):
            shift = start - first_start
            return [stimulus.Event(e.time + shift, e.crystal, e.energy) for e in first_events]

        env.hist._error = error
        frame = await bench.run_frame(again, rng, lead_cycles=900, frame_cycles=4000)
        env.hist._error = lambda kind, address: 0
        sub, prediction, stage, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        check.eq("HIST_ERRORS vs error responses given", stage[IDX["HIST_ERRORS"]], sum(given.values()))
        for (kind, code), count in given.items():
            check.true(f"no {kind} response with code {code} given", count > 0)
        check.true(f"only {filled['reads']} error reads returned counts", filled["reads"] >= 20)
        check.true("no prompt increment saturated", stage[IDX["SATURATED_PROMPT"]] > 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"HIST_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_HIST_ERROR)
        env.log.info("error responses given %s, %d error reads of filled lines", given, filled["reads"])
        check.finish()

    await watchdog(body(), 60000, "test_error_responses_use_data")


@cocotb.test()
async def test_done_waits_for_write_responses(dut):
    """Frame close (Histogram, and Frame close of the histogram cache protocol): the histogram reports done only
    once every write-back has its response. The memory holds every histogram write response from the moment the
    frame close leaves the frame gate for 6,000 cycles, longer than the statistics dump takes. FRAME_DONE stays
    low and no dump beat is written while they are held, the dump starts only after the last response of the
    write-back, the master issues nothing more until the next arm, and the frame equals the model."""
    env = Env(dut, seed=505)

    async def body():
        bench, check, rng = await plain_bench(env, 505)
        port = HistPort(env)
        hold_cycles = 6000
        marks = {}

        async def hold_at_close():
            await env.wait_until(lambda: bench.marks is not None, 20000, "frame arm", step=4)
            await env.wait_until(lambda: int(env.dut.irq.value) == 0, 200, "irq low after the arm", step=1)
            seen_open = False
            while True:
                status = await env.read(regs.STATUS)
                seen_open |= bool(status & regs.ST_OPEN)
                if seen_open and not status & regs.ST_OPEN:
                    break
            env.hist.hold_responses = True
            marks["hold"] = env.cycle
            marks["writes"] = len(port.addresses)
            marks["lmode"] = len(env.lmode.write_log)
            env.log.info("histogram write responses held from cycle %d", env.cycle)
            for _ in range(hold_cycles // 100):
                await env.wait_cycles(100)
                check.eq(f"irq at cycle {env.cycle} while write responses are held", int(env.dut.irq.value), 0)
            status = await env.read(regs.STATUS)
            check.true(f"STATUS.ARMED clear while write responses are held (0x{status:x})", status & regs.ST_ARMED)
            marks["held"] = len(env.hist.b_pending) + (env.hist.b_current is not None)
            marks["release"] = env.cycle
            env.hist.hold_responses = False

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 12e6, 2e6)[0]

        bench.marks = None
        task = cocotb.start_soon(hold_at_close())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, done_limit=60000)
        await task
        done_cycle = env.cycle

        # Check the dump came after the last write response
        beats = sc.stats.dump_beats(bench.scanner.links, bench.scanner.crystals_per_link)
        stats_lines = range(sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + beats)
        dump = [cycle for cycle, _, line, _ in env.lmode.write_log[marks["lmode"]:] if line in stats_lines]
        last_response = max(cycle for cycle, _ in port.responses)
        check.true("write-back of the frame close issued no write while responses were held",
                   len(port.addresses) > marks["writes"])
        check.true(f"no write response was held at the release ({marks['held']})", marks["held"] > 0)
        check.true("no dump beat written", len(dump) > 0)
        if dump:
            check.true(f"first dump beat at cycle {dump[0]}, not after the last histogram write response at cycle "
                       f"{last_response}", dump[0] > last_response)
        check.true(f"last histogram write response at cycle {last_response} before the release at cycle "
                   f"{marks['release']}", last_response >= marks["release"])

        # Check the master stays quiet between frames
        reads, writes = len(port.reads), len(port.addresses)
        await env.wait_cycles(1500)
        check.eq("histogram reads and writes after frame done", (len(port.reads), len(port.addresses)),
                 (reads, writes))
        sub, _, _, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        env.log.info("responses held from cycle %d to %d with %d due, last response at %d, dump from %s, done seen at "
                     "%d", marks["hold"], marks["release"], marks["held"], last_response, dump[:1], done_cycle)
        check.finish()

    await watchdog(body(), 60000, "test_done_waits_for_write_responses")


@cocotb.test()
async def test_read_waits_for_write_back(dut):
    """Read behind a write-back (Histogram, and Pipeline of the histogram cache protocol): a line is never read
    while a write of it waits for its response. 80 distinct lines, more than the 64 the cache holds, are hit in
    turn three times while every write response takes 150 cycles, so lines miss again soon after their eviction.
    No read of a line is issued between the handshake of its write and that write's response (the bench memory
    fails the test at once), reads of a line whose write-back was pending follow its response within a few
    cycles, and the frame equals the model."""
    env = Env(dut, seed=506)

    async def body():
        bench, check, rng = await plain_bench(env, 506)
        window = bench.settings.window
        port = HistPort(env)
        env.hist.latency = 40
        env.hist.write_latency = 150
        rays = ray_pairs(bench, 80)

        def make(start, stop, first_time):
            placed = Directed(bench)
            t = start + 20000
            for _ in range(3):
                for low, high, _ in rays:
                    placed.add(low[0], low[1], t)
                    placed.add(high[0], high[1], t + 40)
                    t += window + 101
            return placed.events

        reads_before, writes_before = len(port.reads), len(port.addresses)
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500, done_limit=60000)
        sub, prediction, _, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        for problem in port.problems[:10]:
            check.true(problem, False)

        # Pair each write response with its write, in order, and find the reads right behind them
        writes = port.addresses[writes_before:]
        responses = [(cycle, line) for cycle, line in port.responses if line is not None][-len(writes):]
        answered = {}
        for (_, line), (cycle, _) in zip(writes, responses):
            answered.setdefault(line, []).append(cycle)
        rereads = behind = 0
        seen = set()
        for cycle, _, line in port.reads[reads_before:]:
            if line in seen:
                rereads += 1
            seen.add(line)
            if any(1 <= cycle - response <= 4 for response in answered.get(line, ())):
                behind += 1
        check.true(f"only {rereads} lines read again in the frame", rereads >= 40)
        check.true("no read issued right behind the write response of its line", behind > 0)
        env.log.info("%d reads, %d of lines read before, %d right behind their line's write response, %d writes",
                     len(port.reads) - reads_before, rereads, behind, len(writes))
        check.finish()

    await watchdog(body(), 60000, "test_read_waits_for_write_back")


def half_taken(slave):
    """True when the memory holds a write address without its data, or data without an address."""
    if slave.aw_queue:
        return len(slave.w_beats) < slave.aw_queue[0][2] + 1
    return bool(slave.w_beats)


def answered(slave):
    """True when every write the memory has taken whole has had its response."""
    return not slave.b_pending and slave.b_current is None and not slave.b_on


async def split_write(env, limit=400):
    """Hold the memory readies and let them go one cycle at a time until exactly one of a write's address and data
    handshakes has happened and every earlier write has its response. The readies stay held on return."""
    dut, slave = env.dut, env.hist
    dut.mem_busy_percent.value = 50
    dut.mem_stall.value = 1
    for _ in range(limit):
        for _ in range(64):
            await settle(env)
            if answered(slave) and not slave.aw_queue and not slave.w_beats:
                break
        await RisingEdge(dut.clk)
        dut.mem_stall.value = 0
        await RisingEdge(dut.clk)
        dut.mem_stall.value = 1
        await settle(env)
        await settle(env)
        if half_taken(slave):
            for _ in range(64):
                if answered(slave):
                    return
                await settle(env)
    raise AssertionError(f"no write split between its address and data handshakes in {limit} tries")


@cocotb.test()
async def test_write_response_before_write_data(dut):
    """Stray write response (Histogram): a write is outstanding only from the cycle after the later of its address
    and data handshakes. During the write-back at frame close, the memory takes the address of a write-back but
    not its data, or the data but not the address, with every earlier write answered, and then sends a write
    response. It is dropped and counted in HIST_ERRORS at once, HIST_ERROR is raised, and once the write is taken
    whole and answered, the frame completes and equals the model with no further error."""
    env = Env(dut, seed=507)

    async def body():
        bench, check, rng = await plain_bench(env, 507)
        port = HistPort(env)
        slave = env.hist
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        outcome = {}

        async def inject():
            await env.wait_until(lambda: bench.marks is not None, 20000, "frame arm", step=4)
            seen_open = False
            while True:
                status = await env.read(regs.STATUS)
                seen_open |= bool(status & regs.ST_OPEN)
                if seen_open and not status & regs.ST_OPEN:
                    break
            writes = len(port.addresses)
            await env.wait_until(lambda: len(port.addresses) > writes + 2, 20000, "write-back at frame close", step=1)
            await split_write(env)
            outcome["split"] = (list(slave.aw_queue), len(slave.w_beats))
            outcome["before"] = await env.read(regs.stage_counter(IDX["HIST_ERRORS"]))
            given = slave.strays_given
            slave.stray_response()
            start = env.cycle
            while slave.strays_given == given:
                if env.cycle - start > 400:
                    raise AssertionError("write response not taken within 400 cycles")
                await settle(env)
            outcome["still_split"] = half_taken(slave)
            outcome["after"] = await env.read(regs.stage_counter(IDX["HIST_ERRORS"]))
            outcome["status"] = await env.read(regs.INT_STATUS)
            env.log.info("write response at cycle %d with the memory holding AW %s and %d W beats", env.cycle,
                         outcome["split"][0], outcome["split"][1])
            await RisingEdge(env.dut.clk)
            env.dut.mem_busy_percent.value = slave.busy
            env.dut.mem_stall.value = 0

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 12e6, 2e6)[0]

        bench.marks = None
        task = cocotb.start_soon(inject())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, done_limit=60000)
        await task
        sub, prediction, stage, _ = await frame_check(bench, frame, skip_stage=("HIST_ERRORS",))
        check.errors += sub.errors
        check.eq("HIST_ERRORS before the response", outcome["before"], 0)
        check.true("the write was taken whole before the response was", outcome["still_split"])
        check.eq("HIST_ERRORS right after the response", outcome["after"], 1)
        check.true(f"HIST_ERROR not raised by the response (INT_STATUS 0x{outcome['status']:x})",
                   outcome["status"] & regs.IRQ_HIST_ERROR)
        check.eq("HIST_ERRORS after frame done", stage[IDX["HIST_ERRORS"]], prediction.stage[IDX["HIST_ERRORS"]] + 1)
        check.eq("error responses given", prediction.stage[IDX["HIST_ERRORS"]], 0)
        check.true("a write still waits for its response after frame done", answered(slave) and not half_taken(slave))
        check.finish()

    await watchdog(body(), 60000, "test_write_response_before_write_data")
