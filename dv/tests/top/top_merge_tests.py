"""Merge and frame gate tests of bx_top at 4 links"""

import dataclasses
import os
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import scenario as sc
from env import Env, watchdog
from model import build as bx_build
from model import lmode, pipeline, regs, stats, stimulus, stream
from model import link as lk
from model.calib import CalibBanks
from model.timebase import TIME_MASK
from top_support import (ALL_LINKS, DUMP_CYCLES, ENABLE_GAPS, EnableWatch, FRAME_LENGTH, IDX, LINKS, LSB_PER_CYCLE,
                         PRIME_ENTRY, PROBE, PROBE_ENTRY, PortWatch, RAMP_SINGLES, RAMP_STEP, frame_records, full_check,
                         point_and_line, probe_single, quiet_links, ramp_packets, reenable_rounds, settle,
                         stepped_bench_up, with_cycles)
from top_support import (STEPPED_LEAD, arm_ahead, arm_next, every_link_inside, finish_frame, quiet_across_steps,
                         step_time_base)
from top_support import NEAR_WRAP_LINK, run_behind_near_wrap

# Arm lead after a link enable
SHORT_LEAD = 64

# Build of the time base step cases, the shared 4-link build unless the wrapper names another
BUILD = bx_build.TOP_BUILDS[os.environ.get("BX_TOP_BUILD", "small")]
QUIET_LINK = 2

FRAME_SINGLES = 10


async def enable_then_arm(env, watch, cpl, number, lead, check):
    """Hold the time base, send a ramp of singles calibrated up to 1023 LSB ahead of it on links 0 to 2 while link 3
    is disabled, then write LINK_ENABLE to enable link 3 and CONTROL.ARM right behind it. Return the frame, ARM_ERROR
    and the stage counters read just before the two writes."""
    await quiet_links(env)
    await env.write(regs.LINK_ENABLE, 0x7)
    await env.wait_cycles(40)
    env.timebase.held = True
    held = env.timebase.now
    frame = sc.stream.Frame(held + lead, held + lead + FRAME_LENGTH, number)
    for register, value in ((regs.FRAME_START_LO, frame.start & 0xFFFFFFFF),
                            (regs.FRAME_START_HI, frame.start >> 32 & 0xFFFF),
                            (regs.FRAME_STOP_LO, frame.stop & 0xFFFFFFFF),
                            (regs.FRAME_STOP_HI, frame.stop >> 32 & 0xFFFF), (regs.FRAME_NUMBER, number),
                            (regs.INT_STATUS, regs.IRQ_ALL)):
        await env.write(register, value)

    # Send the ramp, which reaches the held time base plus 1023 after calibration
    first = env.cycle + 2
    for link in range(3):
        for words in ramp_packets(env, cpl, link, held):
            env.queue_packet(link, words, first)
    await env.wait_cycles(100)
    counters = await env.stage_counters()

    # Enable link 3 and arm with the shortest gap the host port allows
    count = len(watch.writes)
    enable = env.host.init_write(regs.LINK_ENABLE, (0xF).to_bytes(4, "little"))
    arm = env.host.init_write(regs.CONTROL, regs.CTRL_ARM.to_bytes(4, "little"))
    await enable.wait()
    await arm.wait()
    await settle(env)
    gap = watch.writes[count + 1] - watch.writes[count]
    check.eq(f"frame {number}: LINK_ENABLE and CONTROL responses", (int(enable.data.resp), int(arm.data.resp)),
             (regs.OKAY, regs.OKAY))
    error = await env.read(regs.ARM_ERROR)
    env.log.info("frame %d: arm %d cycles after the enable of link 3, lead %d LSB over the held time base "
                 "0x%012x: ARM_ERROR 0x%x", number, gap, lead, held & TIME_MASK, error)
    check.eq(f"frame {number}: ARM_ERROR of an arm with a lead of {lead} LSB", error,
             regs.ARM_ERR_TIMES if regs.arm_times_refused(frame.start, frame.stop, held) else 0)
    return frame, error, counters


async def run_after_arm(env, frame, cpl):
    """Let the time base run, send FRAME_SINGLES singles inside the frame on every link, and return their raw
    times."""
    env.timebase.held = False
    for link in range(env.links):
        env.auto_heartbeat[link] = True
    env.wake_lanes()
    raws = []
    for j in range(FRAME_SINGLES):
        for link in range(env.links):
            raw = frame.start + 20000 + 25000 * j + 100 * link
            cycle = env.cycle + int((raw + 200 - env.timebase.now) / 325.5) + 1
            env.queue_packet(link, probe_single(env, cpl, link, PROBE, raw), cycle)
            raws.append(raw)
    return raws


@cocotb.test()
async def test_identical_stamps(dut):
    """Equal calibrated times on different links and within one link."""
    env = Env(dut, seed=14)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(14)
        cpl = bench.scanner.crystals_per_link

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 3e6, 1e6)
            t = start + 20000
            for group in range(40):
                links = [0, 1, 2, 3] if group % 2 == 0 else [1, 1, 3]
                for n, l in enumerate(links):
                    local = (group * 3 + n * 5) % 64
                    events.append(stimulus.Event(bench.raw_for(l, local, t), l * cpl + local, 400 + 7 * n))
                t += 30000
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=5000)
        check, prediction, _, _ = await full_check(bench, frame)
        merged = prediction.inside
        ties = sum(1 for a, b in zip(merged, merged[1:]) if a.time == b.time)
        check.true("model stream has no equal times", ties >= 40)
        env.log.info("%d equal-time neighbours in the merged stream", ties)
        check.finish()

    await watchdog(body(), 40000, "test_identical_stamps")


@cocotb.test()
async def test_between_frames_and_silent_frame(dut):
    """Singles before the first arm count as BETWEEN_FRAMES, and a frame of a few cycles with no single in it
    still opens, closes, dumps and raises FRAME_DONE."""
    env = Env(dut, seed=48)

    async def body():
        bench = sc.Bench(env)
        bench.ring.install()
        await env.reset()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(48)

        # Send singles with no frame armed since reset
        events, _ = bench.phantom(rng, env.timebase.now + 20000, env.timebase.now + 900_000, 6e6, 2e6)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 2800)
        await env.wait_until(env.links_idle, 6000, "end of traffic")
        await env.wait_cycles(300)
        stage, links = await bench.read_counters()
        released = sum(c[lk.RELEASED] for c in links)
        env.log.info("%d singles released and %d counted between frames", released, stage[IDX["BETWEEN_FRAMES"]])
        check.true("no single reached the merge before the first arm", stage[IDX["BETWEEN_FRAMES"]] > 0)
        check.eq("BETWEEN_FRAMES vs RELEASED summed over the links", stage[IDX["BETWEEN_FRAMES"]], released)
        for name in ("BEFORE_START", "AFTER_STOP", "MERGED"):
            check.eq(f"{name} before the first arm", stage[IDX[name]], 0)
        for link in range(4):
            receiver = lk.LinkRx(link, bench.scanner.crystals_per_link, bench.cfg.watchdog_limit,
                                 env.sent[link][0][2] if env.sent[link] else 0)
            for word, last, timebase in env.sent[link]:
                receiver.feed(word, last, timebase & sc.TIME_MASK)
            check.eq(f"link {link} SINGLES before the first arm", links[link][lk.SINGLES],
                     receiver.counters[lk.SINGLES])

        # Arm a silent frame of 2,000 LSB between two heartbeats
        await env.wait_init_done()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        await bench.swap_frame()
        frame = await bench.run_frame([], rng, lead_cycles=900, frame_cycles=6)

        # Leave the link counters out, because the singles before the swap met an undefined active bank
        sub, prediction, stage, _ = await full_check(bench, frame, exact_links=[])
        check.errors += sub.errors
        records = frame_records(bench, frame)
        check.eq("records of the silent frame", [lmode.decode(r)["type"] for r in records],
                 ["frame_open", "frame_close"])
        check.eq("MERGED of the silent frame", stage[IDX["MERGED"]], 0)
        check.finish()

    await watchdog(body(), 30000, "test_between_frames_and_silent_frame")


@cocotb.test()
async def test_arm_lead_after_enable(dut):
    """With the time base held and singles calibrated up to 1023 LSB ahead of it passing the merge, link 3 is
    enabled and a frame armed right behind the enable. An arm with a lead of 64 LSB is refused with ARM_ERROR bit 2
    and changes nothing. An arm at the shortest lead is accepted, and its frame holds every single sent inside it
    and counts none in AFTER_STOP."""
    env = Env(dut, seed=93)

    async def body():
        bench, check = await stepped_bench_up(env, sc.Config(horizon=1, identity_time=True))
        watch = PortWatch(env)
        cpl = bench.scanner.crystals_per_link
        limit = 20000 + 2 * sc.stats.dump_beats(env.links, cpl)
        accepted = 0
        for lead in (SHORT_LEAD, regs.ARM_LEAD_MIN):
            number = bench.frame_number
            bench.frame_number += 1
            frame, error, before = await enable_then_arm(env, watch, cpl, number, lead, check)
            what = f"frame {number} (lead {lead})"

            # Check that a refused arm changed nothing
            if error:
                after = await env.stage_counters()
                status = await env.read(regs.STATUS)
                check.eq(f"{what}: STATUS.ARMED after the refused arm", status & regs.ST_ARMED, 0)
                check.true(f"{what}: ARM_REFUSED not raised", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
                check.true(f"{what}: stage counters cleared by the refused arm ({before} then {after})",
                           all(a >= b for a, b in zip(after, before)) and after[IDX["MERGED"]] == before[IDX["MERGED"]])
                check.eq(f"{what}: HORIZON write after the refused arm", await env.write_resp(regs.HORIZON, 1),
                         regs.OKAY)
                await run_after_arm(env, frame, cpl)
                await env.wait_cycles(2000)
                check.eq(f"{what}: STATUS.ARMED after the traffic", await env.read(regs.STATUS) & regs.ST_ARMED, 0)
                continue

            # Run the frame and compare its counters with the singles the model places inside it
            accepted += 1
            raws = await run_after_arm(env, frame, cpl)
            await env.wait_irq(regs.IRQ_FRAME_DONE, limit)
            stage = await env.stage_counters()
            inside = sum(1 for raw in raws if frame.contains(PROBE_ENTRY.apply(raw, 420)[0]))
            held = frame.start - lead
            ramp = [PRIME_ENTRY.apply(raw, 420)[0] for _ in range(3) for raw in
                    range(held - RAMP_STEP * (RAMP_SINGLES - 1), held + 1, RAMP_STEP)]
            ramp_inside = sum(1 for time in ramp if frame.contains(time))
            env.log.info("%s: MERGED %d, AFTER_STOP %d, BEFORE_START %d, %d singles sent inside the frame", what,
                         stage[IDX["MERGED"]], stage[IDX["AFTER_STOP"]], stage[IDX["BEFORE_START"]], inside)
            check.eq(f"{what}: AFTER_STOP", stage[IDX["AFTER_STOP"]], 0)
            # Ramp singles inside the frame count when they reach the gate after the arm, which timing decides
            check.true(f"{what}: MERGED {stage[IDX['MERGED']]}, outside the {inside} singles sent inside the frame "
                       f"plus up to {ramp_inside} of the ramp", inside <= stage[IDX["MERGED"]] <= inside + ramp_inside)
            await bench.ring.poll()
        check.eq("arms accepted", accepted, 1)
        watch.stop()
        check.finish()

    await watchdog(body(), 60000, "test_arm_lead_after_enable")


@cocotb.test()
async def test_reenable_before_arm(dut):
    """A link is disabled and enabled again 1 to 64 cycles later while its source keeps sending, and a frame is
    armed at once with its start close to the time base. Every single inside the frame equals the model."""
    env = Env(dut, seed=81)
    rounds = [(2, gap, 1, 48, 12) for gap in ENABLE_GAPS]
    await watchdog(reenable_rounds(env, 81, rounds), 12000 + len(rounds) * (8000 + DUMP_CYCLES),
                   "test_reenable_before_arm")


@cocotb.test()
async def test_reenable_random(dut):
    """Random links, gaps, double toggles, packet cuts and leads of the link re-enable before an arm."""
    env = Env(dut, seed=85)
    rand = random.Random(85)
    rounds = [(rand.randrange(LINKS), rand.randrange(1, 41), rand.choice((1, 1, 2)), rand.choice((16, 48, 96)),
               rand.choice((8, 12, 40))) for _ in range(8)]
    env.log.info("rounds (link, gap, toggles, cut of the other links, extra lead): %s", rounds)
    await watchdog(reenable_rounds(env, 85, rounds), 12000 + len(rounds) * (8000 + DUMP_CYCLES),
                   "test_reenable_random")


@cocotb.test()
async def test_gate_floor_ahead_of_timebase(dut):
    """Every lane sends heartbeats 40,000 LSB ahead of the time base with HORIZON 1, so the merge floor leads it.
    A frame whose stop lies before the next floor opens and closes at once with nothing inside, when the floor
    taken before the arm is inside the frame, when it is just before the start, and when a link enabled just
    before the arm steps the floor back behind the start. A normal frame follows."""
    env = Env(dut, seed=84)
    ahead, period, toggled = 40000, 128, 3
    # Heartbeat whose floor is the last item before each arm, the start's offset from that floor, and whether a
    # link is disabled and enabled again just before the arm
    cases = ((4, -100, False), (44, 100, False), (84, -100, True))
    beats = cases[-1][0] + 8

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(84)
        check = sc.Checker(env.log)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Stop the automatic heartbeats and wait for every link to go quiet
        await env.write(regs.HORIZON, 1)
        for l in range(LINKS):
            env.auto_heartbeat[l] = False
        await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 2000,
                             "links quiet", step=4)

        # Predict from here on, every link between packets, because the model takes one HORIZON
        quiet = env.marks()
        settings = dataclasses.replace(bench.settings, horizon=1)
        enable_watch = EnableWatch(env, ALL_LINKS)

        # Send heartbeats ahead of the time base on every link in the same cycle
        first = env.cycle + 200
        times = []
        for k in range(beats):
            cycle = first + k * period
            time = env.timebase_of_cycle(cycle) + ahead
            times.append(time)
            for l in range(LINKS):
                env.queue_packet(l, lk.heartbeat_packet(env.next_sequence(l), time), cycle)

        for beat, offset, toggle in cases:
            # Put the frame next to the floor of one heartbeat and stop it before the next one's
            floor = times[beat] - 1
            start = floor + offset
            stop = start + int(period * LSB_PER_CYCLE / 2)
            what = f"frame with the floor before the arm {'inside' if offset < 0 else 'before the start'}"
            what += f" and link {toggled} enabled just before the arm" if toggle else ""
            number = bench.frame_number
            bench.frame_number += 1
            for address, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF),
                                   (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                                   (regs.FRAME_STOP_LO, stop & 0xFFFFFFFF), (regs.FRAME_STOP_HI, stop >> 32 & 0xFFFF),
                                   (regs.FRAME_NUMBER, number)):
                await env.write(address, value)
            await env.wait_cycles(first + beat * period + period // 2 - env.cycle)
            if toggle:
                await env.write(regs.LINK_ENABLE, ALL_LINKS & ~(1 << toggled))
                await env.write(regs.LINK_ENABLE, ALL_LINKS)
            await env.write(regs.CONTROL, regs.CTRL_ARM)
            marks, armed_at = env.marks(), env.timebase.now
            lead = start - env.timebase.now
            check.eq(f"{what}: ARM_ERROR", await env.read(regs.ARM_ERROR), 0)
            env.log.info("frame %d armed at cycle %d, %d cycles after heartbeat %d: start %d LSB ahead of the time "
                         "base and %d LSB from the floor, frame %d LSB, next floor %d LSB past the start", number,
                         env.cycle, env.cycle - first - beat * period, beat, lead, offset, stop - start,
                         times[beat + 1] - 1 - start)
            frame = stream.Frame(start, stop, number)
            await env.wait_irq(regs.IRQ_FRAME_DONE, 3000 + DUMP_CYCLES)
            env.log.info("frame %d done at cycle %d", number, env.cycle)

            # Predict the frame from the heartbeats and the enable changes
            banks = []
            for entries in bench.calib:
                banks.append(CalibBanks(settings.horizon, settings.watchdog_limit))
                banks[-1].active = dict(entries)
            enables = [[dataclasses.replace(c, index=c.index - quiet[l]) for c in enable_watch.changes[l]]
                       for l in range(LINKS)]
            words = [with_cycles(env, env.sent[l][quiet[l]:]) for l in range(LINKS)]
            prediction = pipeline.predict(settings, words, banks, frame,
                                          hist_initial={0: {}, 1: {}}, marks=[m - q for m, q in zip(marks, quiet)],
                                          enables=enables, armed_at=armed_at)
            check.true(f"{what}: {len(prediction.at_risk)} singles whose outcome depends on timing",
                       not prediction.at_risk)
            check.eq(f"{what}: frame done vs the model's gate closing the frame", True, prediction.gate_closed)

            # Compare the records and the gate counters
            await env.wait_cycles(200)
            await bench.ring.poll()
            records = frame_records(bench, frame)
            check.eq(f"{what}: records", [lmode.decode(r) for r in records],
                     [lmode.decode(r) for r in prediction.records])
            stage = await env.stage_counters()
            for name in ("BEFORE_START", "AFTER_STOP", "BETWEEN_FRAMES", "MERGED"):
                check.eq(f"{what}: {name}", stage[IDX[name]], prediction.stage[IDX[name]])
            check.eq(f"{what}: STATUS.ARMED, OPEN and CLOSING",
                     await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), 0)
            env.log.info("%s: model gate %s, %d records", what,
                         "opens and closes" if prediction.gate_opened and prediction.gate_closed else "stays armed",
                         len(prediction.records))

        # Return to heartbeats at the time base and run a frame with traffic
        enable_watch.stop()
        await env.wait_until(lambda: all(lane.ptr >= len(lane.words) for lane in env.lanes), 4000,
                             "end of the heartbeats ahead", step=16)
        await env.write(regs.HORIZON, bench.cfg.horizon)
        for l in range(LINKS):
            env.auto_heartbeat[l] = True
        env.wake_lanes()
        await env.wait_cycles(ahead // 300 + 200)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += [f"frame after: {e}" for e in sub.errors]
        check.finish()

    await watchdog(body(), 60000, "test_gate_floor_ahead_of_timebase")


@cocotb.test()
async def test_frame_with_no_link(dut):
    """A frame armed with every link disabled opens and closes at once and raises FRAME_DONE."""
    env = Env(dut, seed=62)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)

        # Disable every link and arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 200_000
        stop = start + 60_000
        env.log.info("arm a frame with no link enabled")
        await bench.arm(start, stop, 0x62)
        status = await env.wait_irq(regs.IRQ_FRAME_DONE,
                                    20000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link))
        check.true(f"FRAME_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_FRAME_DONE)
        check.eq("STATUS.ARMED, OPEN and CLOSING after the frame",
                 await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), 0)

        # Check the frame records and the gate counters
        await env.wait_cycles(200)
        records = sc.frames_of(bench.ring.records()).get(0x62, [])
        fields = [lmode.decode(r) for r in records]
        check.eq("records of the frame with no link", [f["type"] for f in fields], ["frame_open", "frame_close"])
        if len(fields) == 2:
            check.eq("frame open start and stop", (fields[0]["start"], fields[0]["stop"]),
                     (start & sc.TIME_MASK, stop & sc.TIME_MASK))
            check.eq("frame close stop", fields[1]["stop"], stop & sc.TIME_MASK)
        stage, _ = await bench.read_counters()
        for name in ("BEFORE_START", "AFTER_STOP", "BETWEEN_FRAMES", "MERGED"):
            check.eq(f"{name} of the frame with no link", stage[IDX[name]], 0)
        check.finish()

    await watchdog(body(), 60000, "test_frame_with_no_link")


@cocotb.test()
async def test_merge_waits_on_floor_at_equal_time(dut):
    """Merge and frame gate: the merge emits singles in key order (time, link, arrival), and a lane's single leaves
    only when no other enabled lane can still deliver an earlier key, which the lane floors decide. Reorder: a
    single at exactly the lane floor is not late.

    In each case singles at one time t arrive early on some links, while a holding link has sent only a heartbeat
    at t + HORIZON, so its floor is exactly t and it can still deliver a single at t. Singles at t on higher links
    must wait for the holder's own single at t, which comes 110 to 190 cycles later, and singles on lower links
    need not. Every pair of one case has the event time t, so the order of the event records is the order in which
    the singles left the merge. The records are compared with the model and with the pairs taken in link order."""
    env = Env(dut, seed=501)
    horizon = 8000
    cases = (
        ({0: 130}, (1, 2, 3)),
        ({1: 130}, (0, 2, 3)),
        ({2: 130}, (0, 1, 3)),
        ({3: 130}, (0, 1, 2)),
        ({1: 190, 2: 110}, (0, 3)),
        ({0: 110, 3: 190}, (1, 2)),
    )
    spacing = 320

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=horizon, identity_time=True, radial_bins=63))
        await bench.bring_up()
        cpl = bench.scanner.crystals_per_link
        start = env.timebase.now + 60000
        stop = start + int((len(cases) * spacing + 500) * 325.5)
        frame = sc.stream.Frame(start, stop, await arm_next(bench, start, stop))
        for link in range(env.links):
            env.auto_heartbeat[link] = False

        # Send each case with heartbeats chosen per lane
        expected = []
        first = env.cycle + 20
        for number, (holders, early) in enumerate(cases):
            base = first + number * spacing
            time = env.timebase_of_cycle(base) + 60000
            crystals = {}
            for link in range(env.links):
                column = (3 * number + 5 * link) % 16
                crystals[link] = link * cpl + column
            for link in early:
                env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [(crystals[link], 420, time)]), base)
                env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), time + 3 * horizon), base + 20)
            for link, delay in holders.items():
                env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), time + horizon), base + 20)
                env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [(crystals[link], 420, time)]),
                                 base + delay)
                env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), time + 3 * horizon),
                                 base + delay + 10)

            # Take the pairs in link order, the lower crystal first in each record
            order = [crystals[link] for link in range(env.links)]
            expected += [(time & TIME_MASK, min(a, b), max(a, b)) for i, a in enumerate(order) for b in order[i + 1:]]
            env.log.info("case %d at 0x%012x: links %s hold their floor at t, links %s send early", number,
                         time & TIME_MASK, sorted(holders), list(early))

        # Let the heartbeats run again after the last case
        await env.wait_until(lambda: env.cycle > first + len(cases) * spacing, 4000, "end of the cases", step=16)
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await finish_frame(bench, frame, 40000)

        check, prediction, stage, links = await full_check(bench, frame)
        seen = [(r["time"], r["crystal_a"], r["crystal_b"]) for r in map(lmode.decode, frame_records(bench, frame))
                if r["type"] == "event"]
        check.eq("event records in key order of their singles", seen, expected)
        check.eq("PROMPT_PAIRS", stage[IDX["PROMPT_PAIRS"]], len(expected))
        check.eq("LATE_SINGLES per link", [c[lk.LATE_SINGLES] for c in links], [0] * env.links)
        env.log.info("%d pairs in %d cases, records in key order", len(expected), len(cases))
        check.finish()

    await watchdog(body(), 40000, "test_merge_waits_on_floor_at_equal_time")


def build_bench(env):
    """Bench whose model takes its sizes from BUILD."""
    bench = sc.Bench(env)
    bench.settings = dataclasses.replace(bench.settings, **BUILD.sizes())
    env.log.info("build %s", BUILD)
    return bench


@cocotb.test()
async def test_quiet_lane_across_time_steps(dut):
    """Link 2 sends no single while the time base steps forward by 2^47 + 2^44 LSB in nine steps of 2^44, and every
    other link sends one single after each step. Every module sends heartbeats near the time base throughout. The
    next frame, armed 40,000 LSB ahead of the time base with singles on every link, equals the model."""
    env = Env(dut, seed=87)
    await watchdog(quiet_across_steps(env, build_bench(env), 87, [QUIET_LINK]), 90000,
                   "test_quiet_lane_across_time_steps")


@cocotb.test()
async def test_quiet_lanes_across_time_steps(dut):
    """As test_quiet_lane_across_time_steps, with no link sending a single while the time base steps."""
    env = Env(dut, seed=89)
    await watchdog(quiet_across_steps(env, build_bench(env), 89, range(LINKS)), 90000,
                   "test_quiet_lanes_across_time_steps")


# Lane item of bx_merge: kind, time, link, crystal, energy from the top bit down
ITEM_BITS = 2 + 48 + 5 + 18 + 10
ITEM_TIME_SHIFT = 5 + 18 + 10
HALF_RANGE = 1 << 47

# Pair rate of the frame whose engines back up behind the stalled memories
HELD_PAIR_RATE = 30e6


class MergeLaneWatch:
    """Watch the lane inputs and the output of bx_merge: the largest time move between two items a lane hands the
    merge, the sum of those moves, and the longest run of cycles in which the output is valid and not taken."""

    def __init__(self, env):
        self.env = env
        scope = env.dut.dut.u_merge
        self.lane_valid, self.lane_ready, self.lane_item = scope.lane_valid_i, scope.lane_ready_o, scope.lane_item_i
        self.out_valid, self.out_ready = scope.out_valid_o, scope.out_ready_i
        self.last = [None] * env.links
        self.largest = [0] * env.links
        self.total = [0] * env.links
        self.hold = 0
        self.longest_hold = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        item_mask = (1 << ITEM_BITS) - 1
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            taken = int(self.lane_valid.value) & int(self.lane_ready.value)
            if taken:
                items = int(self.lane_item.value)
                for lane in range(self.env.links):
                    if not taken >> lane & 1:
                        continue
                    time = (items >> (ITEM_BITS * lane) & item_mask) >> ITEM_TIME_SHIFT & TIME_MASK
                    if self.last[lane] is not None:
                        move = (time - self.last[lane]) & TIME_MASK
                        self.largest[lane] = max(self.largest[lane], move)
                        self.total[lane] += move
                    self.last[lane] = time
            if int(self.out_valid.value) and not int(self.out_ready.value):
                self.hold += 1
                self.longest_hold = max(self.longest_hold, self.hold)
            else:
                self.hold = 0

    def stop(self):
        self.task.cancel()


async def held_across_steps(env, bench, seed, frame_cycles=700):
    """Run a frame of dense pairs with both memories stalled from its arm, so the engines back up and hold the
    merge output, then step the time base forward by 2^47 + 2^44 LSB with the memories still stalled and every
    link sending heartbeats only. Release the memories and check that frame, and a frame armed after the steps,
    against the model."""
    rng = np.random.default_rng(seed)
    check = sc.Checker(env.log)
    await bench.bring_up()
    cpl = bench.scanner.crystals_per_link
    done_limit = 20000 + 2 * stats.dump_beats(env.links, cpl)
    watch = MergeLaneWatch(env)

    # Stall the memories and run the frame's traffic
    env.stall_memory(True)
    frame = await arm_ahead(bench, rng, point_and_line(bench, rng, pair_rate=HELD_PAIR_RATE, pre=0, post=0),
                            STEPPED_LEAD, frame_cycles)
    await env.wait_until(env.links_idle, 20000, "end of the frame's traffic")
    env.log.info("frame traffic sent by cycle %d, merge output held for %d cycles so far", env.cycle,
                 watch.longest_hold)

    # Step the time base behind the stalled memories
    held_from = env.cycle - watch.hold
    await step_time_base(bench, [], check)
    held = watch.hold
    env.log.info("steps done at cycle %d, merge output held for the last %d cycles, largest lane moves %s",
                 env.cycle, held, [hex(move) for move in watch.largest])
    check.true(f"merge output not held through the steps (held {held} cycles up to cycle {env.cycle}, steps from "
               f"cycle {held_from})", held > 0 and env.cycle - held <= held_from)

    # Release the memories and finish the frame
    env.stall_memory(False)
    await finish_frame(bench, frame, done_limit + frame_cycles + 20000)
    sub, prediction, stage, _ = await full_check(bench, frame)
    check.errors += [f"held frame: {e}" for e in sub.errors]
    far = [lane for lane, total in enumerate(watch.total) if total >= HALF_RANGE]
    env.log.info("held frame: %d singles merged, %d prompt pairs, lanes %s moved 2^47 LSB or more in all",
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], far)
    check.true(f"no lane moved 2^47 LSB or more in all (moves {[hex(m) for m in watch.total]})", far)
    check.true(f"a lane moved 2^47 LSB or more in one item (largest moves {[hex(m) for m in watch.largest]})",
               all(move < HALF_RANGE for move in watch.largest))

    # Run a frame after the steps on cleared histograms
    bench.zero_histograms()
    frame = await arm_ahead(bench, rng, point_and_line(bench, rng), STEPPED_LEAD, 3000)
    await finish_frame(bench, frame, done_limit + 4000)
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += [f"frame after the steps: {e}" for e in sub.errors]
    every_link_inside(check, "frame after the steps", prediction, env.links)
    for link in range(env.links):
        check.eq(f"link {link} TIME_ERRORS", links[link][lk.TIME_ERRORS], 0)
    env.log.info("frame after the steps: %d singles merged, %d mismatches in all", stage[IDX["MERGED"]],
                 len(check.errors))
    watch.stop()
    check.finish()


@cocotb.test()
async def test_held_lanes_across_time_steps(dut):
    """As test_quiet_lanes_across_time_steps, with the merge output held behind stalled memories from a frame of
    dense pairs until the time base has stepped, so the lane floors reach the merge 2^47 + 2^44 LSB past their
    last items in steps of less than 2^47 LSB."""
    env = Env(dut, seed=95)
    await watchdog(held_across_steps(env, build_bench(env), 95), 90000, "test_held_lanes_across_time_steps")


@cocotb.test()
async def test_arm_behind_near_wrap_step(dut):
    """A single of link 1 waits in the merge behind the floors of the quiet links 0, 2 and 3. The time base steps
    forward by about 2^48 - 1.4 * 10^5 LSB, which leaves no lane stalled, and a frame is armed in the next cycle,
    40,000 LSB ahead of it, with its start 20,000 LSB before the single modulo 2^48. On long times the single lies
    almost 2^48 LSB before the start and is counted in BEFORE_START. Links 0, 2 and 3 then send singles inside the
    frame, and the frame equals the model."""
    env = Env(dut, seed=231)
    traffic = [link for link in range(LINKS) if link != NEAR_WRAP_LINK]
    await watchdog(run_behind_near_wrap(env, 231, 20_000, False, traffic), 60000, "test_arm_behind_near_wrap_step")

