"""Support shared by the top-level tests"""

import dataclasses
import itertools
import random
from collections import deque

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import env as tb_env
import invariants
import scenario as sc
from env import Env, watchdog
from model import lmode, pipeline, regs, stats, stimulus, stream
from model import link as lk
from model.calib import CalibEntry
from model.checks import stamped_for_swap
from model.timebase import TICKS_PER_CLOCK_X2, TIME_MASK, TimeBase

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


async def bench_up(env, seed, cfg=None, swap_frame=True):
    """Bring the block up for one test; return its bench, a checker and the test's random generator."""
    bench = sc.Bench(env, cfg)
    await bench.bring_up(swap_frame=swap_frame)
    return bench, sc.Checker(env.log), np.random.default_rng(seed)


async def arm_next(bench, start, stop):
    """Arm the bench's next frame, with what its prediction needs from the arm, and return the frame number."""
    env = bench.env
    number = bench.frame_number
    bench.frame_number += 1
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    await bench.arm(start, stop, number)
    bench.marks = env.marks()
    return number


def raw_energy_for(entry, target):
    """Raw energy that calibrates to target with one entry, or None."""
    for raw in range(1024):
        if entry.apply(0, raw)[1] == target:
            return raw
    return None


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


async def settle(env):
    """Wait for the next clock edge and for the design to settle after it; return the bench cycle."""
    await RisingEdge(env.dut.clk)
    await ReadOnly()
    return env.cycle


async def wait_for_cycle(env, cycle):
    """Settle on the cycle before the given one, then return at the edge that starts it."""
    while env.cycle < cycle - 1:
        await settle(env)
    await RisingEdge(env.dut.clk)


class PortWatch:
    """Host handshakes, irq edges and link trailers by the bench cycle in which they are presented."""

    def __init__(self, env):
        self.env = env
        self.writes = []
        self.reads = []
        self.hist_beats = []
        self.lmode_beats = []
        self.irq_rises = []
        self.irq_falls = []
        self.trailers = [[] for _ in range(env.links)]
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        address_at = data_at = None
        level = 0
        while True:
            cycle = await settle(self.env)

            # Pair the address and data handshakes of each write
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                address_at = cycle
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                data_at = cycle
            if address_at is not None and data_at is not None:
                self.writes.append(max(address_at, data_at))
                address_at = data_at = None
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.reads.append(cycle)
            if int(dut.m_axi_hist_rvalid.value) and int(dut.m_axi_hist_rready.value):
                self.hist_beats.append(cycle)
            if int(dut.m_axi_lmode_rvalid.value) and int(dut.m_axi_lmode_rready.value):
                self.lmode_beats.append(cycle)

            # Record irq edges
            now = int(dut.irq.value)
            if now != level:
                (self.irq_rises if now else self.irq_falls).append(cycle)
                level = now

            # Record trailer handshakes
            fired = int(dut.s_link_tvalid.value) & int(dut.s_link_tready.value) & int(dut.s_link_tlast.value)
            link = 0
            while fired:
                if fired & 1:
                    self.trailers[link].append(cycle)
                fired >>= 1
                link += 1

    def stop(self):
        self.task.cancel()


async def timed_write(env, watch, cycle, address, value):
    """Issue a write at the edge that starts cycle; return (handshake cycle, response)."""
    await wait_for_cycle(env, cycle)
    count = len(watch.writes)
    operation = env.host.init_write(address, value.to_bytes(4, "little"))
    await operation.wait()
    return watch.writes[count], int(operation.data.resp)


async def timed_read(env, watch, cycle, address):
    """Issue a read at the edge that starts cycle; return (address handshake cycle, value)."""
    await wait_for_cycle(env, cycle)
    count = len(watch.reads)
    operation = env.host.init_read(address, 4)
    await operation.wait()
    return watch.reads[count], int.from_bytes(operation.data.data, "little")


async def quiet_link(env, link):
    """Stop the heartbeats of one link and wait until it presents no word."""
    env.auto_heartbeat[link] = False
    lane = env.lanes[link]
    await env.wait_until(lambda: lane.ptr >= len(lane.words) and not lane.valid, 400, f"link {link} quiet", step=1)
    await env.wait_cycles(4)


async def issue_delays(env, watch):
    """Return the cycles from issuing a write and a read to their handshakes, with the host port idle."""
    issue = env.cycle + 4
    handshake, _ = await timed_write(env, watch, issue, regs.INT_STATUS, 0)
    write = handshake - issue
    issue = env.cycle + 4
    accepted, _ = await timed_read(env, watch, issue, regs.ID)
    env.log.info("write handshake %d and read address handshake %d cycles after issue", write, accepted - issue)
    return write, accepted - issue


async def frame_check(bench, frame, skip_stage=(), dump=True, exact_links=None):
    """full_check with the per-crystal dump left to the caller when dump is False."""
    if dump:
        return await full_check(bench, frame, exact_links=exact_links, skip_stage=skip_stage)
    env = bench.env
    stage, links = await bench.read_counters()
    prediction = bench.predict(frame)
    check = sc.Checker(env.log)
    check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
               not prediction.at_risk)
    records = frame_records(bench, frame)
    sc.check_exact(check, bench, prediction, stage, links, records, exact_links, skip_stage)
    sc.check_invariants(check, bench, stage, links, records, bench.settings)
    sc.memory_violations(check, env)
    for problem in bench.ring.check_buffers():
        check.true(problem, False)
    return check, prediction, stage, links


COUNTER_MASK = (1 << 32) - 1


async def read_entry(env, link, local):
    low = await env.read(regs.calib(link, local))
    high = await env.read(regs.calib(link, local, True))
    return high << 32 | low


async def silence_and_jump(env, lsb):
    """Stop the heartbeats, wait until every link is quiet, and jump the time base; the links stay quiet."""
    for link in range(env.links):
        env.auto_heartbeat[link] = False
    await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 2000,
                         "links quiet")
    await env.wait_cycles(100)
    env.jump_timebase(lsb)
    env.log.info("time base jumped by 0x%x LSB at cycle %d", lsb, env.cycle)


def resume_heartbeats(env):
    for link in range(env.links):
        env.auto_heartbeat[link] = True
    env.wake_lanes()


async def jump_quiet(env, lsb):
    """Jump the time base with every link quiet, so no packet is checked against it across the jump."""
    await silence_and_jump(env, lsb)
    resume_heartbeats(env)
    await env.wait_cycles(400)


async def first_held(env, watch, send, address, read_delay, recover, guess=1, limit=6, settle_cycles=None):
    """Return how many cycles after its reference cycle a register first holds an event.

    send() makes one event and returns its planned reference cycle and a function that gives the actual one once
    it has passed, and recover() lets the event pass before the next. Each read is timed one cycle further towards
    the edge, so a few events find it. Nothing may change the register between the baseline read and the event
    but the event. With settle_cycles given, the register is read again that many cycles after the probe and must
    then differ from the baseline, which catches a baseline made stale by a clear.
    """
    held = {}
    offset = guess
    for _ in range(limit):
        before = await env.read(address)
        planned, actual = await send()
        accepted, value = await timed_read(env, watch, planned + offset - 1 - read_delay, address)
        if settle_cycles is not None:
            await env.wait_cycles(settle_cycles)
            settled = await env.read(address)
            assert settled != before, (f"0x{address:x} still reads its baseline {before} {settle_cycles} cycles "
                                       "after the probe, so the baseline did not hold before the event")
        await recover()
        seen = accepted + 1 - actual()
        held[seen] = value != before
        first = min((o for o, h in held.items() if h), default=None)
        if first is not None and first - 1 in held and not held[first - 1]:
            break
        offset = seen - 1 if held[seen] else seen + 1
    env.log.info("register 0x%x holds the event by cycle from its reference: %s", address, sorted(held.items()))
    first = min((o for o, h in held.items() if h), default=None)
    assert first is not None and first - 1 in held, f"no cycle found where 0x{address:x} first holds the event: {held}"
    assert all(h == (o >= first) for o, h in held.items()), f"0x{address:x} read held and then not: {held}"
    return first


class PacketEvents:
    """Packets queued on one quiet link, referenced to their trailer handshakes."""

    lead = 12

    def __init__(self, env, watch, link):
        self.env, self.watch, self.link = env, watch, link

    async def queue(self, words, cycle):
        """Queue one packet from cycle on; return a function that gives its trailer cycle once sent."""
        lane = self.env.lanes[self.link]
        trailers = self.watch.trailers[self.link]
        index = len(trailers) + sum(lane.lasts[lane.ptr:])

        # A trailer taken in this cycle is listed already and leaves the lane's queue only at the next edge
        if lane.valid and lane.lasts[lane.ptr] and trailers and trailers[-1] == self.env.cycle:
            index -= 1
        self.env.queue_packet(self.link, words, cycle)
        return lambda: self.watch.trailers[self.link][index]


# Time base sampling of payload word 0, in cycles after its trailer handshake
TIME_CHECK_SAMPLE = 2

ACCEPT = lk.ACCEPT_DELAY

# Stall entry in cycle c takes the time base of c - 2, LINK_STALLED shows it from c + 1 and WATCHDOG from c + 2
STALL_SAMPLE = 2


class SteppedTimeBase(TimeBase):
    """Scanner time base that can hold still and step forward in chosen cycles, and never steps back."""

    def __init__(self, env):
        super().__init__()
        self.doubled = env.timebase.doubled
        self.env = env
        self.held = False
        self.steps = {}

    def tick(self, clocks=1):
        step = self.steps.pop(self.env.cycle, None)
        if step is not None:
            value, self.held = step
            self.doubled = 2 * value
        elif not self.held:
            self.doubled += TICKS_PER_CLOCK_X2 * clocks
        return self.doubled >> 1

    def presented(self, cycle, before, value, step_cycle, held):
        """Time base presented in cycle around a step from a held value to value in step_cycle."""
        if cycle < step_cycle:
            return before
        return value if held else (2 * value + TICKS_PER_CLOCK_X2 * (cycle - step_cycle)) >> 1


# Local crystals of the late check test: one whose offset takes its lane floor past S, and one to probe with
PRIME, PROBE = 1, 2
PRIME_ENTRY = CalibEntry(time_offset=1023, energy_gain=1024, energy_offset=0, window_low=0, window_high=1023)
PROBE_ENTRY = CalibEntry(time_offset=0, energy_gain=1024, energy_offset=0, window_low=0, window_high=1023)


async def stepped_bench_up(env, cfg):
    """Bring the block up with the prime and probe calibration entries on every link and a time base the test can
    hold and step; return the bench and a checker."""
    bench = sc.Bench(env, cfg)
    for entries in bench.calib:
        entries[PRIME], entries[PROBE] = PRIME_ENTRY, PROBE_ENTRY
    await bench.bring_up()
    check = sc.Checker(env.log)
    env.timebase = SteppedTimeBase(env)
    return bench, check


def probe_single(env, cpl, link, local, raw):
    return lk.singles_packet(env.next_sequence(link), [(link * cpl + local, 420, raw)])


async def quiet_links(env):
    for link in range(env.links):
        env.auto_heartbeat[link] = False
    await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 400,
                         "links quiet", step=1)
    await env.wait_cycles(4)


async def held_time_base(env, check, cycles=200):
    """Hold the time base, check that TIMEBASE reads the held value cycles later, and return that value."""
    timebase = env.timebase
    timebase.held = True
    held = timebase.now
    await env.wait_cycles(cycles)
    low = await env.read(regs.TIMEBASE_LO)
    seen = (await env.read(regs.TIMEBASE_HI)) << 32 | low
    check.eq(f"TIMEBASE {cycles} cycles into a hold of the time base", seen, held & TIME_MASK)
    env.log.info("time base held at 0x%012x from cycle %d", held & TIME_MASK, env.cycle - cycles)
    return held


RAMP_SINGLES = 120
RAMP_STEP = 8

FRAME_LENGTH = 300_000


def ramp_packets(env, cpl, link, last_raw):
    """Packets of PRIME singles whose raw times climb by RAMP_STEP to last_raw, 30 singles to a packet."""
    raws = [last_raw - RAMP_STEP * (RAMP_SINGLES - 1 - j) for j in range(RAMP_SINGLES)]
    return [lk.singles_packet(env.next_sequence(link), [(link * cpl + PRIME, 420, raw) for raw in raws[n:n + 30]])
            for n in range(0, RAMP_SINGLES, 30)]


ADDRESS_MASK = (1 << 40) - 1


def in_region(address, base, size):
    return (address - base) & ADDRESS_MASK < size


class PlacedHistograms:
    """Histogram reads and clears for a bench whose histograms sit at bases of its own. A bench sets hist_bases,
    from each nominal base to where it places that histogram, and hist_extent, the bytes each one covers."""

    hist_bases = {}
    hist_extent = sc.HIST_SPAN

    def real_base(self, base):
        return self.hist_bases.get(base, base)

    def histogram(self, base):
        real = self.real_base(base)
        out = {}
        for line, value in self.env.memory.lines.items():
            address = line << 5
            if value and in_region(address, real, self.hist_extent):
                for i in range(16):
                    count = (value >> (16 * i)) & 0xFFFF
                    if count:
                        out[address + 2 * i] = count
        return out

    def zero_histograms(self):
        memory = self.env.memory
        for real in self.hist_bases.values():
            for line in [l for l in memory.lines if in_region(l << 5, real, self.hist_extent)]:
                del memory.lines[line]
        self.hist_initial = {0: {}, 1: {}}


class ReadWatch:
    """Read address handshakes of both masters."""

    def __init__(self, env):
        self.env = env
        self.hist = []
        self.lmode = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)

            # Skip the power-up edges, where the flops still hold their random start values
            if self.env.in_reset:
                continue
            fire = int(dut.mem_fire.value)
            if fire & 4:
                self.hist.append((self.env.cycle, int(dut.m_axi_hist_arid.value), int(dut.m_axi_hist_araddr.value)))
            if fire >> 5 & 4:
                self.lmode.append((self.env.cycle, int(dut.m_axi_lmode_araddr.value)))

    def stop(self):
        self.task.cancel()


class ResetWatch:
    """The rst_n level and the time base presented in every cycle."""

    def __init__(self, env):
        self.env = env
        self.cycles = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            cycle = await settle(self.env)
            self.cycles[cycle] = (int(dut.rst_n.value), int(dut.timebase.value))

    def last_reset_cycle(self, after):
        """The cycle between the two edges that release the reset whose rst_n rise is the first after a cycle."""
        rise = min(c for c, (level, _) in self.cycles.items() if c > after and level
                   and not self.cycles[c - 1][0])
        return rise + 1

    def stall_entry(self, newest, limit, first):
        """First cycle from first on whose time base two cycles earlier is more than limit past newest."""
        cycle = first
        while not limit < (self.cycles[cycle - STALL_SAMPLE][1] - newest) & TIME_MASK < 1 << 47:
            cycle += 1
        return cycle

    def stop(self):
        self.task.cancel()


LINKS = 4
ALL_LINKS = (1 << LINKS) - 1
LSB_PER_CYCLE = 325.5
# Cycles of a statistics dump at one beat per cycle, doubled for backpressure
DUMP_CYCLES = 2 * stats.dump_beats(LINKS, 8192)


class WriteWatch:
    """Cycles in which the AXI4-Lite slave gives a write response."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                self.cycles.append(self.env.cycle)

    def stop(self):
        self.task.cancel()


async def write_cycles(env):
    """Cycles one register write takes through the host model."""
    first = env.cycle
    await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
    return env.cycle - first


async def arm_frame(bench, start, stop, swap=False):
    """Write the frame registers and arm; the marks are taken at the arm's write response."""
    env = bench.env
    number = bench.frame_number
    bench.frame_number += 1
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    await env.write(regs.FRAME_START_LO, start & 0xFFFFFFFF)
    await env.write(regs.FRAME_START_HI, (start >> 32) & 0xFFFF)
    await env.write(regs.FRAME_STOP_LO, stop & 0xFFFFFFFF)
    await env.write(regs.FRAME_STOP_HI, (stop >> 32) & 0xFFFF)
    await env.write(regs.FRAME_NUMBER, number)
    await env.write(regs.CONTROL, regs.CTRL_ARM | (regs.CTRL_SWAP if swap else 0))
    bench.marks = env.marks()
    lead = start - env.timebase.now
    error = await env.read(regs.ARM_ERROR)
    assert error == 0, f"frame {number}: arm refused (ARM_ERROR 0x{error:x}, lead {lead} LSB)"
    bench.swap_time = start if swap else None
    if swap:
        bench.swaps.append((start, bench.marks, bench.shadow))
    env.log.info("frame %d armed at cycle %d: start 0x%012x, %d LSB ahead of the time base at the response, "
                 "stop 0x%012x%s", number, env.cycle, start & TIME_MASK, lead, stop & TIME_MASK,
                 " with swap" if swap else "")
    return stream.Frame(start, stop, number)


async def finish_frame(bench, frame, limit):
    """Wait for frame done and the end of link traffic, then take the completed buffers."""
    env = bench.env
    await env.wait_irq(regs.IRQ_FRAME_DONE, limit)
    env.log.info("frame %d done at cycle %d", frame.number, env.cycle)
    await env.wait_until(env.links_idle, 20000, "end of link traffic")
    await env.wait_cycles(300 + bench.cfg.horizon // 300)
    await bench.ring.poll()


def plan_traffic(bench, rng, events, first, last, cuts, forced=None):
    """Queue events with a packet cut per link, given as {link: cycles}, and the forced (delivery, event) pairs."""
    env = bench.env
    for cut in sorted(set(cuts.values())):
        module = stimulus.ModuleModel(bench.scanner, rng, cut_cycles=cut)
        module.sequence = env.sequence
        links = [l for l, c in cuts.items() if c == cut]
        env.queue_plan(module.plan(events, env.timebase_of_cycle, first, last, link_list=links, forced=forced))


def with_cycles(env, words):
    """Add to each (word, tlast, timebase) the cycle of its handshake, in the numbering of env.cycle."""
    doubled, now = env.timebase.doubled, env.cycle
    out = []
    for word in words:
        # The time base presented in cycle n is half the doubled count after cycle n - 1, rounded down
        distance = doubled - 2 * word[2]
        back = distance // TICKS_PER_CLOCK_X2
        if distance - back * TICKS_PER_CLOCK_X2 > 1:
            raise AssertionError(f"word at time base 0x{word[2]:x} does not fall on a cycle, so the time base "
                                 "jumped and word cycles are unknown")
        out.append((*word[:3], now + 1 - back))
    return out


class EnableWatch:
    """LINK_ENABLE changes as each link sees them, taken at the write handshake.

    A change applies to the words a link takes after the handshake cycle, so its index counts the words taken up
    to and including that cycle. A refused write (LINK_ENABLE is locked from an accepted arm until frame done) gets
    SLVERR and changes nothing, and a write is acknowledged with OKAY only once the register holds it, so a change
    is kept only on an OKAY response. The watch belongs to one reset, because the bench counts words from the last
    reset.
    """

    def __init__(self, env, state):
        self.env = env
        self.state = state
        self.changes = [[] for _ in range(env.links)]
        # hold-ups of the disables where the counters of their link fit the model
        self.placed = {}
        self.task = cocotb.start_soon(self._run())

    def _presented(self):
        # Time base presented in the cycle that ended at this edge
        return (self.env.timebase.doubled - TICKS_PER_CLOCK_X2) >> 1

    async def _run(self):
        dut = self.env.dut
        address = data = None
        pending = deque()
        while True:
            await RisingEdge(dut.clk)

            # Keep or drop the oldest write on its response, because writes are answered in order
            if pending and int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                write = pending.popleft()
                if write is not None:
                    self._settle(*write, int(dut.s_axil_bresp.value))
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                address = int(dut.s_axil_awaddr.value) & 0xFFFFFF
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                data = int(dut.s_axil_wdata.value)
            if address is None or data is None:
                continue

            # Take the word counts once the bench has stepped the links at this edge
            if address == regs.LINK_ENABLE:
                await ReadOnly()
                pending.append((data & ALL_LINKS, self._presented(), [len(words) for words in self.env.sent],
                                self.env.cycle))
            else:
                pending.append(None)
            address = data = None

    def _settle(self, value, handshake, counts, cycle, response):
        if response != regs.OKAY:
            self.env.log.info("LINK_ENABLE write of 0x%x at cycle %d refused, the enables stay 0x%x", value, cycle,
                              self.state)
            return
        for link in range(self.env.links):
            if (value ^ self.state) >> link & 1:
                # The lane loads T from the time base two cycles after the handshake
                self.changes[link].append(pipeline.LinkEnable(
                    counts[link], bool(value >> link & 1), handshake, cycle=cycle,
                    lane_timebase=handshake + TICKS_PER_CLOCK_X2))
        self.state = value

    def stop(self):
        self.task.cancel()


def predict(bench, frame, **kwargs):
    """Predict a frame with the link enable changes the bench has seen."""
    env = bench.env
    watch = getattr(bench, "enable_watch", None)
    edges = lmode.gate_edges(env.gate_samples) if tb_env.GATES_BUILT else ()
    options = dict(hist_initial=bench.hist_initial, delayed_enabled=tb_env.DELAYED_BUILT, marks=bench.marks,
                   edges=edges, hist_errors=env.hist.errors() - bench.errors_at_arm[0],
                   lmode_errors=env.lmode.errors() - bench.errors_at_arm[1],
                   enables=watch.changes if watch else None, long_times=bench.long_times,
                   waited=bench.receive_waits())
    options.update(kwargs)
    words = [with_cycles(env, env.sent[l]) if watch else env.sent[l] for l in range(LINKS)]
    return pipeline.predict(bench.settings, words, bench.banks(), frame, **options)


def counter_mismatches(model, counters, span, flushed):
    """Differences of one link's counters from its model. RELEASED may fall short by the singles a disable can
    catch before it counts them, and PACKETS moves while it is read."""
    out = []
    for name in sc.LINK_CHECKED:
        j = lk.LINK_COUNTER_NAMES.index(name)
        expected = model.rx.counters[j]
        low = expected - flushed if name == "RELEASED" else expected
        if not low <= counters[j] <= expected:
            out.append(f"{name} {counters[j]}, model {expected}" + (f" less up to {flushed}" if low < expected else ""))
    before, after = span
    counts = model.packets_after
    low = counts[max(before - 64, 0) - 1] if before > 64 and counts else 0
    high = counts[after - 1] if after and counts else 0
    if not low <= counters[lk.PACKETS] <= high:
        out.append(f"PACKETS {counters[lk.PACKETS]} outside [{low}, {high}]")
    return out


# Hold-ups behind the link receiver that a disable may meet, in cycles
# The specification's disable rule holds with nothing holding the lane, and every round of the probes meets it, so
# the counters must fit the exact rule. A larger bound would let a disable applied a few cycles off pass.
HOLD_LIMIT = 0


def check_changed_link(check, bench, link, counters, what):
    """Compare the counters of a link enabled again with the model, with each change at the word of its write
    handshake. The disables are tried with each hold-up up to HOLD_LIMIT, the smallest first, and the hold-ups that
    fit are kept for the next round. Returns those hold-ups."""
    env = bench.env
    watch = bench.enable_watch
    words = with_cycles(env, env.sent[link])
    changes = watch.changes[link]
    fixed = watch.placed.get(link, [])
    choices = [[change] if change.enabled else [dataclasses.replace(change, hold=h) for h in range(HOLD_LIMIT + 1)]
               for change in changes[len(fixed):]]
    first = None
    for placement in sorted(itertools.product(*choices), key=lambda p: sum(c.hold for c in p)):
        trial = fixed + list(placement)
        model = pipeline.link_model(bench.settings, link, words, bench.banks()[link], trial)
        problems = counter_mismatches(model, counters, bench.packet_spans[link], len(model.flushed))
        if not problems:
            watch.placed[link] = trial
            env.log.info("link %d: %d payload words discarded at its disables, %d kept singles dropped at its lane "
                         "and %d taken after an enable", link, model.rx.cut_words, len(model.dropped),
                         len(model.survived))
            return [c.hold for c in trial if not c.enabled]
        first = first or problems
    check.true(f"{what}: counters of link {link} differ from the model with its changes at their write handshakes "
               f"and any hold-up up to {HOLD_LIMIT} cycles at its disables, without hold-ups: {first}", False)

    # Keep the exact rule for the next round
    watch.placed[link] = fixed + [options[0] for options in choices]
    return None


def check_event_order(check, records):
    events = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.EVENT]
    for before, after in zip(events, events[1:]):
        if ((after["time"] - before["time"]) & TIME_MASK) >= 1 << 47:
            check.true(f"event time order broken: {before} then {after}", False)
            return


async def check_frame(bench, frame, exact_links=None, skip_stage=(), compare_records=True):
    """Compare a frame with the model; return (check, prediction, stage, links, records). The counters of a link
    enabled or disabled since reset are left out, because hold-ups that the ports do not show can move them."""
    env = bench.env
    stage, links = await bench.read_counters()
    prediction = predict(bench, frame)
    if exact_links is None:
        exact_links = [l for l in range(LINKS) if l not in prediction.changed_links]
    check = sc.Checker(env.log)
    check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
               not prediction.at_risk)
    records = frame_records(bench, frame)
    env.log.info("frame %d: %d singles merged (model %d), %d prompt pairs, %d records", frame.number,
                 stage[IDX["MERGED"]], prediction.stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(records))
    # Leave the records to the caller when the model cannot place them
    exact = prediction if compare_records else dataclasses.replace(prediction, records=records)
    sc.check_exact(check, bench, exact, stage, links, records, exact_links, skip_stage)
    check_event_order(check, records)
    sc.check_stats(check, bench, prediction, stage, links)
    sc.memory_violations(check, env)
    for problem in bench.ring.check_buffers():
        check.true(problem, False)
    check.eq("RING_PRODUCER vs producer index in memory", await env.read(regs.RING_PRODUCER), bench.ring.produced())
    return check, prediction, stage, links, records


ENABLE_GAPS = (1, 2, 4, 8, 16, 32, 64)


async def reenable_rounds(env, seed, rounds, counters=False, rate=60e6, cut=4):
    """Run one frame per round, each armed right after the round's link was disabled and enabled again while its
    source kept sending. A round is (link, gap in cycles, toggles, packet cut of the other links, extra lead). The
    round's link sends singles at rate with packets cut every cut cycles. With counters, the counters of the round's
    link are compared with the model as well."""
    bench = sc.Bench(env)
    await bench.bring_up()
    bench.enable_watch = EnableWatch(env, bench.settings.link_enable)
    check = sc.Checker(env.log)
    rng = np.random.default_rng(seed)
    watch = WriteWatch(env)
    write = await write_cycles(env)
    frame_cycles = 1500

    for link, gap, toggles, slow_cut, extra in rounds:
        what = f"link {link} gap {gap}"

        # Send dense singles on the link and slower packets on the others, which back up its lane FIFO
        first = env.cycle + 2
        last = first + 400 + toggles * (gap + 2 * write) + 6 * write + extra + frame_cycles + 600
        begin, end = env.timebase_of_cycle(first), env.timebase_of_cycle(last - 150)
        events, _ = bench.phantom(rng, begin, end, 8e6, 2e6)
        events += stimulus.singles(rng, bench.scanner, rate, begin, end, link_list=[link])
        plan_traffic(bench, rng, events, first, last, {l: cut if l == link else slow_cut for l in range(LINKS)})
        await env.wait_cycles(400)

        # Disable the link and enable it again gap cycles later
        for _ in range(toggles):
            watch.cycles.clear()
            off = env.host.init_write(regs.LINK_ENABLE, (ALL_LINKS & ~(1 << link)).to_bytes(4, "little"))
            await env.wait_cycles(gap)
            on = env.host.init_write(regs.LINK_ENABLE, ALL_LINKS.to_bytes(4, "little"))
            await on.wait()
            await off.wait()
            check.eq(f"{what}: LINK_ENABLE write responses", (int(off.data.resp), int(on.data.resp)),
                     (regs.OKAY, regs.OKAY))
            held = watch.cycles[-1] - watch.cycles[-2] if len(watch.cycles) >= 2 else None
            env.log.info("%s: disabled for %s cycles between the write responses", what, held)

        # Arm at once with the start a few cycles ahead of the time base
        bench.zero_histograms()
        start = env.timebase_of_cycle(env.cycle + 6 * write + extra)
        frame = await arm_frame(bench, start, start + int(frame_cycles * LSB_PER_CYCLE))
        bench.last_events = events
        await finish_frame(bench, frame, 20000 + frame_cycles + DUMP_CYCLES)

        # Predict every link with its disables and enables
        sub, prediction, stage, links, records = await check_frame(bench, frame, skip_stage=("BEFORE_START",))
        check.errors += [f"{what}: {e}" for e in sub.errors]
        inside = sum(1 for s in prediction.inside if s.link == link)
        check.true(f"{what}: only {inside} singles of the link inside the frame", inside >= 50)
        changes = bench.enable_watch.changes[link]
        env.log.info("%s: enabled again at word %d, %d singles of the link inside the frame, %d mismatches so far",
                     what, changes[-1].index, inside, len(check.errors))
        if counters:
            holds = check_changed_link(check, bench, link, links[link], what)
            if holds is not None:
                env.log.info("%s: counters of the link equal to the model with hold-ups of %s cycles at its "
                             "disables", what, holds)
    bench.enable_watch.stop()
    watch.stop()
    check.finish()


def loss_totals(check, what, records, stage, lost_other):
    """Loss records of a frame against LOST_OTHER and the frame close record's totals."""
    losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
    check.eq(f"{what}: loss records, other records lost, vs LOST_OTHER", sum(d["other"] for d in losses),
             lost_other)
    check.eq(f"{what}: loss records, prompt and delayed, vs LOST_PROMPT and LOST_DELAYED",
             (sum(d["prompt"] for d in losses), sum(d["delayed"] for d in losses)),
             (stage[IDX["LOST_PROMPT"]], stage[IDX["LOST_DELAYED"]]))
    close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
    if check.eq(f"{what}: frame close records", len(close), 1):
        check.eq(f"{what}: frame close lost prompt and delayed", (close[0]["lost_prompt"], close[0]["lost_delayed"]),
                 (stage[IDX["LOST_PROMPT"]], stage[IDX["LOST_DELAYED"]]))
    for index, record in enumerate(records):
        if lmode.record_type(record) == lmode.LOSS:
            check.true(f"{what}: loss record not followed by a gate state record", index + 1 < len(records)
                       and lmode.record_type(records[index + 1]) == lmode.GATE_STATE)
    return losses


HIST_REGIONS = ((sc.HIST_BASE_PROMPT, sc.HIST_BASE_DELAYED), (0x0400_0000, 0x0500_0000))
STRESS_FRAMES = 6


class StressHost(sc.RingHost):
    """Descriptor ring host that returns buffers at random spacings."""

    def __init__(self, env, rand, size, length, holds):
        super().__init__(env, size, length)
        self.rand = rand
        self.holds = holds
        self.extra_writes = 0

    async def service(self, period=None):
        self.running = True
        while self.running:
            # Hold every buffer for a while now and then, so the ring fills
            if self.holds and self.rand.random() < 0.1:
                hold = self.rand.randrange(2000, 8000)
                self.returning = False
                await self.poll()
                await self.env.wait_cycles(hold)
                self.returning = True
                self.env.log.info("host returns its buffers after holding them for %d cycles", hold)
            await self.poll()
            # Write the consumer index again now and then, which must change nothing
            if self.rand.random() < 0.2:
                await self.give_back()
                self.extra_writes += 1
            await self.env.wait_cycles(self.rand.choice((4, 40, 128, 600, 1500)))


async def memory_stalls(env, rand, state):
    """Stall both memories for long stretches at random spacings."""
    while True:
        await env.wait_cycles(rand.randrange(300, 3000))
        if state["paused"]:
            continue
        length = rand.randrange(50, 800)
        env.stall_memory(True)
        await env.wait_cycles(length)
        env.stall_memory(False)
        state["stalls"] += 1
        state["cycles"] += length


def stress_tables(rand, scanner):
    return [{k: CalibEntry(time_offset=rand.randrange(-300, 301), energy_gain=rand.randrange(980, 1070),
                           energy_offset=rand.randrange(-10, 11), window_low=300, window_high=700)
             for k in scanner.locals()} for _ in range(scanner.links)]


def check_snapshot(check, snapshot, records):
    """Compare a frame with the model from what it left at frame done: the dump's counters, the histograms and
    list mode. List mode is exact, or an ordered subset with every loss counted."""
    settings, dump = snapshot["settings"], snapshot["dump"]
    prediction = pipeline.predict(settings, snapshot["sent"], snapshot["banks"], snapshot["frame"],
                                  hist_initial={0: {}, 1: {}}, delayed_enabled=True, marks=snapshot["marks"],
                                  hist_errors=snapshot["errors"][0], lmode_errors=snapshot["errors"][1],
                                  enables=snapshot["enables"])
    check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
               not prediction.at_risk)
    stage, links = dump.stage, dump.links
    lost = stage[IDX["LOST_PROMPT"]] + stage[IDX["LOST_DELAYED"]] + stage[IDX["LOST_OTHER"]]

    # Check the counters as the dump copied them
    lossy = ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER", "RECORDS_PROMPT", "RECORDS_DELAYED")
    for name in list(sc.STAGE_CHECKED) + list(sc.DELAYED_STAGE):
        if name in ("AFTER_STOP", "BETWEEN_FRAMES", "LMODE_ERRORS") or (lost and name in lossy):
            continue
        check.eq(f"dump stage counter {name}", stage[IDX[name]], prediction.stage[IDX[name]])
    # Singles after the stop are still counted while the dump runs
    after_stop, model_after_stop = stage[IDX["AFTER_STOP"]], prediction.stage[IDX["AFTER_STOP"]]
    check.true(f"dump stage counter AFTER_STOP {after_stop} above the model's {model_after_stop}",
               after_stop <= model_after_stop)
    for l in snapshot["exact_links"]:
        for name in sc.LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"dump link {l} counter {name}", links[l][j], prediction.link_counters[l][j])
    if dump.crystals != dict(prediction.crystal_counts):
        check.true(f"per-crystal dump: seen total {sum(dump.crystals.values())}, expected total "
                   f"{sum(prediction.crystal_counts.values())}", False)

    # Check the histograms and list mode
    prompt, delayed = snapshot["hist"]
    sc.compare_histogram(check, prompt, prediction.hist_prompt.counts, "prompt histogram")
    sc.compare_histogram(check, delayed, prediction.hist_delayed.counts, "delayed histogram")
    check_event_order(check, records)
    if not lost:
        sc.compare_records(check, records, prediction.records)
        return prediction, lost
    expected = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
    seen = [r for r in records if lmode.record_type(r) == lmode.EVENT]
    remaining = iter(expected)
    check.true("written events are not an ordered subset of the model's", all(any(r == e for e in remaining)
                                                                               for r in seen))
    for cls, name in ((0, "PROMPT"), (1, "DELAYED")):
        written = sum(1 for r in seen if lmode.decode(r)["pair_class"] == cls)
        model = sum(1 for r in expected if lmode.decode(r)["pair_class"] == cls)
        check.eq(f"{name} events written vs RECORDS_{name}", written, stage[IDX[f"RECORDS_{name}"]])
        check.eq(f"{name} events written + lost vs model", written + stage[IDX[f"LOST_{name}"]], model)
    loss_totals(check, "lossy frame", records, stage, stage[IDX["LOST_OTHER"]])
    return prediction, lost


async def stress(dut, seed, ring_size=8, buffer_length=1024, holds=False, reset_late=False):
    env = Env(dut, seed=seed)
    rand = random.Random(seed)
    reset_frame = rand.randrange(2, STRESS_FRAMES - 1)
    swap_frame = rand.choice([i for i in range(1, STRESS_FRAMES) if i not in (reset_frame, reset_frame + 1)])
    budget = 3 * (2 * 12000 + STRESS_FRAMES * (6000 + 2 * DUMP_CYCLES))

    async def body():
        cfg = sc.Config(watchdog_limit=500000, ring_size=ring_size, buffer_length=buffer_length)
        bench = sc.Bench(env, cfg)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(seed)
        write = await write_cycles(env)

        # Slow both memories with random ready gaps and long stalls
        env.set_busy(rand.choice((10, 25, 40)))
        env.hist.latency = rand.choice((40, 120, 300))
        state = {"paused": False, "stalls": 0, "cycles": 0}
        stalls = cocotb.start_soon(memory_stalls(env, rand, state))

        async def take_ring():
            env.ring_task.cancel()
            bench.ring.running = False
            host = StressHost(env, rand, ring_size, buffer_length, holds)
            host.consumed = bench.ring.consumed
            host.buffers = bench.ring.buffers
            bench.ring = host
            env.ring_task = cocotb.start_soon(host.service())

        await take_ring()
        bench.enable_watch = EnableWatch(env, bench.settings.link_enable)
        region, disabled, touched, done = 0, None, set(), 0
        env.log.info("seed %d: reset in frame %d, swap in frame %d, memory %d%% busy, read latency %d", seed,
                     reset_frame, swap_frame, env.hist.busy, env.hist.latency)

        for index in range(STRESS_FRAMES):
            # Move the histograms to the other region
            async def move_histograms():
                nonlocal region
                region ^= 1
                prompt, delayed = HIST_REGIONS[region]
                for address, value in ((regs.HIST_BASE_P_LO, prompt), (regs.HIST_BASE_P_HI, 0),
                                       (regs.HIST_BASE_D_LO, delayed), (regs.HIST_BASE_D_HI, 0)):
                    await env.write(address, value)
                bench.settings.hist_base_prompt, bench.settings.hist_base_delayed = prompt, delayed
                env.log.info("histogram bases moved to 0x%x and 0x%x", prompt, delayed)

            # Disable a link for one frame, or enable it again
            async def toggle_link():
                nonlocal disabled
                if disabled is None:
                    disabled = rand.randrange(LINKS)
                    bench.settings.link_enable = ALL_LINKS & ~(1 << disabled)
                    await env.write(regs.LINK_ENABLE, bench.settings.link_enable)
                    touched.add(disabled)
                    env.log.info("link %d disabled", disabled)
                else:
                    await env.write(regs.LINK_ENABLE, ALL_LINKS)
                    bench.settings.link_enable = ALL_LINKS
                    env.log.info("link %d enabled", disabled)
                    disabled = None

            # Load new shadow tables for a swap
            async def load_swap():
                tables = stress_tables(rand, bench.scanner)
                await bench.load_shadow(tables)
                bench.shadow = tables

            actions = [move_histograms] * (rand.random() < 0.5) + [toggle_link] * (
                disabled is not None or rand.random() < 0.4) + [load_swap] * (index == swap_frame)
            rand.shuffle(actions)
            for action in actions:
                await env.wait_cycles(rand.choice((0, 1, 5, 40, 300)))
                await action()
            for base in HIST_REGIONS[region]:
                for line in [l for l in env.memory.lines if base <= l << 5 < base + sc.HIST_SPAN]:
                    del env.memory.lines[line]

            # Arm back to back, or after a short wait
            await env.wait_cycles(rand.choice((0, 0, 3, 50, 400)))
            frame_cycles = rand.randrange(1500, 4000)
            lead = 6 * write + rand.choice((12, 300, 900))
            swap = index == swap_frame
            start = env.timebase_of_cycle(env.cycle + lead)
            stop = start + int(frame_cycles * LSB_PER_CYCLE)
            frame = await arm_frame(bench, start, stop, swap=swap)
            stop_cycle = env.cycle + lead + frame_cycles

            # Send a phantom, stamped with the new bank's offsets from the start of a swap frame
            events, _ = bench.phantom(rng, max(env.timebase_of_cycle(env.cycle + 52), start - 200000),
                                      stop + 150000, 8e6, 2e6)
            if swap:
                events = stamped_for_swap(bench, events, start)
            bench.plan(events, rng, env.cycle + 2, env.cycle + lead + frame_cycles + 600)

            # Try an arm while the frame runs, which is refused
            await env.wait_cycles(rand.randrange(lead // 2, lead + frame_cycles // 2))
            # A start already passed is refused for its times as well
            await env.write(regs.CONTROL, regs.CTRL_ARM)
            passed = (env.timebase.now - start) // LSB_PER_CYCLE
            error = await env.read(regs.ARM_ERROR)
            if abs(passed) > 4:
                check.eq(f"frame {frame.number}: ARM_ERROR of an arm while armed, {passed:.0f} cycles after the start",
                         error, regs.ARM_ERR_BUSY | (regs.ARM_ERR_TIMES if passed > 0 else 0))
            else:
                check.eq(f"frame {frame.number}: ARM_ERROR bits but the times bit of an arm at the start", error
                         & ~regs.ARM_ERR_TIMES, regs.ARM_ERR_BUSY)
            status = await env.read(regs.INT_STATUS)
            check.true(f"frame {frame.number}: ARM_REFUSED not raised (INT_STATUS 0x{status:x})",
                       status & regs.IRQ_ARM_REFUSED)
            await env.write(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)

            # Reset in the middle of one frame, or in its close-out
            if index == reset_frame:
                if reset_late:
                    await env.wait_cycles(max(0, stop_cycle - env.cycle) + rand.randrange(50, 3000))
                else:
                    await env.wait_cycles(rand.randrange(0, frame_cycles // 2))
                status = await env.read(regs.STATUS)
                env.log.info("reset in frame %d at cycle %d, STATUS 0x%x", frame.number, env.cycle, status)
                state["paused"] = True
                env.stall_memory(False)
                env.ring_task.cancel()
                bench.ring.running = False
                bench.enable_watch.stop()
                bench = sc.Bench(env, cfg)
                await bench.bring_up()
                check.true("an output was active while rst_n was low", not env.quiet_error())
                await take_ring()
                bench.enable_watch = EnableWatch(env, bench.settings.link_enable)
                state["paused"] = False
                region, disabled, touched = 0, None, set()
                continue

            # Keep what the frame left at frame done, and arm the next one at once
            await env.wait_irq(regs.IRQ_FRAME_DONE, 30000 + frame_cycles + 2 * DUMP_CYCLES)
            done += 1
            settings = dataclasses.replace(bench.settings)
            snapshot = dict(
                frame=frame, sent=[with_cycles(env, words) for words in env.sent], marks=list(bench.marks),
                settings=settings,
                enables=[list(changes) for changes in bench.enable_watch.changes],
                banks=bench.banks(), dump=bench.stats_dump(),
                hist=(bench.histogram(settings.hist_base_prompt), bench.histogram(settings.hist_base_delayed)),
                errors=(env.hist.errors() - bench.errors_at_arm[0], env.lmode.errors() - bench.errors_at_arm[1]),
                exact_links=[l for l in range(LINKS) if l not in touched])
            await bench.ring.poll()
            sub = sc.Checker(env.log)
            # Take the records from the last frame close on, because a lossy frame can lose its open record
            records = invariants.frame_slice(bench.ring.records(), frame.number)
            prediction, lost = check_snapshot(sub, snapshot, records)
            sc.memory_violations(sub, env)
            for problem in bench.ring.check_buffers():
                sub.true(problem, False)
            check.errors += [f"frame {frame.number}: {e}" for e in sub.errors]
            if swap:
                bench.swap_done()
            env.log.info("frame %d done at cycle %d: %d singles merged, %d pairs, %d records, %d lost, %d memory "
                         "stalls of %d cycles so far, %d mismatches so far", frame.number, env.cycle,
                         snapshot["dump"].stage[IDX["MERGED"]], len(prediction.binned), len(records), lost,
                         state["stalls"], state["cycles"], len(check.errors))

        stalls.cancel()
        bench.enable_watch.stop()
        check.eq("frames done", done, STRESS_FRAMES - 1)
        check.true("no memory stall during the frames", state["stalls"] > 0)
        check.finish()

    await watchdog(body(), budget, f"test_stress_seed_{seed}")


CLOCK_LSB = 325.5


def link_idle(env, link):
    lane = env.lanes[link]
    return lane.ptr >= len(lane.words) and not lane.valid


async def resume_links(env, cycles=300):
    for link in range(env.links):
        env.auto_heartbeat[link] = True
    env.wake_lanes()
    await env.wait_cycles(cycles)


async def send(env, link, *packets, settle=16):
    """Queue packets on one link back to back and wait until their last word has been taken."""
    for words in packets:
        env.queue_packet(link, words, env.cycle)
    await env.wait_until(lambda: link_idle(env, link), 2000, f"packets of link {link} sent", step=1)
    await env.wait_cycles(settle)


def moves(after, before):
    return [(a - b) & COUNTER_MASK for a, b in zip(after, before)]


def check_moves(check, what, link, after, before, expected):
    """Compare the counter moves of one link with the expected moves by name; other counters must stand still."""
    moved = moves(after, before)
    for index, name in enumerate(lk.LINK_COUNTER_NAMES):
        if name in ("TREADY_LOW", "RELEASED") and name not in expected:
            continue
        check.eq(f"{what}: link {link} {name} moved", moved[index], expected.get(name, 0))


def own_single(bench, link, local, calibrated, energy=420):
    """Payload entry of a single of link that calibrates to the given time with the active bank."""
    return (link * bench.scanner.crystals_per_link + local, energy, bench.raw_for(link, local, calibrated))


# Histogram MSHRs of the 4-link build (bx_pkg::BX_CFG_SMALL)
HIST_MSHRS = 32

DIRECTED_CALIB = CalibEntry(time_offset=0, energy_gain=1024, energy_offset=0, window_low=300, window_high=700)
DIRECTED_ENERGY = 420


def give_plain_calibration(bench, locals_):
    for table in bench.calib:
        for local in locals_:
            table[local] = DIRECTED_CALIB


class Directed(Clusters):
    """Singles placed at calibrated times on crystals with a plain calibration entry."""

    def add(self, link, local, time):
        return super().add(link, local, time, DIRECTED_ENERGY, exact=True)


class PortLog:
    """Handshakes of both AXI4 masters, by the bench cycle in which they are presented."""

    def __init__(self, env):
        self.env = env
        self.lmode_aw = []
        self.lmode_w = []
        self.lmode_ar = []
        self.lmode_r = []
        self.hist_aw = []
        self.hist_ar = []
        self.hist_b = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.env.in_reset:
                continue
            cycle = self.env.cycle
            fire = int(dut.mem_fire.value)
            if fire & 1:
                self.hist_aw.append(cycle)
            if fire & 4:
                self.hist_ar.append(cycle)
            if fire & 8:
                self.hist_b.append(cycle)
            fire >>= 5
            if fire & 1:
                self.lmode_aw.append((cycle, int(dut.m_axi_lmode_awaddr.value), int(dut.m_axi_lmode_awlen.value)))
            if fire & 2:
                self.lmode_w.append(cycle)
            if fire & 4:
                self.lmode_ar.append((cycle, int(dut.m_axi_lmode_araddr.value), int(dut.m_axi_lmode_arlen.value)))
            if fire & 16:
                self.lmode_r.append(cycle)

    def write_beats(self):
        """(cycle, line) of every list-mode W beat, with the line taken from the bursts in address order."""
        lines = [(address >> 5) + beat for _, address, length in self.lmode_aw for beat in range(length + 1)]
        return list(zip(self.lmode_w, lines))

    def stop(self):
        self.task.cancel()


async def arm_and_plan(bench, rng, make, lead_cycles, frame_cycles, tail_cycles=600):
    """Arm the bench's next frame and plan its traffic; return the frame and the cycle before the arm."""
    env = bench.env
    number = bench.frame_number
    bench.frame_number += 1
    start = env.timebase_of_cycle(env.cycle + lead_cycles)
    stop = start + int(frame_cycles * LSB_PER_CYCLE)
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    before = env.cycle
    await bench.arm(start, stop, number)
    bench.marks = env.marks()
    events = make(start, stop, env.timebase_of_cycle(env.cycle + 50))
    bench.last_events = events
    bench.plan(events, rng, env.cycle + 2, env.cycle + lead_cycles + frame_cycles + tail_cycles)
    env.log.info("frame %d armed after cycle %d with %d events", number, before, len(events))
    return stream.Frame(start, stop, number), before


# Crystals per link of the bench scanner
CRYSTALS = stimulus.Scanner.crystals_per_link


# Forward steps of the time base, nine of them making 2^47 + 2^44 LSB
TIME_STEP = 1 << 44
TIME_STEPS = 9
STEP_CYCLES = 400
STEPPED_LEAD = 40000


async def links_between_packets(env, settle_cycles=16):
    """Stop the heartbeats and wait until every link has sent its last word and that word's checks are done."""
    for link in range(env.links):
        env.auto_heartbeat[link] = False
    await env.wait_until(lambda: all(link_idle(env, l) for l in range(env.links)), 2000, "links between packets",
                         step=1)
    await env.wait_cycles(settle_cycles)


async def step_time_base(bench, senders, check):
    """Step the time base forward TIME_STEPS times by TIME_STEP. After each step every module sends heartbeats near
    the new time base for STEP_CYCLES cycles, and each link of senders sends one single behind its first heartbeat."""
    env = bench.env
    locals_ = bench.scanner.locals()
    before = [await env.read(regs.link_counter(l, lk.WATCHDOG)) for l in range(env.links)]
    for step in range(TIME_STEPS):
        # Step with no packet on its way, because a word's time check takes the time base of a later cycle
        await links_between_packets(env)
        env.jump_timebase(TIME_STEP)
        stepped = env.cycle

        # Resume the heartbeats and send the singles well behind them
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(100)
        for link in senders:
            local = locals_[(5 * step + 3 * link) % len(locals_)]
            single = own_single(bench, link, local, env.timebase.now - 2000)
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [single]), env.cycle)
        await env.wait_cycles(stepped + STEP_CYCLES - env.cycle)
        env.log.info("step %d of %d: time base 0x%012x at cycle %d, singles from %d links", step + 1, TIME_STEPS,
                     env.timebase.now & TIME_MASK, env.cycle, len(senders))

    # Expect one stall a step on every link, which the first heartbeat after the step ends
    after = [await env.read(regs.link_counter(l, lk.WATCHDOG)) for l in range(env.links)]
    check.eq("WATCHDOG moves across the steps", moves(after, before), [TIME_STEPS] * env.links)
    check.eq("LINK_STALLED after the steps", await env.read(regs.LINK_STALLED), 0)


async def arm_ahead(bench, rng, make, lead, frame_cycles, tail_cycles=600):
    """Arm the bench's next frame with its start lead LSB ahead of the time base at the CONTROL write, plan its
    traffic, and return the frame."""
    env = bench.env
    write = await write_cycles(env)
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    number = bench.frame_number
    bench.frame_number += 1

    # Place the start from the CONTROL write, the sixth write of the arm
    start = env.timebase_of_cycle(env.cycle + 6 * write) + lead
    stop = start + int(frame_cycles * LSB_PER_CYCLE)
    await bench.arm(start, stop, number)
    bench.marks = env.marks()
    env.log.info("frame %d armed at cycle %d, start %d LSB ahead of the time base at the ARM_ERROR read", number,
                 env.cycle, start - env.timebase.now)

    # Plan the traffic up to the tail after the stop
    events = make(start, stop, env.timebase_of_cycle(env.cycle + 50))
    bench.last_events = events
    last = env.cycle + int((stop - env.timebase.now) / LSB_PER_CYCLE) + tail_cycles
    bench.plan(events, rng, env.cycle + 2, last)
    return stream.Frame(start, stop, number)


def every_link_inside(check, what, prediction, links):
    """Check that the model has a single of every link inside the frame."""
    seen = sorted({single.link for single in prediction.inside})
    check.eq(f"{what}: links with a single inside the frame", seen, list(range(links)))


async def quiet_across_steps(env, bench, seed, quiet, frame_cycles=3000):
    """Pass singles of every lane through the merge in one frame, then step the time base forward by
    2^47 + 2^44 LSB while the links in quiet send no single, then check a frame armed STEPPED_LEAD LSB ahead of the
    time base with singles on every link against the model."""
    rng = np.random.default_rng(seed)
    check = sc.Checker(env.log)
    await bench.bring_up()
    cpl = bench.scanner.crystals_per_link
    done_limit = 20000 + 2 * stats.dump_beats(env.links, cpl)

    # Run the first frame
    frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=frame_cycles,
                                  done_limit=done_limit)
    sub, prediction, _, _ = await full_check(bench, frame)
    check.errors += [f"first frame: {e}" for e in sub.errors]
    every_link_inside(check, "first frame", prediction, env.links)
    env.log.info("first frame: %d singles inside, %d mismatches so far", len(prediction.inside), len(check.errors))

    # Step the time base
    senders = [link for link in range(env.links) if link not in quiet]
    env.log.info("stepping the time base by %d x 2^44 LSB, links %s without singles", TIME_STEPS,
                 sorted(quiet))
    await step_time_base(bench, senders, check)
    env.log.info("steps done at cycle %d, %d mismatches so far", env.cycle, len(check.errors))

    # Run the second frame on cleared histograms
    bench.zero_histograms()
    frame = await arm_ahead(bench, rng, point_and_line(bench, rng), STEPPED_LEAD, frame_cycles)
    await finish_frame(bench, frame, done_limit + frame_cycles + 1000)
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += [f"frame after the steps: {e}" for e in sub.errors]
    every_link_inside(check, "frame after the steps", prediction, env.links)
    for link in range(env.links):
        check.eq(f"link {link} TIME_ERRORS", links[link][lk.TIME_ERRORS], 0)
    env.log.info("frame after the steps: %d singles merged, %d prompt pairs, %d mismatches in all",
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(check.errors))
    check.finish()


# Frame held behind the histogram memory across the time base steps
HELD_SPAN = 200_000
HELD_PAIRS = (60, 110)
HELD_TOF = 200
EXTRA_SINGLES_PER_LSB = 1.5e-4
# Singles per LSB of the busy link that fills its lane and receive buffer
BUSY_SINGLES_PER_LSB = 2e-3
HEARTBEAT_CYCLES = 37
STEP_HOLD_CYCLES = 40
RELEASE_READ_LATENCY = 20
HELD_WATCHDOG_LIMIT = 100_000
# Seventeen steps of 2^44 make 2^48 + 2^44 LSB
WRAP_STEPS = 17
# First step whose heartbeats lie 3 * 2^46 LSB past the items a lane sent before the steps
LAG_HOLD_STEP = 3 * (1 << 46) // TIME_STEP
# Cycles of heartbeats that fill a receive buffer with heartbeat payload words
LAG_HOLD_WAIT_CYCLES = 2500
# Pairs of the frame after the steps, and singles per LSB on each link beside them
NEXT_PAIRS = 20
NEXT_SINGLES_PER_LSB = 5e-5
# Gain added in the bank that a held frame's swap brings in, which keeps every energy of the traffic in the window
SWAP_GAIN_STEP = 40


class HistogramHold:
    """Histogram memory that holds ARREADY and AWREADY low while held, so the engines back up behind it."""

    def __init__(self, env):
        self.env = env
        self.slave = env.hist

    def hold(self):
        self.env.dut.hist_addr_hold.value = 1
        self.env.log.info("histogram memory held from cycle %d", self.env.cycle)

    def release(self, latency=RELEASE_READ_LATENCY):
        """Raise the address readies again and answer every read taken from now on latency cycles after it."""
        self.slave.latency = latency
        self.env.dut.hist_addr_hold.value = 0
        self.env.log.info("histogram memory released at cycle %d", self.env.cycle)


class HeldBench(sc.Bench):
    """Bench whose model judges the payload words that a full receive buffer held through a stretch of tready low at
    the end of that stretch."""

    def receive_waits(self):
        if not self.judge_waits:
            return None
        env = self.env
        return {link: lk.buffer_waits(env.tready_waits[link], env.sent[link]) for link in range(self.scanner.links)}


def held_bench_config(scanner):
    """Bench settings of the held frame: every pair of different sectors accepted, no LOR drop, a ring of 16."""
    return sc.Config(scanner=scanner, radial_bins=scanner.transaxial_count - 1, tof_bins=5, invalid_deltas=(),
                     link_enable=(1 << scanner.links) - 1, ring_size=16, watchdog_limit=HELD_WATCHDOG_LIMIT)


def held_frame_traffic(bench, rng, frame, extra_links, pairs=HELD_PAIRS, rate=EXTRA_SINGLES_PER_LSB):
    """Back-to-back pairs on random link pairs at random times inside the frame and extra singles at rate per LSB on
    each of extra_links. Return the events and the pairs as (opener time, lower crystal, higher crystal)."""
    scanner = bench.scanner
    cpl = scanner.crystals_per_link
    locals_ = scanner.locals()
    low, high = frame.start + 1000, frame.stop - 1000
    events, pairs_sent = [], []

    def add(link, time):
        local = locals_[int(rng.integers(len(locals_)))]
        events.append(stimulus.Event(bench.raw_for(link, local, time), link * cpl + local,
                                     int(rng.integers(340, 521))))
        return link * cpl + local

    # Place each pair's singles within HELD_TOF of each other
    for _ in range(int(rng.integers(pairs[0], pairs[1] + 1))):
        first, second = (int(l) for l in rng.choice(scanner.links, 2, replace=False))
        time = int(rng.integers(low, high))
        tof = int(rng.integers(-HELD_TOF, HELD_TOF + 1))
        a, b = add(first, time), add(second, time + tof)
        pairs_sent.append((min(time, time + tof) & TIME_MASK, min(a, b), max(a, b)))

    # Add the extra singles
    for link in extra_links:
        for time in np.sort(rng.integers(low, high, rng.poisson(rate * (high - low)))):
            add(link, int(time))
    return events, pairs_sent


async def arm_held_frame(bench, rng, make, lead, span, cut_cycles=HEARTBEAT_CYCLES, tail_cycles=600, forced=None,
                         swap=False):
    """Arm the bench's next frame span LSB long with its start lead LSB ahead of the time base at the CONTROL
    write, with a bank swap when swap is set, plan the events that make(frame) returns with a packet or heartbeat
    every cut_cycles on every link, and return the frame. forced, when given, makes the (delivery, event) pairs to
    send from the frame."""
    env = bench.env
    write = await write_cycles(env)
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    number = bench.frame_number
    bench.frame_number += 1

    # Place the start from the CONTROL write, the sixth write of the arm
    start = env.timebase_of_cycle(env.cycle + 6 * write) + lead
    frame = stream.Frame(start, start + span, number)
    await bench.arm(frame.start, frame.stop, number, swap=swap)
    bench.marks = env.marks()
    if swap:
        bench.swap_time = frame.start
        bench.swaps.append((frame.start, bench.marks, bench.shadow))
    events = make(frame)
    bench.last_events = events
    last = env.cycle + int((frame.stop - env.timebase.now) / LSB_PER_CYCLE) + tail_cycles
    plan_traffic(bench, rng, events, env.cycle + 2, last, {link: cut_cycles for link in range(env.links)},
                 forced=forced(frame) if forced else None)
    env.log.info("frame %d armed at cycle %d with %d events, start %d LSB ahead of the time base", number,
                 env.cycle, len(events), start - env.timebase.now)
    return frame


def link_held(env, link, cycles):
    """True when the link has presented its word with tready low for at least cycles."""
    waiting = env.lanes[link].waiting
    return waiting is not None and env.cycle - waiting[1] >= cycles


async def held_steps(bench, check, steps=TIME_STEPS):
    """Step the time base steps times by TIME_STEP. Before each step the time base holds still for STEP_HOLD_CYCLES
    with the heartbeats stopped, and after it the time base runs for STEP_CYCLES with every module sending
    heartbeats. Return the unbounded time base held before the first step."""
    env = bench.env
    before = [await env.read(regs.link_counter(l, lk.WATCHDOG)) for l in range(env.links)]
    held_before = {l for l in range(env.links) if link_held(env, l, 1)}
    first = None
    for step in range(steps):
        # Hold the time base until no word is on its way, because a word's time check takes a later time base.
        # A link whose lane holds its input keeps its words in its receive buffer and its module.
        for link in range(env.links):
            env.auto_heartbeat[link] = False
        env.timebase.held = True
        await env.wait_cycles(STEP_HOLD_CYCLES)
        await env.wait_until(lambda: all(link_idle(env, l) or link_held(env, l, STEP_HOLD_CYCLES)
                                         for l in range(env.links)), 400, "links between packets", step=1)

        # Step and run with heartbeats
        first = env.timebase.now if first is None else first
        env.timebase.held = False
        env.jump_timebase(TIME_STEP)
        stepped = env.cycle
        resume_heartbeats(env)
        await env.wait_cycles(STEP_CYCLES)
        held = [l for l in range(env.links) if link_held(env, l, 1)]
        env.log.info("step %d of %d: time base 0x%012x at cycle %d after a step at cycle %d, links %s held, "
                     "LINK_STALLED 0x%x", step + 1, steps, env.timebase.now & TIME_MASK, env.cycle, stepped, held,
                     await env.read(regs.LINK_STALLED))

    # Expect one stall a step on every link that takes its heartbeats, which the first heartbeat after the step
    # ends. A lane that holds its input stays stalled from its last heartbeat taken on, and it may have had one more
    # stall in the step of its hold. The output holds the items sent before the first step, so no lane can hold
    # before step LAG_HOLD_STEP, and a held lane shows tready low only once its receive buffer is full.
    after = moves([await env.read(regs.link_counter(l, lk.WATCHDOG)) for l in range(env.links)], before)
    stalled = await env.read(regs.LINK_STALLED)
    for link in range(env.links):
        if link in held_before:
            check.true(f"link {link}: held with tready low before the steps but LINK_STALLED clear after them",
                       stalled >> link & 1)
            check.true(f"link {link}: WATCHDOG moved {after[link]} in {steps} steps", after[link] <= steps)
        elif link_held(env, link, 1) or (steps >= LAG_HOLD_STEP and stalled >> link & 1):
            check.true(f"link {link}: held with tready low but LINK_STALLED clear after the steps",
                       stalled >> link & 1)
            check.true(f"link {link}: WATCHDOG moved {after[link]} in {steps} steps, a hold from step "
                       f"{LAG_HOLD_STEP} on allowing {LAG_HOLD_STEP} to {steps + 1}",
                       LAG_HOLD_STEP <= after[link] <= steps + 1)
        else:
            check.eq(f"link {link}: WATCHDOG moves across the steps", after[link], steps)
            check.eq(f"link {link}: LINK_STALLED after the steps", stalled >> link & 1, 0)
    env.log.info("WATCHDOG moves across the steps %s, LINK_STALLED 0x%x", after, stalled)
    return first


def singles_judged_after(env, marks, timebase, waited):
    """Count the singles of each link sent from its mark on whose time checks take a time base past timebase:
    those whose trailer the link takes later, and those that waited, which waited[link] maps to their Wait."""
    counts = []
    for link in range(env.links):
        words = env.sent[link]
        late = {i for i, wait in waited[link].items() if wait.timebase > timebase}

        # Walk the packets, all of them well formed
        count = index = 0
        while index < len(words):
            head = words[index][0]
            size = (head & 0xFF) + 2
            trailer = index + size - 1
            if (head >> 40) & 0xFF == lk.TYPE_SINGLES and trailer < len(words):
                after = words[trailer][2] > timebase
                count += sum(1 for i in range(index + 1, trailer) if i >= marks[link] and (after or i in late))
            index += size
        counts.append(count)
    return counts


def check_pairs_written(check, what, pairs_sent, records, expected_records):
    """Every pair sent must be in list mode as an event of its opener's time, unless the model drops it too."""
    def keys(rows):
        return {(r["time"], r["crystal_a"], r["crystal_b"]) for r in map(lmode.decode, rows) if r["type"] == "event"}

    seen, expected = keys(records), keys(expected_records)
    dropped = [pair for pair in pairs_sent if pair not in expected]
    missing = [pair for pair in pairs_sent if pair not in seen]
    check.eq(f"{what}: pairs sent and missing from list mode", [f"0x{t:012x} {a}-{b}" for t, a, b in missing],
             [f"0x{t:012x} {a}-{b}" for t, a, b in dropped])
    check.log.info("%s: %d pairs sent, %d of them not in the model's records", what, len(pairs_sent), len(dropped))


@dataclasses.dataclass
class HeldCase:
    """Stimulus of a frame held behind the histogram memory across the time base steps.

    extra_rate gives the singles per LSB of the busy link, steps the number of steps of TIME_STEP, swap arms the
    frame with a bank swap, and next_pairs, when set, gives the frame after the steps that many pairs and singles
    on every link in place of a point source. With busy set, the busy link must hold words in its receive buffer
    through the steps.
    """

    pairs: tuple = HELD_PAIRS
    extra_rate: float = EXTRA_SINGLES_PER_LSB
    steps: int = TIME_STEPS
    swap: bool = False
    next_pairs: int = None
    busy: bool = False
    after_cycles: int = 1500


def busy_held_case(steps):
    """The held frame of 30 to 50 pairs with a swap, a busy link that fills its receive buffer and 20 pairs after."""
    return HeldCase(pairs=(30, 50), extra_rate=BUSY_SINGLES_PER_LSB, steps=steps, swap=True, next_pairs=NEXT_PAIRS,
                    busy=True)


async def load_swap_bank(bench):
    """Load a shadow bank that keeps every time offset and raises every gain by SWAP_GAIN_STEP."""
    bench.shadow = [{local: dataclasses.replace(entry, energy_gain=entry.energy_gain + SWAP_GAIN_STEP)
                     for local, entry in entries.items()} for entries in bench.calib]
    await bench.load_shadow(bench.shadow)
    await bench.env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)


async def finish_held_frame(bench, frame, check, limit, sent):
    """Wait for frame done, logging the gate and engine counters as a mismatch when it does not come. Return
    whether it came."""
    env = bench.env
    try:
        await finish_frame(bench, frame, limit)
    except AssertionError as exc:
        stage = await env.stage_counters()
        counts = ", ".join(f"{name} {stage[IDX[name]]}" for name in
                           ("MERGED", "BEFORE_START", "AFTER_STOP", "PROMPT_PAIRS", "DELAYED_PAIRS", "LOST_PROMPT"))
        time_errors = [await env.read(regs.link_counter(l, lk.TIME_ERRORS)) for l in range(env.links)]
        check.true(f"held frame: {exc} ({counts}, TIME_ERRORS {time_errors}, {sent} singles sent inside the frame)",
                   False)
        return False
    return True


async def held_frame_across_steps(env, bench, seed, pairs=HELD_PAIRS, after_cycles=1500, case=None):
    """Run a frame of pairs with the histogram memory held from its arm, so the engines fill and singles of the frame
    wait in the lanes, step the time base forward by 2^47 + 2^44 LSB (or as case gives) with the memory still held,
    then release it. The frame and a frame armed after it must equal the model, whose time checks take the words
    that waited in a full receive buffer after their wait."""
    case = case or HeldCase(pairs=pairs, after_cycles=after_cycles)
    rng = np.random.default_rng(seed)
    check = sc.Checker(env.log)
    bench.judge_waits = True
    bench.long_times = True
    await bench.bring_up()
    env.timebase = SteppedTimeBase(env)
    env.heartbeat_cycles = HEARTBEAT_CYCLES
    cpl = bench.scanner.crystals_per_link
    done_limit = 20000 + 2 * stats.dump_beats(env.links, cpl)
    hold = HistogramHold(env)
    extra_link = int(rng.integers(env.links))
    if case.swap:
        await load_swap_bank(bench)

    # Arm with the histogram memory held and send the frame's traffic
    sent = []

    def traffic(frame):
        events, pairs_sent = held_frame_traffic(bench, rng, frame, [extra_link], case.pairs, case.extra_rate)
        sent.extend(pairs_sent)
        return events

    hold.hold()
    frame = await arm_held_frame(bench, rng, traffic, STEPPED_LEAD, HELD_SPAN, swap=case.swap)
    events, pairs_sent = bench.last_events, sent
    await env.wait_until(lambda: all(lane.ptr >= lane.plan_end or link_held(env, link, STEP_HOLD_CYCLES)
                                     for link, lane in enumerate(env.lanes)), 20000, "end of the frame's traffic")
    env.log.info("frame %d: %d pairs and %d extra singles on link %d, links %s held at cycle %d", frame.number,
                 len(pairs_sent), len(events) - 2 * len(pairs_sent), extra_link,
                 [l for l in range(env.links) if link_held(env, l, 1)], env.cycle)

    # Step the time base with singles of the frame still waiting
    merged = (await env.stage_counters())[IDX["MERGED"]]
    env.log.info("MERGED %d of the %d singles sent inside the frame before the steps", merged, len(events))
    check.true(f"no single of the frame waits in the lanes before the steps (MERGED {merged} of {len(events)})",
               merged < len(events))
    if case.busy:
        check.true(f"busy link {extra_link} not held with tready low before the steps",
                   link_held(env, extra_link, 1))
    stepped_from = await held_steps(bench, check, case.steps)

    # Run on until every held lane shows tready low, because the model sees a hold only through tready
    if case.steps >= LAG_HOLD_STEP:
        for _ in range(LAG_HOLD_WAIT_CYCLES // 10):
            if all(link_held(env, link, 1) for link in range(env.links)):
                break
            await env.wait_cycles(10)
        env.log.info("links %s held with tready low at cycle %d",
                     [l for l in range(env.links) if link_held(env, l, 1)], env.cycle)
    merged = (await env.stage_counters())[IDX["MERGED"]]
    status = await env.read(regs.STATUS)
    env.log.info("after the steps: MERGED %d, STATUS 0x%x", merged, status)
    if 0 < merged < len(events):
        check.eq(f"STATUS.OPEN with {len(events) - merged} singles of the frame not yet merged",
                 status & regs.ST_OPEN, regs.ST_OPEN)

    # Release the memory and finish the frame
    hold.release()
    if not await finish_held_frame(bench, frame, check, done_limit + 20000, len(events)):
        check.finish()
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += [f"held frame: {e}" for e in sub.errors]
    check_pairs_written(check, "held frame", pairs_sent, frame_records(bench, frame), prediction.records)

    # Every single of the frame must be merged but those whose time checks came after the first step
    late = singles_judged_after(env, bench.marks, stepped_from, bench.receive_waits())
    env.log.info("held frame: singles judged after the first step per link %s, TIME_ERRORS %s (model %s)", late,
                 [c[lk.TIME_ERRORS] for c in links], [c[lk.TIME_ERRORS] for c in prediction.link_counters])
    check.eq("held frame: singles inside the frame in the model", len(prediction.inside), len(events) - sum(late))
    if case.busy:
        check.true(f"held frame: no single of busy link {extra_link} waited through the steps", late[extra_link] > 0)
    env.log.info("held frame: MERGED %d (model %d), PROMPT_PAIRS %d (model %d), DELAYED_PAIRS %d (model %d), "
                 "RELEASED %s (model %s), TREADY_LOW %s", stage[IDX["MERGED"]], prediction.stage[IDX["MERGED"]],
                 stage[IDX["PROMPT_PAIRS"]], prediction.stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]],
                 prediction.stage[IDX["DELAYED_PAIRS"]], [c[lk.RELEASED] for c in links],
                 [c[lk.RELEASED] for c in prediction.link_counters], [c[lk.TREADY_LOW] for c in links])

    # Expect the swap done with the frame
    if case.swap:
        check.eq("SWAP_PENDING after the held frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        check.true("SWAP_DONE not raised by the held frame", await env.read(regs.INT_STATUS) & regs.IRQ_SWAP_DONE)
        bench.swap_done()

    # Run a frame after the steps on cleared histograms
    bench.zero_histograms()
    if case.next_pairs:
        def make(next_frame):
            return held_frame_traffic(bench, rng, next_frame, range(env.links), (case.next_pairs, case.next_pairs),
                                      NEXT_SINGLES_PER_LSB)[0]
    else:
        # Take the point source alone, because the line source sits on a ring that a two-ring scanner lacks
        def make(next_frame):
            return bench.phantom(rng, next_frame.start, next_frame.stop, points=[(0.0, 0.0, 1)])[0]
    frame = await arm_held_frame(bench, rng, make, STEPPED_LEAD, int(case.after_cycles * LSB_PER_CYCLE))
    await finish_frame(bench, frame, done_limit + case.after_cycles + 4000)
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += [f"frame after the steps: {e}" for e in sub.errors]
    every_link_inside(check, "frame after the steps", prediction, env.links)
    check.eq("frame after the steps: LINK_STALLED", await env.read(regs.LINK_STALLED), 0)
    env.log.info("frame after the steps: %d singles merged, %d prompt pairs, %d mismatches in all",
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(check.errors))
    check.finish()


class ScheduledTimeBase(TimeBase):
    """Scanner time base that holds still and steps forward in cycles given ahead, and runs at the rated speed in
    every other cycle, so that the module clocks can be planned across the holds and steps."""

    def __init__(self, env):
        super().__init__()
        self.doubled = env.timebase.doubled
        self.env = env
        self.holds = []
        self.steps = {}

    def hold(self, first, last):
        """Hold the time base from cycle first through cycle last."""
        self.holds.append((first, last))

    def step(self, cycle, lsb):
        """Step the time base forward by lsb in cycle, on top of its run in that cycle."""
        self.steps[cycle] = self.steps.get(cycle, 0) + lsb

    def held(self, cycle):
        return any(first <= cycle <= last for first, last in self.holds)

    def tick(self, clocks=1):
        cycle = self.env.cycle
        if not self.held(cycle):
            self.doubled += TICKS_PER_CLOCK_X2 * clocks
        self.doubled += 2 * self.steps.pop(cycle, 0)
        if self.holds and self.holds[0][1] < cycle:
            self.holds = [(first, last) for first, last in self.holds if last >= cycle]
        return self.doubled >> 1

    def at(self, cycle):
        """Unbounded time base presented in a cycle from the current one on."""
        now = self.env.cycle
        held = sum(max(0, min(last, cycle) - max(first, now + 1) + 1) for first, last in self.holds)
        stepped = sum(lsb for when, lsb in self.steps.items() if now < when <= cycle)
        return (self.doubled + TICKS_PER_CLOCK_X2 * (cycle - now - held) + 2 * stepped) >> 1


HOLD_KINDS = ("both", "hist", "lmode")


class MemoryHold:
    """Hold the memories behind bx_top for as long as a test likes.

    Kind both holds every ready and response of both masters. Kind hist withholds the histogram read data and
    write responses, so the MSHRs fill and the cache stops taking increments, and kind lmode holds the list-mode
    write addresses and withholds its read data and write responses.
    """

    def __init__(self, env, kind):
        assert kind in HOLD_KINDS, f"unknown memory hold {kind}"
        self.env = env
        self.kind = kind
        self.busy = None
        self.since = None

    def start(self):
        env = self.env
        if self.kind == "both":
            env.stall_memory(True)
        else:
            slave = env.hist if self.kind == "hist" else env.lmode
            self.busy = slave.busy
            slave.busy = 100
            if self.kind == "lmode":
                env.dut.lmode_aw_hold.value = 1
        self.since = env.cycle
        env.log.info("memory hold %s from cycle %d", self.kind, env.cycle)

    def stop(self):
        env = self.env
        if self.since is None:
            return
        if self.kind == "both":
            env.stall_memory(False)
        else:
            slave = env.hist if self.kind == "hist" else env.lmode
            slave.busy = self.busy
            if self.kind == "lmode":
                env.dut.lmode_aw_hold.value = 0
        env.log.info("memory hold %s released at cycle %d after %d cycles", self.kind, env.cycle,
                     env.cycle - self.since)
        self.since = None


# Frame armed while the stream lags the time base by nearly 2^48 LSB
NEAR_WRAP_LINK = 1
NEAR_WRAP_QUIET = 300
NEAR_WRAP_SPAN = 1_000_000
NEAR_WRAP_BEFORE = 5000


async def arm_after_step(bench, place, lead, span, before_arm=None):
    """Arm the bench's next frame in the cycle after a forward step of the time base.

    The step is placed about 120 cycles ahead. place(base) gives the unbounded start from the time base that the
    step's cycle would see without the step, and the step makes that time base lead LSB before the start. The frame
    registers are written first, then before_arm(step cycle) runs, and CONTROL.ARM is issued so that its write
    handshake comes in the cycle after the step. Return the frame, with its start unbounded."""
    env = bench.env
    if not isinstance(env.timebase, ScheduledTimeBase):
        env.timebase = ScheduledTimeBase(env)
    watch = PortWatch(env)
    write_delay, _ = await issue_delays(env, watch)

    # Place the step and the frame
    step_cycle = env.cycle + 120
    base = env.timebase.at(step_cycle)
    start = place(base)
    step = start - lead - base
    assert 0 < step < 1 << 48, f"step of {step} LSB is not a forward step below 2^48"
    env.timebase.step(step_cycle, step)
    frame = stream.Frame(start, start + span, bench.frame_number)
    bench.frame_number += 1
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    for register, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                            (regs.FRAME_STOP_LO, frame.stop & 0xFFFFFFFF),
                            (regs.FRAME_STOP_HI, frame.stop >> 32 & 0xFFFF), (regs.FRAME_NUMBER, frame.number),
                            (regs.INT_STATUS, regs.IRQ_ALL)):
        await env.write(register, value)
    assert env.cycle < step_cycle - 20, f"frame registers written only by cycle {env.cycle}, step at {step_cycle}"
    if before_arm is not None:
        before_arm(step_cycle)

    # Arm right behind the step
    handshake, response = await timed_write(env, watch, step_cycle - write_delay + 1, regs.CONTROL, regs.CTRL_ARM)
    watch.stop()
    bench.marks = env.marks()
    error = await env.read(regs.ARM_ERROR)
    env.log.info("time base stepped by 2^48 - %d LSB at cycle %d, frame %d armed at cycle %d: start 0x%012x, "
                 "response %d, ARM_ERROR 0x%x", (1 << 48) - step, step_cycle, frame.number, handshake,
                 start & TIME_MASK, response, error)
    assert (response, error) == (regs.OKAY, 0), f"frame {frame.number}: arm refused"
    assert step_cycle < handshake <= step_cycle + 4, f"arm at cycle {handshake}, not right after the step"
    return frame


async def arm_behind_near_wrap(bench, elapsed, held_in_lane):
    """Quiet every link, send one single of link NEAR_WRAP_LINK calibrated HORIZON + NEAR_WRAP_BEFORE LSB behind
    the time base, step the time base forward by nearly 2^48 LSB and arm a frame in the next cycle, STEPPED_LEAD LSB
    ahead of it, whose start lies elapsed LSB before the single modulo 2^48. On the unbounded time line the single
    lies almost 2^48 LSB before the start. With held_in_lane the single stays in its reorder buffer until the time
    base passes it again, and otherwise a heartbeat sends it on to the merge, where the other lanes' floors hold it.

    The step leaves every newest received time less than WATCHDOG_LIMIT ahead of the time base by the modular
    distance, so no lane stalls and every lane floor stays where it was. Return the frame, with its start
    unbounded, and the single's calibrated time."""
    env = bench.env
    horizon = bench.cfg.horizon
    await links_between_packets(env)
    await env.wait_cycles(NEAR_WRAP_QUIET)

    # Send the single, and a heartbeat that releases it unless it is to stay in its lane
    local = bench.scanner.locals()[7]
    released = await bench.released()
    time = env.timebase.now - horizon - NEAR_WRAP_BEFORE
    marks = env.marks()
    packets = [lk.singles_packet(env.next_sequence(NEAR_WRAP_LINK), [own_single(bench, NEAR_WRAP_LINK, local, time)])]
    if not held_in_lane:
        packets.append(lk.heartbeat_packet(env.next_sequence(NEAR_WRAP_LINK), env.timebase.now))
    await send(env, NEAR_WRAP_LINK, *packets, settle=60)
    env.log.info("single of link %d at 0x%012x sent at cycle %d, %s", NEAR_WRAP_LINK, time & TIME_MASK, env.cycle,
                 "held in its lane" if held_in_lane else "released to the merge")

    # Step and arm, with the single reaching the gate after the arm in the model too
    frame = await arm_after_step(bench, lambda base: time + (1 << 48) - elapsed, STEPPED_LEAD, NEAR_WRAP_SPAN)
    bench.marks = marks
    bench.released_at_arm = released
    bench.long_times = True
    return frame, time


async def run_behind_near_wrap(env, seed, elapsed, held_in_lane, traffic_links):
    """Arm as arm_behind_near_wrap gives, send singles inside the frame on traffic_links from 30,000 LSB after its
    start, and compare the frame with the model on long times, where the single of link NEAR_WRAP_LINK is before
    the start."""
    rng = np.random.default_rng(seed)
    bench = sc.Bench(env)
    await bench.bring_up()
    cpl = bench.scanner.crystals_per_link
    done_limit = 20000 + 2 * stats.dump_beats(env.links, cpl)
    frame, time = await arm_behind_near_wrap(bench, elapsed, held_in_lane)

    # Plan the frame's traffic past every lane's newest time, with heartbeats on every link
    resume_heartbeats(env)
    events, _ = bench.phantom(rng, frame.start + 30_000, frame.stop - 50_000)
    events = [e for e in events if e.crystal // cpl in traffic_links]
    bench.last_events = events
    last = env.cycle + int((frame.stop - env.timebase.now) / LSB_PER_CYCLE) + 600
    bench.plan(events, rng, env.cycle + 2, last)
    env.log.info("frame %d: %d singles on links %s planned up to cycle %d", frame.number, len(events),
                 list(traffic_links), last)
    await finish_frame(bench, frame, done_limit + NEAR_WRAP_SPAN // 300 + 4000)

    check, prediction, stage, _ = await full_check(bench, frame)
    env.log.info("single at 0x%012x: MERGED %d (model %d), BEFORE_START %d (model %d), AFTER_STOP %d (model %d)",
                 time & TIME_MASK, stage[IDX["MERGED"]], prediction.stage[IDX["MERGED"]],
                 stage[IDX["BEFORE_START"]], prediction.stage[IDX["BEFORE_START"]], stage[IDX["AFTER_STOP"]],
                 prediction.stage[IDX["AFTER_STOP"]])
    check.finish()
