"""Borax-CP top-level tests"""

import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import coinc, lmode, lor, pipeline, regs, stats, stimulus
from model import link as lk
from model.calib import CalibEntry
from model.timebase import TIME_MASK

IDX = pipeline.STAGE


def frame_records(bench, frame):
    return sc.frames_of(bench.ring.records()).get(frame.number, [])


async def full_check(bench, frame, exact_links=None, skip_stage=(), exact=True):
    """Predict the frame and compare everything; return (check, prediction, stage, links)."""
    env = bench.env
    stage, links = await bench.read_counters()
    prediction = bench.predict(frame)
    check = sc.Checker(env.log)
    check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
               not prediction.at_risk)
    records = frame_records(bench, frame)
    env.log.info("frame %d: %d singles merged, %d prompt pairs, %d records, %d histogram counters",
                 frame.number, stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(records),
                 len(bench.histogram(sc.HIST_BASE_PROMPT)))
    if exact:
        sc.check_exact(check, bench, prediction, stage, links, records, exact_links, skip_stage)
    sc.check_invariants(check, bench, stage, links, records, bench.settings)
    if tb_env.STATS_BUILT:
        sc.check_stats(check, bench, prediction, stage, links)
    sc.memory_violations(check, env)
    for problem in bench.ring.check_buffers():
        check.true(problem, False)
    producer = await env.read(regs.RING_PRODUCER)
    check.eq("RING_PRODUCER vs producer index in memory", producer, bench.ring.produced())
    return check, prediction, stage, links


def point_and_line(bench, rng, pair_rate=8e6, single_rate=2e6, pre=200000, post=200000, links=None):
    def make(start, stop, first_time):
        begin = max(first_time, start - pre)
        events, _ = bench.phantom(rng, begin, stop + post, pair_rate, single_rate)
        if links is not None:
            events = [e for e in events if e.crystal // bench.scanner.crystals_per_link in links]
        return events
    return make


@cocotb.test()
async def test_e2e_point_and_line(dut):
    """One frame of a point and a line source with randoms, checked exactly against the model."""
    env = Env(dut, seed=11)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(20)
        rng = np.random.default_rng(11)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=6000)
        check, prediction, stage, _ = await full_check(bench, frame)
        env.log.info("model: %d prompt pairs binned, %d ring drops, %d radial drops", len(prediction.binned),
                     prediction.stage[IDX["RING_DROPS"]], prediction.stage[IDX["RADIAL_DROPS"]])
        check.true("phantom produced too few pairs to mean anything", len(prediction.binned) >= 50)
        check.finish()

    await watchdog(body(), 45000, "test_e2e_point_and_line")


@cocotb.test()
async def test_link_silent_frame(dut):
    """Link 2 stays silent for the whole frame; its lane stalls and the others are exact."""
    env = Env(dut, seed=12)
    env.auto_heartbeat[2] = False

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=40000))
        await bench.bring_up()
        rng = np.random.default_rng(12)
        frame = await bench.run_frame(point_and_line(bench, rng, links=(0, 1, 3)), rng, lead_cycles=900,
                                      frame_cycles=5000, traffic_links=[0, 1, 3])
        check, _, _, links = await full_check(bench, frame, exact_links=[0, 1, 3])
        check.eq("silent link PACKETS", links[2][lk.PACKETS], 0)
        check.true(f"silent link WATCHDOG {links[2][lk.WATCHDOG]}, expected at least 1", links[2][lk.WATCHDOG] >= 1)
        for l in (0, 1, 3):
            check.eq(f"link {l} WATCHDOG", links[l][lk.WATCHDOG], 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_WATCHDOG not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_WATCHDOG)
        check.finish()

    await watchdog(body(), 40000, "test_link_silent_frame")


@cocotb.test()
async def test_epoch_rollover_in_window(dut):
    """A frame across a 2^36 epoch boundary with pairs whose windows straddle it."""
    boundary = 0x12F << 36
    env = Env(dut, seed=13, timebase=boundary - 9_000_000)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        start_time = boundary - 1_200_000
        await env.wait_until(lambda: env.timebase.now >= start_time - 700_000, 40000, "time before the boundary")
        rng = np.random.default_rng(13)
        cpl = bench.scanner.crystals_per_link

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 6e6, 2e6)
            # pairs across the boundary, calibrated times set exactly
            for i, (d0, d1) in enumerate([(-200, 150), (-1, 0), (-300, 199), (-500, 0), (-10, 480)]):
                a_local, b_local = 16 + i, 32 + (i + 8) % 16
                ta = boundary + d0 + 20000 * (i % 2)
                events.append(stimulus.Event(bench.raw_for(0, a_local, ta), a_local, 420))
                events.append(stimulus.Event(bench.raw_for(2, b_local, ta + d1 - d0), 2 * cpl + b_local, 430))
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=0, frame_cycles=7000, start_time=start_time)
        check, prediction, _, _ = await full_check(bench, frame)
        across = [b for b in prediction.binned
                  if min(b.event_time, b.event_time + abs(b.tof)) < boundary <= b.event_time + abs(b.tof)]
        check.true("no model pair straddles the epoch boundary", len(across) >= 2)
        env.log.info("%d pairs straddle the epoch boundary", len(across))
        check.finish()

    await watchdog(body(), 75000, "test_epoch_rollover_in_window")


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
async def test_window_edge(dut):
    """Singles exactly on the window edge are inside, one LSB beyond are outside."""
    env = Env(dut, seed=15)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(15)
        cpl = bench.scanner.crystals_per_link
        w = bench.cfg.window

        def make(start, stop, first_time):
            events = []
            t = start + 15000
            for i in range(60):
                gap = (w, w + 1, 0, -w)[i % 4]
                la, lb = (0, 2) if i % 3 else (1, 3)
                ka, kb = (i * 7) % 64, (i * 11 + 3) % 64
                events.append(stimulus.Event(bench.raw_for(la, ka, t), la * cpl + ka, 420))
                events.append(stimulus.Event(bench.raw_for(lb, kb, t + gap), lb * cpl + kb, 410))
                t += 9000
            return events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
        check, prediction, _, _ = await full_check(bench, frame)
        edge = [b for b in prediction.binned if abs(b.tof) == w]
        check.true("model has no pair on the window edge", len(edge) >= 20)
        check.true("model paired singles one LSB beyond the window",
                   all(abs(b.tof) <= w for b in prediction.binned))
        check.finish()

    await watchdog(body(), 35000, "test_window_edge")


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
async def test_ring_fills_mid_frame(dut):
    """The host stops returning buffers in mid-frame; records are lost and counted, histograms stay exact.

    Which records are lost depends on timing, so the list mode is checked by invariants: the written events are
    an ordered subset of the model's, and written plus lost equals the model count per class.
    """
    env = Env(dut, seed=17)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=4, buffer_length=256))
        await bench.bring_up()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        rng = np.random.default_rng(17)

        async def hold_ring():
            await env.wait_cycles(2500)
            bench.ring.returning = False
            env.log.info("host stops returning buffers at cycle %d", env.cycle)
            await env.wait_cycles(2500)
            bench.ring.returning = True
            await bench.ring.give_back()
            env.log.info("host returns buffers again at cycle %d", env.cycle)

        async def toggle_gates():
            # gate edges before the stall, during the loss and after it
            base = env.cycle + 1300
            for n, offset in enumerate((0, 700, 2100, 2900, 3600, 4300, 5600)):
                env.plan_gate(base + offset, (n * 5 + 3) & 0xF)

        cocotb.start_soon(hold_ring())
        cocotb.start_soon(toggle_gates())
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=16e6), rng, lead_cycles=900,
                                      frame_cycles=6000)
        check, prediction, stage, links = await full_check(bench, frame, exact=False)
        records = frame_records(bench, frame)
        expected_events = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
        seen_events = [r for r in records if lmode.record_type(r) == lmode.EVENT]
        it = iter(expected_events)
        check.true("written events are not an ordered subset of the model's",
                   all(any(r == e for e in it) for r in seen_events))
        lost_p = stage[IDX["LOST_PROMPT"]]
        lost_d = stage[IDX["LOST_DELAYED"]]
        check.eq("events written + lost vs model", len(seen_events) + lost_p + lost_d, len(expected_events))
        check.true("no record was lost: the test did not fill the ring", lost_p > 0)
        check.eq("LOST_PROMPT register", await env.read(regs.LOST_PROMPT), lost_p)
        check.eq("LOST_DELAYED register", await env.read(regs.LOST_DELAYED), lost_d)
        check.eq("LOST_OTHER register", await env.read(regs.LOST_OTHER), stage[IDX["LOST_OTHER"]])
        losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
        check.true("no loss record after the loss", len(losses) >= 1)
        check.eq("loss records prompt total", sum(d["prompt"] for d in losses), lost_p)
        check.eq("loss records delayed total", sum(d["delayed"] for d in losses), lost_d)
        check.eq("loss records other total", sum(d["other"] for d in losses), stage[IDX["LOST_OTHER"]])
        for d in losses:
            check.eq("loss record frame number", d["frame"], frame.number)
        close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
        check.eq("frame close records", len(close), 1)
        if close:
            check.eq("frame close lost prompt", close[0]["lost_prompt"], lost_p)
            check.eq("frame close lost delayed", close[0]["lost_delayed"], lost_d)
        if tb_env.GATES_BUILT:
            edges = lmode.gate_edges(env.gate_samples)
            check.true("gate edges were not presented", len(edges) >= 5)
            gate_tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
            expected_tags = [lmode.decode(r) for r in prediction.records if lmode.record_type(r) == lmode.GATE_TAG]
            it = iter(expected_tags)
            check.true(f"written gate tags {gate_tags} are not an ordered subset of the model's {expected_tags}",
                       all(any(t == e for e in it) for t in gate_tags))
            for i, r in enumerate(records):
                if lmode.record_type(r) == lmode.LOSS:
                    ok = check.true("loss record not followed by a gate state record",
                                    i + 1 < len(records) and lmode.record_type(records[i + 1]) == lmode.GATE_STATE)
                    if not ok:
                        continue
                    state = lmode.decode(records[i + 1])
                    check.true("gate state record is the last record", i + 2 < len(records))
                    if i + 2 < len(records):
                        following = records[i + 2]
                        time = following & TIME_MASK
                        check.eq("gate state time vs the next record's time", state["time"], time)
                        when = sc.unbounded(env, time)
                        check.eq(f"gate state levels at 0x{time:x}", state["levels"],
                                 lmode.gate_levels_at(edges, when))
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_PROMPT), prediction.hist_prompt.counts,
                             "prompt histogram")
        if tb_env.DELAYED_BUILT:
            sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_DELAYED), prediction.hist_delayed.counts,
                                 "delayed histogram")
        for name in ("MERGED", "PROMPT_PAIRS", "SATURATED_PROMPT"):
            check.eq(f"stage counter {name}", stage[IDX[name]], prediction.stage[IDX[name]])
        env.log.info("%d events written, %d prompt and %d delayed lost, %d loss records", len(seen_events), lost_p,
                     lost_d, len(losses))
        check.finish()

    await watchdog(body(), 45000, "test_ring_fills_mid_frame")


def corruptor(rng, crystals_per_link):
    """Inject link errors into a share of the packets."""
    counts = {}

    def corrupt(link, words, kind):
        roll = rng.random()
        if roll > 0.16:
            return None
        choice = int(rng.integers(0, 7))
        counts[choice] = counts.get(choice, 0) + 1
        head = words[0][0]
        if choice == 0:
            words = list(words)
            words[-1] = (words[-1][0] ^ 0x10, 1)
        elif choice == 1:
            words = [(head ^ (1 << 50), 0)] + words[1:]
        elif choice == 2 and len(words) > 3:
            words = list(words)
            words[1] = (words[1][0], 1)
        elif choice == 3:
            words = words[:-1] + [(words[-1][0], 0), (0x5A5A, 1)]
        elif choice == 4:
            words = []
        elif choice == 5 and kind == "singles":
            payload = [w for w, _ in words[1:-1]]
            crystal, energy, stamp = lk.decode_single(payload[0])
            other = (crystal // crystals_per_link + 1) % 4 * crystals_per_link + crystal % crystals_per_link
            payload[0] = lk.single_word(other, energy, stamp)
            words = lk.packet(lk.TYPE_SINGLES, (head >> 24) & 0xFFFF, payload)
        elif choice == 6 and kind == "singles":
            payload = [w for w, _ in words[1:-1]]
            crystal, energy, stamp = lk.decode_single(payload[-1])
            payload[-1] = lk.single_word(crystal, energy, stamp + (1 << 33))
            words = lk.packet(lk.TYPE_SINGLES, (head >> 24) & 0xFFFF, payload)
        return words

    return corrupt, counts


@cocotb.test()
async def test_link_errors_under_traffic(dut):
    """CRC, framing, sequence, range and time errors mixed into traffic; counters and outputs exact."""
    env = Env(dut, seed=18)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(18)
        corrupt, counts = corruptor(np.random.default_rng(180), bench.scanner.crystals_per_link)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=5000,
                                      corrupt=corrupt)
        env.log.info("injected errors by kind: %s", dict(sorted(counts.items())))
        check, prediction, _, links = await full_check(bench, frame)
        for name in ("CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "RANGE_ERRORS", "TIME_ERRORS"):
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.true(f"model saw no {name}", sum(c[j] for c in prediction.link_counters) > 0)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_ERROR)
        check.finish()

    await watchdog(body(), 40000, "test_link_errors_under_traffic")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during a loaded frame, access every port in the first cycle after reset, then run a clean frame."""
    env = Env(dut, seed=19)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(20)
        rng = np.random.default_rng(19)
        start = env.timebase_of_cycle(env.cycle + 600)
        await bench.arm(start, start + 3_000_000, 0x10)
        events, _ = bench.phantom(rng, env.timebase.now + 1000, start + 3_000_000, 16e6, 4e6)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 9000)
        await env.wait_cycles(4000)
        env.log.info("reset in mid-traffic at cycle %d", env.cycle)
        first = {}

        async def first_cycle_access():
            # queue a write and a read so both are presented in the first cycle out of reset
            env.host.init_write(regs.INT_ENABLE, (0x3FF).to_bytes(4, "little"))
            read_event = env.host.init_read(regs.ID, 4)
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            for ch in ("aw", "w", "ar"):
                first[ch + "valid"] = int(getattr(dut, f"s_axil_{ch}valid").value)
                first[ch + "ready"] = int(getattr(dut, f"s_axil_{ch}ready").value)
                first[ch] = first[ch + "valid"] and first[ch + "ready"]
            first["tvalid"] = int(dut.s_link_tvalid.value)
            first["tready"] = int(dut.s_link_tready.value)
            first["read"] = read_event

        bench.ring = sc.RingHost(env, bench.cfg.ring_size, bench.cfg.buffer_length)
        env.ring_task.cancel()
        bench.ring.install()
        await env.reset(host_first=first_cycle_access)
        check = sc.Checker(env.log)
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check.true(f"first cycle after reset: host presented nothing ({first})", first["awvalid"] and first["arvalid"])
        check.true(f"first cycle after reset: host accepted nothing ({first})", first["aw"] or first["ar"])
        check.eq("first cycle after reset: links presenting", first["tvalid"], 0xF)
        check.eq("first cycle after reset: link tready", first["tready"], 0xF)
        await first["read"].wait()
        check.eq("ID read in the first cycle", int.from_bytes(first["read"].data.data, "little"), regs.ID_VALUE)
        check.eq("INT_ENABLE written in the first cycle", await env.read(regs.INT_ENABLE), 0x3FF)
        check.eq("STATUS after reset", await env.read(regs.STATUS) & ~regs.ST_INIT_DONE, 0)
        stage = await env.stage_counters()
        check.eq("stage counters after reset", stage, [0] * 32)
        check.eq("RING_PRODUCER after reset", await env.read(regs.RING_PRODUCER), 0)
        for address, name in ((regs.HORIZON, 10240), (regs.PROMPT_WINDOW, 500), (regs.RING_SIZE, 2)):
            check.eq(f"register 0x{address:x} after reset", await env.read(address), name)
        # clear what the aborted frame left in memory
        for line in [l for l in env.memory.lines if sc.HIST_BASE_PROMPT <= l << 5 < sc.HIST_BASE_DELAYED + sc.HIST_SPAN]:
            del env.memory.lines[line]
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()
        await env.wait_init_done()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        await bench.swap_frame()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=4000)
        check2, _, _, links = await full_check(bench, frame)
        check.errors += check2.errors
        check.finish()

    await watchdog(body(), 65000, "test_reset_mid_traffic")


@cocotb.test()
async def test_r2_two_frames_same_base(dut):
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

    await watchdog(body(), 60000, "test_r2_two_frames_same_base")


@cocotb.test()
async def test_r10_memory_stall_no_deadlock(dut):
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

    await watchdog(body(), 50000, "test_r10_memory_stall_no_deadlock")


@cocotb.test()
async def test_r4_arm_after_reset(dut):
    """An arm in the first cycle after reset is refused until INIT_DONE; then the arm rules."""
    env = Env(dut, seed=22)

    async def body():
        check = sc.Checker(env.log)

        async def arm_first():
            env.host.init_write(regs.CONTROL, regs.CTRL_ARM.to_bytes(4, "little"))

        ring = sc.RingHost(env)
        ring.install()
        await env.reset(host_first=arm_first)
        env.ring_task = cocotb.start_soon(ring.service())
        await env.write(regs.INT_ENABLE, 0)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"first-cycle arm: ARM_ERROR 0x{error:x} lacks the init bit", error & regs.ARM_ERR_INIT)
        status = await env.read(regs.STATUS)
        check.eq("STATUS.ARMED after a refused arm", status & regs.ST_ARMED, 0)
        check.true("ARM_REFUSED not raised", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL & ~regs.IRQ_INIT_DONE)
        bench = sc.Bench(env)
        bench.ring = ring
        if not await env.read(regs.STATUS) & regs.ST_INIT_DONE:
            start = env.timebase.now + 2_000_000
            error = await bench.arm(start, start + 100_000, 1, expect_error=None)
            done = await env.read(regs.STATUS) & regs.ST_INIT_DONE
            check.true(f"arm before INIT_DONE: ARM_ERROR 0x{error:x}",
                       error == regs.ARM_ERR_INIT or (done and error == 0))
            if error == 0:
                await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
                await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
                await env.write(regs.INT_ENABLE, 0)
        await env.wait_init_done()
        init_cycles = env.cycle - env.reset_cycle
        env.log.info("INIT_DONE seen %d cycles after reset", init_cycles)

        # Clear INIT_DONE, which is raised once per sweep
        check.true("INIT_DONE interrupt source not raised", await env.read(regs.INT_STATUS) & regs.IRQ_INIT_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_INIT_DONE)
        await env.wait_cycles(64)
        check.eq("INIT_DONE interrupt source after clearing it", await env.read(regs.INT_STATUS) & regs.IRQ_INIT_DONE,
                 0)
        if tb_env.STATS_BUILT:
            # the sweep clears C/8 words of eight counters
            check.true(f"INIT_DONE after {init_cycles} cycles, before the sweep of C/8 cycles", init_cycles >= 8192 // 8)
        start = env.timebase.now + 3_000_000
        await bench.arm(start, start, 2, expect_error=regs.ARM_ERR_TIMES)
        await bench.arm(start, start + 100_000, 3)
        check.eq("STATUS.ARMED", await env.read(regs.STATUS) & regs.ST_ARMED, regs.ST_ARMED)
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"arm while armed: ARM_ERROR 0x{error:x} lacks the busy bit", error & regs.ARM_ERR_BUSY)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        check.eq("STATUS after frame done", await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_CLOSING), 0)
        # a swap arm far ahead stays pending, and a second swap arm is refused
        start = env.timebase.now + 3_000_000
        await bench.arm(start, start + 100_000, 4, swap=True)
        check.true("SWAP_PENDING after a swap arm", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        resp = await env.write_resp(regs.calib(0, 0), 0)
        check.eq("calibration write while a swap is pending", resp, regs.SLVERR)
        await env.write(regs.CONTROL, regs.CTRL_ARM | regs.CTRL_SWAP)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"second swap arm: ARM_ERROR 0x{error:x} lacks the swap bit", error & regs.ARM_ERR_SWAP)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 40000)
        check.eq("SWAP_PENDING after the swap frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        check.finish()

    await watchdog(body(), 60000, "test_r4_arm_after_reset")


@cocotb.test()
async def test_register_access_rules(dut):
    """Reset values, SLVERR cases, masks, W1C and the configuration lock."""
    env = Env(dut, seed=23)

    async def body():
        check = sc.Checker(env.log)

        async def rd(address, what=None):
            value, resp = await env.read_resp(address)
            check.eq(f"read 0x{address:x} {what or ''} response", resp, regs.OKAY)
            return value

        async def wr(address, value, what=None):
            resp = await env.write_resp(address, value)
            check.eq(f"write 0x{address:x} = 0x{value:x} {what or ''} response", resp, regs.OKAY)

        await env.reset()
        table = regs.register_table()
        env.log.info("reading %d registers for their reset values", len(table))
        for address, reg in sorted(table.items()):
            if reg.reset is None or address == regs.STATUS:
                continue
            if reg.name.startswith("LINK_COUNTER") and address & 0x3F in (4 * lk.PACKETS, 4 * lk.TREADY_LOW):
                # heartbeats are already arriving
                continue
            value, resp = await env.read_resp(address)
            check.eq(f"{reg.name} reset read response", resp, regs.OKAY)
            expected = 0 if reg.access == "WO" else reg.reset & reg.read_mask
            if address == regs.INT_STATUS:
                # INIT_DONE may already have fired
                value &= ~regs.IRQ_INIT_DONE
            check.eq(f"{reg.name} reset value", value, expected)
        check.eq("ID through an alias in bits 31:24", await rd(0xA5000000 | regs.ID), regs.ID_VALUE)

        env.log.info("unmapped addresses")
        for address in regs.unmapped_offsets() + [0x140000, 0x20000]:
            value, resp = await env.read_resp(address)
            check.eq(f"read 0x{address:x} response", resp, regs.SLVERR)
            check.eq(f"read 0x{address:x} data", value, 0)
            check.eq(f"write 0x{address:x} response", await env.write_resp(address, 1), regs.SLVERR)

        env.log.info("read-only registers")
        for address in (regs.ID, regs.BUILD, regs.STATUS, regs.ARM_ERROR, regs.TIMEBASE_LO, regs.RING_PRODUCER,
                        regs.LOST_PROMPT, regs.stage_counter(3), regs.link_counter(1, 0)):
            before = await rd(address) if address not in (regs.TIMEBASE_LO, regs.STATUS) else None
            check.eq(f"write to read-only 0x{address:x}", await env.write_resp(address, 0x55), regs.SLVERR)
            if before is not None:
                check.eq(f"read-only 0x{address:x} unchanged", await rd(address), before)

        env.log.info("range checks")
        cases = [(regs.HORIZON, [0, 1 << 20], [1, (1 << 20) - 1]), (regs.WATCHDOG_LIMIT, [0, 500001], [1, 500000]),
                 (regs.PROMPT_WINDOW, [61, 1001], [62, 1000]), (regs.DELAY, [2499, 125001], [2500, 125000]),
                 (regs.POLICY, [0x3, 0x300], [0x2, 0x200, 0x101]),
                 (regs.TRANSAXIAL_COUNT, [0, 3, 4098], [2, 4096, 1024]), (regs.RADIAL_BINS, [0, 2, 1024], [1, 1023, 511]),
                 (regs.TOF_WIDTH, [0, 1024], [1, 1023, 40]), (regs.TOF_BINS, [0, 42], [1, 41, 13]),
                 (regs.RING_SIZE, [0, 1, 3, 8192], [4096, 2]), (regs.IDLE_TIMEOUT, [1 << 24], [(1 << 24) - 1, 0]),
                 (regs.module_base(1), [4096], [4095, 0])]
        for address, bad, good in cases:
            for value in bad:
                before = await rd(address)
                check.eq(f"out-of-range write 0x{address:x} = {value}", await env.write_resp(address, value),
                         regs.SLVERR)
                check.eq(f"0x{address:x} unchanged after a refused write", await rd(address), before)
            for value in good:
                check.eq(f"in-range write 0x{address:x} = {value}", await env.write_resp(address, value), regs.OKAY)
                check.eq(f"0x{address:x} read after write", await rd(address), value)

        env.log.info("strobes, masks and tables")
        before = await rd(regs.HORIZON)
        check.eq("partial-strobe write", await env.write_resp(regs.HORIZON, 0x77, length=2), regs.SLVERR)
        check.eq("HORIZON after a partial write", await rd(regs.HORIZON), before)
        await wr(regs.HIST_BASE_P_LO, 0x1234567F)
        check.eq("HIST_BASE_P_LO low bits", await rd(regs.HIST_BASE_P_LO), 0x12345660)
        for name in ("HIST_BASE_D_LO", "RING_BASE_LO", "STATS_BASE_LO"):
            address = getattr(regs, name)
            before = await rd(address)
            await wr(address, 0x2345671F)
            check.eq(f"{name} low bits", await rd(address), 0x23456700)
            await wr(address, before)
        await wr(regs.PRODUCER_ADDR_LO, 0x1003)
        check.eq("PRODUCER_ADDR_LO low bits", await rd(regs.PRODUCER_ADDR_LO), 0x1000)
        await wr(regs.LINK_ENABLE, 0xFFFFFFFF)
        check.eq("LINK_ENABLE bits above L", await rd(regs.LINK_ENABLE), 0xF)
        check.eq("SECTOR_ACCEPT row above L write", await env.write_resp(regs.sector_accept(5), 0xFF), regs.OKAY)
        check.eq("SECTOR_ACCEPT row above L", await rd(regs.sector_accept(5)), 0)
        await wr(regs.sector_accept(1), 0xFFFFFF)
        check.eq("SECTOR_ACCEPT bits at or above L", await rd(regs.sector_accept(1)) >> 4, 0)
        check.eq("CONTROL reads zero", await rd(regs.CONTROL), 0)
        entry = CalibEntry(-5, 1030, 3, 200, 800).pack() | 0
        await wr(regs.calib(2, 77), entry & 0xFFFFFFFF)
        await wr(regs.calib(2, 77, True), entry >> 32)
        check.eq("calibration low word", await rd(regs.calib(2, 77)), entry & 0xFFFFFFFF)
        check.eq("calibration high word", await rd(regs.calib(2, 77, True)), entry >> 32)
        await wr(regs.crystal_map(100), 0xABCD)
        check.eq("crystal map entry", await rd(regs.crystal_map(100)), 0xABCD)
        await wr(regs.ring_diff(256), lor.ring_entry(True, -3))
        check.eq("ring-difference entry", await rd(regs.ring_diff(256)) & 0x8003FFFF,
                 lor.ring_entry(True, -3))
        tb_before = env.timebase.now
        low = await rd(regs.TIMEBASE_LO)
        high = await rd(regs.TIMEBASE_HI)
        seen = high << 32 | low
        check.true(f"TIMEBASE 0x{seen:x} outside [0x{tb_before:x}, 0x{env.timebase.now:x}]",
                   tb_before & TIME_MASK <= seen <= env.timebase.now & TIME_MASK)

        env.log.info("W1C and interrupt output")
        await wr(regs.INT_ENABLE, 0)
        await wr(regs.CONTROL, regs.CTRL_ARM)
        status = await rd(regs.INT_STATUS)
        check.true("ARM_REFUSED set", status & regs.IRQ_ARM_REFUSED)
        check.eq("irq with sources disabled", int(dut.irq.value), 0)
        await wr(regs.INT_ENABLE, regs.IRQ_ARM_REFUSED)
        await env.wait_cycles(2)
        check.eq("irq with ARM_REFUSED enabled", int(dut.irq.value), 1)
        await wr(regs.INT_STATUS, 0)
        check.true("writing zero keeps the bit", await rd(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        await wr(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)
        check.eq("W1C clears the bit", await rd(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED, 0)
        await env.wait_cycles(2)
        check.eq("irq after clearing", int(dut.irq.value), 0)

        env.log.info("configuration lock")
        await wr(regs.LINK_ENABLE, 0xF)
        await wr(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.wait_init_done()
        bench = sc.Bench(env)
        bench.ring.install()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        start = env.timebase.now + 600_000
        await bench.arm(start, start + 200_000, 9)
        for address in (regs.HORIZON, regs.FRAME_START_LO, regs.LINK_ENABLE, regs.module_base(0),
                        regs.sector_accept(0), regs.crystal_map(3), regs.ring_diff(256), regs.RING_SIZE):
            before = await rd(address)
            check.eq(f"locked write 0x{address:x}", await env.write_resp(address, before ^ 2), regs.SLVERR)
            check.eq(f"locked 0x{address:x} unchanged", await rd(address), before)
        check.eq("RING_CONSUMER is never locked", await env.write_resp(regs.RING_CONSUMER, 0), regs.OKAY)
        check.eq("INT_ENABLE is not locked", await env.write_resp(regs.INT_ENABLE, regs.IRQ_FRAME_DONE), regs.OKAY)
        check.eq("calibration write while armed without swap", await env.write_resp(regs.calib(0, 1), 5), regs.OKAY)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        check.eq("HORIZON unlocked after frame done", await env.write_resp(regs.HORIZON, 20000), regs.OKAY)
        check.finish()

    await watchdog(body(), 25000, "test_register_access_rules")


@cocotb.test()
async def test_rated_load(dut):
    """12 M singles/s per link with memory latency 120 and backpressure: no loss up to the window engine."""
    env = Env(dut, seed=24)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(25)
        rng = np.random.default_rng(24)
        frame_cycles = 10000
        # 16 M pairs/s give about 8 M singles/s per link, and uncorrelated singles make up the rest
        target = 12.3e6

        def make(start, stop, first_time):
            begin, end = max(first_time, start - 100000), stop + 100000
            events, _ = bench.phantom(rng, begin, end, 16e6, 0.0)
            # top each link up to the target rate with uncorrelated singles
            span = (end - begin) * 8e-12
            cpl = bench.scanner.crystals_per_link
            for l in range(4):
                have = sum(1 for e in events if e.crystal // cpl == l) / span
                events += stimulus.singles(rng, bench.scanner, max(target - have, 0.0), begin, end, [l])
            return events

        env.tready_low = [0] * 4

        async def watch():
            await env.wait_cycles(950)
            env.tready_low_watch = True
            await env.wait_cycles(frame_cycles)
            env.tready_low_watch = False

        cocotb.start_soon(watch())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=frame_cycles)
        check, prediction, stage, links = await full_check(bench, frame)
        seconds = frame_cycles * tb_env.CLOCK_PS * 1e-12
        for l in range(4):
            for name in ("TREADY_LOW", "TIME_ERRORS", "LATE_SINGLES", "OVERFLOWS", "WATCHDOG"):
                check.eq(f"link {l} {name}", links[l][lk.LINK_COUNTER_NAMES.index(name)], 0)
        check.eq("tready low cycles seen at the links during the frame", env.tready_low, [0] * 4)
        rates = [sum(1 for s in prediction.inside if s.link == l) / seconds / 1e6 for l in range(4)]
        coincidences = stage[IDX["PROMPT_PAIRS"]] / seconds / 1e6
        env.log.info("measured singles rate per link inside the frame: %s M/s", [f"{r:.2f}" for r in rates])
        env.log.info("measured prompt coincidence rate: %.2f M/s (%d pairs in %.1f us); memory reads in flight "
                     "peaked at %d", coincidences, stage[IDX["PROMPT_PAIRS"]], seconds * 1e6,
                     env.hist.max_reads_in_flight)
        raw_rates = [sum(1 for s in prediction.lanes[l]) for l in range(4)]
        env.log.info("calibrated singles per link over the whole traffic: %s", raw_rates)
        cpl = bench.scanner.crystals_per_link
        offered = [sum(1 for e in bench.last_events if e.crystal // cpl == l and frame.contains(e.time & TIME_MASK))
                   / seconds / 1e6 for l in range(4)]
        env.log.info("offered singles rate per link before the energy window: %s M/s",
                     [f"{r:.2f}" for r in offered])
        check.true(f"offered load below 11.5 M singles/s per link: {offered}", min(offered) > 11.5)
        check.finish()

    await watchdog(body(), 55000, "test_rated_load")


@cocotb.test()
async def test_r4_per_crystal_dump(dut):
    """Two frames with singles before start and after stop; each dump holds exactly that frame's in-frame singles."""
    env = Env(dut, seed=25)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(15)
        rng = np.random.default_rng(25)
        sc_ = bench.scanner
        check = sc.Checker(env.log)
        for round_ in range(2):
            bench.zero_histograms()
            # a few hot crystals get singles before, inside and after the frame
            hot = [(l, int(k)) for l in range(4) for k in rng.choice(sc_.rings * sc_.columns, 3, replace=False)]

            def make(start, stop, first_time, hot=hot):
                events, _ = bench.phantom(rng, first_time, stop + 150000, 6e6, 3e6)
                for l, k in hot:
                    for t in list(range(start - 40000, start, 9000)) + list(range(start + 3000, stop, 70000)) + \
                            list(range(stop, stop + 50000, 11000)):
                        events.append(stimulus.Event(bench.raw_for(l, k, t), l * sc_.crystals_per_link + k, 420))
                return events

            arm_cycle = env.cycle
            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000 + 1500 * round_)
            sub, prediction, stage, links = await full_check(bench, frame)
            check.errors += sub.errors
            counts = prediction.crystal_counts
            check.true("model frame has no single before start", prediction.stage[IDX["BEFORE_START"]] > 0)
            check.true("model frame has no single after stop", prediction.stage[IDX["AFTER_STOP"]] > 0)
            check.true("hot crystals counted fewer than 5 times in the frame",
                       all(counts.get(h, 0) >= 5 for h in hot))
            # dump beats: every beat of the region once, full strobes, after the arm
            base = sc.STATS_BASE >> 5
            beats = [(line, strb) for cycle, _, line, strb in env.lmode.write_log
                     if cycle > arm_cycle and base <= line < base + stats.dump_beats(4, sc_.crystals_per_link)]
            lines = sorted(line for line, _ in beats)
            check.eq(f"frame {frame.number}: dump beats written", len(beats), stats.dump_beats(4, sc_.crystals_per_link))
            check.eq(f"frame {frame.number}: dump beats cover the region once", lines,
                     list(range(base, base + stats.dump_beats(4, sc_.crystals_per_link))))
            check.true(f"frame {frame.number}: dump beat with partial strobes",
                       all(strb == tb_env.FULL_STRB for _, strb in beats))
            env.log.info("frame %d: %d crystals counted, %d singles in frame, dump of %d beats", frame.number,
                         len(counts), sum(counts.values()), len(beats))
        check.finish()

    await watchdog(body(), 65000, "test_r4_per_crystal_dump")


@cocotb.test()
async def test_r7_bank_swap_in_flight(dut):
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

    await watchdog(body(), 65000, "test_r7_bank_swap_in_flight")


@cocotb.test()
async def test_r8_dead_link_rated_load(dut):
    """Link 1 dies at the arm while the others run 12 M singles/s: no healthy tready falls, only link 1 stalls."""
    env = Env(dut, seed=27)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(20)
        rng = np.random.default_rng(27)
        frame_cycles = 7000
        target = 12.3e6
        healthy = [0, 2, 3]

        def make(start, stop, first_time):
            begin, end = max(first_time, start - 100000), stop + 100000
            events, _ = bench.phantom(rng, begin, end, 16e6, 0.0)
            cpl = bench.scanner.crystals_per_link
            events = [e for e in events if e.crystal // cpl in healthy]
            span = (end - begin) * 8e-12
            for l in healthy:
                have = sum(1 for e in events if e.crystal // cpl == l) / span
                events += stimulus.singles(rng, bench.scanner, max(target - have, 0.0), begin, end, [l])
            return events

        env.tready_low = [0] * 4

        async def watch():
            env.auto_heartbeat[1] = False
            env.log.info("link 1 falls silent at cycle %d", env.cycle)
            await env.wait_cycles(60)
            env.tready_low_watch = True
            await env.wait_cycles(frame_cycles + 900)
            env.tready_low_watch = False

        cocotb.start_soon(watch())
        await env.wait_cycles(100)
        before = await env.link_counters(1)
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=frame_cycles, traffic_links=healthy)
        check, prediction, stage, links = await full_check(bench, frame, exact_links=healthy)
        for l in healthy:
            for name in ("TREADY_LOW", "WATCHDOG", "TIME_ERRORS", "LATE_SINGLES", "OVERFLOWS"):
                check.eq(f"link {l} {name}", links[l][lk.LINK_COUNTER_NAMES.index(name)], 0)
            check.eq(f"tready low cycles seen on healthy link {l}", env.tready_low[l], 0)
        check.true(f"dead link WATCHDOG {links[1][lk.WATCHDOG]} did not count",
                   links[1][lk.WATCHDOG] > before[lk.WATCHDOG])
        check.eq("dead link PACKETS during the frame", links[1][lk.PACKETS], before[lk.PACKETS])
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_WATCHDOG not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_WATCHDOG)
        seconds = frame_cycles * tb_env.CLOCK_PS * 1e-12
        cpl = bench.scanner.crystals_per_link
        offered = [sum(1 for e in bench.last_events if e.crystal // cpl == l and frame.contains(e.time & TIME_MASK))
                   / seconds / 1e6 for l in healthy]
        env.log.info("offered singles rate on the healthy links: %s M/s", [f"{r:.2f}" for r in offered])
        check.true(f"offered load below 11.5 M singles/s per healthy link: {offered}", min(offered) > 11.5)
        check.finish()

    await watchdog(body(), 50000, "test_r8_dead_link_rated_load")


@cocotb.test()
async def test_gate_tags(dut):
    """Gate edges before, during and after a frame; the in-frame edges appear as gate tags in time order."""
    env = Env(dut, seed=28)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(10)
        rng = np.random.default_rng(28)
        base = env.cycle + 300
        # before the frame, several inside (one changing two gates, two close together), after the stop
        plan = [(0, 0x1), (1400, 0x3), (1900, 0x2), (2600, 0xA), (2603, 0xB), (3300, 0x4), (4100, 0x5),
                (4800, 0x0), (5300, 0x8), (8200, 0x9)]
        for offset, levels in plan:
            env.plan_gate(base + offset, levels)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=6000)
        check, prediction, stage, _ = await full_check(bench, frame)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        check.true(f"too few gate edges inside the frame ({len(inside)})", len(inside) >= 6)
        check.true("no gate edge before the frame", any(e.stamp < frame.start for e in edges))
        check.true("no gate edge after the stop", any(e.stamp >= frame.stop for e in edges))
        check.eq("gate tags written", len(tags), len(inside))
        for tag, edge in zip(tags, inside):
            check.eq("gate tag levels", tag["levels"], edge.levels)
            check.eq("gate tag changed gates", tag["changed"], edge.changed)
            check.eq("gate tag time", tag["time"], edge.stamp & TIME_MASK)
        # records in time order around every gate tag
        last = None
        for r in records:
            time = lmode.record_time(r)
            if lmode.record_type(r) in (lmode.FRAME_OPEN, lmode.FRAME_CLOSE, lmode.LOSS):
                continue
            if last is not None:
                check.true(f"record time order broken at {lmode.decode(r)}", ((time - last) & TIME_MASK) < 1 << 47)
            last = time
        check.eq("LOST_OTHER", stage[IDX["LOST_OTHER"]], 0)
        env.log.info("%d gate edges, %d inside the frame, %d gate tags written", len(edges), len(inside), len(tags))
        check.finish()

    await watchdog(body(), 45000, "test_gate_tags")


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
