"""Top-level test flows: programming, phantom traffic, prediction and checks"""

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import calib, coinc, lmode, lor, pipeline, regs, stats, stimulus, stream  # noqa: E402
from model import link as lk  # noqa: E402
from model.timebase import TIME_MASK  # noqa: E402

import env as tb_env  # noqa: E402

HIST_BASE_PROMPT = 0x0100_0000
HIST_BASE_DELAYED = 0x0200_0000
HIST_SPAN = 0x0100_0000
STATS_BASE = 0x0300_0000
RING_BASE = 0x0000
PRODUCER_ADDRESS = 0x8000
BUFFER_BASE = 0x10000


class RingHost:
    """Host side of the descriptor ring."""

    ring_base = RING_BASE
    producer_address = PRODUCER_ADDRESS

    def __init__(self, env, size=8, length=1024):
        self.env = env
        self.size = size
        self.length = length
        self.consumed = 0
        self.returning = True
        self.buffers = []
        self.running = False

    def buffer_address(self, index):
        return BUFFER_BASE + (index % self.size) * self.length

    def descriptor(self, index):
        return lmode.descriptor(self.buffer_address(index), self.length)

    def install(self):
        for i in range(self.size):
            self.env.memory.write(self.ring_base + 16 * i, self.descriptor(i))
        self.env.memory.write(self.producer_address, bytes(4))

    def produced(self):
        return int.from_bytes(self.env.memory.read(self.producer_address, 4), "little")

    async def poll(self):
        produced = self.produced()
        if produced == self.consumed:
            return
        memory = self.env.memory
        while self.consumed != produced:
            buf = lmode.read_buffer(memory.read, self.ring_base, self.size, self.consumed)
            self.buffers.append(buf)
            memory.write(self.ring_base + 16 * (self.consumed % self.size), self.descriptor(self.consumed))
            self.consumed = (self.consumed + 1) & 0xFFFFFFFF
        if self.returning:
            await self.give_back()

    async def give_back(self):
        await self.env.write(regs.RING_CONSUMER, self.consumed)

    async def service(self, period=128):
        self.running = True
        while self.running:
            await self.poll()
            await self.env.wait_cycles(period)

    def records(self):
        out = []
        for buf in self.buffers:
            out += [r for r in buf.records if r != 0]
        return out

    def check_buffers(self):
        problems = []
        for buf in self.buffers:
            status = buf.status
            if not status & lmode.STATUS_DONE:
                problems.append(f"buffer {buf.index}: done bit clear (status 0x{status:08x})")
            if buf.bytes_written > buf.length or buf.bytes_written % 16:
                problems.append(f"buffer {buf.index}: {buf.bytes_written} bytes written of {buf.length}")
            first = next((r for r in buf.records if r), None)
            starts_loss = first is not None and lmode.record_type(first) == lmode.LOSS
            if bool(status & lmode.STATUS_LOSS) != starts_loss:
                problems.append(f"buffer {buf.index}: loss bit {bool(status & lmode.STATUS_LOSS)} but first "
                                f"record {lmode.decode(first)['type'] if first else None}")
            for r in buf.records:
                if r and not lmode.unused_bits_clear(r):
                    problems.append(f"buffer {buf.index}: unused bits set in {lmode.decode(r)}")
        return problems


def unbounded(env, time):
    """Unbounded time of a 48-bit record time near the current time base."""
    return pipeline.unwrap(time, env.timebase.now)


def frames_of(records):
    """Split records into {frame number: list} from each frame open to its close (inclusive)."""
    frames, current, number = {}, None, None
    for r in records:
        kind = lmode.record_type(r)
        if kind == lmode.FRAME_OPEN:
            number = lmode.decode(r)["frame"]
            current = frames.setdefault(number, [])
        if current is not None:
            current.append(r)
        if kind == lmode.FRAME_CLOSE:
            current = None
    return frames


@dataclass
class Config:
    scanner: stimulus.Scanner = field(default_factory=stimulus.Scanner)
    window: int = 500
    horizon: int = 10240
    watchdog_limit: int = 250000
    prompt_policy: int = coinc.TAKE_ALL
    delayed_policy: int = coinc.TAKE_ALL
    radial_bins: int = 31
    tof_width: int = 40
    tof_bins: int = 7
    ring_size: int = 8
    buffer_length: int = 1024
    idle_timeout: int = 0
    link_enable: int = 0xF
    invalid_deltas: tuple = (3, -3)
    sector_accept: list = None
    calib_seed: int = 7
    identity_time: bool = False


class Bench:
    """One test's block, model settings and host state."""

    def __init__(self, env, cfg=None):
        self.env = env
        self.cfg = cfg or Config()
        self.log = env.log
        sc = self.cfg.scanner
        self.scanner = sc
        rng = np.random.default_rng(self.cfg.calib_seed)
        self.calib = []
        for _ in range(sc.links):
            entries = {}
            for k in sc.locals():
                entries[k] = calib.CalibEntry(
                    time_offset=0 if self.cfg.identity_time else int(rng.integers(-300, 301)),
                    energy_gain=int(rng.integers(980, 1070)), energy_offset=int(rng.integers(-10, 11)),
                    window_low=300, window_high=700)
            self.calib.append(entries)
        self.settings = pipeline.Settings(links=sc.links, window=self.cfg.window, horizon=self.cfg.horizon,
                                          watchdog_limit=self.cfg.watchdog_limit,
                                          prompt_policy=self.cfg.prompt_policy,
                                          delayed_policy=self.cfg.delayed_policy,
                                          link_enable=self.cfg.link_enable,
                                          hist_base_prompt=HIST_BASE_PROMPT, hist_base_delayed=HIST_BASE_DELAYED)
        if self.cfg.sector_accept is not None:
            self.settings.sector_accept = list(self.cfg.sector_accept)
        g = self.settings.geometry
        g.transaxial_count = sc.transaxial_count
        g.radial_bins = self.cfg.radial_bins
        g.tof_width = self.cfg.tof_width
        g.tof_bins = self.cfg.tof_bins
        g.module_base = [sc.module_base(l) for l in range(sc.links)] + [0] * (24 - sc.links)
        g.crystal_map = {k: sc.map_entry(k) for k in sc.locals()}
        for delta in range(-(sc.rings - 1), sc.rings):
            g.ring_diff[delta + 256] = lor.ring_entry(delta not in self.cfg.invalid_deltas,
                                                      (delta + sc.rings) * 2 * sc.rings)
        self.ring = RingHost(env, self.cfg.ring_size, self.cfg.buffer_length)
        self.frame_number = 0x40
        self.hist_initial = {0: {}, 1: {}}
        self.marks = None
        self.enables = None
        self.released_at_arm = [0] * self.scanner.links
        self.packet_spans = None
        self.shadow = None
        self.swap_time = None
        self.first_calib = self.calib
        self.swaps = []
        self.errors_at_arm = (0, 0)
        # Decide the frame window on long times, for frames given with an unbounded start
        self.long_times = False
        # Judge the words of a full receive buffer when the link takes a word again
        self.judge_waits = False

    # Programming
    async def program(self):
        env, cfg, s = self.env, self.cfg, self.settings
        g = s.geometry
        self.log.info("programming registers and tables")
        for address, value in [
            (regs.HORIZON, cfg.horizon), (regs.WATCHDOG_LIMIT, cfg.watchdog_limit),
            (regs.PROMPT_WINDOW, cfg.window), (regs.POLICY, cfg.prompt_policy | cfg.delayed_policy << 8),
            (regs.TRANSAXIAL_COUNT, g.transaxial_count), (regs.RADIAL_BINS, g.radial_bins),
            (regs.TOF_WIDTH, g.tof_width), (regs.TOF_BINS, g.tof_bins),
            (regs.HIST_BASE_P_LO, HIST_BASE_PROMPT), (regs.HIST_BASE_P_HI, 0),
            (regs.HIST_BASE_D_LO, HIST_BASE_DELAYED), (regs.HIST_BASE_D_HI, 0),
            (regs.RING_BASE_LO, RING_BASE), (regs.RING_BASE_HI, 0), (regs.RING_SIZE, cfg.ring_size),
            (regs.PRODUCER_ADDR_LO, PRODUCER_ADDRESS), (regs.PRODUCER_ADDR_HI, 0),
            (regs.IDLE_TIMEOUT, cfg.idle_timeout), (regs.STATS_BASE_LO, STATS_BASE), (regs.STATS_BASE_HI, 0),
            (regs.LINK_ENABLE, cfg.link_enable),
        ]:
            await env.write(address, value)
        for l in range(self.scanner.links):
            await env.write(regs.module_base(l), g.module_base[l])
        if cfg.sector_accept is not None:
            for a in range(self.scanner.links):
                await env.write(regs.sector_accept(a), s.sector_accept[a])
        for k, (ring, ta) in g.crystal_map.items():
            await env.write(regs.crystal_map(k), lor.map_entry(ring, ta))
        for index, entry in g.ring_diff.items():
            await env.write(regs.ring_diff(index), entry)
        await self.load_shadow(self.calib)

    async def load_shadow(self, tables):
        for l, entries in enumerate(tables):
            for k, entry in entries.items():
                value = entry.pack()
                await self.env.write(regs.calib(l, k), value & 0xFFFFFFFF)
                await self.env.write(regs.calib(l, k, True), value >> 32)

    # Frames
    async def arm(self, start, stop, number, swap=False, expect_error=0):
        env = self.env
        await env.write(regs.FRAME_START_LO, start & 0xFFFFFFFF)
        await env.write(regs.FRAME_START_HI, (start >> 32) & 0xFFFF)
        await env.write(regs.FRAME_STOP_LO, stop & 0xFFFFFFFF)
        await env.write(regs.FRAME_STOP_HI, (stop >> 32) & 0xFFFF)
        await env.write(regs.FRAME_NUMBER, number)
        await env.write(regs.CONTROL, regs.CTRL_ARM | (regs.CTRL_SWAP if swap else 0))
        error = await env.read(regs.ARM_ERROR)
        if expect_error is not None:
            assert error == expect_error, f"frame {number}: ARM_ERROR 0x{error:x}, expected 0x{expect_error:x}"
        outcome = "armed" if error == 0 else f"refused (ARM_ERROR 0x{error:x})"
        self.log.info("frame %d %s: start 0x%012x stop 0x%012x%s", number, outcome, start & TIME_MASK,
                      stop & TIME_MASK, " with swap" if swap else "")
        return error

    async def bring_up(self, swap_frame=True):
        """Reset, program, wait for INIT_DONE and make the loaded calibration active with a swap frame."""
        env = self.env
        self.ring.install()
        await env.reset()
        assert not env.quiet_error(), "an output was active while rst_n was low"
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await self.program()
        await env.wait_init_done()
        env.ring_task = tb_env.cocotb.start_soon(self.ring.service())
        if swap_frame:
            await self.swap_frame()

    async def swap_frame(self):
        env = self.env
        start = env.timebase.now + 60000
        await self.arm(start, start + 30000, 0x3F, swap=True)
        assert await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, "SWAP_PENDING not set after a swap arm"
        # the statistics dump writes one beat per cycle at best
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * stats.dump_beats(self.scanner.links,
                                                                             self.scanner.crystals_per_link))
        status = await env.read(regs.INT_STATUS)
        assert status & regs.IRQ_SWAP_DONE, f"SWAP_DONE not raised by the swap frame (INT_STATUS 0x{status:x})"
        await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
        assert not await env.read(regs.STATUS) & regs.ST_SWAP_PENDING
        self.log.info("swap frame done at cycle %d", env.cycle)

    def banks(self):
        """Banks as the frame's singles see them; a swap armed with the frame takes effect at its first word."""
        out = []
        for l, entries in enumerate(self.first_calib):
            b = calib.CalibBanks(self.settings.horizon, self.settings.watchdog_limit)
            b.active = dict(entries)
            for swap_time, marks, tables in self.swaps:
                b.schedule_swap(swap_time, marks[l], tables[l])
            out.append(b)
        return out

    def swap_done(self):
        """Make the shadow tables of the last swap frame the active ones."""
        if self.swap_time is not None:
            self.calib, self.shadow = self.shadow, self.calib
            self.swap_time = None

    # Traffic
    def phantom(self, rng, begin, end, pair_rate=8e6, single_rate=2e6, points=None, lines=True):
        sc = self.scanner
        if points is None:
            points = [(0.0, 0.0, 1)]
            if lines:
                points += stimulus.line_points(-120.0, 60.0, 120.0, -40.0, 2, 9)
        events, truth = stimulus.pairs(rng, sc, pair_rate, begin, end, points)
        events += stimulus.singles(rng, sc, single_rate, begin, end)
        return events, truth

    def raw_for(self, link, local, cal_time, raw_energy=420):
        """Raw stamp that calibrates to cal_time (the model's active bank)."""
        return cal_time - self.calib[link][local].time_offset

    def epoch_traffic(self):
        """Epoch packets to mix into the next plan (a stimulus.EpochTraffic), or None."""
        return None

    def plan(self, events, rng, first_cycle, last_cycle, corrupt=None, links=None, forced=None):
        module = stimulus.ModuleModel(self.scanner, rng, epochs=self.epoch_traffic())
        module.sequence = self.env.sequence
        plans = module.plan(events, self.env.timebase_of_cycle, first_cycle, last_cycle, link_list=links,
                            corrupt=corrupt, forced=forced)
        self.env.queue_plan(plans)
        return plans

    async def run_frame(self, events, rng, lead_cycles=400, frame_cycles=6000, tail_cycles=600, corrupt=None,
                        number=None, start_time=None, traffic_links=None, done_limit=40000, swap=False,
                        forced=None):
        """Arm a frame, send events, wait for frame done and the end of traffic; return the frame."""
        env = self.env
        number = self.frame_number if number is None else number
        self.frame_number += 1
        now = env.cycle
        start = start_time if start_time is not None else env.timebase_of_cycle(now + lead_cycles)
        stop = start + int(frame_cycles * 325.5)
        self.released_at_arm = await self.released()
        self.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await self.arm(start, stop, number, swap=swap)
        self.marks = env.marks()
        self.swap_time = start if swap else None
        if swap:
            self.swaps.append((start, self.marks, self.shadow))
        first = env.cycle + 2
        if callable(events):
            events = events(start, stop, env.timebase_of_cycle(first + 50))
        self.last_events = events
        last = env.cycle + lead_cycles + frame_cycles + tail_cycles
        if callable(forced):
            forced = forced(start, stop)
        self.plan(events, rng, first, last, corrupt=corrupt, links=traffic_links, forced=forced)
        self.log.info("traffic planned for cycles %d to %d (%d events)", first, last, len(events))
        await env.wait_irq(regs.IRQ_FRAME_DONE, done_limit + lead_cycles + frame_cycles + tail_cycles)
        self.log.info("frame %d done at cycle %d", number, env.cycle)
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        # let the last singles reach the merge
        await env.wait_cycles(300 + self.cfg.horizon // 300)
        await self.ring.poll()
        return stream.Frame(start, stop, number)

    # Prediction and checks
    def predict(self, frame, hist_initial=None):
        env = self.env
        words = [env.sent[l] for l in range(self.scanner.links)]
        edges = lmode.gate_edges(env.gate_samples) if tb_env.GATES_BUILT else ()
        return pipeline.predict(self.settings, words, self.banks(), frame,
                                hist_initial=hist_initial if hist_initial is not None else self.hist_initial,
                                delayed_enabled=tb_env.DELAYED_BUILT, marks=self.marks, edges=edges,
                                hist_errors=env.hist.errors() - self.errors_at_arm[0],
                                lmode_errors=env.lmode.errors() - self.errors_at_arm[1], enables=self.enables,
                                long_times=self.long_times, waited=self.receive_waits())

    def receive_waits(self):
        """Per link, the words that waited in its receive buffer, when the bench judges them so."""
        if not self.judge_waits:
            return None
        env = self.env
        return {l: lk.buffer_waits(env.tready_waits[l], env.sent[l]) for l in range(self.scanner.links)}

    def stats_dump(self):
        sc = self.scanner
        return stats.Dump(self.env.memory.read, STATS_BASE, sc.links, sc.crystals_per_link)

    def zero_histograms(self):
        """Zero both histograms in memory, as the host must before it arms a frame."""
        memory = self.env.memory
        for line in [l for l in memory.lines if HIST_BASE_PROMPT <= l << 5 < HIST_BASE_DELAYED + HIST_SPAN]:
            del memory.lines[line]
        self.hist_initial = {0: {}, 1: {}}

    def histogram(self, base):
        out = {}
        for line, value in self.env.memory.lines.items():
            addr = line << 5
            if base <= addr < base + HIST_SPAN and value:
                for i in range(16):
                    count = (value >> (16 * i)) & 0xFFFF
                    if count:
                        out[addr + 2 * i] = count
        return out

    async def read_counters(self):
        """Read every counter; PACKETS keeps the span of words sent around its read."""
        env = self.env
        stage = await env.stage_counters()
        links = []
        self.packet_spans = []
        for l in range(self.scanner.links):
            before = len(env.sent[l])
            counters = await env.link_counters(l)
            self.packet_spans.append((before, len(env.sent[l])))
            links.append(counters)
        return stage, links

    async def released(self):
        return [await self.env.read(regs.link_counter(l, lk.RELEASED)) for l in range(self.scanner.links)]


class Checker:
    """Collect mismatches of one test and fail with all of them."""

    def __init__(self, log):
        self.log = log
        self.errors = []

    def eq(self, what, seen, expected):
        if seen != expected:
            self.errors.append(f"{what}: seen {seen}, expected {expected}")
        return seen == expected

    def true(self, what, condition):
        if not condition:
            self.errors.append(what)
        return condition

    def finish(self):
        for e in self.errors[:40]:
            self.log.error("%s", e)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def compare_records(check, seen, expected, what="records"):
    if seen == expected:
        return
    for i, (a, b) in enumerate(zip(seen, expected)):
        if a != b:
            check.true(f"{what}: first difference at {i} of {len(seen)} seen / {len(expected)} expected: "
                       f"seen {lmode.decode(a)}, expected {lmode.decode(b)}", False)
            return
    check.true(f"{what}: {len(seen)} seen, {len(expected)} expected "
               f"(extra: {[lmode.decode(r) for r in (seen[len(expected):] or expected[len(seen):])[:3]]})", False)


def compare_histogram(check, seen, expected, what):
    if seen == expected:
        return
    keys = sorted(set(seen) | set(expected))
    diff = [(hex(k), seen.get(k, 0), expected.get(k, 0)) for k in keys if seen.get(k, 0) != expected.get(k, 0)]
    check.true(f"{what}: {len(diff)} counters differ (address, seen, expected): {diff[:6]}; "
               f"seen total {sum(seen.values())}, expected total {sum(expected.values())}", False)


STAGE_CHECKED = ["BEFORE_START", "AFTER_STOP", "BETWEEN_FRAMES", "MERGED", "PROMPT_GROUPS", "PROMPT_PAIRS",
                 "PROMPT_MULTIPLES", "PROMPT_REJECTS", "PROMPT_OVERFLOWS", "RING_DROPS", "RADIAL_DROPS",
                 "SATURATED_PROMPT", "HIST_ERRORS", "RECORDS_PROMPT", "LOST_PROMPT", "LOST_OTHER", "LMODE_ERRORS"]
DELAYED_STAGE = ["DELAYED_GROUPS", "DELAYED_PAIRS", "DELAYED_MULTIPLES", "DELAYED_REJECTS", "DELAYED_OVERFLOWS",
                 "DELAY_LINE_DROPS", "SATURATED_DELAYED", "RECORDS_DELAYED", "LOST_DELAYED"]
LINK_CHECKED = ["SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "LOST_PACKETS",
                "LOST_SINGLES", "RANGE_ERRORS", "TIME_ERRORS", "ENERGY_REJECTS", "CALIB_LATE", "LATE_SINGLES",
                "RELEASED"]


def check_invariants(check, bench, stage, links, records, settings):
    """The three stream invariants of one frame, which hold whatever the timing."""
    idx = pipeline.STAGE
    released = sum((c[lk.RELEASED] - a) & 0xFFFFFFFF for c, a in zip(links, bench.released_at_arm))
    gated = stage[idx["MERGED"]] + stage[idx["BEFORE_START"]] + stage[idx["AFTER_STOP"]] + \
        stage[idx["BETWEEN_FRAMES"]]
    check.eq("merge conservation: RELEASED sum vs MERGED + gate drops", gated, released)

    events = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.EVENT]
    local_bits = settings.geometry.local_bits
    seen = set()
    last_time = None
    for e in events:
        key = (e["time"], e["crystal_a"], e["crystal_b"], e["energy_a"], e["energy_b"], e["tof"], e["pair_class"])
        check.true(f"event duplicated: {e}", key not in seen)
        seen.add(key)
        check.true(f"event outside its window: {e}", abs(e["tof"]) <= settings.window)
        check.true(f"event from a rejected sector pair: {e}",
                   coinc.sector_accepted(settings.sector_accept, e["crystal_a"] >> local_bits,
                                         e["crystal_b"] >> local_bits))
        if last_time is not None:
            check.true(f"event time order broken at {e}", ((e["time"] - last_time) & TIME_MASK) < 1 << 47)
        last_time = e["time"]

    for cls, name in ((0, "PROMPT"), (1, "DELAYED")):
        base = HIST_BASE_PROMPT if cls == 0 else HIST_BASE_DELAYED
        hist_sum = sum(bench.histogram(base).values()) - sum(bench.hist_initial[cls].values())
        written = sum(1 for e in events if e["pair_class"] == cls)
        check.eq(f"{name} list-mode events vs RECORDS_{name}", written, stage[idx[f"RECORDS_{name}"]])
        check.eq(f"{name} histogram sum + saturation vs events written + lost",
                 hist_sum + stage[idx[f"SATURATED_{name}"]],
                 stage[idx[f"RECORDS_{name}"]] + stage[idx[f"LOST_{name}"]])


def check_exact(check, bench, prediction, stage, links, frame_records, exact_links=None, skip_stage=()):
    idx = pipeline.STAGE
    names = list(STAGE_CHECKED) + (DELAYED_STAGE if tb_env.DELAYED_BUILT else [])
    for name in names:
        if name in skip_stage:
            continue
        check.eq(f"stage counter {name}", stage[idx[name]], prediction.stage[idx[name]])
    if not tb_env.DELAYED_BUILT:
        check.eq("delayed histogram (engine not built)", bench.histogram(HIST_BASE_DELAYED), {})
    for l in (exact_links if exact_links is not None else range(bench.scanner.links)):
        for name in LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {l} counter {name}", links[l][j], prediction.link_counters[l][j])
        # packets still arrive while the counters are read
        before, after = bench.packet_spans[l]
        counts = prediction.packets_after[l]
        low = counts[max(before - 64, 0) - 1] if before > 64 and counts else 0
        high = counts[after - 1] if after and counts else 0
        check.true(f"link {l} counter PACKETS {links[l][lk.PACKETS]} outside [{low}, {high}]",
                   low <= links[l][lk.PACKETS] <= high)
    compare_histogram(check, bench.histogram(HIST_BASE_PROMPT), prediction.hist_prompt.counts, "prompt histogram")
    if tb_env.DELAYED_BUILT:
        compare_histogram(check, bench.histogram(HIST_BASE_DELAYED), prediction.hist_delayed.counts,
                          "delayed histogram")
    compare_records(check, frame_records, prediction.records)


def check_stats(check, bench, prediction, stage, links):
    """Per-crystal dump exact; per-link and per-stage copies consistent with the registers read after frame done."""
    dump = bench.stats_dump()
    expected = dict(prediction.crystal_counts)
    if dump.crystals != expected:
        keys = sorted(set(dump.crystals) | set(expected))
        diff = [(k, dump.crystals.get(k, 0), expected.get(k, 0)) for k in keys
                if dump.crystals.get(k, 0) != expected.get(k, 0)]
        check.true(f"per-crystal dump: {len(diff)} counters differ ((link, local), seen, expected): {diff[:6]}; "
                   f"seen total {sum(dump.crystals.values())}, expected total {sum(expected.values())}", False)
    idx = pipeline.STAGE
    for i, (seen, now) in enumerate(zip(dump.stage, stage)):
        if i in (idx["AFTER_STOP"], idx["BETWEEN_FRAMES"], idx["LMODE_ERRORS"]):
            # still counting while the dump runs
            check.true(f"dump stage counter {i}: {seen} above the later register value {now}", seen <= now)
        else:
            check.eq(f"dump stage counter {i}", seen, now)
    for l, (seen, now) in enumerate(zip(dump.links, links)):
        for j in range(16):
            check.true(f"dump link {l} counter {j}: {seen[j]} above the later register value {now[j]}",
                       seen[j] <= now[j])
    return dump


def memory_violations(check, env):
    for slave in (env.hist, env.lmode):
        for v in slave.violations[:5]:
            check.true(v, False)
