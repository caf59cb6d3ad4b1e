"""Statistics dump tests of bx_top at 4 links"""

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import regs, stats, stimulus
from model import link as lk
from top_support import COUNTER_MASK, IDX, bench_up, frame_check, full_check, point_and_line, quiet_link
from top_support import LSB_PER_CYCLE, PortLog, arm_and_plan, frame_records
from top_support import CRYSTALS, LINKS
from top_support import run_behind_near_wrap


def generate_scope(parent, name, index):
    try:
        return getattr(parent, name)[index]
    except (AttributeError, IndexError, KeyError, TypeError):
        return parent._id(f"{name}[{index}]", extended=False)


def link_counter_flops(dut, link):
    return generate_scope(dut.dut, "g_lane", link).u_link_rx.u_counters.counters_q


def stats_words(dut, link):
    return generate_scope(dut.dut.u_stats, "g_lane", link).u_bank.u_ram.g_array.memory_q


@cocotb.test()
async def test_per_crystal_dump(dut):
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

    await watchdog(body(), 65000, "test_per_crystal_dump")


@cocotb.test()
async def test_counters_wrap(dut):
    """Link counters preloaded near 2^32 through the simulator count past it modulo 2^32, and per-crystal
    counters preloaded the same way dump their counts modulo 2^32, with their neighbours in the same RAM word
    unchanged."""
    env = Env(dut, seed=61)

    async def body():
        bench, check, rng = await bench_up(env, 61)
        link = 1
        cpl = bench.scanner.crystals_per_link

        # Read the link's receive counters with the link quiet
        await quiet_link(env, link)
        before = await env.link_counters(link)
        others = [await env.link_counters(l) for l in range(4) if l != link]
        flops = link_counter_flops(dut, link)
        raw = int(flops.value)
        count = len(flops) // 32
        stored = [(raw >> 32 * j) & COUNTER_MASK for j in range(count)]
        if not check.eq(f"link {link} counter flops against the registers", stored, before[:count]):
            check.finish()

        # Preload four counters just below 2^32
        preload = {lk.PACKETS: COUNTER_MASK - 1, lk.SINGLES: COUNTER_MASK - 3, lk.CRC_ERRORS: COUNTER_MASK,
                   lk.LOST_SINGLES: COUNTER_MASK - 1}
        for j, value in preload.items():
            raw = raw & ~(COUNTER_MASK << 32 * j) | value << 32 * j
        flops.value = raw
        await env.wait_cycles(2)
        start = dict(enumerate(before))
        start.update(preload)
        check.eq(f"link {link} counters after the preload", await env.link_counters(link),
                 [start[j] for j in range(16)])
        env.log.info("link %d counters preloaded at cycle %d: %s", link, env.cycle,
                     {lk.LINK_COUNTER_NAMES[j]: hex(v) for j, v in preload.items()})

        # Send three good packets of three singles, then one with a bad CRC
        mark = len(env.sent[link])
        expected_sequence = env.sequence[link]
        cycle = env.cycle + 4
        for n in range(3):
            stamp = env.timebase.now - 4000 + 500 * n
            singles = [(link * cpl + 3 * n + i, 420, stamp + 30 * i) for i in range(3)]
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), singles), cycle)
        bad = [(link * cpl + 20 + i, 420, env.timebase.now - 1000 + 20 * i) for i in range(4)]
        env.queue_packet(link, lk.singles_packet(env.sequence[link], bad, crc_xor=0x10), cycle)
        await env.wait_until(lambda: len(env.sent[link]) >= mark + 3 * 5 + 6, 400, "packets sent", step=4)
        await env.wait_cycles(40)

        # Predict from the preloaded values with the receive model
        receiver = lk.LinkRx(link, cpl, bench.cfg.watchdog_limit, env.sent[link][mark][2])
        receiver.counters = [start[j] for j in range(16)]
        receiver.expected = expected_sequence
        for word, last, timebase in env.sent[link][mark:]:
            receiver.feed(word, last, timebase & sc.TIME_MASK)
        after = await env.link_counters(link)
        for j in range(lk.TREADY_LOW + 1):
            check.eq(f"link {link} counter {lk.LINK_COUNTER_NAMES[j]}", after[j], receiver.counters[j])
        for j in preload:
            check.true(f"link {link} counter {lk.LINK_COUNTER_NAMES[j]} did not wrap", after[j] < preload[j])
        for l, seen in zip((l for l in range(4) if l != link), others):
            now = await env.link_counters(l)
            for j in range(lk.TREADY_LOW + 1):
                if j != lk.PACKETS:
                    check.eq(f"link {l} counter {lk.LINK_COUNTER_NAMES[j]}", now[j], seen[j])
        env.log.info("link %d counters after the wrap: %s", link,
                     {lk.LINK_COUNTER_NAMES[j]: after[j] for j in preload})
        # Resume heartbeats, which release the singles still held in the reorder buffer
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(300)

        # Preload one word of eight per-crystal counters just below 2^32
        words = stats_words(dut, link)
        word = 2
        check.eq(f"per-crystal word {word} of link {link} after the last dump", int(words[word].value), 0)
        crystals = {8 * word + j: COUNTER_MASK - 7 + j for j in range(8)}
        words[word].value = sum(value << 32 * j for j, value in enumerate(crystals.values()))
        await env.wait_cycles(2)
        env.log.info("per-crystal counters of locals %d to %d on link %d preloaded", 8 * word, 8 * word + 7, link)

        # Send 3, 12 and 1 singles to three of the eight crystals inside a frame
        bursts = {8 * word + 1: 3, 8 * word + 6: 12, 8 * word + 7: 1}

        def forced(start, stop):
            out = []
            for n, (local, size) in enumerate(bursts.items()):
                for i in range(size):
                    calibrated = start + 200000 + 100000 * n + 3000 * i
                    stamp = bench.raw_for(link, local, calibrated)
                    out.append((stamp + 9000, sc.stimulus.Event(stamp, link * cpl + local, 420)))
            return out

        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000,
                                      forced=forced)
        # Leave the preloaded link out of the model's counters, which start from reset
        sub, prediction, _, _ = await frame_check(bench, frame, dump=False,
                                                  exact_links=[l for l in range(4) if l != link])
        check.errors += sub.errors

        # Expect the preloaded counts plus the model's, modulo 2^32
        expected = dict(prediction.crystal_counts)
        for local, value in crystals.items():
            total = (expected.get((link, local), 0) + value) & COUNTER_MASK
            expected.pop((link, local), None)
            if total:
                expected[(link, local)] = total
        for local, size in bursts.items():
            check.true(f"model counts {prediction.crystal_counts.get((link, local), 0)} singles on local {local}, "
                       f"fewer than the {size} sent", prediction.crystal_counts.get((link, local), 0) >= size)
        dump = bench.stats_dump()
        for local in crystals:
            seen, wanted = dump.crystals.get((link, local), 0), expected.get((link, local), 0)
            check.eq(f"per-crystal counter of local {local} on link {link}", seen, wanted)
            env.log.info("local %d: preload 0x%08x, dumped 0x%08x", local, crystals[local], seen)
        others = {key: value for key, value in dump.crystals.items() if key[0] != link or key[1] not in crystals}
        check.eq("per-crystal counters outside the preloaded word",
                 others, {key: value for key, value in expected.items() if key[0] != link or key[1] not in crystals})
        check.eq(f"per-crystal word {word} of link {link} after the dump", int(words[word].value), 0)
        check.finish()

    await watchdog(body(), 40000, "test_counters_wrap")


@cocotb.test()
async def test_dump_with_disabled_link(dut):
    """A frame with link 2 disabled while its source keeps sending. The dump writes every beat once, link 2's
    crystals stay at zero, its per-link counters stand still, and the frame equals the model."""
    env = Env(dut, seed=405)

    async def body():
        bench, check, rng = await bench_up(env, 405, sc.Config(link_enable=0b1011))
        sc_ = bench.scanner
        check.eq("LINK_ENABLE", await env.read(regs.LINK_ENABLE), 0b1011)
        before = await env.link_counters(2)
        logged = len(env.lmode.write_log)

        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        # Leave link 2 out of the model's counters, because it counted heartbeats from reset until programmed
        check_full, prediction, stage, links = await full_check(bench, frame, exact_links=(0, 1, 3))
        check.errors += check_full.errors

        # Check the dump beats and link 2 in it
        beats = stats.dump_beats(sc_.links, sc_.crystals_per_link)
        region = range(sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + beats)
        written = [line for _, _, line, _ in env.lmode.write_log[logged:] if line in region]
        check.eq("dump beats written", len(written), beats)
        check.eq("dump beats written twice or missed", len(set(written)), beats)
        strobes = {strb for _, _, line, strb in env.lmode.write_log[logged:] if line in region}
        check.eq("dump strobes", strobes, {(1 << 32) - 1})
        dump = bench.stats_dump()
        check.eq("link 2 crystals in the dump", {k: v for k, v in dump.crystals.items() if k[0] == 2}, {})
        check.eq("link 2 counters across the frame", links[2], before)
        check.eq("link 2 counters in the dump", dump.links[2], before)
        sent = sum(1 for e in bench.last_events if e.crystal // sc_.crystals_per_link == 2)
        check.true(f"only {sent} singles sent on link 2", sent > 50)
        check.true("no single merged", stage[IDX["MERGED"]] > 0)
        env.log.info("%d singles sent on disabled link 2, %d merged from the others", sent, stage[IDX["MERGED"]])
        check.finish()

    await watchdog(body(), 40000, "test_dump_with_disabled_link")


def phantom_until(bench, rng, until, pre=200_000):
    """point_and_line with its events ending until LSB after the frame start."""
    make = point_and_line(bench, rng, pre=pre, post=0)
    return lambda start, stop, first_time: make(start, start + until, first_time)


@cocotb.test()
async def test_dump_copies_and_timing(dut):
    """Statistics: with every link silent once the frame's traffic has ended, no counter moves after the close,
    so the per-link and per-stage copies in the dump must equal the registers exactly, in counter order at
    STATS_BASE + 4 L C + 64 l and 64 L above that. The dump starts only after the histogram's last write-back
    response and after list mode has completed the buffer of the frame close record. With the memory always
    ready it writes its L C / 8 + 2 L + 4 beats once each, in address order, one per cycle, and FRAME_DONE
    follows its last response. The frame equals the model."""
    env = Env(dut, seed=813)

    async def body():
        bench, check, rng = await bench_up(env, 813, sc.Config(watchdog_limit=60000))
        sc_ = bench.scanner
        await env.wait_cycles(400)
        await bench.ring.poll()
        log = PortLog(env)

        # Send traffic in the first half of the frame, then silence every link
        frame, before = await arm_and_plan(bench, rng, phantom_until(bench, rng, int(2500 * LSB_PER_CYCLE)),
                                           900, 6000)
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        for link in range(4):
            env.auto_heartbeat[link] = False
        env.log.info("every link silent from cycle %d", env.cycle)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 60000 + 2 * stats.dump_beats(4, sc_.crystals_per_link))
        done_at = env.cycle
        await env.wait_cycles(400)
        await bench.ring.poll()
        log.stop()

        # Read the counters, which stand still now
        stage, links = await bench.read_counters()
        check.eq("stage counters read twice", await env.stage_counters(), stage)
        check.eq("link counters read twice", [await env.link_counters(l) for l in range(4)], links)
        dump = bench.stats_dump()
        for l in range(4):
            for j in range(16):
                check.eq(f"dump link {l} counter {lk.LINK_COUNTER_NAMES[j]}", dump.links[l][j], links[l][j])
        for i in range(32):
            check.eq(f"dump stage counter {i}", dump.stage[i], stage[i])
        check.eq("stage counters 26 to 31", stage[26:], [0] * 6)
        check.eq("WATCHDOG entries of the silent links", [links[l][lk.WATCHDOG] > 0 for l in range(4)], [True] * 4)

        # Check the order and timing of the dump beats
        beats = stats.dump_beats(4, sc_.crystals_per_link)
        first_line = sc.STATS_BASE >> 5
        region = range(first_line, first_line + beats)
        dump_beats = [(cycle, line) for cycle, line in log.write_beats() if cycle > before and line in region]
        lines = [line for _, line in dump_beats]
        check.eq("dump beats in address order, once each", lines, list(region))
        if dump_beats:
            span = dump_beats[-1][0] - dump_beats[0][0] + 1
            env.log.info("%d dump beats over %d cycles", len(dump_beats), span)
            check.eq("cycles of the dump beats with the memory always ready", span, beats)
        dump_start = next((cycle for cycle, address, _ in log.lmode_aw
                           if cycle > before and address >> 5 in region), None)
        check.true("no dump burst", dump_start is not None)
        if dump_start is not None:
            hist_responses = [cycle for cycle in log.hist_b if cycle > before]
            check.true("no histogram write-back in the frame", hist_responses)
            check.true(f"dump burst at cycle {dump_start} before the histogram response at {max(hist_responses)}",
                       hist_responses and max(hist_responses) < dump_start)
            producer_line = sc.PRODUCER_ADDRESS >> 5
            producers = [cycle for cycle, address, _ in log.lmode_aw
                         if before < cycle and address >> 5 == producer_line]
            check.true(f"dump burst at cycle {dump_start} before the producer write of the frame's last buffer "
                       f"(producer writes at {producers[-3:]})", producers and max(producers) < dump_start)
            check.true(f"FRAME_DONE seen at cycle {done_at}, before the last dump beat", done_at > dump_beats[-1][0])

        # Compare the frame with the model
        prediction = bench.predict(frame)
        check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
                   not prediction.at_risk)
        records = frame_records(bench, frame)
        sc.check_exact(check, bench, prediction, stage, links, records, exact_links=())
        sc.check_invariants(check, bench, stage, links, records, bench.settings)
        crystals = dict(prediction.crystal_counts)
        check.eq("per-crystal dump total", sum(dump.crystals.values()), sum(crystals.values()))
        check.true("per-crystal dump differs from the model", dump.crystals == crystals)
        sc.memory_violations(check, env)
        check.finish()

    await watchdog(body(), 80000, "test_dump_copies_and_timing")


# Statistics dump write errors
def dump_region(links=LINKS):
    return sc.STATS_BASE, 32 * stats.dump_beats(links, CRYSTALS)


@cocotb.test()
async def test_dump_write_errors(dut):
    """Statistics and Errors: a dump write error response is counted in LMODE_ERRORS and raises LMODE_ERROR, and
    the dump carries on. Three dump bursts get an error response chosen by address: the first, the one at 32 KiB
    into the per-crystal counters and the one at the per-link counters, which starts a 4 KiB page, so a burst
    starts there. The dump writes every beat once in address order, its per-crystal counters equal the model,
    LMODE_ERRORS equals the model's three, the dumped LMODE_ERRORS holds at least the two errors answered long
    before its beat was formed, and LMODE_ERROR drives irq_o. A second frame without errors dumps only its own
    singles, so the counters were cleared by the dump that met the errors. With every write response 200 cycles
    late, FRAME_DONE rises no earlier than the last dump response."""
    env = Env(dut, seed=902)

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=500000))
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(902)
        base, extent = dump_region()
        erring = {base: 2, base + 0x8000: 3, base + 4 * LINKS * CRYSTALS: 2}
        given = []

        # Answer the chosen dump bursts with SLVERR or DECERR
        def error(kind, address):
            code = erring.get(address, 0) if kind == "B" else 0
            if code:
                given.append((address, code))
            return code

        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_ERROR set before the frame (INT_STATUS 0x{status:x})", not status & regs.IRQ_LMODE_ERROR)

        def make(start, stop, first_time):
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 10e6, 2e6)[0]

        # Log the write responses and the rise of irq_o, which only FRAME_DONE drives here
        responses, rises = [], []
        slave = env.lmode
        step = slave.step

        def logged_step(cycle, fire):
            if fire & 8 and slave.b_on and slave.b_current[2] is not None:
                responses.append((cycle, slave.b_current[2] << 5, slave.b_current[3]))
            step(cycle, fire)

        async def watch_irq():
            while True:
                await RisingEdge(env.dut.irq)
                rises.append(env.cycle)

        slave.step = logged_step
        watcher = cocotb.start_soon(watch_irq())

        # Slow the write responses, so frame done has to wait for them
        writes_before = len(slave.write_log)
        slave._error = error
        slave.write_latency = 200
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, done_limit=60000)
        slave._error = lambda kind, address: 0
        slave.write_latency = 20
        watcher.cancel()
        sub, prediction, stage, links = await frame_check(bench, frame)
        check.errors += sub.errors

        # Check the errors landed as planned and were counted
        check.eq("error responses given, by burst address", sorted(given), sorted(erring.items()))
        check.eq("LMODE_ERRORS", stage[IDX["LMODE_ERRORS"]], 3)
        check.eq("model LMODE_ERRORS", prediction.stage[IDX["LMODE_ERRORS"]], 3)
        dump = bench.stats_dump()
        dumped = dump.stage[IDX["LMODE_ERRORS"]]
        check.true(f"dumped LMODE_ERRORS {dumped}, expected 2 or 3", dumped in (2, 3))

        # Check the dump carried on beat by beat in address order
        lines = [line for _, _, line, _ in env.lmode.write_log[writes_before:]
                 if base <= line << 5 < base + extent]
        check.eq("dump beats written in address order, each once", lines,
                 list(range(base >> 5, (base + extent) >> 5)))

        # Check frame done waited for the last dump response, an error one included
        dump_responses = [(cycle, code) for cycle, address, code in responses if base <= address < base + extent]
        check.eq("error codes among the dump responses", sorted(code for _, code in dump_responses if code),
                 sorted(erring.values()))
        check.eq("rises of irq_o in the frame", len(rises), 1)
        check.true("no dump write response logged", dump_responses)
        if rises and dump_responses:
            check.true(f"FRAME_DONE raised at cycle {rises[0]}, before the last dump response at cycle "
                       f"{dump_responses[-1][0]}", rises[0] >= dump_responses[-1][0])
            env.log.info("last dump beat at cycle %d, its response at %d, FRAME_DONE at %d",
                         env.lmode.write_log[-1][0], dump_responses[-1][0], rises[0])

        # Check the interrupt and irq_o
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_ERROR)
        check.eq("irq_o with LMODE_ERROR masked", int(env.dut.irq.value), 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE | regs.IRQ_LMODE_ERROR)
        await env.wait_cycles(2)
        check.eq("irq_o with LMODE_ERROR enabled", int(env.dut.irq.value), 1)
        await env.write(regs.INT_STATUS, regs.IRQ_LMODE_ERROR)
        await env.wait_cycles(2)
        check.eq("irq_o after LMODE_ERROR is cleared", int(env.dut.irq.value), 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        env.log.info("dump of %d beats with errors on %s, LMODE_ERRORS %d, dumped %d", len(lines),
                     [hex(a) for a, _ in given], stage[IDX["LMODE_ERRORS"]], dumped)

        # Run a clean frame, whose dump holds only its own singles
        bench.zero_histograms()
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000, done_limit=60000)
        sub, prediction, stage, _ = await frame_check(bench, frame)
        check.errors += sub.errors
        check.eq("LMODE_ERRORS of the clean frame", stage[IDX["LMODE_ERRORS"]], 0)
        check.eq("dumped LMODE_ERRORS of the clean frame", bench.stats_dump().stage[IDX["LMODE_ERRORS"]], 0)
        check.true("clean frame counted no single", sum(prediction.crystal_counts.values()) > 0)
        check.finish()

    await watchdog(body(), 100000, "test_dump_write_errors")


@cocotb.test()
async def test_lane_crosses_start_an_era_early(dut):
    """Link 1 leaves one single in its reorder buffer behind a floor marker HORIZON LSB earlier. The time base steps
    forward by about 2^48 - 1.3 * 10^5 LSB, which leaves no lane stalled, and a frame is armed in the next cycle,
    40,000 LSB ahead of it, with its start 5,000 LSB before the single modulo 2^48, so the lane's elapsed time falls
    from its marker to the single. On long times the single lies almost 2^48 LSB before the start and no counter of
    the dump counts it. Every link then sends singles inside the frame, and the frame and its dump equal the model."""
    env = Env(dut, seed=233)
    await watchdog(run_behind_near_wrap(env, 233, 5_000, True, range(LINKS)), 60000,
                   "test_lane_crosses_start_an_era_early")

