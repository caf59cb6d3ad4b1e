"""Calibration and bank swap tests of bx_top at 4 links"""

import dataclasses
import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import scenario as sc
from env import Env, watchdog
from model import calib, lmode, regs, stats, stimulus
from model import link as lk
from model.calib import CalibEntry
from model.checks import calibrated_energy, stamped_for_swap
from model.pipeline import REORDER_DELAY
from model.timebase import TIME_MASK, TIME_MOD, distance, unwrap
from model.timebase import precedes
from top_support import (ALL_LINKS, COUNTER_MASK, EnableWatch, IDX, LINKS, PRIME, PRIME_ENTRY, PROBE, PROBE_ENTRY,
                         PacketEvents, PortWatch, SteppedTimeBase, TIME_CHECK_SAMPLE, bench_up, check_frame,
                         frame_records, full_check, held_time_base, jump_quiet, point_and_line, probe_single,
                         quiet_links, read_entry, settle, stepped_bench_up, stress_tables, wait_for_cycle)
from top_support import check_moves, link_idle, moves, own_single, resume_links, send
from top_support import DUMP_CYCLES, ScheduledTimeBase, every_link_inside, finish_frame
from top_support import issue_delays, timed_write


async def frame_past_half_range(env, bench, rng, check, swap_time):
    """Run a frame with the time base past half its range from the swap time; require every single to pass the
    late check."""
    elapsed = (env.timebase.now - swap_time) & sc.TIME_MASK
    env.log.info("time base 0x%x LSB past the swap time", elapsed)
    check.true(f"time base only 0x{elapsed:x} LSB past the swap time", elapsed >= 1 << 47)
    frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += sub.errors
    for link in range(4):
        check.eq(f"link {link} CALIB_LATE", links[link][lk.CALIB_LATE], 0)
    behind = sum(1 for single in prediction.inside if (single.raw_time - swap_time) & sc.TIME_MASK >= 1 << 47)
    check.true(f"only {behind} model singles inside the frame precede the swap time", behind > 50)
    check.eq("MERGED against the model's singles inside the frame", stage[IDX["MERGED"]], len(prediction.inside))
    env.log.info("%d singles merged, %d of them serially before the swap time", stage[IDX["MERGED"]], behind)


LATE_CHECK_SAMPLE = 4

LATE_CHECK_COUNTERS = (lk.TIME_ERRORS, lk.CALIB_LATE, lk.LATE_SINGLES)

BANK_SELECTION_SAMPLE = 7

# Cycles left between a heartbeat reaching the reorder buffer and the bank selection that must see the lane floor it
# moves. The specification gives no cycle for this step.
FLOOR_FOLLOW = 3


async def late_check_frame(env, bench, watch, number, places, hold, check):
    """Arm a swap frame the shortest lead ahead of the held time base and step the held time base to just before S,
    complete the swap on every lane with a single whose offset takes the lane floor past S, then step the time base
    to S + 2 * WATCHDOG_LIMIT, less one LSB and held when hold is set, with one single before S on each link whose
    late check samples the time base around the step. Return the outcomes by place."""
    limit = bench.cfg.watchdog_limit
    cpl = bench.scanner.crystals_per_link
    timebase = env.timebase
    await quiet_links(env)
    timebase.held = True
    env.log.info("time base held at 0x%012x from cycle %d", timebase.now, env.cycle)
    events = [PacketEvents(env, watch, link) for link in range(env.links)]
    start = timebase.now + regs.ARM_LEAD_MIN

    # Arm a swap at S the shortest lead ahead of the time base
    await bench.load_shadow([{PRIME: PRIME_ENTRY, PROBE: PROBE_ENTRY} for _ in range(env.links)])
    await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
    await bench.arm(start, start + 3 * limit, number, swap=True)
    check.true(f"frame {number}: SWAP_PENDING not set by the swap arm",
               await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)

    # Hold the time base one LSB before S from here on
    held_at = start - 1
    timebase.steps[env.cycle + 1] = (held_at, True)
    await env.wait_cycles(4)
    env.log.info("time base stepped to S - 1 and held from cycle %d", env.cycle - 3)

    # Complete the swap on every lane with calibrated times S + 200 l + 1
    banks = []
    for link in range(env.links):
        raw = start + 1 + 200 * link - PRIME_ENTRY.time_offset
        env.queue_packet(link, probe_single(env, cpl, link, PRIME, raw), env.cycle + 2)
        model = calib.CalibBanks(bench.cfg.horizon, limit)
        model.active = {PRIME: PRIME_ENTRY, PROBE: PROBE_ENTRY}
        model.shadow = dict(model.active)
        model.arm_swap(start)
        model.observe(PRIME_ENTRY.apply(raw, 420)[0], held_at)
        check.true(f"frame {number}: model lane {link} did not complete the swap", model.swap_time is None)
        banks.append(model)
    await env.wait_cycles(60)
    check.eq(f"frame {number}: SWAP_PENDING with every lane floor past S",
             await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
    check.true(f"frame {number}: SWAP_DONE not raised", await env.read(regs.INT_STATUS) & regs.IRQ_SWAP_DONE)
    before = [[await env.read(regs.link_counter(link, j)) for j in LATE_CHECK_COUNTERS] for link in range(env.links)]

    # Step the time base with one single before S whose late check samples the cycle place from the step
    step = await settle(env) + 60
    planned, trailers = [], []
    for link, place in enumerate(places):
        planned.append(step + place - LATE_CHECK_SAMPLE)
        trailers.append(await events[link].queue(probe_single(env, cpl, link, PROBE, start - 2), planned[-1] - 2))
    target = start + 2 * limit - (1 if hold else 0)
    timebase.steps[step] = (target, hold)
    await wait_for_cycle(env, step + 40)
    env.log.info("time base stepped to S + 2 * WATCHDOG_LIMIT%s in cycle %d", " - 1, held," if hold else "", step)
    timebase.held = False
    for link in range(env.links):
        env.auto_heartbeat[link] = True
    env.wake_lanes()

    # Predict each single from the time base of its time check and late check cycles
    outcomes = {}
    names = [lk.LINK_COUNTER_NAMES[j] for j in LATE_CHECK_COUNTERS]
    for link in range(env.links):
        trailer = trailers[link]()
        check.eq(f"link {link}: trailer of the single", trailer, planned[link])
        received, calibrated = trailer + TIME_CHECK_SAMPLE, trailer + LATE_CHECK_SAMPLE
        if distance(start - 2, timebase.presented(received, held_at, target, step, hold)) > limit:
            expected = lk.TIME_ERRORS
        else:
            _, dropped = banks[link].select(PROBE, start - 2, timebase.presented(calibrated, held_at, target, step,
                                                                                 hold))
            expected = lk.CALIB_LATE if dropped else lk.LATE_SINGLES
        after = [await env.read(regs.link_counter(link, j)) for j in LATE_CHECK_COUNTERS]
        moved = [(a - b) & COUNTER_MASK for a, b in zip(after, before[link])]
        place = calibrated - step
        outcomes[(hold, place)] = moved
        env.log.info("link %d: single late checked %+d cycles from the step, %s", link, place,
                     dict(zip(names, moved)))
        check.eq(f"link {link}: {names} for a single late checked {place:+d} cycles from the step{' held' * hold}",
                 moved, [int(j == expected) for j in LATE_CHECK_COUNTERS])
    await env.wait_irq(regs.IRQ_FRAME_DONE, 20000)
    return outcomes


async def arm_at_margin(env, check, what, start, stop, timebase, control, expected):
    """Write the frame registers and CONTROL; check the response, ARM_ERROR and ARM_REFUSED of the arm."""
    await env.write(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)
    for register, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                            (regs.FRAME_STOP_LO, stop & 0xFFFFFFFF), (regs.FRAME_STOP_HI, stop >> 32 & 0xFFFF)):
        await env.write(register, value)
    lead = (start - timebase) & TIME_MASK
    length = (stop - start) & TIME_MASK
    env.log.info("%s: lead %d, F %d, lead + F = 2^48 - %d", what, lead, length, TIME_MOD - lead - length)
    check.eq(f"{what}: response", await env.write_resp(regs.CONTROL, control), regs.OKAY)
    check.eq(f"{what}: ARM_ERROR", await env.read(regs.ARM_ERROR), expected)
    status = await env.read(regs.INT_STATUS)
    check.eq(f"{what}: ARM_REFUSED (INT_STATUS 0x{status:x})", bool(status & regs.IRQ_ARM_REFUSED), expected != 0)


def reserved_bits(link, local):
    """Value written into bits 63:54 of a calibration entry, never zero."""
    return (0x2A5 + 37 * link + 11 * local) % 0x3FF + 1


class ReservedBench(sc.Bench):
    """Bench that writes every calibration entry with its reserved bits set, and reads ARM_ERROR right behind the
    response of every arm."""

    def __init__(self, env, watch, cfg=None):
        super().__init__(env, cfg)
        self.watch = watch
        self.arms = []

    async def load_shadow(self, tables):
        for l, entries in enumerate(tables):
            for k, entry in entries.items():
                value = entry.pack() | reserved_bits(l, k) << 54
                await self.env.write(regs.calib(l, k), value & 0xFFFFFFFF)
                await self.env.write(regs.calib(l, k, True), value >> 32)

    async def arm(self, start, stop, number, swap=False, expect_error=0):
        env = self.env
        for address, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                               (regs.FRAME_STOP_LO, stop & 0xFFFFFFFF), (regs.FRAME_STOP_HI, stop >> 32 & 0xFFFF),
                               (regs.FRAME_NUMBER, number)):
            await env.write(address, value)

        # Present the ARM_ERROR read once the CONTROL write has its handshake, so it is served after the response
        writes, reads = len(self.watch.writes), len(self.watch.reads)
        control = regs.CTRL_ARM | (regs.CTRL_SWAP if swap else 0)
        write = env.host.init_write(regs.CONTROL, control.to_bytes(4, "little"))
        while len(self.watch.writes) == writes:
            await settle(env)
        await RisingEdge(env.dut.clk)
        read = env.host.init_read(regs.ARM_ERROR, 4)
        await write.wait()
        await read.wait()
        await settle(env)
        error = int.from_bytes(read.data.data, "little")
        self.arms.append((number, self.watch.writes[writes], self.watch.reads[reads], int(write.data.resp), error))
        self.log.info("frame %d arm: write handshake at cycle %d, ARM_ERROR read at cycle %d returns 0x%x", number,
                      self.watch.writes[writes], self.watch.reads[reads], error)
        if expect_error is not None:
            assert error == expect_error, f"frame {number}: ARM_ERROR 0x{error:x}, expected 0x{expect_error:x}"
        return error


async def no_link_frame(env, bench, check, what, start, stop, number, held, control):
    """Arm a frame with every link disabled at a held time base; require it accepted and done with the model's
    records."""
    await env.write(regs.FRAME_NUMBER, number)
    await arm_at_margin(env, check, what, start, stop, held, control, 0)
    status = await env.wait_irq(regs.IRQ_FRAME_DONE, 30000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link))
    check.eq(f"{what}: SWAP_DONE with FRAME_DONE (INT_STATUS 0x{status:x})", bool(status & regs.IRQ_SWAP_DONE),
             bool(control & regs.CTRL_SWAP))
    await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
    check.eq(f"{what}: STATUS after frame done",
             await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING | regs.ST_SWAP_PENDING), 0)
    await env.wait_cycles(300)
    await bench.ring.poll()
    frame = sc.stream.Frame(start, stop, number)
    sc.compare_records(check, frame_records(bench, frame), lmode.frame_records(frame, []), what)


async def read_entries(env, probes):
    out = {}
    for link, local in probes:
        low = await env.read(regs.calib(link, local))
        high = await env.read(regs.calib(link, local, True))
        out[(link, local)] = high << 32 | low
    return out


class DoneWatch:
    """Poll STATUS, then INT_STATUS, until a read shows the armed frame done."""

    def __init__(self, env, check, what, swap):
        self.env = env
        self.check = check
        self.what = what
        self.swap = swap
        self.armed = False
        self.done = None

    async def run(self):
        env = self.env
        while self.done is None:
            block = await env.read(regs.STATUS)
            if block & regs.ST_ARMED:
                self.armed = True
                continue
            if not self.armed:
                continue

            # Require the swap complete in the read that first shows the frame done
            self.done = env.cycle
            if not self.swap:
                return
            self.check.eq(f"{self.what}: SWAP_PENDING when ARMED first reads clear", block & regs.ST_SWAP_PENDING, 0)
            status = await env.read(regs.INT_STATUS)
            self.check.true(f"{self.what}: SWAP_DONE clear in the INT_STATUS read after ARMED fell "
                            f"(0x{status:x})", status & regs.IRQ_SWAP_DONE)


@cocotb.test()
async def test_bank_swap_in_flight(dut):
    """A swap armed with a frame while singles stream on every lane around S; each single uses the bank its raw
    time selects, singles after the lane completed with a raw time before S are late."""
    env = Env(dut, seed=26)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(10)
        rng = np.random.default_rng(26)
        sc_ = bench.scanner
        cpl = sc_.crystals_per_link
        # the new bank: opposite time offsets, higher gain, its own window
        new = []
        for entries in bench.calib:
            new.append({k: CalibEntry(time_offset=-e.time_offset, energy_gain=e.energy_gain + 70,
                                      energy_offset=e.energy_offset + 9, window_low=320, window_high=740)
                        for k, e in entries.items()})
        await bench.load_shadow(new)
        bench.shadow = new
        old = bench.calib
        # crystals whose old offset moves a raw time before S into the frame
        early = {l: [k for k, e in old[l].items() if e.time_offset > 150] for l in range(4)}
        late_per_link = 3

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 120000, 6e6, 3e6)
            for l in range(4):
                for n in range(22):
                    k = early[l][n % len(early[l])] if n % 2 == 0 else int(rng.integers(0, 64))
                    t = start + int(rng.integers(-400, 400))
                    events.append(stimulus.Event(t, l * cpl + k, int(rng.integers(390, 450))))
            return events

        def forced(start, stop):
            # raw times before S sent once every lane has long completed the swap
            out = []
            for l in range(4):
                for n in range(late_per_link):
                    out.append((start + 150000 + 3000 * n, stimulus.Event(start - 2000 - 100 * n, l * cpl + n, 420)))
            return out

        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, swap=True, forced=forced)
        check, prediction, stage, links = await full_check(bench, frame)
        status = await env.read(regs.INT_STATUS)
        check.true(f"SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        check.eq("SWAP_PENDING after the frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        for l in range(4):
            check.eq(f"link {l} CALIB_LATE (model)", prediction.link_counters[l][lk.CALIB_LATE], late_per_link)
        # each in-frame single against the bank its raw time selects
        start = frame.start
        by_crystal = {}
        old_used = new_used = 0
        for s in prediction.inside:
            by_crystal.setdefault(s.crystal, []).append(s)
            if abs(s.raw_time - start) < 1000:
                old_used += s.raw_time < start
                new_used += s.raw_time >= start
        records = frame_records(bench, frame)
        checked = 0
        for r in records:
            if lmode.record_type(r) != lmode.EVENT:
                continue
            d = lmode.decode(r)
            for crystal, energy in ((d["crystal_a"], d["energy_a"]), (d["crystal_b"], d["energy_b"])):
                candidates = [s for s in by_crystal.get(crystal, [])
                              if abs(sc.unbounded(env, d["time"]) - s.time) <= bench.cfg.window]
                if len(candidates) != 1:
                    continue
                s = candidates[0]
                bank = old if s.raw_time < start else new
                entry = bank[s.link][crystal & (cpl - 1)]
                _, e_cal, _ = entry.apply(s.raw_time & TIME_MASK, s.raw_energy)
                check.eq(f"event energy of crystal {crystal} at raw 0x{s.raw_time & TIME_MASK:x}", energy, e_cal)
                checked += 1
        check.true(f"too few event singles matched to their bank ({checked})", checked >= 20)
        env.log.info("near S: %d singles from the old bank, %d from the new; %d event singles checked", old_used,
                     new_used, checked)
        bench.swap_done()
        bench.zero_histograms()
        # the next frame runs on the new bank alone
        frame2 = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        check2, _, _, _ = await full_check(bench, frame2)
        check.errors += check2.errors
        check.finish()

    await watchdog(body(), 65000, "test_bank_swap_in_flight")


@cocotb.test()
async def test_table_swap_refused_while_pending(dut):
    """Shadow writes are refused while a swap is pending, a second swap arm is refused, and after the swap the
    shadow bank holds the previous active entries."""
    env = Env(dut, seed=29)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        old = bench.calib
        probe = [(l, k) for l in range(4) for k in (0, 17, 63)]
        new = {(l, k): CalibEntry(time_offset=7 * l - k, energy_gain=1000 + k, energy_offset=-l, window_low=100,
                                  window_high=900) for l, k in probe}
        for (l, k), entry in new.items():
            value = entry.pack()
            await env.write(regs.calib(l, k), value & 0xFFFFFFFF)
            await env.write(regs.calib(l, k, True), value >> 32)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 1_500_000
        await bench.arm(start, start + 60_000, 0x51, swap=True)
        check.true("SWAP_PENDING after a swap arm", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        for (l, k), entry in new.items():
            value = entry.pack()
            resp = await env.write_resp(regs.calib(l, k), 0x1234)
            check.eq(f"low word write of link {l} entry {k} while pending", resp, regs.SLVERR)
            resp = await env.write_resp(regs.calib(l, k, True), 0x5)
            check.eq(f"high word write of link {l} entry {k} while pending", resp, regs.SLVERR)
            low, resp_low = await env.read_resp(regs.calib(l, k))
            high, resp_high = await env.read_resp(regs.calib(l, k, True))
            check.eq(f"shadow read of link {l} entry {k} while pending", (resp_low, resp_high), (regs.OKAY, regs.OKAY))
            check.eq(f"shadow entry of link {l} entry {k} unchanged", high << 32 | low, value)
        await env.write(regs.CONTROL, regs.CTRL_ARM | regs.CTRL_SWAP)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"second swap arm: ARM_ERROR 0x{error:x} lacks the swap bit", error & regs.ARM_ERR_SWAP)
        check.true(f"second swap arm: ARM_ERROR 0x{error:x} lacks the busy bit", error & regs.ARM_ERR_BUSY)
        check.true("ARM_REFUSED not raised", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        check.true("SWAP_PENDING after a refused second swap", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        status = await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        check.true(f"SWAP_DONE not raised with frame done (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        check.eq("SWAP_PENDING after the frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        for l, k in probe:
            low = await env.read(regs.calib(l, k))
            high = await env.read(regs.calib(l, k, True))
            check.eq(f"shadow entry of link {l} entry {k} after the swap (previous active)", high << 32 | low,
                     old[l][k].pack())
        value = new[(0, 17)].pack() ^ 0x3
        check.eq("shadow write after the swap", await env.write_resp(regs.calib(0, 17), value & 0xFFFFFFFF), regs.OKAY)
        check.eq("shadow write after the swap", await env.write_resp(regs.calib(0, 17, True), value >> 32), regs.OKAY)
        low = await env.read(regs.calib(0, 17))
        high = await env.read(regs.calib(0, 17, True))
        check.eq("shadow entry written after the swap", high << 32 | low, value)
        check.finish()

    await watchdog(body(), 35000, "test_table_swap_refused_while_pending")


@cocotb.test()
async def test_swap_at_exact_start(dut):
    """Singles at raw times S - 1, S and S + 1 of a swap frame: the one at exactly S and the one after it use the
    new bank."""
    env = Env(dut, seed=54)

    async def body():
        bench, _, rng = await bench_up(env, 54)
        cpl = bench.scanner.crystals_per_link
        old = bench.calib

        # Load a new bank whose gains tell the banks apart by energy
        new = [{k: dataclasses.replace(e, energy_gain=e.energy_gain + 150, window_high=900) for k, e in entries.items()}
               for entries in old]
        await bench.load_shadow(new)
        bench.shadow = new

        # Pick probe crystals whose time offsets keep them inside the frame that starts at S
        probes = [(link, next(k for k in sorted(old[link]) if old[link][k].time_offset > 50), offset)
                  for link, offset in ((0, -1), (1, 0), (3, 1))]

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 4e6, 1e6)
            events = [e for e in events if abs(e.time - start) > 12000]
            # Give each probe a partner on link 2, 100 LSB later after calibration in either bank
            for n, (link, local, offset) in enumerate(probes):
                events.append(sc.stimulus.Event(start + offset, link * cpl + local, 430))
                calibrated = start + offset + old[link][local].time_offset
                partner = calibrated + 100 - old[2][40 + n].time_offset
                events.append(sc.stimulus.Event(partner, 2 * cpl + 40 + n, 430))
            return events

        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3000, swap=True)
        check, prediction, _, _ = await full_check(bench, frame)
        for link, local, offset in probes:
            crystal = link * cpl + local
            bank = new if offset >= 0 else old
            other = old if offset >= 0 else new
            expected = bank[link][local].apply(0, 430)[1]
            check.true(f"raw energy 430 gives {expected} in both banks on link {link}",
                       expected != other[link][local].apply(0, 430)[1])
            seen = {s.energy for s in prediction.merged if s.crystal == crystal and s.raw_time == frame.start + offset}
            check.eq(f"model energy of the single at S {offset:+d} on link {link}", seen, {expected})
        at_start = {(l * cpl + k, frame.start + offset) for l, k, offset in probes}
        swapped = sum(1 for p in prediction.prompt_pairs
                      if {(p.first.crystal, p.first.raw_time), (p.second.crystal, p.second.raw_time)} & at_start)
        check.true(f"only {swapped} model pairs hold a probe single", swapped >= len(probes))
        env.log.info("%d model pairs hold a single at S - 1, S or S + 1", swapped)
        bench.swap_done()
        check.finish()

    await watchdog(body(), 30000, "test_swap_at_exact_start")


@cocotb.test()
async def test_calibration_staging(dut):
    """A calibration high-word write takes the last staged low word, whatever link or entry that was for. A
    high-word write and a refused low-word write leave the staged word as it was, and a read returns the shadow
    bank, never the staged word."""
    env = Env(dut, seed=62)

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        entries = [(0, 10), (1, 20), (2, 30), (3, 40), (2, 31)]
        values = [CalibEntry(-100 + 37 * n, 900 + 41 * n, 5 - 3 * n, 100 + 20 * n, 800 + 30 * n).pack()
                  for n in range(len(entries) + 8)]

        # Load every entry with its own pair
        expected = {}
        for entry, value in zip(entries, values):
            await env.write(regs.calib(*entry), value & 0xFFFFFFFF)
            await env.write(regs.calib(*entry, True), value >> 32)
            expected[entry] = value
        for entry in entries:
            check.eq(f"calibration entry {entry} after its own pair", await read_entry(env, *entry), expected[entry])
        env.log.info("%d calibration entries loaded by pairs", len(entries))
        spare = iter(values[len(entries):])

        # Stage two low words of other entries before a high word
        first, second, high = next(spare), next(spare), next(spare)
        await env.write(regs.calib(*entries[0]), first & 0xFFFFFFFF)
        await env.write(regs.calib(*entries[1]), second & 0xFFFFFFFF)
        await env.write(regs.calib(*entries[2], True), high >> 32)
        expected[entries[2]] = (high >> 32) << 32 | second & 0xFFFFFFFF

        # Write a high word with nothing staged since the last one
        high = next(spare)
        await env.write(regs.calib(*entries[3], True), high >> 32)
        expected[entries[3]] = (high >> 32) << 32 | second & 0xFFFFFFFF

        # Refuse a low word with partial strobes, then write a high word
        refused, high = next(spare), next(spare)
        check.eq("low word with partial strobes", await env.write_resp(regs.calib(*entries[4]), refused, length=2),
                 regs.SLVERR)
        await env.write(regs.calib(*entries[4], True), high >> 32)
        expected[entries[4]] = (high >> 32) << 32 | second & 0xFFFFFFFF

        # Read a staged entry before its high word
        await env.write(regs.calib(*entries[0]), first & 0xFFFFFFFF)
        check.eq(f"low word of {entries[0]} read with a low word staged", await env.read(regs.calib(*entries[0])),
                 expected[entries[0]] & 0xFFFFFFFF)
        await env.write(regs.calib(*entries[0], True), expected[entries[0]] >> 32)
        expected[entries[0]] = (expected[entries[0]] >> 32) << 32 | first & 0xFFFFFFFF

        # Read every entry back
        for entry in entries:
            seen = await read_entry(env, *entry)
            check.eq(f"calibration entry {entry}", seen, expected[entry])
            env.log.info("entry %s: 0x%014x", entry, seen)
        check.finish()

    await watchdog(body(), 20000, "test_calibration_staging")


@cocotb.test()
async def test_late_check_after_half_range(dut):
    """A frame more than 2^47 LSB (18.8 minutes) of time base after the last swap, so that its singles precede the
    swap time in serial order: no single is dropped as CALIB_LATE, because the late check expired at twice
    WATCHDOG_LIMIT after the swap. A frame in between keeps every gap between frames below 2^47 LSB."""
    env = Env(dut, seed=66)

    async def body():
        bench, check, rng = await bench_up(env, 66)
        swap_time = await env.read(regs.FRAME_START_HI) << 32 | await env.read(regs.FRAME_START_LO)

        # Move the time base a quarter of its range and run a frame there
        await jump_quiet(env, 1 << 46)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=2000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Move it past half its range from the swap time
        bench.zero_histograms()
        await jump_quiet(env, (1 << 46) + (1 << 30))
        await frame_past_half_range(env, bench, rng, check, swap_time)
        check.finish()

    await watchdog(body(), 50000, "test_late_check_after_half_range")


@cocotb.test()
async def test_frame_after_half_range_pause(dut):
    """A frame armed more than 2^47 LSB (18.8 minutes) of time base after the previous frame closed, with the late
    check of that frame's swap long expired: the frame equals the model and no single is CALIB_LATE."""
    env = Env(dut, seed=67)

    async def body():
        bench, check, rng = await bench_up(env, 67)
        swap_time = await env.read(regs.FRAME_START_HI) << 32 | await env.read(regs.FRAME_START_LO)

        # Move the time base past half its range in two steps, each below 2^47
        await jump_quiet(env, 1 << 46)
        await jump_quiet(env, (1 << 46) + (1 << 30))
        await frame_past_half_range(env, bench, rng, check, swap_time)
        check.finish()

    await watchdog(body(), 40000, "test_frame_after_half_range_pause")


@cocotb.test()
async def test_late_check_expiry(dut):
    """Singles whose raw time precedes S, late checked from two cycles before to two cycles after the time base
    reaches S + 2 * WATCHDOG_LIMIT: they count in CALIB_LATE before that cycle, and from that cycle on the check has
    expired, so they reach the reorder buffer and are late behind the floor. A time base held one LSB short keeps the
    check on, and a single whose time check already sees that time base fails it."""
    env = Env(dut, seed=73)

    async def body():
        bench, check = await stepped_bench_up(env, sc.Config(horizon=1, window=62, watchdog_limit=20000,
                                                             identity_time=True))
        watch = PortWatch(env)
        outcomes = {}
        for number, places, hold in ((0x50, (-2, -1, 0, 1), False), (0x51, (-1, 0, 1, 2), True)):
            outcomes.update(await late_check_frame(env, bench, watch, number, places, hold, check))
        check.true(f"singles placed at {sorted(outcomes)}, not on both sides of the step and of the held time check",
                   {(False, -1), (False, 0), (True, 1), (True, 2)} <= set(outcomes))
        watch.stop()
        check.finish()

    await watchdog(body(), 30000, "test_late_check_expiry")


@cocotb.test()
async def test_arm_while_swap_pending(dut):
    """A swap frame is armed, and arms with and without CONTROL.SWAP while its swap is pending are refused with
    ARM_ERROR 0x9 and 0x1. The frame then matches the model, with SWAP_DONE raised before FRAME_DONE. With the time
    base held, an arm with CONTROL.SWAP whose stop lies 2,000 LSB behind the time base is refused with bit 2 alone
    and changes nothing, a stop exactly 2^24 LSB behind is refused and one 2^24 + 1 LSB behind is accepted."""
    env = Env(dut, seed=72)

    async def body():
        bench, check, rng = await bench_up(env, 72)
        env.timebase = SteppedTimeBase(env)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        old = bench.calib
        new = [{k: dataclasses.replace(e, energy_gain=e.energy_gain + 150, window_high=900) for k, e in entries.items()}
               for entries in old]
        await bench.load_shadow(new)
        bench.shadow = new

        # Arm a swap frame with S well ahead, so its swap stays pending through the next arms
        lead_cycles, frame_cycles = 1500, 3000
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        swap_time = env.timebase_of_cycle(env.cycle + lead_cycles)
        stop = swap_time + int(frame_cycles * 325.5)
        await bench.arm(swap_time, stop, number, swap=True)
        bench.marks = env.marks()
        bench.swap_time = swap_time
        bench.swaps.append((swap_time, bench.marks, new))
        frame = sc.stream.Frame(swap_time, stop, number)
        status = await env.read(regs.STATUS)
        check.eq(f"STATUS.ARMED and SWAP_PENDING after the swap arm (STATUS 0x{status:x})",
                 status & (regs.ST_ARMED | regs.ST_SWAP_PENDING), regs.ST_ARMED | regs.ST_SWAP_PENDING)

        # Refuse arms with and without CONTROL.SWAP while the swap is pending
        for control, expected in ((regs.CTRL_ARM | regs.CTRL_SWAP, regs.ARM_ERR_BUSY | regs.ARM_ERR_SWAP),
                                  (regs.CTRL_ARM, regs.ARM_ERR_BUSY)):
            what = f"arm{' with CONTROL.SWAP' if control & regs.CTRL_SWAP else ''} while the swap is pending"
            await env.write(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)
            check.eq(f"{what}: response", await env.write_resp(regs.CONTROL, control), regs.OKAY)
            check.eq(f"{what}: ARM_ERROR", await env.read(regs.ARM_ERROR), expected)
            check.true(f"{what}: ARM_REFUSED not raised", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        check.eq("shadow bank write with the swap pending", await env.write_resp(regs.calib(0, 0), 0), regs.SLVERR)
        status = await env.read(regs.STATUS)
        check.eq(f"STATUS.ARMED and SWAP_PENDING after the refused arms (STATUS 0x{status:x})",
                 status & (regs.ST_ARMED | regs.ST_SWAP_PENDING), regs.ST_ARMED | regs.ST_SWAP_PENDING)
        ahead = swap_time - env.timebase.now
        check.true(f"time base at S before the refused arms were done ({ahead} LSB before S)", ahead > 0)
        env.log.info("frame %d armed with a swap at S 0x%012x, arms refused %d LSB before S", number,
                     swap_time & TIME_MASK, ahead)

        # Send the frame's traffic, keeping singles clear of S by more than the reorder span
        first = env.cycle + 2
        events, _ = bench.phantom(rng, max(env.timebase_of_cycle(first + 50), swap_time - 300000), stop + 100000,
                                  4e6, 1e6)
        events = [e for e in events if abs(e.time - swap_time) > 12000]
        last = first + int((stop - env.timebase.now) / 325.5) + 600
        bench.plan(events, rng, first, last)
        env.log.info("traffic planned for cycles %d to %d (%d events)", first, last, len(events))

        # Require SWAP_DONE in a read that still shows FRAME_DONE clear
        limit = last - env.cycle + 20000
        begin = env.cycle
        status = 0
        while not status & (regs.IRQ_SWAP_DONE | regs.IRQ_FRAME_DONE):
            assert env.cycle - begin < limit, f"neither SWAP_DONE nor FRAME_DONE within {limit} cycles"
            await env.wait_cycles(20)
            status = await env.read(regs.INT_STATUS)
        check.eq(f"SWAP_DONE and FRAME_DONE in the first read with either (INT_STATUS 0x{status:x})",
                 status & (regs.IRQ_SWAP_DONE | regs.IRQ_FRAME_DONE), regs.IRQ_SWAP_DONE)
        env.log.info("SWAP_DONE read at cycle %d, %d LSB past S", env.cycle, env.timebase.now - swap_time)
        await env.wait_irq(regs.IRQ_FRAME_DONE, limit + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        env.log.info("frame %d done at cycle %d", number, env.cycle)
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(300 + bench.cfg.horizon // 300)
        await bench.ring.poll()
        check.eq("SWAP_PENDING after frame done", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)

        # Check the frame against the model
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Check the stimulus reaches the swap: the model takes every single of the frame from the new bank
        cpl = bench.scanner.crystals_per_link
        for single in prediction.inside:
            entry = new[single.link][single.crystal & (cpl - 1)]
            check.eq(f"model energy of the single at raw 0x{single.raw_time & TIME_MASK:x}", single.energy,
                     entry.apply(single.raw_time, single.raw_energy)[1])
        check.true(f"{len(prediction.inside)} model singles in the frame, fewer than 20", len(prediction.inside) >= 20)
        check.true("no single merged in the frame, so the counter check below could not fail",
                   stage[IDX["MERGED"]] > 0)
        bench.swap_done()

        # Refuse an arm with CONTROL.SWAP whose stop lies 2,000 LSB behind the held time base
        held = await held_time_base(env, check)
        counters = await env.stage_counters()
        swap_time = held + 2278500
        assert regs.arm_times_refused(swap_time, held - 2000, held, swap=True)
        await arm_at_margin(env, check, "swap arm with its stop 2,000 LSB behind the time base", swap_time,
                            held - 2000, held, regs.CTRL_ARM | regs.CTRL_SWAP, regs.ARM_ERR_TIMES)
        status = await env.read(regs.STATUS)
        check.eq(f"STATUS.ARMED and SWAP_PENDING after the refused swap arm (STATUS 0x{status:x})",
                 status & (regs.ST_ARMED | regs.ST_SWAP_PENDING), 0)
        check.eq("stage counters after the refused arm", await env.stage_counters(), counters)
        local, entry = next(iter(bench.shadow[0].items()))
        check.eq("shadow bank low word write after the refused swap arm",
                 await env.write_resp(regs.calib(0, local), entry.pack() & 0xFFFFFFFF), regs.OKAY)
        check.eq("shadow bank high word write after the refused swap arm",
                 await env.write_resp(regs.calib(0, local, True), entry.pack() >> 32), regs.OKAY)

        # Refuse a stop exactly 2^24 LSB behind the time base, and accept one 2^24 + 1 LSB behind
        margins = (regs.ARM_MARGIN, regs.ARM_MARGIN + 1)
        assert [regs.arm_times_refused(swap_time, held - behind, held) for behind in margins] == [True, False]
        for behind in margins:
            refused = regs.arm_times_refused(swap_time, held - behind, held)
            await arm_at_margin(env, check, f"arm with its stop {behind} LSB behind the time base", swap_time,
                                held - behind, held, regs.CTRL_ARM, regs.ARM_ERR_TIMES if refused else 0)

        # Let the time base run, and require the accepted frame armed and not yet open
        env.timebase.held = False
        await env.wait_cycles(400)
        status = await env.read(regs.STATUS)
        check.eq(f"STATUS 400 cycles after the arm at the margin (STATUS 0x{status:x})",
                 status & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), regs.ST_ARMED)
        check.eq("FRAME_DONE after the arm at the margin", await env.read(regs.INT_STATUS) & regs.IRQ_FRAME_DONE, 0)
        check.finish()

    await watchdog(body(), 40000, "test_arm_while_swap_pending")


@cocotb.test()
async def test_calib_reserved_bits_and_arm_error(dut):
    """Every calibration entry is written with bits 63:54 set. The writes are acknowledged, both words read back as
    written, and a frame calibrated through those entries equals the model, which ignores the bits. An arm refused
    for a zero frame length and the accepted arms after it each show their outcome to an ARM_ERROR read presented
    right behind the CONTROL write."""
    env = Env(dut, seed=85)

    async def body():
        watch = PortWatch(env)
        bench = ReservedBench(env, watch)
        await bench.bring_up(swap_frame=False)
        check = sc.Checker(env.log)
        rng = np.random.default_rng(85)

        # Read sample entries of each link back from the shadow bank
        crystals = sorted(bench.calib[0])
        for link in range(env.links):
            for local in (crystals[0], crystals[1], crystals[len(crystals) // 2], crystals[-1]):
                value = bench.calib[link][local].pack() | reserved_bits(link, local) << 54
                seen = await env.read(regs.calib(link, local)) | await env.read(regs.calib(link, local, True)) << 32
                check.eq(f"calibration entry {local} of link {link} read back", hex(seen), hex(value))

        # Refuse an arm for its zero length, then make the loaded bank active with an accepted swap arm
        now = env.timebase.now
        check.eq("ARM_ERROR read behind an arm of zero length",
                 await bench.arm(now + 100_000, now + 100_000, 0x31, expect_error=None), regs.ARM_ERR_TIMES)
        await bench.swap_frame()

        # Run a frame through the entries with their reserved bits set
        frame = await bench.run_frame(lambda start, stop, first: bench.phantom(rng, max(first, start - 200_000),
                                                                               stop + 200_000, 10e6, 2e6)[0],
                                      rng, lead_cycles=900, frame_cycles=4000)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.true(f"only {len(prediction.binned)} model pairs in the frame", len(prediction.binned) >= 50)

        # Check every arm got OKAY and its ARM_ERROR read came after the write handshake
        check.eq("arms and the ARM_ERROR their reads returned", [(number, error) for number, *_, error in bench.arms],
                 [(0x31, regs.ARM_ERR_TIMES), (0x3F, 0), (frame.number, 0)])
        for number, handshake, accepted, response, _ in bench.arms:
            check.eq(f"response to the arm of frame 0x{number:x}", response, regs.OKAY)
            check.true(f"ARM_ERROR read of frame 0x{number:x} at cycle {accepted}, not after the write handshake at "
                       f"{handshake}", accepted > handshake)
        watch.stop()
        check.finish()

    await watchdog(body(), 40000, "test_calib_reserved_bits_and_arm_error")


@cocotb.test()
async def test_swap_lead_limit(dut):
    """With every link disabled and the time base held, a swap arm with a lead of 2^47 - 2^24 is refused with
    ARM_ERROR bit 2 and changes nothing, while the same lead without the swap and a swap one LSB closer are
    accepted. The shadow bank reads the incoming entries until the swap and the outgoing ones after it."""
    env = Env(dut, seed=302)

    async def body():
        bench, check, _ = await bench_up(env, 302)
        env.timebase = SteppedTimeBase(env)
        old = bench.calib
        probes = [(link, local) for link in range(4) for local in (0, 21)]
        incoming = {(link, local): CalibEntry(time_offset=9 * link - local, energy_gain=1001 + local,
                                              energy_offset=-link, window_low=50, window_high=950).pack()
                    for link, local in probes}

        # Disable every link and load the incoming entries
        await env.write(regs.LINK_ENABLE, 0)
        for (link, local), value in incoming.items():
            await env.write(regs.calib(link, local), value & 0xFFFFFFFF)
            await env.write(regs.calib(link, local, True), value >> 32)
        check.eq("shadow entries after loading", await read_entries(env, probes), incoming)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        held = await held_time_base(env, check)
        length = 100_000

        # Refuse a swap at the lead limit, and change nothing
        env.log.info("swap arm at a lead of 2^47 - 2^24")
        counters = await env.stage_counters()
        start = held + regs.SWAP_LEAD_LIMIT
        assert regs.arm_times_refused(start, start + length, held, swap=True)
        await env.write(regs.FRAME_NUMBER, 0x70)
        await arm_at_margin(env, check, "swap arm at the lead limit", start, start + length, held,
                            regs.CTRL_ARM | regs.CTRL_SWAP, regs.ARM_ERR_TIMES)
        check.eq("STATUS after the refused swap arm",
                 await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_SWAP_PENDING), 0)
        check.eq("stage counters after the refused swap arm", await env.stage_counters(), counters)
        value = incoming[probes[1]]
        check.eq("shadow low word write after the refused swap arm",
                 await env.write_resp(regs.calib(*probes[1]), value & 0xFFFFFFFF), regs.OKAY)
        check.eq("shadow high word write after the refused swap arm",
                 await env.write_resp(regs.calib(*probes[1], True), value >> 32), regs.OKAY)

        # Accept the same lead without the swap, and a lead past 2^47
        assert not regs.arm_times_refused(start, start + length, held)
        env.log.info("arms without the swap at leads of 2^47 - 2^24 and 2^47 + 1000")
        await no_link_frame(env, bench, check, "arm at the lead limit without the swap", start, start + length,
                            0x71, held, regs.CTRL_ARM)
        far = held + (1 << 47) + 1000
        assert not regs.arm_times_refused(far, far + length, held)
        await no_link_frame(env, bench, check, "arm past half the range without the swap", far, far + length,
                            0x72, held, regs.CTRL_ARM)
        check.eq("shadow entries after frames without the swap", await read_entries(env, probes), incoming)

        # Accept a swap one LSB inside the limit, which completes at once with no lane enabled
        start = held + regs.SWAP_LEAD_LIMIT - 1
        assert not regs.arm_times_refused(start, start + length, held, swap=True)
        env.log.info("swap arm at a lead of 2^47 - 2^24 - 1")
        await no_link_frame(env, bench, check, "swap arm inside the lead limit", start, start + length, 0x73, held,
                            regs.CTRL_ARM | regs.CTRL_SWAP)
        outgoing = {probe: old[probe[0]][probe[1]].pack() for probe in probes}
        check.eq("shadow entries after the swap (outgoing bank)", await read_entries(env, probes), outgoing)
        check.finish()

    await watchdog(body(), 60000, "test_swap_lead_limit")


@cocotb.test()
async def test_swap_racing_close(dut):
    """Swap frames of one cycle and three cycles of scanner time, each armed right after the previous frame done,
    with singles at raw S - 1, S and S + 1 on every link. SWAP_DONE and the fall of SWAP_PENDING come no later than
    FRAME_DONE, the next swap arm is accepted, and every frame equals the model."""
    env = Env(dut, seed=406)

    async def body():
        bench, check, rng = await bench_up(env, 406)
        cpl = bench.scanner.crystals_per_link
        old = bench.calib
        new = [{k: dataclasses.replace(e, time_offset=-e.time_offset, energy_gain=e.energy_gain + 60, window_high=800)
                for k, e in entries.items()} for entries in old]
        await bench.load_shadow(new)
        bench.shadow = new

        for number, (cycles, swap) in enumerate(((1, True), (3, True), (2500, False))):
            def make(start, stop, first_time):
                events, _ = bench.phantom(rng, first_time, stop + 60000, 6e6, 3e6)
                for link in range(4):
                    for offset in (-1, 0, 1):
                        events.append(sc.stimulus.Event(start + offset, link * cpl + 10 + offset, 430))
                return events

            await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE | regs.IRQ_FRAME_DONE)
            watch = DoneWatch(env, check, f"frame {bench.frame_number}", swap)
            task = cocotb.start_soon(watch.run())
            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=cycles, swap=swap)
            await task
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            if swap:
                bench.swap_done()
            check.eq(f"frame {frame.number}: SWAP_PENDING", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
            env.log.info("frame %d of %d cycles: done seen in cycle %d, %d singles merged", frame.number, cycles,
                         watch.done, stage[IDX["MERGED"]])
            bench.zero_histograms()
        check.finish()

    await watchdog(body(), 60000, "test_swap_racing_close")


@cocotb.test()
async def test_swap_then_reenable(dut):
    """A bank swap completes while a link is disabled, and the link, enabled again before the next arm, calibrates
    its singles with the new bank. Both frames equal the model."""
    env = Env(dut, seed=86)
    link = 1

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(86)
        others = [l for l in range(LINKS) if l != link]

        # Disable the link and arm a swap frame with new tables on every link
        bench.enable_watch = EnableWatch(env, bench.settings.link_enable)
        bench.settings.link_enable = ALL_LINKS & ~(1 << link)
        await env.write(regs.LINK_ENABLE, bench.settings.link_enable)
        tables = stress_tables(random.Random(86), bench.scanner)
        await bench.load_shadow(tables)
        bench.shadow = tables

        def swap_events(start, stop, first_time):
            events = point_and_line(bench, rng)(start, stop, first_time)
            return stamped_for_swap(bench, events, start)

        frame = await bench.run_frame(swap_events, rng, lead_cycles=900, frame_cycles=3000, swap=True)
        status = await env.read(regs.INT_STATUS)
        check.true(f"SWAP_DONE not raised with link {link} disabled (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_SWAP_DONE)
        sub, _, _, _, _ = await check_frame(bench, frame, exact_links=others)
        check.errors += [f"swap frame: {e}" for e in sub.errors]
        bench.swap_done()

        # Enable the link while it sends, and run a frame on the new bank
        await env.write(regs.LINK_ENABLE, ALL_LINKS)
        bench.settings.link_enable = ALL_LINKS
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, prediction, stage, links, _ = await check_frame(bench, frame, exact_links=others)
        check.errors += [f"frame after the enable: {e}" for e in sub.errors]
        inside = sum(1 for s in prediction.inside if s.link == link)
        check.true(f"only {inside} singles of link {link} inside the frame after the enable", inside >= 20)
        check.eq(f"link {link} CALIB_LATE after the enable", links[link][lk.CALIB_LATE],
                 prediction.link_counters[link][lk.CALIB_LATE])
        env.log.info("frame after the enable: %d singles of link %d inside, mismatches %d", inside, link,
                     len(check.errors))
        bench.enable_watch.stop()
        check.finish()

    await watchdog(body(), 50000, "test_swap_then_reenable")


@cocotb.test()
async def test_swap_after_late_check_expiry(dut):
    """A swap that completes after its late check expired. HORIZON is 30,000 and WATCHDOG_LIMIT 20,000, and the time
    base is held at S + 15,000 with every link quiet, so the swap stays pending. Each link then sends a heartbeat at
    S + HORIZON and, one cycle later, a packet with a single at S - 2 and one at S - 100 - 10 l. Both singles take their
    time check before the time base steps to S + 2 * WATCHDOG_LIMIT, in the cycle of the first single's late check,
    so the check expires while the swap is pending. The heartbeat reaches the reorder buffer after the step, so the
    lane completes the swap after the expiry and before the bank selection of the second single.

    The late check stays off, so both singles pass calibration and CALIB_LATE stays 0. The single at S - 100 - 10 l
    takes the offset of 1023 that only the incoming bank has, lands after the lane floor S and is merged. The single
    at S - 2 has offset 0 in both banks, precedes the floor and counts in LATE_SINGLES. SWAP_DONE is raised after
    the step."""
    env = Env(dut, seed=94)
    limit, horizon = 20000, 30000
    held_lead = 15000

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=horizon, watchdog_limit=limit))
        for entries in bench.calib:
            entries[PRIME], entries[PROBE] = PROBE_ENTRY, PROBE_ENTRY
        env.heartbeat_cycles = 24
        await bench.bring_up()
        check = sc.Checker(env.log)
        cpl = bench.scanner.crystals_per_link
        env.timebase = SteppedTimeBase(env)
        timebase = env.timebase
        counters = (lk.TIME_ERRORS, lk.CALIB_LATE, lk.LATE_SINGLES)
        names = [lk.LINK_COUNTER_NAMES[j] for j in counters]
        before = [[await env.read(regs.link_counter(link, j)) for j in counters] for link in range(env.links)]

        # Load the incoming bank and arm the swap at S
        tables = [{PRIME: PRIME_ENTRY, PROBE: PROBE_ENTRY} for _ in range(env.links)]
        await bench.load_shadow(tables)
        await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
        start = env.timebase_of_cycle(env.cycle + 300)
        stop = start + 200_000
        number = bench.frame_number
        bench.frame_number += 1
        await bench.arm(start, stop, number, swap=True)

        # Quiet the links past S and hold the time base at S + 15,000
        await env.wait_until(lambda: timebase.now >= start + 5000, 2000, "S + 5,000", step=1)
        await quiet_links(env)
        held = start + held_lead
        assert timebase.now < held, "time base ran past the held value while the links went quiet"
        timebase.steps[env.cycle + 1] = (held, True)
        await env.wait_cycles(50)
        check.true("SWAP_PENDING clear with the time base held at S + 15,000",
                   await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        env.log.info("time base held at S + %d from cycle %d, swap pending", held - start, env.cycle - 49)

        # Send a heartbeat at S + HORIZON and one cycle after it two singles before S on every link
        watch = PortWatch(env)
        await env.write(regs.INT_ENABLE, regs.IRQ_SWAP_DONE)
        events = [PacketEvents(env, watch, link) for link in range(env.links)]
        first = await settle(env) + 40
        words = [[(PROBE, start - 2), (PRIME, start - 100 - 10 * link)] for link in range(env.links)]
        heartbeats, packets = [], []
        for link in range(env.links):
            heartbeats.append(await events[link].queue(
                lk.heartbeat_packet(env.next_sequence(link), start + horizon), first))
            packets.append(await events[link].queue(lk.singles_packet(env.next_sequence(link), [
                (link * cpl + local, 420, raw) for local, raw in words[link]]), first + 4))
        heartbeat_trailer, trailer = first + 2, first + 7

        # Step the time base to S + 2 * WATCHDOG_LIMIT in the cycle of the first single's late check
        step = trailer + LATE_CHECK_SAMPLE
        target = start + 2 * limit
        timebase.steps[step] = (target, True)
        completion = heartbeat_trailer + lk.ACCEPT_DELAY + REORDER_DELAY
        selection = trailer + BANK_SELECTION_SAMPLE + len(words[0]) - 1
        assert trailer + TIME_CHECK_SAMPLE + len(words[0]) - 1 < step < completion <= selection - FLOOR_FOLLOW, \
            "cycles planned out of order"
        await wait_for_cycle(env, step + 40)
        env.log.info("time base stepped to S + 2 * WATCHDOG_LIMIT in cycle %d, heartbeat reaches the reorder "
                     "buffer in cycle %d", step, completion)
        for link in range(env.links):
            check.eq(f"link {link}: trailer of the heartbeat", heartbeats[link](), heartbeat_trailer)
            check.eq(f"link {link}: trailer of the singles", packets[link](), trailer)
        rises = [cycle for cycle in watch.irq_rises if cycle > first]
        env.log.info("SWAP_DONE on irq from cycle %s", rises[0] if rises else None)
        check.true(f"SWAP_DONE raised in cycle {rises[0] if rises else None}, not after the step in cycle {step}",
                   rises and rises[0] > step)
        check.eq("SWAP_PENDING after the heartbeats at S + HORIZON",
                 await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        check.true("SWAP_DONE not raised", await env.read(regs.INT_STATUS) & regs.IRQ_SWAP_DONE)
        watch.stop()

        # Run the time base again and finish the frame
        await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        timebase.held = False
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, cpl))
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(400)
        await bench.ring.poll()

        # Predict each link from the time base of the cycles that its checks and its reorder input sample
        def sample(cycle):
            return timebase.presented(cycle, held, target, step, True)

        expected_stage = {"BEFORE_START": 0, "AFTER_STOP": 0, "MERGED": 0}
        merged = []
        stage, links = await bench.read_counters()
        for link in range(env.links):
            banks = calib.CalibBanks(horizon, limit)
            banks.active = {PRIME: PROBE_ENTRY, PROBE: PROBE_ENTRY}
            banks.shadow = dict(tables[link])
            banks.arm_swap(start)
            expected = dict.fromkeys(counters, 0)
            arrivals = []
            if distance(start + horizon, sample(heartbeat_trailer + TIME_CHECK_SAMPLE)) > limit:
                expected[lk.TIME_ERRORS] += 1
            else:
                banks.observe(start + horizon, sample(completion))
                arrivals.append(start + horizon)
            for index, (local, raw) in enumerate(words[link]):
                if distance(raw, sample(trailer + TIME_CHECK_SAMPLE + index)) > limit:
                    expected[lk.TIME_ERRORS] += 1
                    continue
                entry, dropped = banks.select(local, raw, sample(trailer + LATE_CHECK_SAMPLE + index))
                if dropped:
                    expected[lk.CALIB_LATE] += 1
                    continue
                time, energy, _ = entry.apply(raw, 420)
                arrivals.append(sc.stream.Single(unwrap(time, raw), link, link * cpl + local, energy, index, raw,
                                                 420))
            lane = sc.stream.lane(arrivals, horizon)
            check.eq(f"link {link}: model singles whose outcome depends on timing", lane.at_risk, [])
            expected[lk.LATE_SINGLES] = len(lane.late)
            late = {id(single) for single in lane.late}
            for single in arrivals:
                if not isinstance(single, sc.stream.Single) or id(single) in late:
                    continue
                place = "BEFORE_START" if single.time < start else "AFTER_STOP" if single.time >= stop else "MERGED"
                expected_stage[place] += 1
                if place == "MERGED":
                    merged.append((link, single.crystal % cpl, single.time - start))
            moved = [(links[link][j] - before[link][n]) & COUNTER_MASK for n, j in enumerate(counters)]
            env.log.info("link %d: %s moved %s, model %s", link, names, moved, [expected[j] for j in counters])
            check.eq(f"link {link}: {names} moved", moved, [expected[j] for j in counters])

        # Compare the frame gate with the model, whose merged singles must be the ones the test intends
        check.eq("model singles merged (link, local, time - S)", sorted(merged),
                 [(link, PRIME, 923 - 10 * link) for link in range(env.links)])
        for name, count in expected_stage.items():
            check.eq(f"{name} against the model", stage[IDX[name]], count)
        env.log.info("stage counters %s, model %s", {name: stage[IDX[name]] for name in expected_stage},
                     expected_stage)
        check.finish()

    await watchdog(body(), 40000, "test_swap_after_late_check_expiry")


@cocotb.test()
async def test_swap_with_disabled_link(dut):
    """A swap armed while one link is disabled completes, and the disabled link takes the new bank as well."""
    env = Env(dut, seed=61)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)

        # Load new shadow entries on every link
        old = bench.calib
        probe = [(link, crystal) for link in range(4) for crystal in (0, 17)]
        new = {(link, crystal): CalibEntry(time_offset=5 * link - crystal, energy_gain=1010 + crystal,
                                           energy_offset=link, window_low=90, window_high=910)
               for link, crystal in probe}
        for (link, crystal), entry in new.items():
            value = entry.pack()
            await env.write(regs.calib(link, crystal), value & 0xFFFFFFFF)
            await env.write(regs.calib(link, crystal, True), value >> 32)

        # Disable link 3 and arm a frame with the swap
        await env.write(regs.LINK_ENABLE, 0x7)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 1_500_000
        env.log.info("arm a swap frame with link 3 disabled")
        await bench.arm(start, start + 60_000, 0x61, swap=True)
        status = await env.wait_irq(regs.IRQ_FRAME_DONE,
                                    30000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link))
        check.true(f"SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        check.eq("STATUS.SWAP_PENDING after the swap", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)

        # Check that the shadow bank now holds the previous active entries
        env.log.info("read back the shadow bank of the enabled links")
        for link, crystal in probe:
            low = await env.read(regs.calib(link, crystal))
            high = await env.read(regs.calib(link, crystal, True))
            check.eq(f"shadow of link {link} entry {crystal} after the swap (previous active)", high << 32 | low,
                     old[link][crystal].pack())

        # Enable link 3 again and read its shadow bank
        env.log.info("enable link 3 and read back its shadow bank")
        await env.write(regs.LINK_ENABLE, 0xF)
        await env.wait_cycles(40)
        for crystal in (0, 17):
            low = await env.read(regs.calib(3, crystal))
            high = await env.read(regs.calib(3, crystal, True))
            check.eq(f"shadow of re-enabled link 3 entry {crystal}", high << 32 | low, old[3][crystal].pack())
        check.finish()

    await watchdog(body(), 60000, "test_swap_with_disabled_link")


async def hold_time_base(env, check, cycles=100):
    """Put in a time base that the test can step, hold it, and return the held value."""
    env.timebase = SteppedTimeBase(env)
    return await held_time_base(env, check, cycles)


def step_time_base(env, value):
    """Move a held time base forward to value."""
    assert env.timebase.held and value >= env.timebase.now
    env.timebase.doubled = 2 * value
    env.log.info("held time base stepped to 0x%012x at cycle %d", value & TIME_MASK, env.cycle)


# Local crystal of the swap probes, and the entry of the incoming bank that rejects its raw energy of 420
SWAP_PROBE = 5


@cocotb.test()
async def test_swap_completes_per_lane(dut):
    """Bank selection: each lane completes a pending swap on its own. The time base is held, the swap armed, and the
    time base stepped past S + HORIZON. Lanes 0 and 1 get a heartbeat at S + HORIZON, so their floors reach S, while
    lanes 2 and 3 stay behind. SWAP_PENDING stays set and
    SWAP_DONE stays clear, shadow writes are refused on every link, and a host read returns the outgoing entry on
    links 0 and 1 and the incoming entry on links 2 and 3. A single at raw S - 200 is counted in CALIB_LATE on lanes 0
    and 1 and calibrated with the outgoing bank on lanes 2 and 3, and a single at raw S + 200 uses the incoming bank
    on every lane, which rejects its energy. Heartbeats at S + HORIZON on lanes 2 and 3 then complete the swap."""
    env = Env(dut, seed=405)

    async def body():
        bench, check, _ = await bench_up(env, 405)
        cpl = bench.scanner.crystals_per_link
        horizon = bench.cfg.horizon
        outgoing = [entries[SWAP_PROBE] for entries in bench.calib]

        # Load the incoming bank, whose probe entry keeps only energies from 800 up
        incoming = []
        for entries in bench.calib:
            table = dict(entries)
            table[SWAP_PROBE] = dataclasses.replace(entries[SWAP_PROBE], energy_gain=1024, energy_offset=0,
                                                    window_low=800, window_high=1023)
            incoming.append(table)
        await bench.load_shadow(incoming)
        for link in range(env.links):
            check.true(f"link {link}: raw energy 420 kept by the outgoing entry and rejected by the incoming one",
                       outgoing[link].apply(0, 420)[2] and not incoming[link][SWAP_PROBE].apply(0, 420)[2])

        # Hold the time base with every link quiet, and arm the swap just ahead of it
        await quiet_links(env)
        held = await hold_time_base(env, check)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = held + 3000
        await bench.arm(start, start + 20000, 0x50, swap=True)
        check.true("SWAP_PENDING after the swap arm", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        before = [await env.link_counters(link) for link in range(env.links)]

        # Step the held time base past S + HORIZON, so that it leads every time the test sends
        step_time_base(env, start + horizon + 1000)
        await env.wait_cycles(4)

        # Complete the swap on lanes 0 and 1 only
        for link in (0, 1):
            await send(env, link, lk.heartbeat_packet(env.next_sequence(link), start + horizon))
        await env.wait_cycles(40)
        check.true("SWAP_PENDING with lanes 2 and 3 behind S", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        status = await env.read(regs.INT_STATUS)
        check.eq(f"SWAP_DONE with lanes 2 and 3 behind S (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE, 0)
        for link in range(env.links):
            expected = outgoing[link] if link < 2 else incoming[link][SWAP_PROBE]
            check.eq(f"link {link} shadow entry with lanes 0 and 1 complete", await read_entry(env, link, SWAP_PROBE),
                     expected.pack())
        for link in (0, 3):
            value = dataclasses.replace(outgoing[link], energy_gain=1111).pack()
            check.eq(f"link {link} shadow low word write while pending",
                     await env.write_resp(regs.calib(link, 9), value & 0xFFFFFFFF), regs.SLVERR)
            check.eq(f"link {link} shadow high word write while pending",
                     await env.write_resp(regs.calib(link, 9, True), value >> 32), regs.SLVERR)
        env.log.info("lanes 0 and 1 completed the swap by cycle %d, lanes 2 and 3 pending", env.cycle)

        # Send a single on each side of S on every lane
        for link in range(env.links):
            probe = link * cpl + SWAP_PROBE
            await send(env, link, lk.singles_packet(env.next_sequence(link), [(probe, 420, start - 200),
                                                                              (probe, 420, start + 200)]))
        middle = [await env.link_counters(link) for link in range(env.links)]
        for link in range(env.links):
            env.log.info("link %d moves after the probe singles %s", link,
                         {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(middle[link], before[link])) if m})
            done = link < 2
            check_moves(check, f"singles at S - 200 and S + 200 with lane {link} {'complete' if done else 'pending'}",
                        link, middle[link], before[link],
                        {"PACKETS": 1 + done, "SINGLES": 2, "CALIB_LATE": int(done), "ENERGY_REJECTS": 1})
        check.true("SWAP_PENDING after the singles", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)

        # Complete the swap on lanes 2 and 3
        for link in (2, 3):
            await send(env, link, lk.heartbeat_packet(env.next_sequence(link), start + horizon))
        await env.wait_cycles(40)
        check.eq("SWAP_PENDING with every lane complete", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"SWAP_DONE with every lane complete (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        for link in range(env.links):
            check.eq(f"link {link} shadow entry after the swap", await read_entry(env, link, SWAP_PROBE),
                     outgoing[link].pack())

        # Let the time base run and the frame finish
        env.timebase.held = False
        await resume_links(env, 100)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(env.links, cpl))
        after = [await env.link_counters(link) for link in range(env.links)]
        for link in range(env.links):
            moved = dict(zip(lk.LINK_COUNTER_NAMES, moves(after[link], before[link])))
            check.eq(f"link {link} RELEASED, the single of the outgoing bank on a pending lane", moved["RELEASED"],
                     int(link >= 2))
            check.eq(f"link {link} LATE_SINGLES", moved["LATE_SINGLES"], 0)
            check.eq(f"link {link} CALIB_LATE at the end", moved["CALIB_LATE"], int(link < 2))
        check.finish()

    await watchdog(body(), 40000, "test_swap_completes_per_lane")


# Time offsets of local crystal 0 on each link, which a heartbeat word would select if taken as a single
HEARTBEAT_OFFSETS = (-1024, -1024, 1023, 1023)


SPREAD = 500


@cocotb.test()
async def test_heartbeat_passes_calibration(dut):
    """Calibration and Reorder: heartbeats pass calibration unchanged, and a heartbeat at h sets T to h. Local
    crystal 0, which a heartbeat word would address if read as a single, has a time offset of -1024 on links 0 and 1
    and +1023 on links 2 and 3, and an energy window that rejects every single. Each link gets a heartbeat at h, then
    singles calibrated 500 LSB before and after h - HORIZON: exactly the earlier is late, the later is released, and
    ENERGY_REJECTS stays still."""
    env = Env(dut, seed=406)

    async def body():
        bench = sc.Bench(env)
        for link, offset in enumerate(HEARTBEAT_OFFSETS):
            bench.calib[link][0] = CalibEntry(time_offset=offset, energy_gain=0, energy_offset=0, window_low=1023,
                                              window_high=1023)
        await bench.bring_up()
        check = sc.Checker(env.log)
        horizon = bench.cfg.horizon
        for link, entries in enumerate(bench.calib):
            check.true(f"link {link} local 0 rejects every energy",
                       not any(entries[0].apply(0, energy)[2] for energy in range(1024)))

        # Send a heartbeat at h on every quiet link, then the singles either side of h - HORIZON
        await quiet_links(env)
        before = [await env.link_counters(link) for link in range(env.links)]
        anchor = env.timebase.now - 500
        for link in range(env.links):
            env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), anchor), env.cycle)
        await env.wait_cycles(40)
        for link in range(env.links):
            singles = [own_single(bench, link, 3, anchor - horizon - SPREAD),
                       own_single(bench, link, 4, anchor - horizon + SPREAD)]
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), singles), env.cycle)
        await env.wait_until(lambda: all(link_idle(env, link) for link in range(env.links)), 400, "singles sent",
                             step=1)
        await env.wait_cycles(20)
        env.log.info("heartbeats at 0x%012x and singles sent by cycle %d", anchor & TIME_MASK, env.cycle)

        # Require a heartbeat shifted by the offset of local 0 to change the late count
        for offset in set(HEARTBEAT_OFFSETS):
            shifted = (anchor + offset - horizon) & TIME_MASK
            late = sum(precedes((anchor - horizon + side) & TIME_MASK, shifted) for side in (-SPREAD, SPREAD))
            check.true(f"a heartbeat shifted by {offset} gives the same late count", late != 1)

        # Let heartbeats release the kept singles, then compare
        await resume_links(env)
        for link in range(env.links):
            after = await env.link_counters(link)
            moved = dict(zip(lk.LINK_COUNTER_NAMES, moves(after, before[link])))
            check.eq(f"link {link} SINGLES", moved["SINGLES"], 2)
            check.eq(f"link {link} LATE_SINGLES with a local 0 offset of {HEARTBEAT_OFFSETS[link]}",
                     moved["LATE_SINGLES"], 1)
            check.eq(f"link {link} RELEASED", moved["RELEASED"], 1)
            check.eq(f"link {link} ENERGY_REJECTS", moved["ENERGY_REJECTS"], 0)
            check.eq(f"link {link} TIME_ERRORS", moved["TIME_ERRORS"], 0)
            env.log.info("link %d moves %s", link, {n: m for n, m in moved.items() if m})
        check.finish()

    await watchdog(body(), 40000, "test_heartbeat_passes_calibration")


# Calibration entries at the window edges and clamps, by local crystal, and the raw energies sent through each
WINDOW_ENTRIES = {
    40: (dict(energy_gain=1024, energy_offset=0, window_low=100, window_high=200), (99, 100, 101, 199, 200, 201)),
    41: (dict(energy_gain=2048, energy_offset=-1, window_low=1, window_high=1022), (0, 1, 511, 512)),
    42: (dict(energy_gain=4095, energy_offset=1023, window_low=1023, window_high=1023), (0, 1023)),
    43: (dict(energy_gain=0, energy_offset=-1024, window_low=0, window_high=0), (0, 1023)),
    44: (dict(energy_gain=1023, energy_offset=0, window_low=1, window_high=1022), (1, 2, 1023)),
    45: (dict(energy_gain=1025, energy_offset=0, window_low=1023, window_high=1023), (1022, 1023)),
    46: (dict(energy_gain=1024, energy_offset=-5, window_low=0, window_high=0), (0, 4, 5, 6)),
}


@cocotb.test()
async def test_energy_window_edges(dut):
    """Calibration: the energy window keeps window_low <= e_cal <= window_high, with e_cal clamped to 0 and 1023.
    Entries loaded through the host port put raw energies one below, on and one above both window edges, gains of
    0, 1023, 1025, 2048 and 4095 and offsets of -1024, -5, -1 and 1023 drive the sum below 0 and above 1023, and
    windows of one value take the clamped ends. Every link sends every case, and ENERGY_REJECTS and RELEASED equal
    the count made from the formula."""
    env = Env(dut, seed=407)

    async def body():
        bench = sc.Bench(env, sc.Config(identity_time=True))
        for entries in bench.calib:
            for local, (fields, _) in WINDOW_ENTRIES.items():
                entries[local] = CalibEntry(time_offset=0, **fields)
        await bench.bring_up()
        check = sc.Checker(env.log)
        cpl = bench.scanner.crystals_per_link
        cases = [(local, raw) for local, (_, raws) in WINDOW_ENTRIES.items() for raw in raws]
        outcomes = [calibrated_energy(WINDOW_ENTRIES[local][0], raw) for local, raw in cases]
        rejected = sum(1 for _, kept in outcomes if not kept)
        energies = sorted({energy for energy, _ in outcomes})
        check.true(f"cases miss a clamp or a window edge: energies {energies}",
                   {0, 1, 99, 100, 200, 201, 1022, 1023} <= set(energies))
        env.log.info("%d cases per link, %d rejected by the formula", len(cases), rejected)

        # Send every case on every quiet link
        await quiet_links(env)
        before = [await env.link_counters(link) for link in range(env.links)]
        now = env.timebase.now
        for link in range(env.links):
            singles = [(link * cpl + local, raw, now - 6000 + 40 * n) for n, (local, raw) in enumerate(cases)]
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), singles), env.cycle)
        await env.wait_until(lambda: all(link_idle(env, link) for link in range(env.links)), 400, "singles sent",
                             step=1)

        # Let heartbeats release the kept singles, then compare
        await resume_links(env)
        for link in range(env.links):
            moved = dict(zip(lk.LINK_COUNTER_NAMES, moves(await env.link_counters(link), before[link])))
            check.eq(f"link {link} SINGLES", moved["SINGLES"], len(cases))
            check.eq(f"link {link} ENERGY_REJECTS", moved["ENERGY_REJECTS"], rejected)
            check.eq(f"link {link} RELEASED", moved["RELEASED"], len(cases) - rejected)
            check.eq(f"link {link} LATE_SINGLES", moved["LATE_SINGLES"], 0)
            env.log.info("link %d moves %s", link, {n: m for n, m in moved.items() if m})
        check.finish()

    await watchdog(body(), 40000, "test_energy_window_edges")


@cocotb.test()
async def test_swap_arm_ends_late_check(dut):
    """Bank selection: arming a swap ends the late check of the previous swap. With the time base held 50,000 LSB
    past the first swap time S1, well short of its expiry at S1 + 2 * WATCHDOG_LIMIT, a single at raw S1 - 10,000 is
    counted in CALIB_LATE. A second swap is then armed at S2 ahead of the time base, and while it is pending a single
    at raw S1 - 20,000 on every link uses the active bank and is late behind the lane floor, so it counts in
    LATE_SINGLES and not in CALIB_LATE. Once the second swap completes, a single at raw S2 - 500 counts in CALIB_LATE
    again."""
    env = Env(dut, seed=408)

    async def body():
        bench, check, _ = await bench_up(env, 408)
        cpl = bench.scanner.crystals_per_link
        horizon = bench.cfg.horizon
        dump_cycles = 20000 + 2 * sc.stats.dump_beats(env.links, cpl)

        # Load the active tables into the shadow bank too, so both banks hold them
        await bench.load_shadow(bench.calib)
        await quiet_links(env)
        held = await hold_time_base(env, check)

        async def swap_frame(number, start):
            await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
            await bench.arm(start, start + 20000, number, swap=True)
            check.true(f"SWAP_PENDING after the arm of frame 0x{number:x}",
                       await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)

        async def complete(floor):
            """Step the time base and send heartbeats that take every lane floor to floor, which completes the swap
            and closes the frame."""
            step_time_base(env, floor + horizon + 10000)
            for link in range(env.links):
                env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), floor + horizon), env.cycle)
            await env.wait_irq(regs.IRQ_FRAME_DONE, dump_cycles)
            check.eq("SWAP_PENDING after frame done", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
            status = await env.read(regs.INT_STATUS)
            check.true(f"SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)

        async def probe(what, raw, expected):
            before = [await env.link_counters(link) for link in range(env.links)]
            for link in range(env.links):
                env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [(link * cpl + 7, 420, raw)]),
                                 env.cycle)
            await env.wait_until(lambda: all(link_idle(env, link) for link in range(env.links)), 400,
                                 f"{what} sent", step=1)
            await env.wait_cycles(30)
            for link in range(env.links):
                check_moves(check, what, link, await env.link_counters(link), before[link],
                            {"PACKETS": 1, "SINGLES": 1, **expected})
            env.log.info("%s: raw 0x%012x, every link moved %s", what, raw & TIME_MASK, expected)

        # Complete a first swap at S1 and keep its late check on
        first = held + 100000
        await swap_frame(0x60, first)
        await complete(first + 40000)
        timebase = env.timebase.now
        check.true("time base past the expiry of the first late check", timebase - first < 2 * bench.cfg.watchdog_limit)
        await probe("single before S1 with its late check on", first - 10000, {"CALIB_LATE": 1})

        # Arm a second swap ahead of the time base, and probe while it is pending
        second = timebase + 2000
        await swap_frame(0x61, second)
        await probe("single before S1 with the second swap pending", first - 20000, {"LATE_SINGLES": 1})
        check.true("SWAP_PENDING after the probe", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)

        # Complete the second swap, whose own late check then drops a single before S2
        await complete(second + 40000)
        await probe("single before S2 with its late check on", second - 500, {"CALIB_LATE": 1})

        # Let the time base run again
        env.timebase.held = False
        await resume_links(env, 100)
        check.finish()

    await watchdog(body(), 60000, "test_swap_arm_ends_late_check")


# Steps of the time base in consecutive cycles, 2^47 + 2^43 LSB in all
STEP_BURST = ((1 << 45) + (1 << 41),) * 4
BURST_GAP_CYCLES = 400
SWAP_LEAD = 40_000
SWAP_FRAME_LSB = 300_000

# Local crystals whose two banks keep opposite raw energies: the outgoing bank keeps 0 to 499 and the incoming one
# 466 to 1023, with their own time offsets
BANK_PROBES = (3, 11, 19, 27, 35, 43, 51, 59)
OUTGOING_PROBE = CalibEntry(time_offset=-300, energy_gain=1024, energy_offset=0, window_low=0, window_high=499)
INCOMING_PROBE = CalibEntry(time_offset=300, energy_gain=1100, energy_offset=0, window_low=500, window_high=1023)
# Twice as many low energies as high ones, so the counts tell the banks apart
LOW_ENERGIES = range(400, 460, 5)
HIGH_ENERGIES = range(520, 550, 5)


def incoming_tables(bench):
    """Shadow tables with their own time offsets, gains and windows, and the probe entries."""
    tables = []
    for entries in bench.calib:
        table = {local: CalibEntry(time_offset=-entry.time_offset, energy_gain=entry.energy_gain + 60,
                                   energy_offset=entry.energy_offset + 7, window_low=310, window_high=720)
                 for local, entry in entries.items()}
        table.update({local: INCOMING_PROBE for local in BANK_PROBES})
        tables.append(table)
    return tables


def probe_packets(env, bench, link, now):
    """Two packets of probe singles stamped 100 LSB apart from 3,000 LSB behind now, low raw energies first."""
    cpl = bench.scanner.crystals_per_link
    energies = list(LOW_ENERGIES) + list(HIGH_ENERGIES)
    entries = [(link * cpl + BANK_PROBES[n % len(BANK_PROBES)], energy, now - 3000 + 100 * n)
               for n, energy in enumerate(energies)]
    return [lk.singles_packet(env.next_sequence(link), entries[:len(LOW_ENERGIES)]),
            lk.singles_packet(env.next_sequence(link), entries[len(LOW_ENERGIES):])]


def bank_outcome(entry):
    """Rejects and kept singles of the probe energies through one bank entry."""
    kept = sum(entry.apply(0, energy)[2] for energy in list(LOW_ENERGIES) + list(HIGH_ENERGIES))
    return {"ENERGY_REJECTS": len(LOW_ENERGIES) + len(HIGH_ENERGIES) - kept, "RELEASED": kept}


async def bank_after_steps(dut, seed, bursts):
    """Arm a swap frame SWAP_LEAD LSB ahead of the time base with every link quiet, so that no lane floor moves,
    step the time base in each burst of consecutive cycles with BURST_GAP_CYCLES between bursts, and then send
    probe singles stamped after the steps on every link. The probes must take the incoming bank, and the swap frame
    and a frame after it must equal the model."""
    env = Env(dut, seed=seed)
    rng = np.random.default_rng(seed)
    bench = sc.Bench(env)
    for entries in bench.calib:
        entries.update({local: OUTGOING_PROBE for local in BANK_PROBES})
    await bench.bring_up()
    check = sc.Checker(env.log)
    env.timebase = ScheduledTimeBase(env)
    tables = incoming_tables(bench)
    await bench.load_shadow(tables)
    bench.shadow = tables
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)

    # Arm the swap frame with every link quiet
    await quiet_links(env)
    start = env.timebase.now + SWAP_LEAD
    number = bench.frame_number
    bench.frame_number += 1
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    await bench.arm(start, start + SWAP_FRAME_LSB, number, swap=True)
    bench.marks = env.marks()
    bench.swap_time = start
    bench.swaps.append((start, bench.marks, tables))
    frame = sc.stream.Frame(start, start + SWAP_FRAME_LSB, number)
    status = await env.read(regs.STATUS)
    check.true(f"SWAP_PENDING clear before the steps (STATUS 0x{status:x})", status & regs.ST_SWAP_PENDING)

    # Step the time base, each burst in consecutive cycles
    for index, burst in enumerate(bursts):
        first = env.cycle + 4
        for offset, lsb in enumerate(burst):
            env.timebase.step(first + offset, lsb)
        await env.wait_cycles(len(burst) + 4)
        env.log.info("burst %d of %d steps from cycle %d: time base 0x%x LSB past S", index + 1, len(burst), first,
                     env.timebase.now - start)
        await env.wait_cycles(BURST_GAP_CYCLES)
    past = env.timebase.now - start
    check.true(f"time base only 0x{past:x} LSB past S after the steps", past >= 1 << 47)

    # Send the probes and let heartbeats release the kept ones
    before = [await env.link_counters(link) for link in range(env.links)]
    now = env.timebase.now
    for link in range(env.links):
        for words in probe_packets(env, bench, link, now):
            env.queue_packet(link, words, env.cycle)
    await env.wait_until(lambda: all(link_idle(env, link) for link in range(env.links)), 2000, "probes sent",
                         step=1)
    await resume_links(env)
    after = [await env.link_counters(link) for link in range(env.links)]

    # Expect the incoming bank by the calibration formula
    expected = bank_outcome(INCOMING_PROBE)
    outgoing = bank_outcome(OUTGOING_PROBE)
    assert expected != outgoing, f"the probes do not tell the banks apart ({expected})"
    for link in range(env.links):
        moved = dict(zip(lk.LINK_COUNTER_NAMES, moves(after[link], before[link])))
        env.log.info("link %d: probes moved ENERGY_REJECTS %d, RELEASED %d, CALIB_LATE %d, LATE_SINGLES %d, "
                     "TIME_ERRORS %d (incoming bank %s, outgoing bank %s)", link, moved["ENERGY_REJECTS"],
                     moved["RELEASED"], moved["CALIB_LATE"], moved["LATE_SINGLES"], moved["TIME_ERRORS"], expected,
                     outgoing)
        for name in ("ENERGY_REJECTS", "RELEASED"):
            check.eq(f"link {link}: probes {name}", moved[name], expected[name])
        for name in ("CALIB_LATE", "LATE_SINGLES", "TIME_ERRORS"):
            check.eq(f"link {link}: probes {name}", moved[name], 0)

    # Check the swap frame, which the steps passed with no single inside
    try:
        await finish_frame(bench, frame, 20000 + DUMP_CYCLES)
    except AssertionError as error:
        check.true(f"swap frame: {error}", False)
        check.finish()
    status = await env.read(regs.INT_STATUS)
    check.true(f"SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
    check.eq("SWAP_PENDING after the swap frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
    sub, prediction, stage, _ = await full_check(bench, frame)
    check.errors += [f"swap frame: {e}" for e in sub.errors]
    check.true("the model has a single inside the swap frame", not prediction.inside)
    env.log.info("swap frame: AFTER_STOP %d, model %d", stage[IDX["AFTER_STOP"]],
                 prediction.stage[IDX["AFTER_STOP"]])
    bench.swap_done()

    # Run a frame with the incoming bank active
    bench.zero_histograms()
    try:
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=2500,
                                      done_limit=20000 + DUMP_CYCLES)
    except AssertionError as error:
        check.true(f"frame after the steps: {error}", False)
        check.finish()
    sub, prediction, stage, _ = await full_check(bench, frame)
    check.errors += [f"frame after the steps: {e}" for e in sub.errors]
    every_link_inside(check, "frame after the steps", prediction, env.links)
    env.log.info("frame after the steps: %d singles merged, %d prompt pairs, %d mismatches in all",
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(check.errors))
    check.finish()


@cocotb.test()
async def test_bank_after_steps_while_pending(dut):
    """Bank selection: with every link quiet, a swap frame is armed 40,000 LSB ahead of the time base, and four
    steps in consecutive cycles take the time base 2^47 + 2^43 LSB forward while every lane floor still precedes S.
    Probe singles stamped after the steps on every link take the incoming bank, which keeps the probes' raw energies
    that the outgoing bank rejects and rejects the others. The swap frame passes with no single inside, SWAP_DONE is
    raised, and the swap frame and a frame after it equal the model."""
    await watchdog(bank_after_steps(dut, 1201, [STEP_BURST]), 90000, "test_bank_after_steps_while_pending")


@cocotb.test()
async def test_bank_after_steps_past_2_48(dut):
    """As test_bank_after_steps_while_pending, with a second burst of the same four steps 400 cycles after the
    first, so that the time base lies 2^48 + 2^44 LSB past where it stood and the era of the time base wraps before
    the probes."""
    await watchdog(bank_after_steps(dut, 1213, [STEP_BURST, STEP_BURST]), 90000,
                   "test_bank_after_steps_past_2_48")


# Swap frame whose arm handshake is followed by a step of the time base past S
RIGHT_AFTER_LEAD = 1 << 20
RIGHT_AFTER_STEP = 1 << 21
RIGHT_AFTER_FRAME_LSB = (1 << 20) + 800_000
RIGHT_AFTER_FRAME_CYCLES = 2500


@cocotb.test()
async def test_step_right_after_swap_arm(dut):
    """A swap frame is armed 2^20 LSB ahead of the time base with every link quiet, and the time base steps 2^21 LSB
    forward in the cycle after the CONTROL write handshake, so S lies behind it when the arm passes. Singles then
    follow on every link. The frame opens at once, its singles take the incoming bank, SWAP_DONE comes before
    FRAME_DONE, and a next swap arm is accepted. Both frames equal the model."""
    env = Env(dut, seed=1307)

    async def body():
        rng = np.random.default_rng(1307)
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        env.timebase = ScheduledTimeBase(env)
        tables = incoming_tables(bench)
        await bench.load_shadow(tables)
        bench.shadow = tables
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE | regs.IRQ_SWAP_DONE)

        # Plan the handshake, the step in the cycle after it and the frame
        await quiet_links(env)
        watch = PortWatch(env)
        write_delay, _ = await issue_delays(env, watch)
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        handshake_cycle = env.cycle + 120
        start = env.timebase.at(handshake_cycle) + RIGHT_AFTER_LEAD
        env.timebase.step(handshake_cycle + 1, RIGHT_AFTER_STEP)
        frame = sc.stream.Frame(start, start + RIGHT_AFTER_FRAME_LSB, bench.frame_number)
        bench.frame_number += 1
        for register, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                                (regs.FRAME_STOP_LO, frame.stop & 0xFFFFFFFF),
                                (regs.FRAME_STOP_HI, frame.stop >> 32 & 0xFFFF), (regs.FRAME_NUMBER, frame.number)):
            await env.write(register, value)
        assert env.cycle < handshake_cycle - write_delay - 4, f"frame registers written only by cycle {env.cycle}"

        # Arm with the swap
        handshake, response = await timed_write(env, watch, handshake_cycle - write_delay, regs.CONTROL,
                                                regs.CTRL_ARM | regs.CTRL_SWAP)
        watch.stop()
        bench.marks = env.marks()
        bench.swap_time = start
        bench.swaps.append((start, bench.marks, tables))
        error = await env.read(regs.ARM_ERROR)
        env.log.info("frame %d armed at cycle %d with S 0x%012x, time base stepped 0x%x LSB in cycle %d, now 0x%x LSB "
                     "past S, ARM_ERROR 0x%x", frame.number, handshake, start & TIME_MASK, RIGHT_AFTER_STEP,
                     handshake_cycle + 1, env.timebase.now - start, error)
        assert handshake == handshake_cycle, f"arm handshake at cycle {handshake}, planned for {handshake_cycle}"
        assert (response, error) == (regs.OKAY, 0), f"swap frame arm refused (ARM_ERROR 0x{error:x})"

        # Wake the links and send the frame's traffic
        await resume_links(env, cycles=20)
        status = await env.read(regs.STATUS)
        check.true(f"frame not open 20 cycles after the links woke (STATUS 0x{status:x})", status & regs.ST_OPEN)
        first = env.cycle + 2
        last = first + RIGHT_AFTER_FRAME_CYCLES + 600
        events, _ = bench.phantom(rng, env.timebase_of_cycle(first + 50), frame.stop + 120000, 6e6, 3e6)
        bench.plan(events, rng, first, last)
        env.log.info("traffic planned for cycles %d to %d (%d events)", first, last, len(events))

        # Expect SWAP_DONE ahead of FRAME_DONE
        status = await env.wait_irq(regs.IRQ_SWAP_DONE, 4000)
        env.log.info("SWAP_DONE at cycle %d, INT_STATUS 0x%x", env.cycle, status)
        check.eq("FRAME_DONE raised before SWAP_DONE", status & regs.IRQ_FRAME_DONE, 0)
        try:
            await finish_frame(bench, frame, RIGHT_AFTER_FRAME_CYCLES + 20000 + DUMP_CYCLES)
        except AssertionError as error:
            check.true(f"swap frame: {error}", False)
            check.finish()
        check.eq("SWAP_PENDING after the swap frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += [f"swap frame: {e}" for e in sub.errors]
        every_link_inside(check, "swap frame", prediction, env.links)
        env.log.info("swap frame: %d singles merged, %d prompt pairs", stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]])
        bench.swap_done()

        # Arm the next frame with a swap back to the outgoing bank
        bench.zero_histograms()
        try:
            frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=2500,
                                          done_limit=20000 + DUMP_CYCLES, swap=True)
        except AssertionError as error:
            check.true(f"next swap frame: {error}", False)
            check.finish()
        status = await env.read(regs.INT_STATUS)
        check.true(f"SWAP_DONE not raised by the next swap frame (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_SWAP_DONE)
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += [f"next swap frame: {e}" for e in sub.errors]
        every_link_inside(check, "next swap frame", prediction, env.links)
        env.log.info("next swap frame: %d singles merged, %d mismatches in all", stage[IDX["MERGED"]],
                     len(check.errors))
        check.finish()

    await watchdog(body(), 90000, "test_step_right_after_swap_arm")
