"""Borax-CP feature tests"""

import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import scenario as sc
from env import Env, watchdog
from model import lmode, pipeline, regs
from model import link as lk
from top_tests import frame_records, full_check, point_and_line

IDX = pipeline.STAGE


@cocotb.test()
async def test_link_stalled_register(dut):
    """A silent link sets its LINK_STALLED bit and counts one WATCHDOG entry, and a heartbeat clears the bit."""
    env = Env(dut, seed=41)

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=60000))
        await bench.bring_up(swap_frame=False)
        check = sc.Checker(env.log)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        check.eq("LINK_STALLED with every link sending", await env.read(regs.LINK_STALLED), 0)
        before = await env.read(regs.link_counter(2, lk.WATCHDOG))

        # Silence link 2 for three watchdog limits
        env.auto_heartbeat[2] = False
        env.log.info("link 2 falls silent at cycle %d", env.cycle)
        await env.wait_cycles(3 * 60000 // 325 + 100)
        check.eq("LINK_STALLED while link 2 is silent", await env.read(regs.LINK_STALLED), 0x4)
        check.eq("link 2 WATCHDOG entries", await env.read(regs.link_counter(2, lk.WATCHDOG)) - before, 1)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_WATCHDOG not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_WATCHDOG)
        for link in (0, 1, 3):
            check.eq(f"link {link} WATCHDOG", await env.read(regs.link_counter(link, lk.WATCHDOG)), 0)

        # Resume heartbeats
        env.auto_heartbeat[2] = True
        env.wake_lanes()
        await env.wait_cycles(200)
        env.log.info("link 2 sends again from cycle %d", env.cycle - 200)
        check.eq("LINK_STALLED after link 2 resumed", await env.read(regs.LINK_STALLED), 0)
        check.eq("link 2 WATCHDOG entries after the stall", await env.read(regs.link_counter(2, lk.WATCHDOG)) - before,
                 1)
        check.finish()

    await watchdog(body(), 15000, "test_link_stalled_register")


def framing_garbage(link):
    """Replace every packet of one link with a packet of a wrong sync word."""

    def corrupt(target, words, kind):
        if target != link:
            return None
        return [(words[0][0] ^ (1 << 60), 0)] + list(words[1:])

    return corrupt


@cocotb.test()
async def test_link_disable_and_enable(dut):
    """A disabled link keeps tready high, counts nothing and never holds the merge; re-enabled, it is exact."""
    env = Env(dut, seed=42)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(42)

        # Disable link 3 and send it singles and bad packets through a whole frame
        await env.write(regs.LINK_ENABLE, 0x7)
        bench.settings.link_enable = 0x7
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        frozen = await env.link_counters(3)
        env.tready_low = [0] * 4
        env.tready_low_watch = True
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000,
                                      corrupt=framing_garbage(3))
        env.tready_low_watch = False
        sub, prediction, stage, links = await full_check(bench, frame, exact_links=[0, 1, 2])
        check.errors += sub.errors
        check.eq("disabled link counters", links[3], frozen)
        check.eq("tready low cycles of the disabled link", env.tready_low[3], 0)
        check.eq("LINK_STALLED with link 3 disabled", await env.read(regs.LINK_STALLED), 0)
        status = await env.read(regs.INT_STATUS)
        check.eq(f"LINK_ERROR and LINK_WATCHDOG from the disabled link (INT_STATUS 0x{status:x})",
                 status & (regs.IRQ_LINK_ERROR | regs.IRQ_LINK_WATCHDOG), 0)
        sent = sum(1 for e in bench.last_events if e.crystal // bench.scanner.crystals_per_link == 3)
        check.true(f"too few singles sent on the disabled link ({sent})", sent >= 50)
        env.log.info("frame %d: %d singles sent on disabled link 3, its counters frozen", frame.number, sent)

        # Enable link 3 while it is quiet, so its first word after the enable is a header
        env.auto_heartbeat[3] = False
        await env.wait_until(lambda: env.lanes[3].ptr >= len(env.lanes[3].words) and not env.lanes[3].valid, 2000,
                             "link 3 quiet")
        await env.wait_cycles(8)
        await env.write(regs.LINK_ENABLE, 0xF)
        bench.settings.link_enable = 0xF
        first_word = len(env.sent[3])
        before = await env.link_counters(3)
        env.auto_heartbeat[3] = True
        env.wake_lanes()
        env.log.info("link 3 enabled at cycle %d after %d words", env.cycle, first_word)
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)

        # Predict link 3 from its first word after the enable
        env.sent[3] = env.sent[3][first_word:]
        bench.marks[3] -= first_word
        sub, prediction, stage, links = await full_check(bench, frame, exact_links=[0, 1, 2])
        check.errors += sub.errors
        for name in sc.LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"re-enabled link 3 counter {name} since the enable", (links[3][j] - before[j]) & 0xFFFFFFFF,
                     prediction.link_counters[3][j])
        merged = sum(1 for s in prediction.inside if s.link == 3)
        check.true(f"too few singles of link 3 inside the frame ({merged})", merged >= 20)
        env.log.info("frame %d: %d singles of link 3 merged after the enable", frame.number, merged)
        check.finish()

    await watchdog(body(), 40000, "test_link_disable_and_enable")


def quiet_around(events, cpl, link, times, span):
    """Drop the phantom singles of one link within span of the given times."""
    return [e for e in events if e.crystal // cpl != link or all(abs(e.time - t) > span for t in times)]


@cocotb.test()
async def test_late_singles_and_reorder_overflow(dut):
    """Singles far behind their lane floor are dropped as late, and a burst of 40 singles on one link overflows
    its reorder buffer and a window group."""
    env = Env(dut, seed=43)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(43)
        cpl = bench.scanner.crystals_per_link
        lag = 150000
        burst_link, burst_local, burst_size = 1, 21, 40

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 6e6, 2e6)
            burst_at = start + 300000
            events = quiet_around(events, cpl, burst_link, [burst_at], 40000)
            return events

        def forced(start, stop):
            out = []

            # Send singles stamped well before the lane floor
            for link in range(4):
                for n in range(3):
                    delivery = start + 120000 + 200000 * n + 5000 * link
                    local = 3 * n + link
                    out.append((delivery, sc.stimulus.Event(delivery - lag, link * cpl + local, 420)))

            # Send a burst on one crystal in time order, so the buffer releases its oldest single each time
            burst_at = start + 300000
            for n in range(burst_size):
                stamp = bench.raw_for(burst_link, burst_local, burst_at + 10 * n)
                out.append((burst_at + 9000, sc.stimulus.Event(stamp, burst_link * cpl + burst_local, 430)))
            return out

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3500, forced=forced)
        check, prediction, stage, links = await full_check(bench, frame)
        for link in range(4):
            late = prediction.link_counters[link][lk.LATE_SINGLES]
            check.true(f"model has no late single on link {link}", late >= 3)
            check.eq(f"link {link} OVERFLOWS", links[link][lk.OVERFLOWS], prediction.link_counters[link][lk.OVERFLOWS])
        overflows = prediction.link_counters[burst_link][lk.OVERFLOWS]
        check.true(f"model burst overflowed the reorder buffer {overflows} times, expected at least 8", overflows >= 8)
        check.true("model burst did not overflow a prompt group", prediction.stage[IDX["PROMPT_OVERFLOWS"]] > 0)
        env.log.info("late singles per link %s, reorder overflows %d, prompt group overflows %d",
                     [links[l][lk.LATE_SINGLES] for l in range(4)], links[burst_link][lk.OVERFLOWS],
                     stage[IDX["PROMPT_OVERFLOWS"]])
        check.finish()

    await watchdog(body(), 40000, "test_late_singles_and_reorder_overflow")


def raw_energy_for(entry, target):
    """Raw energy that calibrates to target with one entry, or None."""
    for raw in range(1024):
        if entry.apply(0, raw)[1] == target:
            return raw
    return None


def common_energy(entries, near):
    """Lowest calibrated energy from near on that every entry can give."""
    reachable = [{entry.apply(0, raw)[1] for raw in range(1024)} for entry in entries]
    return next(e for e in range(near, 1024) if all(e in values for values in reachable))


class Clusters:
    """Directed singles at calibrated times, kept clear of the phantom."""

    def __init__(self, bench):
        self.bench = bench
        self.cpl = bench.scanner.crystals_per_link
        self.events = []
        self.times = []

    def add(self, link, local, time, energy, exact=False):
        """Add a single of calibrated time and calibrated energy (exact when exact is set); return its crystal."""
        entry = self.bench.calib[link][local]
        raw = raw_energy_for(entry, energy)
        if raw is None and not exact:
            raw = raw_energy_for(entry, energy + 1)
        assert raw is not None, f"link {link} crystal {local} cannot reach calibrated energy {energy}"
        self.events.append(sc.stimulus.Event(self.bench.raw_for(link, local, time), link * self.cpl + local, raw))
        self.times.append(time)
        return link * self.cpl + local

    def clear_of(self, events, span):
        return [e for e in events if all(abs(e.time - t) > span for t in self.times)]


async def host_table_traffic(bench, check, delay_cycles):
    """Read the crystal map and ring-difference table, and write and read shadow calibration entries, while
    singles and pairs use the tables."""
    env = bench.env
    geometry = bench.settings.geometry
    await env.wait_cycles(delay_cycles)
    started = env.cycle
    for k, (ring, transaxial) in geometry.crystal_map.items():
        check.eq(f"crystal map entry {k} read under traffic", await env.read(regs.crystal_map(k)),
                 sc.lor.map_entry(ring, transaxial))
    for index, entry in geometry.ring_diff.items():
        value = await env.read(regs.ring_diff(index))
        check.eq(f"ring-difference entry {index} read under traffic", value & 0x8003FFFF, entry)
    for k in range(0, 64, 4):
        value = dataclasses.replace(bench.calib[1][k], energy_gain=900 + k).pack()
        await env.write(regs.calib(1, k), value & 0xFFFFFFFF)
        await env.write(regs.calib(1, k, True), value >> 32)
        low = await env.read(regs.calib(1, k))
        high = await env.read(regs.calib(1, k, True))
        check.eq(f"shadow entry {k} of link 1 written under traffic", high << 32 | low, value)
    env.log.info("host table accesses ran from cycle %d to %d", started, env.cycle)


@cocotb.test()
async def test_policies_sectors_and_delay(dut):
    """Discard and highest on both engines with directed multiples and a tie, a sparse sector table, two DELAY
    and PROMPT_WINDOW settings, and host table accesses under traffic."""
    env = Env(dut, seed=44)

    # Accept 0-1, 0-2, 1-1, 1-3 and 2-3, and refuse 0-0, 0-3, 1-2, 2-2 and 3-3
    accept = [0b0110, 0b1010, 0b1000, 0b0000]
    frames = [
        dict(prompt=sc.coinc.DISCARD, delayed=sc.coinc.HIGHEST, delay=4000, window=500),
        dict(prompt=sc.coinc.HIGHEST, delayed=sc.coinc.DISCARD, delay=125000, window=300),
    ]

    async def body():
        bench = sc.Bench(env, sc.Config(sector_accept=accept))
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(44)
        for number, setting in enumerate(frames):
            await env.write(regs.POLICY, setting["prompt"] | setting["delayed"] << 8)
            await env.write(regs.DELAY, setting["delay"])
            await env.write(regs.PROMPT_WINDOW, setting["window"])
            s = bench.settings
            s.prompt_policy, s.delayed_policy = setting["prompt"], setting["delayed"]
            s.delay, s.window = setting["delay"], setting["window"]
            env.log.info("frame settings %s", setting)
            bench.zero_histograms()
            ties = []

            def make(start, stop, first_time, setting=setting, ties=ties):
                events, _ = bench.phantom(rng, first_time, stop + 150000, 4e6, 1e6)
                clusters = Clusters(bench)
                delay, window = setting["delay"], setting["window"]
                t = start + 30000
                for n in range(12):
                    # Build a multiple with its opener on link 0 and partners on links 1 to 3
                    tie = common_energy([bench.calib[1][n + 16], bench.calib[2][n + 32]], 450)
                    a = clusters.add(0, n, t, 430)
                    b = clusters.add(1, n + 16, t + 60, tie, exact=True)
                    c = clusters.add(2, n + 32, t + 120, tie if n % 2 else tie + 20, exact=n % 2)
                    clusters.add(3, n + 48, t + window - n, 400)
                    if n % 2:
                        ties.append((a, b, c))

                    # Add a single whose delayed copy lands just before the multiple
                    clusters.add(1 + n % 3, n + 20, t - delay - 40, 420)
                    t += delay + 3 * window + 20000
                return clusters.clear_of(events, 2 * window + 9000) + clusters.events

            host = cocotb.start_soon(host_table_traffic(bench, check, 1200)) if number == 0 else None
            frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=4000 if number == 0 else 7000)
            if host is not None:
                await host
            sub, prediction, stage, _ = await full_check(bench, frame)
            check.errors += sub.errors
            expect = prediction.stage
            for name in ("PROMPT_MULTIPLES", "DELAYED_MULTIPLES", "PROMPT_REJECTS", "DELAYED_REJECTS"):
                check.true(f"frame {frame.number}: model has no {name}", expect[IDX[name]] > 0)
            rejected = sum(counters[lk.ENERGY_REJECTS] for counters in prediction.link_counters)
            check.true(f"frame {frame.number}: model has no single outside the energy window", rejected > 0)
            if setting["prompt"] == sc.coinc.HIGHEST:
                chosen = {(p.first.crystal, p.second.crystal) for p in prediction.prompt_pairs}
                won = sum(1 for a, b, c in ties if (a, b) in chosen and (a, c) not in chosen)
                check.eq(f"frame {frame.number}: ties won by the earlier partner in the model", won, len(ties))
            env.log.info("frame %d: prompt %d pairs of %d multiples, delayed %d pairs of %d multiples, rejects %d and "
                         "%d", frame.number, stage[IDX["PROMPT_PAIRS"]], stage[IDX["PROMPT_MULTIPLES"]],
                         stage[IDX["DELAYED_PAIRS"]], stage[IDX["DELAYED_MULTIPLES"]], stage[IDX["PROMPT_REJECTS"]],
                         stage[IDX["DELAYED_REJECTS"]])
        check.finish()

    await watchdog(body(), 60000, "test_policies_sectors_and_delay")


@cocotb.test()
async def test_lor_binning_cases(dut):
    """Directed pairs for canonical order, TOF sign, both outer TOF bins and bin edges, the view wrap, and ring
    and radial drops, at an even TOF bin count, and delayed pairs into a counter near saturation."""
    env = Env(dut, seed=45)

    # (opener link, column, ring), (partner link, column, ring), partner time after the opener
    cases = [
        ((0, 5, 1), (2, 5, 1), 30),
        ((2, 5, 1), (0, 5, 1), 30),
        ((0, 6, 0), (2, 7, 2), 400),
        ((2, 7, 2), (0, 6, 0), 400),
        ((0, 9, 1), (2, 8, 1), 74),
        ((0, 9, 1), (2, 8, 1), 75),
        ((2, 8, 1), (0, 9, 1), 75),
        ((2, 8, 1), (0, 9, 1), 76),
        ((0, 5, 0), (2, 5, 3), 20),
        ((0, 14, 1), (1, 1, 1), 20),
        ((1, 4, 1), (3, 2, 1), 20),
        ((3, 2, 2), (1, 4, 1), 200),
    ]

    async def body():
        bench = sc.Bench(env, sc.Config(tof_width=25, tof_bins=8, radial_bins=31))
        await bench.bring_up()
        rng = np.random.default_rng(45)
        columns = bench.scanner.columns
        cpl = bench.scanner.crystals_per_link
        delay = bench.settings.delay

        # Load a delayed counter three increments short of saturation
        first = sc.stream.Single(0, 0, columns + 5, 420, 0)
        second = sc.stream.Single(10, 2, 2 * cpl + columns + 5, 420, 0)
        index = sc.lor.bin_pair(bench.settings.geometry, sc.coinc.Pair(1, 0, first, second), [0, 0]).index
        near = sc.lor.address(sc.HIST_BASE_DELAYED, index)
        env.memory.write(near, (65532).to_bytes(2, "little"))
        bench.hist_initial = {0: {}, 1: {near: 65532}}

        def make(start, stop, first_time):
            clusters = Clusters(bench)
            t = start + 20000
            for repeat in range(3):
                for (la, ca, ra), (lb, cb, rb), gap in cases:
                    clusters.add(la, ra * columns + ca, t, 420 + repeat)
                    clusters.add(lb, rb * columns + cb, t + gap, 410)
                    t += 9000

            # Pair delayed copies of link 0 with link 2 singles 10 LSB later
            for _ in range(8):
                clusters.add(0, columns + 5, t, 420)
                clusters.add(2, columns + 5, t + delay + 10, 420)
                t += 20000
            return clusters.events

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=2500)
        check, prediction, stage, _ = await full_check(bench, frame)
        binned = prediction.binned
        bins = {b.tof_bin for b in binned}
        check.true(f"model TOF bins {sorted(bins)} miss an outer bin", {0, 7} <= bins)
        check.true("model has no negative TOF", any(b.tof < 0 for b in binned))
        check.true("model has no positive TOF", any(b.tof > 0 for b in binned))
        swapped = sum(1 for p in prediction.prompt_pairs if p.second.crystal < p.first.crystal)
        check.true("model has no pair whose opener is the higher crystal", swapped > 0)
        views = {b.view for b in binned}
        check.true(f"model views {sorted(views)} miss the wrapped view 3", 3 in views)
        for name in ("RING_DROPS", "RADIAL_DROPS"):
            check.true(f"model has no {name}", prediction.stage[IDX[name]] > 0)
        check.eq("prompt pairs of the directed cases", stage[IDX["PROMPT_PAIRS"]], 3 * len(cases))
        check.eq("model SATURATED_DELAYED", prediction.stage[IDX["SATURATED_DELAYED"]], 5)
        check.eq("delayed counter near saturation", int.from_bytes(env.memory.read(near, 2), "little"), 65535)
        env.log.info("%d pairs binned, TOF bins %s, %d ring and %d radial drops, %d delayed increments saturated",
                     len(binned), sorted(bins), stage[IDX["RING_DROPS"]], stage[IDX["RADIAL_DROPS"]],
                     stage[IDX["SATURATED_DELAYED"]])
        check.finish()

    await watchdog(body(), 30000, "test_lor_binning_cases")


@cocotb.test()
async def test_time_tags(dut):
    """A frame longer than 1 ms gets its time tag at S + 125,000,000; the time base jumps across the quiet
    middle of the frame."""
    env = Env(dut, seed=46)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(46)
        tag_period = lmode.TAG_PERIOD

        # Arm a frame that holds one tag, with traffic near its start
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + tag_period + 1_600_000
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await bench.arm(start, stop, number)
        bench.marks = env.marks()
        events, _ = bench.phantom(rng, env.timebase.now + 20000, start + 500_000, 6e6, 2e6)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 3000)
        await env.wait_until(env.links_idle, 6000, "end of the first traffic")

        # Jump the time base to shortly before the tag instead of running the 384,000 cycles of 1 ms. The links are
        # quiet first, so that no packet is checked against the time base across the jump.
        for link in range(4):
            env.auto_heartbeat[link] = False
        await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes),
                             2000, "links quiet")
        await env.wait_cycles(100)
        jump = start + tag_period - 400_000 - env.timebase.now
        env.jump_timebase(jump)
        env.log.info("time base jumped by %d LSB at cycle %d", jump, env.cycle)
        for link in range(4):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(300)

        # Send traffic across the tag and the stop
        more, _ = bench.phantom(rng, env.timebase.now + 20000, stop + 150_000, 6e6, 2e6)
        bench.plan(more, rng, env.cycle + 2, env.cycle + 7000)
        bench.last_events = events + more
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        env.log.info("frame %d done at cycle %d", number, env.cycle)
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(400)
        await bench.ring.poll()
        frame = sc.stream.Frame(start, stop, number)

        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.TIME_TAG]
        check.eq("time tags written", len(tags), 1)
        for tag in tags:
            check.eq("time tag time", tag["time"], (start + tag_period) & sc.TIME_MASK)
            check.eq("time tag index", tag["index"], 1)
            check.eq("time tag frame number", tag["frame"], number)
        before = sum(1 for s in prediction.inside if s.time < start + tag_period)
        after = len(prediction.inside) - before
        check.true(f"model singles around the tag: {before} before, {after} after", before > 20 and after > 20)
        env.log.info("%d singles before and %d after the tag, %d records", before, after, len(records))
        check.finish()

    await watchdog(body(), 40000, "test_time_tags")


class WriteOrder:
    """Record the list-mode write handshakes at the ports, to check that each buffer's status follows its data
    responses and the producer index follows the status response."""

    def __init__(self, env):
        self.env = env
        self.addresses = []
        self.strobes = []
        self.responses = []
        self.running = True
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        beats = 0
        while self.running:
            await RisingEdge(dut.clk)
            fire = int(dut.mem_fire.value) >> 5
            if fire & 1:
                self.addresses.append((self.env.cycle, int(dut.m_axi_lmode_awaddr.value)))
            if fire & 2:
                # The first beat of each burst tells a status word from its neighbour
                if beats == 0:
                    self.strobes.append(int(dut.m_axi_lmode_wstrb.value))
                beats = 0 if int(dut.m_axi_lmode_wlast.value) else beats + 1
            if fire & 8:
                self.responses.append(self.env.cycle)

    def problems(self, ring):
        """Check every completed write against the ring's buffer and descriptor addresses."""
        out = []
        ring_end = sc.RING_BASE + 16 * ring.size
        pending = {}
        status_response = None
        statuses = producers = 0
        writes = list(zip(self.addresses, self.strobes, self.responses))
        for index, ((cycle, address), strobe, _) in enumerate(writes):
            if sc.BUFFER_BASE <= address < sc.BUFFER_BASE + ring.size * ring.length:
                pending.setdefault((address - sc.BUFFER_BASE) // ring.length, []).append(index)
            elif sc.RING_BASE <= address < ring_end:
                slot = (address - sc.RING_BASE) // 16 + (1 if strobe >> 16 else 0)
                late = [i for i in pending.pop(slot, []) if writes[i][2] >= cycle]
                if late:
                    out.append(f"status of slot {slot} written at cycle {cycle} before the data responses at "
                               f"{[writes[i][2] for i in late]}")
                status_response = writes[index][2]
                statuses += 1
            elif address == sc.PRODUCER_ADDRESS & ~31:
                producers += 1
                if status_response is None or status_response >= cycle:
                    out.append(f"producer index written at cycle {cycle} before the status response at "
                               f"{status_response}")
        return out, statuses, producers


@cocotb.test()
async def test_idle_completion(dut):
    """Sparse events in long buffers: buffers are completed by IDLE_TIMEOUT with the idle bit, each raising
    BUFFER_DONE, and the last by the frame close with the frame end bit. Each status write follows its data
    responses, and each producer write follows its status response."""
    env = Env(dut, seed=47)
    timeout = 200
    # Record times lag their buffer writes by the module disorder, the packet cut and the reorder horizon
    slack = 150

    async def body():
        bench = sc.Bench(env, sc.Config(idle_timeout=timeout, ring_size=4, buffer_length=8192))
        await bench.bring_up()
        rng = np.random.default_rng(47)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        produced = await env.read(regs.RING_PRODUCER)
        order = WriteOrder(env)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=1.5e6, single_rate=0.2e6), rng,
                                      lead_cycles=900, frame_cycles=6000)
        order.running = False
        check, prediction, stage, _ = await full_check(bench, frame)
        problems, statuses, producers = order.problems(bench.ring)
        for problem in problems:
            check.true(problem, False)
        status = await env.read(regs.INT_STATUS)
        check.true(f"BUFFER_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_BUFFER_DONE)

        # Split the frame's buffers by how they were completed
        buffers = [b for b in bench.ring.buffers if b.index >= produced]
        idle = [b for b in buffers if b.status & lmode.STATUS_IDLE]
        check.true(f"too few buffers completed by the idle timeout ({len(idle)})", len(idle) >= 2)
        last = buffers[-1] if buffers else None
        check.true("last buffer of the frame lacks the frame end bit",
                   last is not None and last.status & lmode.STATUS_FRAME_END)
        for b in buffers:
            check.true(f"buffer {b.index} of {b.bytes_written} bytes filled up", b.bytes_written < b.length)
            check.true(f"buffer {b.index} has both the idle and the frame end bit",
                       not (b.status & lmode.STATUS_IDLE and b.status & lmode.STATUS_FRAME_END))

        # Compare the gaps between record times with the timeout
        lsb = 325.5
        for b, following in zip(buffers, buffers[1:]):
            times = [lmode.record_time(r) for r in b.records if r and lmode.record_time(r) is not None]
            after = [lmode.record_time(r) for r in following.records if r and lmode.record_time(r) is not None]
            for x, y in zip(times, times[1:]):
                check.true(f"buffer {b.index}: a gap of {(y - x) / lsb:.0f} cycles inside one buffer",
                           (y - x) & sc.TIME_MASK <= (timeout + slack) * lsb)
            if b.status & lmode.STATUS_IDLE and times and after:
                gap = (after[0] - times[-1]) & sc.TIME_MASK
                check.true(f"buffer {b.index}: completed idle before a gap of only {gap / lsb:.0f} cycles",
                           gap >= (timeout - slack) * lsb)
        check.eq("status writes seen at the port", statuses, len(buffers))
        check.eq("producer index writes seen at the port", producers, len(buffers))
        env.log.info("%d buffers in the frame, %d completed idle, %d events, %d status and %d producer writes in "
                     "order", len(buffers), len(idle), stage[IDX["RECORDS_PROMPT"]] + stage[IDX["RECORDS_DELAYED"]],
                     statuses, producers)
        check.finish()

    await watchdog(body(), 35000, "test_idle_completion")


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


def first_cycle_access(env, write_address, write_value, read_address, seen):
    """Return a host_first coroutine that presents a write and a read in the first cycle out of reset."""

    async def access():
        env.host.init_write(write_address, write_value.to_bytes(4, "little"))
        seen["read"] = env.host.init_read(read_address, 4)
        await RisingEdge(env.dut.clk)
        await RisingEdge(env.dut.clk)
        dut = env.dut
        for channel in ("aw", "w", "ar"):
            valid = int(getattr(dut, f"s_axil_{channel}valid").value)
            ready = int(getattr(dut, f"s_axil_{channel}ready").value)
            seen[channel] = (valid, ready)
        seen["tready"] = int(dut.s_link_tready.value)

    return access


def check_first_cycle(check, seen):
    check.eq("first cycle after reset: write address valid and ready", seen["aw"], (1, 1))
    check.eq("first cycle after reset: write data valid and ready", seen["w"], (1, 1))
    check.eq("first cycle after reset: read address valid", seen["ar"][0], 1)
    check.eq("first cycle after reset: link tready", seen["tready"], 0xF)


async def restart(bench, check):
    """Set up the ring again, program the block, wait for the sweep and run the swap frame; check its dump."""
    env = bench.env
    bench.ring = sc.RingHost(env, bench.cfg.ring_size, bench.cfg.buffer_length)
    bench.ring.install()
    bench.zero_histograms()
    await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
    await bench.program()
    await env.wait_init_done()
    env.ring_task = cocotb.start_soon(bench.ring.service())
    await bench.swap_frame()
    dump = bench.stats_dump()
    check.eq("per-crystal counters dumped by the swap frame after reset", dump.crystals, {})


@cocotb.test()
async def test_reset_alone_first_access(dut):
    """A reset with no traffic after a frame: a write and a read of one register in the first cycle, every
    register back at its reset value, then a frame exact against the model."""
    env = Env(dut, seed=49)

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=20000))
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(49)
        check.eq("HORIZON before the reset", await env.read(regs.HORIZON), 20000)

        # Reset the idle block and write and read HORIZON in the first cycle
        env.ring_task.cancel()
        seen = {}
        await env.reset(host_first=first_cycle_access(env, regs.HORIZON, 12345, regs.HORIZON, seen))
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check_first_cycle(check, seen)
        await seen["read"].wait()
        check.eq("HORIZON read beside the first-cycle write", int.from_bytes(seen["read"].data.data, "little"), 12345)

        # Read every register back
        for address, reg in sorted(regs.register_table().items()):
            if reg.reset is None or address in (regs.STATUS, regs.HORIZON):
                continue
            if reg.name.startswith("LINK_COUNTER") and address & 0x3F in (4 * lk.PACKETS, 4 * lk.TREADY_LOW):
                continue
            value = await env.read(address)
            if address == regs.INT_STATUS:
                value &= ~regs.IRQ_INIT_DONE
            check.eq(f"{reg.name} after reset", value, 0 if reg.access == "WO" else reg.reset & reg.read_mask)
        check.eq("STATUS after reset", await env.read(regs.STATUS) & ~regs.ST_INIT_DONE, 0)
        check.eq("LINK_STALLED after reset", await env.read(regs.LINK_STALLED), 0)
        env.log.info("registers read back after the reset")

        # Run a frame on the restarted block
        await restart(bench, check)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.finish()

    await watchdog(body(), 40000, "test_reset_alone_first_access")


@cocotb.test()
async def test_reset_during_dump(dut):
    """A reset while the statistics dump runs: the sweep clears every counter, so the next dumps hold only their
    own frames."""
    env = Env(dut, seed=50)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(50)
        cpl = bench.scanner.crystals_per_link
        total = sc.stats.dump_beats(4, cpl)
        region = (sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + total)

        # Run traffic through a frame and wait for its dump to start
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + 3000 * 325
        await bench.arm(start, stop, 0x60)
        arm_cycle = env.cycle
        events = point_and_line(bench, rng)(start, stop, env.timebase.now + 20000)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 5000)

        def dump_beats():
            return sum(1 for cycle, _, line, _ in env.lmode.write_log
                       if cycle > arm_cycle and region[0] <= line < region[1])

        await env.wait_until(lambda: dump_beats() > 0, 20000, "start of the statistics dump", step=16)
        await env.wait_cycles(600)
        written = dump_beats()
        env.log.info("reset after %d of %d dump beats at cycle %d", written, total, env.cycle)
        check.true(f"dump not in progress at the reset ({written} of {total} beats)", 0 < written < total)
        check.eq("FRAME_DONE before the dump finished", await env.read(regs.INT_STATUS) & regs.IRQ_FRAME_DONE, 0)

        # Reset and write and read INT_ENABLE in the first cycle
        env.ring_task.cancel()
        seen = {}
        await env.reset(host_first=first_cycle_access(env, regs.INT_ENABLE, 0x3FF, regs.INT_ENABLE, seen))
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check_first_cycle(check, seen)
        await seen["read"].wait()
        check.eq("INT_ENABLE read beside the first-cycle write", int.from_bytes(seen["read"].data.data, "little"),
                 0x3FF)
        check.eq("stage counters after reset", await env.stage_counters(), [0] * 32)

        # Restart, and check the next frame and its dump exactly
        await restart(bench, check)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.finish()

    await watchdog(body(), 50000, "test_reset_during_dump")


@cocotb.test()
async def test_time_wrap_frame(dut):
    """A frame across the wrap of the 48-bit time base, with pairs whose windows straddle it."""
    env = Env(dut, seed=51, timebase=sc.TIME_MASK + 1 - 5_000_000)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(51)
        wrap = sc.TIME_MASK + 1
        start_time = wrap - 600_000
        await env.wait_until(lambda: env.timebase.now >= start_time - 400_000, 20000, "time before the wrap")

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 6e6, 2e6)
            clusters = Clusters(bench)
            for n, offset in enumerate((-300, -1, 0, -450, -20)):
                clusters.add(0, n, wrap + offset, 430)
                clusters.add(2, n + 32, wrap + offset + 350, 440)
            return clusters.clear_of(events, 2000) + clusters.events

        frame = await bench.run_frame(make, rng, lead_cycles=0, frame_cycles=4000, start_time=start_time)
        check, prediction, _, _ = await full_check(bench, frame)
        across = [b for b in prediction.binned if b.event_time < wrap <= b.event_time + abs(b.tof)]
        check.true(f"only {len(across)} model pairs straddle the wrap", len(across) >= 3)
        env.log.info("%d pairs straddle the wrap, frame from 0x%012x to 0x%012x", len(across),
                     frame.start & sc.TIME_MASK, frame.stop & sc.TIME_MASK)
        check.finish()

    await watchdog(body(), 40000, "test_time_wrap_frame")


class MixedRing(sc.RingHost):
    """Ring whose descriptors carry their own lengths, zero among them."""

    def __init__(self, env, lengths):
        super().__init__(env, len(lengths), max(lengths))
        self.lengths = lengths

    def descriptor(self, index):
        return lmode.descriptor(self.buffer_address(index), self.lengths[index % self.size])

    def install(self):
        for i in range(self.size):
            self.env.memory.write(sc.RING_BASE + 16 * i, self.descriptor(i))
        self.env.memory.write(sc.PRODUCER_ADDRESS, bytes(4))

    async def poll(self):
        memory = self.env.memory
        produced = self.produced()
        while self.consumed != produced:
            self.buffers.append(lmode.read_buffer(memory.read, sc.RING_BASE, self.size, self.consumed))
            memory.write(sc.RING_BASE + 16 * (self.consumed % self.size), self.descriptor(self.consumed))
            self.consumed = (self.consumed + 1) & 0xFFFFFFFF
            if self.consumed == produced and self.returning:
                await self.give_back()

    def check_buffers(self):
        # Check a zero length as the 32 bytes the block takes it for
        saved = self.buffers
        self.buffers = [dataclasses.replace(b, length=b.length or 32) for b in saved]
        problems = super().check_buffers()
        self.buffers = saved
        return problems


@cocotb.test()
async def test_zero_length_descriptor(dut):
    """Descriptors of zero length are filled as 32-byte buffers of two records, and the frame stays exact."""
    env = Env(dut, seed=52)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=4, buffer_length=256))
        bench.ring = MixedRing(env, [256, 0, 256, 0])
        await bench.bring_up()
        rng = np.random.default_rng(52)
        produced = await env.read(regs.RING_PRODUCER)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        check, _, _, _ = await full_check(bench, frame)
        buffers = [b for b in bench.ring.buffers if b.index >= produced]
        short = [b for b in buffers if b.length == 0]
        check.true(f"only {len(short)} zero-length descriptors used in the frame", len(short) >= 2)
        for b in short:
            check.true(f"buffer {b.index} of zero length holds {b.bytes_written} bytes",
                       0 < b.bytes_written <= 32)
        env.log.info("%d buffers in the frame, %d of zero length holding %s bytes", len(buffers), len(short),
                     [b.bytes_written for b in short])
        check.finish()

    await watchdog(body(), 35000, "test_zero_length_descriptor")


@cocotb.test()
async def test_tready_low_on_full_buffer(dut):
    """A burst on link 0 while link 1 holds the merge back fills the lane, the reorder buffer and the receive
    buffer; tready falls, TREADY_LOW counts exactly the low cycles seen at the port, and no single is lost."""
    env = Env(dut, seed=53)
    burst_size = 200
    silence_cycles = 800

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=500000))
        await bench.bring_up()
        rng = np.random.default_rng(53)
        cpl = bench.scanner.crystals_per_link
        seen = {}

        def forced(start, stop):
            # Send the burst in time order within one horizon, so each single past 32 overflows the buffer
            delivery = start + 200000
            seen["delivery"] = delivery
            return [(delivery, sc.stimulus.Event(bench.raw_for(0, 5, delivery - 12000 + 50 * n), 5, 420))
                    for n in range(burst_size)]

        async def hold_link_1():
            await env.wait_until(lambda: "delivery" in seen and env.timebase.now >= seen["delivery"] - 30000, 5000,
                                 "time of the burst", step=4)
            seen["before"] = await env.read(regs.link_counter(0, lk.TREADY_LOW))
            env.tready_low = [0] * 4
            env.tready_low_watch = True
            env.auto_heartbeat[1] = False
            env.log.info("link 1 holds the merge from cycle %d", env.cycle)
            await env.wait_cycles(silence_cycles)
            env.auto_heartbeat[1] = True
            env.wake_lanes()
            env.log.info("link 1 sends again from cycle %d", env.cycle)
            await env.wait_cycles(1000)
            env.tready_low_watch = False
            seen["after"] = await env.read(regs.link_counter(0, lk.TREADY_LOW))

        holder = cocotb.start_soon(hold_link_1())
        frame = await bench.run_frame([], rng, lead_cycles=900, frame_cycles=3000, forced=forced, traffic_links=[0])
        await holder
        check, prediction, stage, links = await full_check(bench, frame)
        low = env.tready_low[0]
        check.true("tready of link 0 never fell", low > 0)
        check.eq("link 0 TREADY_LOW over the burst vs low cycles seen", seen["after"] - seen["before"], low)
        check.eq("tready low cycles of the other links", env.tready_low[1:], [0, 0, 0])
        overflows = prediction.link_counters[0][lk.OVERFLOWS]
        check.eq("model reorder overflows of the burst", overflows, burst_size - 32)
        check.eq("link 0 OVERFLOWS", links[0][lk.OVERFLOWS], overflows)
        check.eq("link 1 WATCHDOG", links[1][lk.WATCHDOG], 0)
        env.log.info("tready of link 0 low for %d cycles, %d reorder overflows, %d singles merged", low,
                     links[0][lk.OVERFLOWS], stage[IDX["MERGED"]])
        check.finish()

    await watchdog(body(), 35000, "test_tready_low_on_full_buffer")


@cocotb.test()
async def test_swap_at_exact_start(dut):
    """Singles at raw times S - 1, S and S + 1 of a swap frame: the one at exactly S and the one after it use the
    new bank."""
    env = Env(dut, seed=54)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        rng = np.random.default_rng(54)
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


def with_records(prediction, records, **stage_changes):
    """Return the prediction with other records and with some stage counters replaced."""
    stage = list(prediction.stage)
    for name, value in stage_changes.items():
        stage[IDX[name]] = value
    return dataclasses.replace(prediction, records=records, stage=stage)


def lost_tail(prediction, frame, capacity, levels):
    """Split the model's records at the ring capacity; return the records written with the frame close held, and
    the losses by class."""
    records = prediction.records
    dropped = records[capacity:-1]
    lost = [sum(1 for r in dropped if lmode.record_type(r) == lmode.EVENT and lmode.decode(r)["pair_class"] == cls)
            for cls in (0, 1)]
    other = sum(1 for r in dropped if lmode.record_type(r) != lmode.EVENT)
    tail = [lmode.loss_record(lost[0], lost[1], other, frame.number), lmode.gate_state_record(frame.stop, levels),
            lmode.frame_close_record(frame.stop, frame.number, lost[0], lost[1])]
    return records[:capacity] + tail, lost, other


@cocotb.test()
async def test_close_held_for_free_buffer(dut):
    """The host returns no buffer during a frame, so the ring is full at frame close. The records past the ring
    are lost and counted, the frame close record waits for the one buffer then returned, and FRAME_DONE follows
    it."""
    env = Env(dut, seed=55)
    ring_size, length = 4, 128

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=ring_size, buffer_length=length))
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(55)
        capacity = ring_size * length // lmode.RECORD_BYTES

        # Take every buffer back, then stop returning them
        await bench.ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        check.eq("RING_CONSUMER before the frame", await env.read(regs.RING_CONSUMER), first)
        check.eq("buffers taken by the host before the frame", bench.ring.consumed, first)
        bench.ring.returning = False
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        env.log.info("host holds every buffer from index %d at cycle %d", first, env.cycle)

        # Arm a frame with more records than the ring holds
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + int(3000 * 325.5)
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await bench.arm(start, stop, number)
        arm_cycle = env.cycle
        bench.marks = env.marks()
        events = point_and_line(bench, rng, pair_rate=16e6)(start, stop, env.timebase_of_cycle(env.cycle + 52))
        bench.last_events = events
        bench.plan(events, rng, env.cycle + 2, env.cycle + 4500)
        frame = sc.stream.Frame(start, stop, number)

        # Wait well past the close with the ring full
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(4000)
        await bench.ring.poll()
        status = await env.read(regs.INT_STATUS)
        block = await env.read(regs.STATUS)
        env.log.info("ring full at cycle %d: STATUS 0x%x, INT_STATUS 0x%x", env.cycle, block, status)
        check.eq("FRAME_DONE while the frame close record waits", status & regs.IRQ_FRAME_DONE, 0)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        check.eq("irq while the frame close record waits", int(dut.irq.value), 0)
        check.true(f"STATUS.ARMED fell before frame done (STATUS 0x{block:x})", block & regs.ST_ARMED)
        check.eq("RING_PRODUCER with the ring full", await env.read(regs.RING_PRODUCER), first + ring_size)
        check.eq("buffers completed with the ring full", bench.ring.consumed - first, ring_size)
        held_lost = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]
        region = (sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        early = [cycle for cycle, _, line, _ in env.lmode.write_log
                 if cycle > arm_cycle and region[0] <= line < region[1]]
        check.eq("statistics dump beats before the buffer return", len(early), 0)

        # Return one buffer and time FRAME_DONE against it
        returned_at = env.cycle
        await env.write(regs.RING_CONSUMER, first + 1)
        env.log.info("buffer %d returned at cycle %d", first, returned_at)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        done_at = env.cycle
        env.log.info("frame %d done at cycle %d, %d cycles after the return", number, done_at, done_at - returned_at)
        producer_writes = [cycle for cycle, address, _, _ in env.lmode.write_log
                           if cycle > returned_at and address == sc.PRODUCER_ADDRESS & ~31]
        check.eq("producer writes after the return", len(producer_writes), 1)
        check.true(f"FRAME_DONE seen at cycle {done_at} before the producer write at {producer_writes}",
                   all(cycle < done_at for cycle in producer_writes))
        dump = [cycle for cycle, _, line, _ in env.lmode.write_log if region[0] <= line < region[1]]
        check.true("statistics dump not written after the return",
                   dump and all(returned_at < cycle < done_at for cycle in dump[-10:]))
        await env.wait_cycles(300)
        await bench.ring.poll()
        check.eq("RING_PRODUCER after frame done", await env.read(regs.RING_PRODUCER), first + ring_size + 1)

        # Compare with the model cut at the ring capacity
        frame_check, prediction, stage, links = await full_check(bench, frame, exact=False)
        check.errors += frame_check.errors
        expected, lost, other = lost_tail(prediction, frame, capacity, 0)
        events_total = sum(1 for r in prediction.records if lmode.record_type(r) == lmode.EVENT)
        check.true(f"model has {events_total} events, too few to fill {capacity} records", events_total > capacity + 8)
        adjusted = with_records(prediction, expected, LOST_PROMPT=lost[0], LOST_DELAYED=lost[1], LOST_OTHER=other,
                                RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                                RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
        sc.check_exact(check, bench, adjusted, stage, links, frame_records(bench, frame))
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER while the close was held", held_lost,
                 [lost[0], lost[1], other])
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER after frame done",
                 [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)],
                 [lost[0], lost[1], other])

        # Check the ring indices and the buffer status words
        buffers = [b for b in bench.ring.buffers if b.index >= first]
        check.eq("buffer indices of the frame", [b.index for b in buffers], list(range(first, first + ring_size + 1)))
        for b in buffers[:ring_size]:
            check.eq(f"buffer {b.index} bytes written", b.bytes_written, length)
            check.eq(f"buffer {b.index} frame end, idle and loss bits", b.status & 0x7 << 24, 0)
        if len(buffers) > ring_size:
            last = buffers[ring_size]
            check.eq("held buffer bytes written", last.bytes_written, 3 * lmode.RECORD_BYTES)
            check.eq("held buffer frame end, idle and loss bits", last.status & 0x7 << 24,
                     lmode.STATUS_FRAME_END | lmode.STATUS_LOSS)
        env.log.info("%d records written of %d, lost %d prompt, %d delayed and %d other", capacity + 3,
                     len(prediction.records), lost[0], lost[1], other)

        # Return the rest of the ring
        bench.ring.returning = True
        await bench.ring.give_back()
        check.finish()

    await watchdog(body(), 40000, "test_close_held_for_free_buffer")


@cocotb.test()
async def test_gate_edge_fifo_full(dut):
    """A burst of 40 gate edges on consecutive cycles inside a frame: the 16-entry gate-edge FIFO keeps the first
    16, the other 24 are dropped and counted in LOST_OTHER and reported at the last of them by a loss record and a
    gate state record, and the edges after the burst are written again."""
    env = Env(dut, seed=56)
    burst = 40
    depth = 16

    async def body():
        # Hold the stream floor about 90 cycles behind the time base, so no edge leaves the FIFO during the burst
        bench = sc.Bench(env, sc.Config(horizon=30000))
        await bench.bring_up()
        rng = np.random.default_rng(56)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Plan the burst and four spaced edges inside the frame
        base = env.cycle + 2400
        levels = [(n * 7 + 1) & 0xF for n in range(burst)]
        for n, value in enumerate(levels):
            env.plan_gate(base + n, value)
        for n, value in enumerate((0x0, 0x6, 0xE, 0x3)):
            env.plan_gate(base + 500 + 400 * n, value)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=4e6), rng, lead_cycles=900,
                                      frame_cycles=4000)
        check, prediction, stage, links = await full_check(bench, frame, exact=False)

        # Report the burst edges past the FIFO depth at the last of them
        edges = lmode.gate_edges(env.gate_samples)
        check.eq("gate edges presented", len(edges), burst + 4)
        check.true("a gate edge falls outside the frame",
                   all(frame.contains(e.stamp & sc.TIME_MASK) for e in edges))
        dropped = burst - depth
        reported = edges[:depth] + [lmode.dropped_edges(edges[depth:burst])] + edges[burst:]
        expected = lmode.frame_records(frame, prediction.binned, edges=reported)
        adjusted = with_records(prediction, expected, LOST_OTHER=dropped)
        records = frame_records(bench, frame)

        # Require one loss record and its gate state record with the levels after the last dropped edge
        losses = [i for i, r in enumerate(records) if lmode.record_type(r) == lmode.LOSS]
        if check.eq("loss records after one burst", len(losses), 1):
            i = losses[0]
            check.eq("loss record after the burst", lmode.decode(records[i]),
                     dict(type="loss", prompt=0, delayed=0, other=dropped, frame=frame.number))
            if check.true("loss record is the last record", i + 1 < len(records)):
                check.eq("gate state record after the loss", lmode.decode(records[i + 1]),
                         dict(type="gate_state", time=edges[burst - 1].stamp & sc.TIME_MASK,
                              levels=edges[burst - 1].levels))
            env.log.info("loss record written at frame record %d of %d", i, len(records))
        sc.check_exact(check, bench, adjusted, stage, links, records)
        check.eq("LOST_OTHER register", await env.read(regs.LOST_OTHER), dropped)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        env.log.info("%d gate edges, %d gate tags written, LOST_OTHER %d", len(edges), len(tags),
                     stage[IDX["LOST_OTHER"]])
        check.finish()

    await watchdog(body(), 35000, "test_gate_edge_fifo_full")


def range_values(address, reg, held):
    """Values to write to one register: its field, the field + 1, all ones and the specification's range ends."""
    values = [0, 1, reg.field, 0xFFFFFFFF]
    if reg.field != 0xFFFFFFFF:
        values.append(reg.field + 1)
    ends = {
        regs.INT_ENABLE: [regs.IRQ_ALL, regs.IRQ_ALL + 1],
        regs.LINK_ENABLE: [0xF, 0x10],
        regs.HORIZON: [(1 << 20) - 1, 1 << 20],
        regs.WATCHDOG_LIMIT: [500000, 500001],
        regs.PROMPT_WINDOW: [61, 62, 1000, 1001],
        regs.DELAY: [2499, 2500, 125000, 125001],
        regs.POLICY: [0x2, 0x3, 0x200, 0x300, 0x202, 0x303, 0xFCFC],
        regs.TRANSAXIAL_COUNT: [2, 3, 4095, 4096, 4097, 4098],
        regs.RADIAL_BINS: [2, 3, held[regs.TRANSAXIAL_COUNT] - 2, held[regs.TRANSAXIAL_COUNT] - 1,
                           held[regs.TRANSAXIAL_COUNT], held[regs.TRANSAXIAL_COUNT] + 1],
        regs.TOF_WIDTH: [1023, 1024],
        regs.TOF_BINS: [41, 42],
        regs.RING_SIZE: [2, 3, 4, 2048, 4095, 4096, 4097, 8192, 1 << 31],
        regs.IDLE_TIMEOUT: [(1 << 24) - 1, 1 << 24],
    }
    if reg.name.startswith("MODULE_BASE"):
        values += [4095, 4096]
    elif reg.name.startswith("SECTOR_ACCEPT"):
        values += [0xF, 0x10]
    elif reg.name.endswith("_LO") and reg.read_mask != 0xFFFFFFFF:
        values += [0x1F, 0x20]
    values += ends.get(address, [])
    return list(dict.fromkeys(values))


@cocotb.test()
async def test_register_range_walk(dut):
    """Every writable register takes its field value, the field + 1, all ones and its range ends; the response and
    the read-back follow the register model."""
    env = Env(dut, seed=57)

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        await env.wait_init_done()
        table = regs.register_table()
        held = {address: reg.reset for address, reg in table.items()}
        accesses = 0

        # Clear interrupt sources by W1C, one of them raised by a refused arm
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        before = await env.read(regs.INT_STATUS)
        check.true(f"ARM_REFUSED not raised by an arm of a zero-length frame (INT_STATUS 0x{before:x})",
                   before & regs.IRQ_ARM_REFUSED)
        for value in (0, 1 << 10, regs.IRQ_ARM_REFUSED, 0xFFFFFFFF):
            check.eq(f"INT_STATUS write 0x{value:x} response", await env.write_resp(regs.INT_STATUS, value), regs.OKAY)
            seen, response = await env.read_resp(regs.INT_STATUS)
            check.eq(f"INT_STATUS read response after writing 0x{value:x}", response, regs.OKAY)
            check.eq(f"INT_STATUS after writing 0x{value:x}", seen, before & ~value & regs.IRQ_ALL)
            before = seen
            accesses += 2
        env.log.info("INT_STATUS walked")

        # Walk the writable registers in address order
        writable = [(address, reg) for address, reg in sorted(table.items()) if reg.access == "RW"]
        for address, reg in writable:
            for value in range_values(address, reg, held):
                accepted = reg.accepts(value, held)
                response = await env.write_resp(address, value)
                check.eq(f"{reg.name} write 0x{value:x} response", response, regs.OKAY if accepted else regs.SLVERR)
                if accepted:
                    held[address] = value
                seen, read_response = await env.read_resp(address)
                check.eq(f"{reg.name} read response after writing 0x{value:x}", read_response, regs.OKAY)
                check.eq(f"{reg.name} read after writing 0x{value:x}", seen, held[address] & reg.read_mask)
                accesses += 2

            # Put the reset value back
            check.eq(f"{reg.name} reset value write", await env.write_resp(address, reg.reset), regs.OKAY)
            held[address] = reg.reset
            accesses += 1
        env.log.info("%d registers walked in %d accesses", len(writable) + 1, accesses)

        # Walk RADIAL_BINS again at a small N
        for count in (6, 2):
            await env.write(regs.TRANSAXIAL_COUNT, count)
            held[regs.TRANSAXIAL_COUNT] = count
            reg = table[regs.RADIAL_BINS]
            for value in range(0, count + 3):
                accepted = reg.accepts(value, held)
                check.eq(f"RADIAL_BINS write {value} at N {count} response",
                         await env.write_resp(regs.RADIAL_BINS, value), regs.OKAY if accepted else regs.SLVERR)
                if accepted:
                    held[regs.RADIAL_BINS] = value
                check.eq(f"RADIAL_BINS read after writing {value} at N {count}", await env.read(regs.RADIAL_BINS),
                         held[regs.RADIAL_BINS])
                accesses += 2
        env.log.info("RADIAL_BINS walked at N 6 and 2, %d accesses in all", accesses)
        check.finish()

    await watchdog(body(), 40000, "test_register_range_walk")
