"""Link receive and time extension tests of bx_top at 4 links"""

import random

import numpy as np

import cocotb

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import pipeline, regs, stimulus
from model import link as lk
from model.checks import crossing_cycle
from model.timebase import TIME_MASK
from model.timebase import STAMP_MASK, distance, extend, precedes
from top_support import (ACCEPT, COUNTER_MASK, Clusters, DUMP_CYCLES, ENABLE_GAPS, IDX, LINKS, PacketEvents, PortWatch,
                         ResetWatch, STALL_SAMPLE, SteppedTimeBase, TIME_CHECK_SAMPLE, bench_up, corruptor, first_held,
                         full_check, held_time_base, issue_delays, point_and_line, quiet_link, reenable_rounds, settle,
                         timed_read, wait_for_cycle)
from top_support import check_moves, moves, own_single, quiet_links, resume_links, send
from top_support import ALL_LINKS, CRYSTALS, EnableWatch, give_plain_calibration, with_cycles
from top_support import CLOCK_LSB, arm_frame, finish_frame
from top_support import (HEARTBEAT_CYCLES, HELD_SPAN, STEPPED_LEAD, HistogramHold, arm_held_frame,
                         every_link_inside, held_bench_config, link_idle, resume_heartbeats)


def framing_garbage(link):
    """Replace every packet of one link with a packet of a wrong sync word."""

    def corrupt(target, words, kind):
        if target != link:
            return None
        return [(words[0][0] ^ (1 << 60), 0)] + list(words[1:])

    return corrupt


STALLED_SHOWN = 1
WATCHDOG_SHOWN = 2


def heartbeat_words(env, link):
    return lk.heartbeat_packet(env.next_sequence(link), env.timebase.now)


def build_packet(ptype, sequence, payload, count=None, reserved=0, trailer_high=0, crc_xor=0):
    """Return the (word, tlast) list of one packet with any header fields and a correct or spoiled CRC."""
    head = lk.header(ptype, sequence, len(payload) if count is None else count, reserved=reserved)
    crc = lk.crc32_words([head] + list(payload)) ^ crc_xor
    return [(head, 0)] + [(word, 0) for word in payload] + [((trailer_high & 0xFFFFFFFF) << 32 | crc, 1)]


def format_cases(env, link, cpl):
    """Return the format cases of one link as (name, builder, raises LINK_ERROR, counter moves).

    Each builder makes its packet from the sequence number and time base of the moment it is called. Bad packets
    carry the next sequence number without using it up, because they do not move the expected value.
    """
    base = link * cpl

    def filler():
        return lk.single_word(base + 9, 420, env.timebase.now - 5000)

    def now():
        return env.timebase.now

    def unused():
        return env.sequence[link]

    def used():
        return env.next_sequence(link)

    return [
        # Send an empty singles packet with reserved header bits and trailer bits 63:32 set
        ("empty singles packet", lambda: build_packet(lk.TYPE_SINGLES, used(), [], reserved=0xA5C3,
                                                      trailer_high=0xDEADBEEF), False, {"PACKETS": 1}),

        # Break the header type, the count limit and the one-word rule of epochs and heartbeats
        ("type 0", lambda: build_packet(0, unused(), [filler()]), True, {"FRAMING_ERRORS": 1}),
        ("type 4", lambda: build_packet(4, unused(), [filler()]), True, {"FRAMING_ERRORS": 1}),
        ("count 31", lambda: build_packet(lk.TYPE_SINGLES, unused(), [filler()] * 31), True, {"FRAMING_ERRORS": 1}),
        ("epoch of two words", lambda: build_packet(lk.TYPE_EPOCH, unused(), [now() >> 36] * 2), True,
         {"FRAMING_ERRORS": 1}),
        ("heartbeat of no word", lambda: build_packet(lk.TYPE_HEARTBEAT, unused(), []), True, {"FRAMING_ERRORS": 1}),

        # End a packet with tlast on its header, so the next word is taken as a header
        ("tlast on the header", lambda: [(lk.header(lk.TYPE_SINGLES, unused(), 2), 1)], True, {"FRAMING_ERRORS": 1}),

        # Spoil the CRC of a heartbeat, an epoch and five singles
        ("heartbeat with a bad CRC", lambda: lk.heartbeat_packet(unused(), now(), crc_xor=1), True,
         {"CRC_ERRORS": 1, "LOST_SINGLES": 1}),
        ("epoch with a bad CRC", lambda: lk.epoch_packet(unused(), now() >> 36, crc_xor=0x100), True,
         {"CRC_ERRORS": 1, "LOST_SINGLES": 1}),
        ("singles with a bad CRC", lambda: lk.singles_packet(unused(), [(base + 11 + n, 420, now() - 4000 + 30 * n)
                                                                        for n in range(5)], crc_xor=0x8000_0000),
         True, {"CRC_ERRORS": 1, "LOST_SINGLES": 5}),

        # Send a single of link 0 stamped far from the reference, then one of this link, which must still extend
        # from the old reference
        ("single of another link", lambda: lk.singles_packet(used(), [(5, 420, now() + (1 << 34)),
                                                                      (base + 12, 420, now() - 5000)]), True,
         {"PACKETS": 1, "SINGLES": 2, "RANGE_ERRORS": 1}),

        # Repeat the last sequence number, which counts as a gap of 2^16 - 1 packets
        ("repeated sequence number", lambda: lk.heartbeat_packet((env.sequence[link] - 1) & 0xFFFF, now()), True,
         {"PACKETS": 1, "SEQUENCE_GAPS": 1, "LOST_PACKETS": 0xFFFF}),

        # Send a heartbeat too far ahead of the time base
        ("heartbeat ahead", lambda: lk.heartbeat_packet(used(), now() + 400_000), True,
         {"PACKETS": 1, "TIME_ERRORS": 1}),

        # Fill a packet with the most singles it can hold
        ("full singles packet", lambda: lk.singles_packet(used(), [(base + (7 * n) % 64, 400 + n,
                                                                     now() - 6000 + 150 * n)
                                                                    for n in range(lk.MAX_PAYLOAD)]),
         False, {"PACKETS": 1, "SINGLES": lk.MAX_PAYLOAD}),
    ]


# Count cycles after the trailer handshake of payload word 0
# A register first shows an event in the cycle after the one it belongs to, and a read returns the value held in
# the cycle after its read address handshake.
PACKET_COUNTED = 2
TIME_ERROR_COUNTED = 6
CALIB_LATE_COUNTED = 8
SHOWN_AFTER_EVENT = 1
READ_SAMPLE = 1
PACKET_FIRST_SAMPLE = PACKET_COUNTED + SHOWN_AFTER_EVENT
TIME_ERROR_FIRST_SAMPLE = TIME_ERROR_COUNTED + SHOWN_AFTER_EVENT
CALIB_LATE_FIRST_SAMPLE = CALIB_LATE_COUNTED + SHOWN_AFTER_EVENT


async def sample_sweep(env, watch, events, read_delay, counter, make, offsets):
    """Send one packet per offset on a quiet link, and read a counter of that link so that the read samples that
    many cycles after the packet's trailer handshake. Return what the read saw the counter move by sampled offset,
    and the total move of each packet read back once it has settled."""
    address = regs.link_counter(events.link, counter)
    moved, totals = {}, []
    for offset in offsets:
        before = await env.read(address)
        cycle = await settle(env)
        words = make()
        planned = cycle + events.lead + len(words) - 1
        trailer = await events.queue(words, cycle + events.lead)
        accepted, value = await timed_read(env, watch, planned + offset - READ_SAMPLE - read_delay, address)
        await env.wait_cycles(30)
        after = await env.read(address)
        moved[accepted + READ_SAMPLE - trailer()] = (value - before) & COUNTER_MASK
        totals.append((after - before) & COUNTER_MASK)
    return moved, totals


def check_exact(check, what, moved, totals, amount, first, offsets):
    """Check a sweep against the first sampled cycle that must hold the count."""
    check.eq(f"{what}: sampled offsets", sorted(moved), list(offsets))
    check.eq(f"{what}: total moves", totals, [amount] * len(offsets))
    for seen, value in sorted(moved.items()):
        check.eq(f"{what}: read sampling {seen:+d} cycles from the trailer handshake", value,
                 amount if seen >= first else 0)


# A lane whose N is still past the limit enters the stall again this many cycles after an acceptance
STALL_AGAIN = 2
# LSB by which a lagging heartbeat stays inside the time check, so that a synthetic heartbeat holding it a cycle does
# not fail it
LAG_MARGIN = 400


async def stall_link(env, link):
    """Wait until a quiet link is stalled, then clear INT_STATUS."""
    for _ in range(60):
        if await env.read(regs.LINK_STALLED) >> link & 1:
            break
        await env.wait_cycles(20)
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)


async def watchdog_moves(env, link):
    return [await env.read(regs.link_counter(link, j)) for j in (lk.PACKETS, lk.TIME_ERRORS, lk.WATCHDOG)]


class FormatSequence:
    """Hand-made packets of one link, built from the sequence number and time base of the moment they are sent."""

    def __init__(self, env, bench, link):
        self.env = env
        self.bench = bench
        self.link = link
        self.base = link * bench.scanner.crystals_per_link

    def singles(self, crystals, behind):
        env = self.env
        now = env.timebase.now
        entries = [(self.base + local, 420, self.bench.raw_for(self.link, local, now - behind + 40 * n))
                   for n, local in enumerate(crystals)]
        return lk.singles_packet(env.next_sequence(self.link), entries)

    def late_tlast(self, count, extra):
        """A packet whose counted trailer has tlast clear, with tlast extra words later."""
        env = self.env
        payload = [lk.single_word(self.base + 3, 420, env.timebase.now - 3000)] * count
        words = build_packet(lk.TYPE_SINGLES, env.sequence[self.link], payload)
        words[-1] = (words[-1][0], 0)
        return words + [(0x1234_5678_9ABC_DEF0 + n, int(n == extra - 1)) for n in range(extra)]


async def sample_tready(env, link, samples):
    """Record (cycle, tready) of one link in every cycle."""
    while True:
        cycle = await settle(env)
        samples.append((cycle, int(env.dut.s_link_tready.value) >> link & 1))


def packets_of(words):
    """Split (word, tlast, timebase) entries into packets at each tlast."""
    out, current = [], []
    for entry in words:
        current.append(entry)
        if entry[1]:
            out.append(current)
            current = []
    return out, current


class QuietLink:
    """One quiet link driven word by word between frames, with a receive model that follows its enables."""

    def __init__(self, env, link, cpl):
        self.env = env
        self.link = link
        self.cpl = cpl
        self.enables = 0xF
        self.model = lk.LinkRx(link, cpl, 250000, env.reset_timebase)
        self.fed = 0

    def catch_up(self):
        for word, last, timebase in self.env.sent[self.link][self.fed:]:
            self.model.feed(word, last, timebase)
        self.fed = len(self.env.sent[self.link])

    async def send(self, words):
        env, lane = self.env, self.env.lanes[self.link]
        env.queue_packet(self.link, words, env.cycle)
        await env.wait_until(lambda: lane.ptr >= len(lane.words) and not lane.valid, 500,
                             f"words of link {self.link} sent", step=1)
        await env.wait_cycles(12)
        self.catch_up()

    async def enable(self, on):
        self.catch_up()
        bit = 1 << self.link
        self.enables = self.enables | bit if on else self.enables & ~bit
        await self.env.write(regs.LINK_ENABLE, self.enables)
        if on:
            self.model.enable(self.env.timebase.now)
        else:
            self.model.disable()
        await self.env.wait_cycles(12)

    def singles(self, sequence, count=3):
        now = self.env.timebase.now
        return lk.singles_packet(sequence, [(self.link * self.cpl + 20 + n, 420, now - 3000 + 50 * n)
                                            for n in range(count)])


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


# Epoch packets placed in planned traffic
EPOCH_SINGLES = 5


def packet_sequence(words):
    return (words[0][0] >> 24) & 0xFFFF


def renumber(env, link, plan, index, sequence):
    """Number the packets of a link plan from index on, starting at sequence, and make their CRCs again."""
    for position in range(index, len(plan.packets)):
        words = plan.packets[position]
        head = words[0][0]
        plan.packets[position] = lk.packet((head >> 40) & 0xFF, sequence, [word for word, _ in words[1:-1]])
        sequence = (sequence + 1) & 0xFFFF
    env.sequence[link] = sequence


def splice(env, link, plan, index, packets, cycle):
    """Insert packets into a link plan at index, queued from cycle, keeping the sequence numbers in order."""
    sequence = packet_sequence(plan.packets[index]) if index < len(plan.packets) else env.sequence[link]
    plan.packets[index:index] = packets
    plan.cycles[index:index] = [cycle] * len(packets)
    renumber(env, link, plan, index, sequence)


def move_packet(env, link, plan, index, cycle):
    """Take the packet at index out of a link plan and queue it from cycle, behind what is planned up to then."""
    words = plan.packets.pop(index)
    plan.cycles.pop(index)
    renumber(env, link, plan, index, packet_sequence(words))
    splice(env, link, plan, index_after(plan, cycle), [words], cycle)


def index_after(plan, cycle):
    return next((i for i, planned in enumerate(plan.cycles) if planned > cycle), len(plan.cycles))


def epoch_indices(plan):
    return [i for i, words in enumerate(plan.packets) if (words[0][0] >> 40) & 0xFF == lk.TYPE_EPOCH]


def crossing(env, first, time):
    """First cycle from first on whose time base has reached time."""
    cycle = first
    while env.timebase_of_cycle(cycle) < time:
        cycle += 1
    return cycle


def reference_around(bench, link, words):
    """Replay a link through the receive model; return R just before and just after one packet it sent, and the
    time base at which the packet's header was sent."""
    env = bench.env
    sent = env.sent[link]
    head = next(i for i, entry in enumerate(sent) if entry[0] == words[0][0])
    receiver = lk.LinkRx(link, bench.scanner.crystals_per_link, bench.settings.watchdog_limit, env.reset_timebase)
    for word, last, timebase in sent[:head]:
        receiver.feed(word, last, timebase & TIME_MASK)
    before = receiver.reference
    for word, last, timebase in sent[head:head + len(words)]:
        receiver.feed(word, last, timebase & TIME_MASK)
    return before, receiver.reference, sent[head][2]


async def edited_frame(bench, rng, make, edit, start, frame_cycles, tail_cycles=600):
    """Arm a frame at start, plan the events of make on every link, let edit change the plans and queue them, then
    wait for the frame to finish. make takes the frame, the first traffic cycle and the packet cut in cycles."""
    env = bench.env
    lead_cycles = int((start - env.timebase.now) / CLOCK_LSB)
    bench.released_at_arm = await bench.released()
    frame = await arm_frame(bench, start, start + int(frame_cycles * CLOCK_LSB))
    first = env.cycle + 2
    last = first + lead_cycles + frame_cycles + tail_cycles
    module = stimulus.ModuleModel(bench.scanner, rng)
    module.sequence = env.sequence
    events = make(frame, first, module.cut_cycles)
    bench.last_events = events
    plans = module.plan(events, env.timebase_of_cycle, first, last)
    edit(plans, first, module.cut_cycles)
    env.queue_plan(plans)
    env.log.info("traffic planned for cycles %d to %d (%d events)", first, last, len(events))
    await finish_frame(bench, frame, 40000 + lead_cycles + frame_cycles + tail_cycles)
    return frame


def hand_singles(bench, clusters, link, partner, stamps):
    """Payload entries of link at the given raw stamps, each paired with a single of partner inside the window."""
    cpl = bench.scanner.crystals_per_link
    entries = []
    for i, stamp in enumerate(stamps):
        local = 16 + i
        calibrated = stamp + bench.calib[link][local].time_offset
        clusters.times.append(calibrated)
        clusters.add(partner, 16 + i, calibrated + 150 - 70 * i, 430)
        entries.append((link * cpl + local, 420, stamp & STAMP_MASK))
    return entries


async def check_hand_singles(check, bench, prediction, link, entries, times):
    """Check through the model that the hand singles kept their times and paired, and that LINK_ERROR follows
    the model."""
    env = bench.env
    crystals = [crystal for crystal, _, _ in entries]
    kept = {(s.crystal, s.raw_time & TIME_MASK) for s in prediction.lanes[link]}
    missing = [(c, hex(t & TIME_MASK)) for c, t in zip(crystals, times) if (c, t & TIME_MASK) not in kept]
    check.eq("hand singles missing from the model lane at their true times", missing, [])
    check.eq(f"model TIME_ERRORS of link {link}", prediction.link_counters[link][lk.TIME_ERRORS], 0)
    paired = [b for b in prediction.binned if b.crystal_a in crystals or b.crystal_b in crystals]
    check.true(f"model bins only {len(paired)} pairs of the hand singles", len(paired) >= len(entries))
    check.eq("model link error events", prediction.link_error_events, 0)
    status = await env.read(regs.INT_STATUS)
    check.eq(f"LINK_ERROR (INT_STATUS 0x{status:x})", bool(status & regs.IRQ_LINK_ERROR),
             prediction.link_error_events > 0)
    env.log.info("%d model pairs hold the hand singles of link %d", len(paired), link)


@cocotb.test()
async def test_epoch_in_second_half(dut):
    """Time extension: in an open frame, with the time base in the second half of its epoch, link 1 sends the epoch
    packet of that epoch and right behind it five singles 3,000 to 1,000 LSB behind the time base, then goes on with
    its traffic. R is kept, so every single keeps its time (E << 36) | stamp and pairs with link 3, and counters, dump,
    list mode and histograms equal the model with no time error and no LINK_ERROR."""
    env = Env(dut, seed=611, timebase=(0x5B3 << 36) + (1 << 35) + 1_500_000)
    link, partner = 1, 3
    lead_cycles, frame_cycles = 900, 3000

    async def body():
        bench, _, rng = await bench_up(env, 611)
        clusters = Clusters(bench)
        hand = {}

        def make(frame, first, cut):
            # Stamp the five singles from the time base of the cut in the middle of the frame
            cycle = first + cut * ((lead_cycles + frame_cycles // 2) // cut)
            now = env.timebase_of_cycle(cycle)
            stamps = [now - 3000 + 500 * i for i in range(EPOCH_SINGLES)]
            hand.update(cycle=cycle, now=now, epoch=(now >> 36) & lk.EPOCH_MASK, stamps=stamps,
                        entries=hand_singles(bench, clusters, link, partner, stamps))
            events, _ = bench.phantom(rng, max(env.timebase_of_cycle(first + 50), frame.start - 200_000),
                                      frame.stop + 200_000)
            return clusters.clear_of(events, 2000) + clusters.events

        def edit(plans, first, cut):
            plan = plans[link]
            index = index_after(plan, hand["cycle"])
            splice(env, link, plan, index, [lk.epoch_packet(0, hand["epoch"]), lk.singles_packet(0, hand["entries"])],
                   hand["cycle"])
            hand["packet"] = plan.packets[index]
            env.log.info("link %d: epoch 0x%x and %d singles planned at cycle %d, time base 0x%012x", link,
                         hand["epoch"], EPOCH_SINGLES, hand["cycle"], hand["now"] & TIME_MASK)

        start = env.timebase_of_cycle(env.cycle + lead_cycles)
        frame = await edited_frame(bench, rng, make, edit, start, frame_cycles)
        check, prediction, _, _ = await full_check(bench, frame)

        # Check that the stimulus meets the case
        before, after, sent_at = reference_around(bench, link, hand["packet"])
        check.true("epoch packet sent outside the frame", frame.contains(sent_at & TIME_MASK))
        check.true(f"time base 0x{sent_at:x} at the epoch packet not in the second half of epoch 0x{hand['epoch']:x}",
                   (sent_at >> 36) & lk.EPOCH_MASK == hand["epoch"] and sent_at & STAMP_MASK >= 1 << 35)
        check.true(f"model R 0x{before:x} before the epoch packet outside epoch 0x{hand['epoch']:x}",
                   before >> 36 == hand["epoch"])
        check.eq("model R after the epoch packet of its own epoch", after, before)

        await check_hand_singles(check, bench, prediction, link, hand["entries"], hand["stamps"])
        check.finish()

    await watchdog(body(), 40000, "test_epoch_in_second_half")


async def bench_before(env, seed, boundary):
    """Bring the block up and wait for the time base to come within 900,000 LSB of a boundary. Return the bench, the
    random generator, a frame start 600,000 LSB before the boundary and the clusters of directed singles."""
    bench, _, rng = await bench_up(env, seed)
    start = boundary - 600_000
    await env.wait_until(lambda: env.timebase.now >= start - 300_000, 40000, "time base short of the frame")
    return bench, rng, start, Clusters(bench)


@cocotb.test()
async def test_epoch_beside_boundary(dut):
    """An epoch rollover inside an open window: links 0 and 1 send the epoch packet of the next epoch 8 and 4 cycles
    before the time base crosses the 2^36 boundary, links 2 and 3 at their first packet after it, and link 3 sends it
    once more when R is already past the boundary. Pairs of links 0 and 2, and 1 and 3, straddle the boundary. R moves
    to the boundary at every first epoch packet and is kept at the repeat, and the frame equals the model."""
    boundary = 0x7E1 << 36
    env = Env(dut, seed=612, timebase=boundary - 9_000_000)
    early = {0: 8, 1: 4}
    frame_cycles = 4000

    async def body():
        bench, rng, start, clusters = await bench_before(env, 612, boundary)
        marked = {}

        def make(frame, first, cut):
            # Straddle the boundary with pairs of links 0 and 2 and of links 1 and 3
            for i, (offset, other) in enumerate([(-200, 150), (-1, 0), (-450, 30), (-300, 199), (-20, 480),
                                                 (-100, 100)]):
                low, high = (0, 2) if i < 3 else (1, 3)
                clusters.add(low, 16 + i, boundary + offset, 420)
                clusters.add(high, 32 + i, boundary + other, 430)
            events, _ = bench.phantom(rng, env.timebase_of_cycle(first + 50), frame.stop + 100_000, 6e6, 2e6)
            return clusters.clear_of(events, 2000) + clusters.events

        def edit(plans, first, cut):
            cross = crossing(env, first, boundary)
            for link, plan in plans.items():
                index = epoch_indices(plan)[0]
                if link in early:
                    move_packet(env, link, plan, index, cross - early[link])
            plan = plans[3]
            repeat = plan.cycles[epoch_indices(plan)[0]] + 3 * cut
            splice(env, 3, plan, index_after(plan, repeat), [lk.epoch_packet(0, boundary >> 36)], repeat)
            for link, plan in plans.items():
                marked[link] = [plan.packets[i] for i in epoch_indices(plan)]
            env.log.info("time base crosses 0x%012x in cycle %d", boundary, cross)

        frame = await edited_frame(bench, rng, make, edit, start, frame_cycles)
        check, prediction, _, _ = await full_check(bench, frame)

        # Check the epoch packets against the receive model
        for link, packets in marked.items():
            before, after, sent_at = reference_around(bench, link, packets[0])
            env.log.info("link %d: epoch packet sent %+d LSB from the boundary, model R 0x%012x to 0x%012x", link,
                         sent_at - boundary, before, after)
            side = "before" if link in early else "after"
            check.eq(f"link {link}: epoch packet sent {side} the boundary", sent_at < boundary, link in early)
            check.true(f"link {link}: model R 0x{before:x} before the epoch packet not in the epoch before",
                       before >> 36 == (boundary >> 36) - 1)
            check.eq(f"link {link}: model R after the epoch packet", after, boundary)
        before, after, _ = reference_around(bench, 3, marked[3][1])
        check.true(f"link 3: model R 0x{before:x} before the repeated epoch packet not past the boundary",
                   before >> 36 == boundary >> 36)
        check.eq("link 3: model R after the repeated epoch packet", after, before)

        across = [b for b in prediction.binned if b.event_time < boundary <= b.event_time + abs(b.tof)]
        cpl = bench.scanner.crystals_per_link
        for low, high in ((0, 2), (1, 3)):
            both = [b for b in across if {b.crystal_a // cpl, b.crystal_b // cpl} == {low, high}]
            check.true(f"no model pair of links {low} and {high} straddles the boundary", both)
        env.log.info("%d model pairs straddle the boundary", len(across))
        check.finish()

    await watchdog(body(), 75000, "test_epoch_beside_boundary")


@cocotb.test()
async def test_epoch_before_reference(dut):
    """Time extension: just after the time base crosses a 2^36 boundary, link 1 sends the epoch packet of the new
    epoch and then one naming the epoch before it, so R moves to the boundary and then to one LSB below it. Five
    singles straddling the boundary follow, each keeps its time and pairs with link 3, and the frame equals the model
    with no time error and no LINK_ERROR."""
    boundary = 0x2C7 << 36
    env = Env(dut, seed=613, timebase=boundary - 9_000_000)
    link, partner = 1, 3
    stamps = [boundary - 2000 + 800 * i for i in range(EPOCH_SINGLES)]
    frame_cycles = 4000

    async def body():
        bench, rng, start, clusters = await bench_before(env, 613, boundary)
        hand = {}

        def make(frame, first, cut):
            hand["entries"] = hand_singles(bench, clusters, link, partner, stamps)
            events, _ = bench.phantom(rng, env.timebase_of_cycle(first + 50), frame.stop + 100_000, 6e6, 2e6)
            return clusters.clear_of(events, 2000) + clusters.events

        def edit(plans, first, cut):
            # Follow the epoch packet of the new epoch with the one before it and the singles
            plan = plans[link]
            index = epoch_indices(plan)[0]
            splice(env, link, plan, index + 1, [lk.epoch_packet(0, (boundary >> 36) - 1),
                                                lk.singles_packet(0, hand["entries"])], plan.cycles[index])
            hand["next"], hand["previous"] = plan.packets[index], plan.packets[index + 1]
            env.log.info("link %d: epoch packets planned at cycle %d", link, plan.cycles[index])

        frame = await edited_frame(bench, rng, make, edit, start, frame_cycles)
        check, prediction, _, _ = await full_check(bench, frame)

        # Check that the stimulus meets the case
        _, moved, sent_at = reference_around(bench, link, hand["next"])
        _, after, _ = reference_around(bench, link, hand["previous"])
        env.log.info("epoch packets sent %+d LSB from the boundary, model R 0x%012x then 0x%012x", sent_at - boundary,
                     moved, after)
        check.true(f"epoch packets sent at 0x{sent_at:x}, before the boundary", sent_at >= boundary)
        check.eq("model R after the epoch packet of the new epoch", moved, boundary)
        check.eq("model R after the epoch packet of the epoch before", after, boundary - 1)

        await check_hand_singles(check, bench, prediction, link, hand["entries"], stamps)
        check.finish()

    await watchdog(body(), 75000, "test_epoch_before_reference")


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
async def test_dead_link_rated_load(dut):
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

    await watchdog(body(), 50000, "test_dead_link_rated_load")


@cocotb.test()
async def test_link_stalled_register(dut):
    """A silent link sets its LINK_STALLED bit and counts one WATCHDOG entry, and a heartbeat clears the bit."""
    env = Env(dut, seed=41)

    async def body():
        bench, check, _ = await bench_up(env, 41, sc.Config(watchdog_limit=60000), swap_frame=False)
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


@cocotb.test()
async def test_link_disable_and_enable(dut):
    """A disabled link keeps tready high, counts nothing and never holds the merge; re-enabled, it is exact."""
    env = Env(dut, seed=42)

    async def body():
        bench, check, rng = await bench_up(env, 42)

        # Disable link 3 between packets, so the model knows its last word before the disable
        await quiet_link(env, 3)
        bench.enables = [[] for _ in range(4)]
        bench.enables[3].append(pipeline.LinkEnable(len(env.sent[3]), False, env.timebase.now))
        await env.write(regs.LINK_ENABLE, 0x7)
        bench.settings.link_enable = 0x7
        env.auto_heartbeat[3] = True
        env.wake_lanes()

        # Send it singles and bad packets through a whole frame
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
        first_word = len(env.sent[3])
        bench.enables[3].append(pipeline.LinkEnable(first_word, True, env.timebase.now))
        await env.write(regs.LINK_ENABLE, 0xF)
        bench.settings.link_enable = 0xF
        env.auto_heartbeat[3] = True
        env.wake_lanes()
        env.log.info("link 3 enabled at cycle %d after %d words", env.cycle, first_word)
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)

        # Predict link 3 from reset with its disable and enable
        sub, prediction, stage, links = await full_check(bench, frame, exact_links=[0, 1, 2])
        check.errors += sub.errors
        for name in sc.LINK_CHECKED:
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"re-enabled link 3 counter {name}", links[3][j], prediction.link_counters[3][j])
        merged = sum(1 for s in prediction.inside if s.link == 3)
        check.true(f"too few singles of link 3 inside the frame ({merged})", merged >= 20)
        env.log.info("frame %d: %d singles of link 3 merged after the enable", frame.number, merged)
        check.finish()

    await watchdog(body(), 40000, "test_link_disable_and_enable")


@cocotb.test()
async def test_time_wrap_frame(dut):
    """A frame across the wrap of the 48-bit time base, with pairs whose windows straddle it."""
    env = Env(dut, seed=51, timebase=sc.TIME_MASK + 1 - 5_000_000)

    async def body():
        bench, _, rng = await bench_up(env, 51)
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


@cocotb.test()
async def test_tready_low_on_full_buffer(dut):
    """A burst on link 0 while link 1 holds the merge back fills the lane, the reorder buffer and the receive
    buffer; tready falls, TREADY_LOW counts exactly the low cycles seen at the port, and no single is lost."""
    env = Env(dut, seed=53)
    burst_size = 200
    silence_cycles = 800

    async def body():
        bench, _, rng = await bench_up(env, 53, sc.Config(watchdog_limit=500000))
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
async def test_watchdog_meets_accept(dut):
    """A heartbeat on a silent link accepted from six cycles before to two cycles after the cycle in which the lane
    would enter the stalled state. Accepted by that cycle, it keeps the lane out of the stall, and accepted later it
    finds the lane stalled, counted in WATCHDOG and raising LINK_WATCHDOG."""
    env = Env(dut, seed=70)
    limit = 60000

    async def body():
        bench, check, _ = await bench_up(env, 70, sc.Config(watchdog_limit=limit), swap_frame=False)
        env.ring_task.cancel()
        watch = PortWatch(env)
        link = 0
        await env.write(regs.INT_ENABLE, 0)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        _, read_delay = await issue_delays(env, watch)
        await quiet_link(env, link)
        events = PacketEvents(env, watch, link)

        async def silence():
            cycle = await settle(env)
            newest = env.timebase.now
            await events.queue(lk.heartbeat_packet(env.next_sequence(link), newest), cycle + 2)
            entry = crossing_cycle(env, newest, limit) + STALL_SAMPLE
            return entry, lambda: entry

        async def end_stall():
            await events.queue(heartbeat_words(env, link), env.cycle + 1)
            await env.wait_cycles(30)
            await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Check the cycles in which the registers first show a stall
        await end_stall()
        for name, address, shown in (("LINK_STALLED", regs.LINK_STALLED, STALLED_SHOWN),
                                     ("WATCHDOG", regs.link_counter(link, lk.WATCHDOG), WATCHDOG_SHOWN),
                                     ("INT_STATUS", regs.INT_STATUS, WATCHDOG_SHOWN)):
            first = await first_held(env, watch, silence, address, read_delay, end_stall, guess=shown)
            env.log.info("%s first shows the stall %d cycles after its entry", name, first)
            check.eq(f"cycles from the stall entry to the first cycle {name} shows it", first, shown)

        # Sweep the heartbeat's acceptance across the stall entry that the heartbeat before it sets up
        outcomes = {}
        for target in range(-6, 3):
            await env.write(regs.INT_STATUS, regs.IRQ_ALL)
            before = await env.read(regs.link_counter(link, lk.WATCHDOG))
            check.eq(f"LINK_STALLED before the heartbeat at {target:+d}", await env.read(regs.LINK_STALLED), 0)
            entry, _ = await silence()
            planned = entry + target - ACCEPT
            trailer = await events.queue(lk.heartbeat_packet(env.next_sequence(link), env.timebase_of_cycle(
                planned - 2)), planned - 2)
            await wait_for_cycle(env, entry + 40)

            # Keep the link sending while the counters are read
            env.auto_heartbeat[link] = True
            env.wake_lanes()
            check.eq(f"trailer of the heartbeat at {target:+d}", trailer(), planned)
            accepted = trailer() + ACCEPT
            stalled = accepted > entry
            entered = (await env.read(regs.link_counter(link, lk.WATCHDOG)) - before) & COUNTER_MASK
            status = await env.read(regs.INT_STATUS)
            outcomes[accepted - entry] = entered
            env.log.info("heartbeat accepted %+d cycles from the stall entry: WATCHDOG +%d, INT_STATUS 0x%x",
                         accepted - entry, entered, status)
            check.eq(f"WATCHDOG entries for a heartbeat accepted {accepted - entry:+d} cycles from the stall entry",
                     entered, int(stalled))
            check.eq(f"LINK_WATCHDOG for a heartbeat accepted {accepted - entry:+d} cycles from the stall entry",
                     bool(status & regs.IRQ_LINK_WATCHDOG), stalled)
            check.eq(f"LINK_STALLED after a heartbeat at {target:+d}", await env.read(regs.LINK_STALLED), 0)
            await quiet_link(env, link)
        check.true(f"heartbeats accepted at {sorted(outcomes)}, not at 0 and +1 from the stall entry",
                   {0, 1} <= set(outcomes))
        watch.stop()
        check.finish()

    await watchdog(body(), 20000, "test_watchdog_meets_accept")


@cocotb.test()
async def test_link_format_cases(dut):
    """Every framing rule, CRC errors on each packet type, empty and full singles packets, ignored header and
    trailer bits, a single of another link, sequence numbers across their wrap and one repeated, and a heartbeat
    too far from the time base, each checked for LINK_ERROR. Then an epoch that leaves two singles exactly half
    the stamp range from the reference, one LSB apart: the one at 2^35 extends downwards and is used, the other
    extends upwards and fails the time check."""
    # Put the time base half way into epoch 0x345 during the frame
    epoch = 0x345
    tie = (epoch << 36) + (1 << 35)
    env = Env(dut, seed=71, timebase=tie - 9_000_000)
    link = 3

    # Start every link's sequence numbers just short of their wrap at 2^16
    env.sequence[:] = [0xFFC0 + 7 * l for l in range(env.links)]

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(71)
        cpl = bench.scanner.crystals_per_link
        start_time = tie - 1_000_000
        await env.wait_until(lambda: env.timebase.now >= start_time - 700_000, 40000, "time base short of the frame")
        tie_local, missed_local, partner_local = 21, 22, 37
        tie_calibrated = tie + bench.calib[link][tie_local].time_offset

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100_000, 6e6, 2e6)
            events = [e for e in events if abs(e.time - tie_calibrated) > 3000]
            partner = tie_calibrated + 100
            events.append(stimulus.Event(bench.raw_for(1, partner_local, partner), cpl + partner_local, 430))
            return events

        before = await env.link_counters(link)
        seen = {}

        async def inject():
            # Send the format cases one at a time early in the frame, each after the link's last packet
            await env.wait_until(lambda: env.timebase.now >= start_time + 100_000, 6000, "format cases", step=4)
            lane = env.lanes[link]
            moves = seen["moves"] = {}
            for name, builder, error, delta in format_cases(env, link, cpl):
                await env.write(regs.INT_STATUS, regs.IRQ_LINK_ERROR)
                await env.wait_until(lambda: lane.ptr >= len(lane.words) and not lane.valid, 200, "link idle", step=1)
                env.queue_packet(link, builder(), env.cycle)
                await env.wait_cycles(80)
                raised = bool(await env.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR)
                check.eq(f"LINK_ERROR after the {name}", raised, error)
                for counter, amount in delta.items():
                    moves[counter] = moves.get(counter, 0) + amount
            env.log.info("format cases sent on link %d up to cycle %d", link, env.cycle)

            # Send the next epoch, then singles at stamps 2^35 - 1 and 2^35 from its reference
            await env.wait_until(lambda: env.timebase.now >= tie + 3000, 6000, "tie time", step=1)
            env.queue_packet(link, lk.epoch_packet(env.next_sequence(link), epoch + 1), env.cycle)
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [
                (link * cpl + missed_local, 420, tie - 1), (link * cpl + tie_local, 420, tie)]), env.cycle)
            env.log.info("epoch 0x%x and the two half-range singles queued at cycle %d", epoch + 1, env.cycle)

        task = cocotb.start_soon(inject())
        frame = await bench.run_frame(make, rng, lead_cycles=0, frame_cycles=4500, start_time=start_time,
                                      traffic_links=[0, 1, 2])
        await task
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors

        # Compare the counter moves of the crafted link with the rules applied by hand
        moves = dict(seen["moves"])
        moves["SINGLES"] += 2
        moves["TIME_ERRORS"] += 1
        for name in ("FRAMING_ERRORS", "CRC_ERRORS", "LOST_SINGLES", "SEQUENCE_GAPS", "LOST_PACKETS", "RANGE_ERRORS"):
            moves.setdefault(name, 0)
        for name, expected in moves.items():
            if name == "PACKETS":
                continue
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {link} {name} moves", (links[link][j] - before[j]) & 0xFFFFFFFF, expected)
        tie_crystal = link * cpl + tie_local
        used = [b for b in prediction.binned if tie_crystal in (b.crystal_a, b.crystal_b)]
        check.true("model pairs no single of the tie crystal", len(used) >= 1)
        check.true("model kept the single at 2^35 - 1",
                   all(s.crystal != link * cpl + missed_local for s in prediction.inside))
        env.log.info("link %d moves %s, %d model pairs hold the single at 2^35", link,
                     {n: (links[link][lk.LINK_COUNTER_NAMES.index(n)] - before[lk.LINK_COUNTER_NAMES.index(n)])
                      & 0xFFFFFFFF for n in moves}, len(used))
        check.finish()

    await watchdog(body(), 75000, "test_link_format_cases")


@cocotb.test()
async def test_packet_count_cycle(dut):
    """Good heartbeat and singles packets on a quiet link, with PACKETS and SINGLES read so that each read samples
    from zero to four cycles after the packet's trailer handshake. A good packet counts in the second cycle after its
    trailer handshake, the register first shows it in the cycle after that, and a read returns the value held in the
    cycle after its read address handshake, so the first read to see the count samples three cycles after the
    trailer handshake. A single that fails the time check, and one before a completed swap time, count in
    TIME_ERRORS and CALIB_LATE six and eight cycles after the trailer handshake, and the sweeps check the first read
    to hold each."""
    env = Env(dut, seed=83)

    async def body():
        limit = 500000
        bench, check, _ = await bench_up(env, 83, sc.Config(watchdog_limit=limit))
        watch = PortWatch(env)
        link = 1
        base = link * bench.scanner.crystals_per_link
        _, read_delay = await issue_delays(env, watch)
        await quiet_link(env, link)
        events = PacketEvents(env, watch, link)
        exact = range(0, 5)

        def heartbeat():
            return lk.heartbeat_packet(env.next_sequence(link), env.timebase.now)

        def singles():
            now = env.timebase.now
            return lk.singles_packet(env.next_sequence(link), [(base + 5, 420, now - 3000), (base + 6, 430, now - 2960)])

        # Sweep PACKETS and SINGLES reads across the count of good packets
        for what, counter, make, amount in (("PACKETS of a heartbeat", lk.PACKETS, heartbeat, 1),
                                            ("PACKETS of a singles packet", lk.PACKETS, singles, 1),
                                            ("SINGLES of a singles packet", lk.SINGLES, singles, 2)):
            moved, totals = await sample_sweep(env, watch, events, read_delay, counter, make, exact)
            env.log.info("%s: reads by sampled offset %s", what, sorted(moved.items()))
            check_exact(check, what, moved, totals, amount, PACKET_FIRST_SAMPLE, exact)

        # Sweep TIME_ERRORS reads across a single stamped far ahead of the time base
        def far():
            return lk.singles_packet(env.next_sequence(link), [(base + 5, 420, env.timebase.now + 4 * limit)])

        wide = range(0, 13)
        moved, totals = await sample_sweep(env, watch, events, read_delay, lk.TIME_ERRORS, far, wide)
        check_exact(check, "TIME_ERRORS", moved, totals, 1, TIME_ERROR_FIRST_SAMPLE, wide)

        # Arm a swap just ahead of the time base and let every lane complete it
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        await bench.load_shadow(bench.calib)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 20000
        await bench.arm(start, start + 30000, 0x41, swap=True)
        for _ in range(40):
            if not await env.read(regs.STATUS) & regs.ST_SWAP_PENDING:
                break
            await env.wait_cycles(20)
        check.eq("SWAP_PENDING 800 cycles after the swap arm", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        await quiet_link(env, link)

        # Sweep CALIB_LATE reads across a single before S, while the late check is on and the time check passes
        def before_swap():
            return lk.singles_packet(env.next_sequence(link), [(base + 5, 420, start - 64)])

        late = range(2, 13)
        moved, totals = await sample_sweep(env, watch, events, read_delay, lk.CALIB_LATE, before_swap, late)
        elapsed = env.timebase.now - start
        env.log.info("CALIB_LATE sweep ended %d LSB after S", elapsed)
        check.true(f"CALIB_LATE sweep ran until {elapsed} LSB after S, past the time check of its singles",
                   elapsed < limit)
        check_exact(check, "CALIB_LATE", moved, totals, 1, CALIB_LATE_FIRST_SAMPLE, late)

        # Let the frame close
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000)
        watch.stop()
        check.finish()

    await watchdog(body(), 60000, "test_packet_count_cycle")


@cocotb.test()
async def test_watchdog_exit_and_reset_load(dut):
    """A stalled link gets a heartbeat that passes the time check but leaves N just over the watchdog limit: the
    acceptance ends the stall, and the lane enters it again two cycles later, counting WATCHDOG and raising
    LINK_WATCHDOG once more. A heartbeat at the time base ends the next stall for good, until N falls behind again.
    Then the block is reset with the link silent, and the lane stalls exactly when the time base of the last cycle
    of reset falls more than WATCHDOG_LIMIT behind, so N was loaded with it."""
    env = Env(dut, seed=84)
    limit = 60000

    async def body():
        bench, check, _ = await bench_up(env, 84, sc.Config(watchdog_limit=limit), swap_frame=False)
        env.ring_task.cancel()
        watch = PortWatch(env)
        link = 0
        await env.write(regs.INT_ENABLE, regs.IRQ_LINK_WATCHDOG)
        await quiet_link(env, link)
        events = PacketEvents(env, watch, link)

        async def heartbeat(lag):
            """Queue a heartbeat lag LSB behind the time base of its time check; return the planned trailer cycle,
            a function giving the actual one and the heartbeat's time."""
            cycle = await settle(env)
            first = cycle + events.lead
            planned = first + 2
            time = env.timebase_of_cycle(planned + TIME_CHECK_SAMPLE) - lag
            trailer = await events.queue(lk.heartbeat_packet(env.next_sequence(link), time), first)
            return planned, trailer, time

        # Stall the link, then send a heartbeat that leaves N just past the limit
        await stall_link(env, link)
        before = await watchdog_moves(env, link)
        rises = len(watch.irq_rises)
        planned, trailer, _ = await heartbeat(limit - LAG_MARGIN)
        await env.wait_cycles(80)
        after = await watchdog_moves(env, link)
        check.eq("trailer of the lagging heartbeat", trailer(), planned)
        check.eq("PACKETS, TIME_ERRORS and WATCHDOG moves after the lagging heartbeat",
                 [(a - b) & COUNTER_MASK for a, b in zip(after, before)], [1, 0, 1])
        check.eq("LINK_STALLED after the lagging heartbeat", await env.read(regs.LINK_STALLED) >> link & 1, 1)

        # Allow for a synthetic heartbeat holding the word for a cycle before its acceptance
        entries = [trailer() + ACCEPT + hold + STALL_AGAIN for hold in (0, 1)]
        seen = watch.irq_rises[rises:rises + 1]
        check.true(f"irq rises {seen} after the lagging heartbeat, not at a stall entry of {entries} plus "
                   f"{WATCHDOG_SHOWN}", len(seen) == 1 and seen[0] - WATCHDOG_SHOWN in entries)
        env.log.info("lagging heartbeat: trailer at cycle %d, irq at %s", trailer(), seen)

        # End the stall with a heartbeat at the time base, which keeps the lane out until N falls behind again
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        before = await watchdog_moves(env, link)
        rises = len(watch.irq_rises)
        planned, trailer, newest = await heartbeat(0)
        await env.wait_cycles(60)
        check.eq("trailer of the heartbeat at the time base", trailer(), planned)
        check.eq("LINK_STALLED after the heartbeat at the time base", await env.read(regs.LINK_STALLED) >> link & 1, 0)
        check.eq("WATCHDOG soon after the heartbeat at the time base",
                 (await env.read(regs.link_counter(link, lk.WATCHDOG)) - before[2]) & COUNTER_MASK, 0)
        entry = crossing_cycle(env, newest, limit) + STALL_SAMPLE
        await wait_for_cycle(env, entry + 40)
        check.eq("irq rises after the heartbeat at the time base", watch.irq_rises[rises:],
                 [entry + WATCHDOG_SHOWN])
        check.eq("WATCHDOG once N fell behind again",
                 (await env.read(regs.link_counter(link, lk.WATCHDOG)) - before[2]) & COUNTER_MASK, 1)
        env.log.info("heartbeat at the time base: stall again at cycle %d", entry)

        # Reset with the link silent and the others sending heartbeats
        resets = ResetWatch(env)
        bench.ring.running = False
        start = env.cycle
        await env.reset()
        await env.write(regs.INT_ENABLE, regs.IRQ_LINK_WATCHDOG)
        last = resets.last_reset_cycle(start)
        newest = resets.cycles[last][1]
        rises = len(watch.irq_rises)
        await env.wait_until(lambda: env.cycle > last + 2 + (250000 + 4000) // 325, 2000, "stall after reset", step=8)
        entry = resets.stall_entry(newest, 250000, last + 3)
        await env.wait_cycles(20)
        resets.stop()
        check.eq("WATCHDOG_LIMIT after reset", await env.read(regs.WATCHDOG_LIMIT), 250000)
        check.eq("irq rises after reset", watch.irq_rises[rises:], [entry + WATCHDOG_SHOWN])
        check.eq("LINK_STALLED after reset", await env.read(regs.LINK_STALLED), 1 << link)
        check.eq("WATCHDOG after reset", await env.read(regs.link_counter(link, lk.WATCHDOG)), 1)
        check.eq("time base of the last cycle of reset kept by the bench", env.reset_timebase & TIME_MASK, newest)
        env.log.info("last cycle of reset %d at time base 0x%x, stall entry at cycle %d", last, newest, entry)
        watch.stop()
        check.finish()

    await watchdog(body(), 20000, "test_watchdog_exit_and_reset_load")


@cocotb.test()
async def test_late_tlast_and_heartbeat_extension(dut):
    """On link 2 inside a frame: packets whose tlast comes one and two words after the counted trailer, an epoch far
    ahead of the time base, singles that extend from it and fail the time check, then a heartbeat near the time base
    that is used without extension and brings the singles after it back. The link counters, LINK_ERROR and the
    frame equal the model."""
    env = Env(dut, seed=303)
    hand_link = 2

    async def body():
        bench, check, rng = await bench_up(env, 303)
        sender = FormatSequence(env, bench, hand_link)
        others = [link for link in range(4) if link != hand_link]
        before = await env.link_counters(hand_link)
        await env.write(regs.INT_STATUS, regs.IRQ_LINK_ERROR)
        steps = []

        async def send(what, packets):
            await env.wait_until(lambda: env.lanes[hand_link].ptr >= len(env.lanes[hand_link].words), 2000,
                                 f"link {hand_link} idle before {what}", step=2)
            for words in packets:
                env.queue_packet(hand_link, words, env.cycle)
            steps.append((what, env.cycle))
            env.log.info("link %d: %s queued at cycle %d", hand_link, what, env.cycle)
            await env.wait_cycles(150)

        async def hand_traffic():
            await env.wait_cycles(1400)
            await send("good singles", [sender.singles((4, 5, 6), 3000)])
            await send("tlast one word after the trailer", [sender.late_tlast(1, 1)])
            await send("tlast two words after the trailer", [sender.late_tlast(0, 2)])
            await send("good singles after the framing errors", [sender.singles((7, 8), 3000)])

            # Send the epoch, its singles, the heartbeat and the singles after it back to back
            now = env.timebase.now
            epoch = lk.epoch_packet(env.next_sequence(hand_link), (now >> 36) + 3)
            stray = sender.singles((9, 10), 3000)
            heartbeat = lk.heartbeat_packet(env.next_sequence(hand_link), now - 2000)
            after = sender.singles((11, 12, 13), 1500)
            await send("epoch far ahead, singles, heartbeat and singles", [epoch, stray, heartbeat, after])

        traffic = cocotb.start_soon(hand_traffic())
        frame = await bench.run_frame(point_and_line(bench, rng, links=others), rng, lead_cycles=900,
                                      frame_cycles=4000, traffic_links=others)
        check.true("hand packets not all sent before frame done", traffic.done())
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors

        # Require the hand packets to reach the counters they aim at
        moved = {name: (links[hand_link][j] - before[j]) & 0xFFFFFFFF
                 for j, name in enumerate(lk.LINK_COUNTER_NAMES)}
        env.log.info("link %d counter moves: %s", hand_link, {k: v for k, v in moved.items() if v})
        check.true(f"FRAMING_ERRORS moved by {moved['FRAMING_ERRORS']}, not by the two late tlast packets",
                   moved["FRAMING_ERRORS"] >= 2)
        check.true(f"TIME_ERRORS moved by {moved['TIME_ERRORS']}, not by the singles after the epoch",
                   moved["TIME_ERRORS"] >= 2)
        check.eq("sequence gaps on the hand link", moved["SEQUENCE_GAPS"], 0)
        merged = [s for s in prediction.inside if s.link == hand_link]
        check.true(f"only {len(merged)} singles of link {hand_link} merged in the model", len(merged) >= 8)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_ERROR)
        env.log.info("hand packets queued at cycles %s", [cycle for _, cycle in steps])
        check.finish()

    await watchdog(body(), 40000, "test_late_tlast_and_heartbeat_extension")


@cocotb.test()
async def test_disable_with_full_receive_buffer(dut):
    """Link 0 is disabled while its receive buffer is full and tready is low, because a silent link 1 holds the
    merge. tready is high from the third cycle after the write handshake, TREADY_LOW counts the low cycles up to
    the cycle after the handshake, and the packets whose trailer was taken by the handshake cycle are counted as the
    model gives. Enabled again on a quiet link, it takes the next word as a header."""
    env = Env(dut, seed=307)
    burst_packets = 8

    async def body():
        bench, check, _ = await bench_up(env, 307, sc.Config(watchdog_limit=500000))
        cpl = bench.scanner.crystals_per_link
        watch = PortWatch(env)
        samples = []

        # Quiet links 0 and 1 and take the counters of link 0
        await quiet_link(env, 0)
        await quiet_link(env, 1)
        before = await env.link_counters(0)
        start_index = len(env.sent[0])
        first_trailer = len(watch.trailers[0])
        sampler = cocotb.start_soon(sample_tready(env, 0, samples))

        # Send a burst on link 0 while link 1 stays silent
        now = env.timebase.now
        for packet in range(burst_packets):
            singles = [(local, 420, bench.raw_for(0, local, now - 6000 + 20 * (30 * packet + n)))
                       for n, local in enumerate(range(30))]
            env.queue_packet(0, lk.singles_packet(env.next_sequence(0), singles), env.cycle)
        env.log.info("burst of %d packets queued on link 0 at cycle %d", burst_packets, env.cycle)
        await env.wait_until(lambda: sum(1 for _, ready in samples[-30:] if not ready) >= 30, 600,
                             "tready of link 0 low for 30 cycles", step=2)

        # Disable link 0 with tready low
        count = len(watch.writes)
        write = env.host.init_write(regs.LINK_ENABLE, (0xE).to_bytes(4, "little"))
        await write.wait()
        handshake = watch.writes[count]
        check.eq("LINK_ENABLE write response", int(write.data.resp), regs.OKAY)
        env.log.info("link 0 disabled by the write handshake in cycle %d", handshake)
        await env.wait_cycles(60)
        level = {cycle: ready for cycle, ready in samples}
        check.true(f"tready of link 0 high in cycle {handshake + 1}, so the disable did not meet a full buffer",
                   level.get(handshake + 1) == 0)
        late_low = [cycle for cycle, ready in samples if cycle >= handshake + 3 and not ready]
        check.eq("cycles from the third after the handshake with tready of link 0 low", late_low, [])

        # Compare the counters of the disabled link
        counted = await env.link_counters(0)
        low = sum(1 for cycle, ready in samples if cycle <= handshake + 1 and not ready)
        check.eq("TREADY_LOW of link 0", (counted[lk.TREADY_LOW] - before[lk.TREADY_LOW]) & 0xFFFFFFFF, low)
        trailers = watch.trailers[0][first_trailer:]
        taken = sum(1 for cycle in trailers if cycle <= handshake)
        packets, _ = packets_of(env.sent[0][start_index:])
        check.true(f"only {taken} of {burst_packets} packets taken by the disable", 0 < taken < burst_packets)
        taken_words = start_index + sum(len(packet) for packet in packets[:taken])
        model = lk.LinkRx(0, cpl, 500000, env.reset_timebase)
        for word, last, timebase in env.sent[0][:taken_words]:
            model.feed(word, last, timebase)
        for index in range(lk.WATCHDOG):
            check.eq(f"link 0 {lk.LINK_COUNTER_NAMES[index]} after the disable", counted[index],
                     model.counters[index])
        env.log.info("%d low cycles before the disable, %d packets taken by it, trailers at %s", low, taken,
                     trailers[:taken + 1])

        # Let the rest of the burst go while disabled, then enable link 0 on a quiet link
        env.auto_heartbeat[1] = True
        env.wake_lanes()
        await env.wait_until(lambda: env.lanes[0].ptr >= len(env.lanes[0].words) and not env.lanes[0].valid, 2000,
                             "rest of the burst sent", step=4)
        await env.wait_cycles(20)
        model.disable()
        for word, last, timebase in env.sent[0][taken_words:]:
            model.feed(word, last, timebase)
        enabled_at = len(env.sent[0])
        await env.write(regs.LINK_ENABLE, 0xF)
        model.enable(env.timebase.now)
        env.auto_heartbeat[0] = True
        env.wake_lanes()
        await env.wait_cycles(300)
        await quiet_link(env, 0)
        for word, last, timebase in env.sent[0][enabled_at:]:
            model.feed(word, last, timebase)
        final = await env.link_counters(0)
        for index in range(lk.WATCHDOG):
            check.eq(f"link 0 {lk.LINK_COUNTER_NAMES[index]} after the enable", final[index], model.counters[index])
        check.true("no packet counted after the enable", final[lk.PACKETS] > counted[lk.PACKETS])
        sampler.cancel()
        watch.stop()
        check.finish()

    await watchdog(body(), 30000, "test_disable_with_full_receive_buffer")


@cocotb.test()
async def test_enable_resync_cases(dut):
    """Between frames on a quiet link: a framing error whose skip to tlast outlasts a disable with no word, a packet
    cut by a disable with no word, a packet begun while disabled and ended after the enable, and a whole packet sent
    while disabled with the first packet after the enable out of sequence. The receive counters equal the model
    after each case."""
    env = Env(dut, seed=308)
    link = 2

    async def body():
        bench, check, _ = await bench_up(env, 308)
        cpl = bench.scanner.crystals_per_link
        await quiet_link(env, link)
        driver = QuietLink(env, link, cpl)
        driver.catch_up()
        junk = [(0x0123_4567_89AB_CDEF + n, 0) for n in range(2)]

        async def compare(what):
            seen = await env.link_counters(link)
            moved = [name for index, name in enumerate(lk.LINK_COUNTER_NAMES[:lk.WATCHDOG])
                     if seen[index] != driver.model.counters[index]]
            for index in range(lk.WATCHDOG):
                check.eq(f"{what}: link {link} {lk.LINK_COUNTER_NAMES[index]}", seen[index],
                         driver.model.counters[index])
            env.log.info("%s: counters %s%s", what, seen[:lk.WATCHDOG],
                         f", differ in {moved}" if moved else "")

        async def good_packets():
            await driver.send(lk.heartbeat_packet(env.next_sequence(link), env.timebase.now - 1000))
            await driver.send(driver.singles(env.next_sequence(link)))

        # Keep skipping to tlast across a disable with no word
        header = lk.header(lk.TYPE_SINGLES, env.sequence[link], 1, sync=0xB0C4)
        await driver.send([(header, 0)] + junk)
        await driver.enable(False)
        await driver.enable(True)
        await driver.send([(0x1111, 0), (0x2222, 1)])
        await good_packets()
        await compare("framing skip across a disable")

        # Cut a packet by a disable with no word, so its rest gives a framing error
        cut = driver.singles(env.next_sequence(link))
        await driver.send(cut[:2])
        await driver.enable(False)
        await driver.enable(True)
        await driver.send(cut[2:])
        await good_packets()
        await compare("packet cut by a disable")

        # Begin a packet while disabled and end it after the enable
        await driver.enable(False)
        split = driver.singles(env.next_sequence(link))
        await driver.send(split[:3])
        await driver.enable(True)
        await driver.send(split[3:])
        await good_packets()
        await compare("packet across the enable")

        # Send a whole packet while disabled, then one out of sequence after the enable
        await driver.enable(False)
        await driver.send(driver.singles(env.next_sequence(link)))
        await driver.enable(True)
        env.sequence[link] = (env.sequence[link] + 1000) & 0xFFFF
        await good_packets()
        await compare("whole packet while disabled")

        check.true(f"FRAMING_ERRORS of the model only {driver.model.counters[lk.FRAMING_ERRORS]}",
                   driver.model.counters[lk.FRAMING_ERRORS] >= 2)
        check.finish()

    await watchdog(body(), 20000, "test_enable_resync_cases")


@cocotb.test()
async def test_time_check_boundaries(dut):
    """With the time base held, singles and heartbeats exactly WATCHDOG_LIMIT ahead of and behind it pass the time
    check and those one LSB further fail it. A lane whose newest time is exactly the limit behind stays out of the
    stall, and stalls once the time base steps one LSB on, as the receive model and the watchdog rule give."""
    env = Env(dut, seed=312)
    link = 1
    limit = 40_000

    async def body():
        bench, check, _ = await bench_up(env, 312, sc.Config(watchdog_limit=limit))
        env.timebase = SteppedTimeBase(env)
        cpl = bench.scanner.crystals_per_link
        await quiet_link(env, link)
        driver = QuietLink(env, link, cpl)
        driver.model.watchdog_limit = limit
        driver.catch_up()
        held = await held_time_base(env, check)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Send singles and heartbeats at the limit and one LSB past it, on both sides
        base = link * cpl + 30
        offsets = (limit, -limit, limit + 1, -(limit + 1))
        singles = [(base + n, 420, held + offset) for n, offset in enumerate(offsets)]
        await driver.send(lk.singles_packet(env.next_sequence(link), singles))
        for offset in (limit + 1, -(limit + 1), limit, -limit):
            await driver.send(lk.heartbeat_packet(env.next_sequence(link), held + offset))
        seen = await env.link_counters(link)
        for index in range(lk.WATCHDOG):
            check.eq(f"link {link} {lk.LINK_COUNTER_NAMES[index]} after the boundary packets", seen[index],
                     driver.model.counters[index])
        check.eq("TIME_ERRORS of the model", driver.model.counters[lk.TIME_ERRORS], 4)
        check.eq("newest time of the model", driver.model.newest, (held - limit) & TIME_MASK)

        # Hold the newest time exactly the limit behind, then step the time base one LSB on
        await env.wait_cycles(40)
        check.eq("LINK_STALLED with the newest time the limit behind", await env.read(regs.LINK_STALLED), 0)
        check.eq("WATCHDOG with the newest time the limit behind",
                 await env.read(regs.link_counter(link, lk.WATCHDOG)), seen[lk.WATCHDOG])
        env.timebase.doubled = 2 * (held + 1)
        env.log.info("time base stepped to 0x%012x at cycle %d", (held + 1) & TIME_MASK, env.cycle)
        await env.wait_cycles(40)
        check.eq("LINK_STALLED one LSB past the limit", await env.read(regs.LINK_STALLED), 1 << link)
        check.eq("WATCHDOG one LSB past the limit", await env.read(regs.link_counter(link, lk.WATCHDOG)),
                 (seen[lk.WATCHDOG] + 1) & 0xFFFFFFFF)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_WATCHDOG not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LINK_WATCHDOG)

        # Let the time base run and the link resume
        env.timebase.held = False
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(200)
        check.eq("LINK_STALLED after the heartbeats resume", await env.read(regs.LINK_STALLED), 0)
        check.finish()

    await watchdog(body(), 30000, "test_time_check_boundaries")


@cocotb.test()
async def test_reenable_counters(dut):
    """The first four rounds of test_reenable_before_arm, with the counters of the link enabled again compared with
    the model, each change at its write handshake cycle."""
    env = Env(dut, seed=81)
    rounds = [(2, gap, 1, 48, 12) for gap in ENABLE_GAPS[:4]]
    await watchdog(reenable_rounds(env, 81, rounds, counters=True), 12000 + len(rounds) * (8000 + DUMP_CYCLES),
                   "test_reenable_counters")


@cocotb.test()
async def test_reenable_long_packets(dut):
    """Links disabled for a few cycles while they send long packets at a high rate, so the enable can come while
    singles accepted before the disable are still on their way to the reorder buffer. The counters of the link
    enabled again equal the model, with the changes at their write handshakes."""
    env = Env(dut, seed=88)
    rand = random.Random(88)
    rounds = [(rand.randrange(LINKS), rand.choice((1, 1, 2, 4)), rand.choice((1, 2)), 48, 12) for _ in range(6)]
    env.log.info("rounds (link, gap, toggles, cut of the other links, extra lead): %s", rounds)
    await watchdog(reenable_rounds(env, 88, rounds, counters=True, rate=150e6, cut=40),
                   12000 + len(rounds) * (8000 + DUMP_CYCLES), "test_reenable_long_packets")


HALF_STAMP = 1 << 35


RECEIVE_COUNTERS = range(lk.WATCHDOG)


async def resume_then_quiet(env, link):
    """Let heartbeats release what the lanes hold, then quiet one link so that its PACKETS can be compared."""
    await resume_links(env)
    await quiet_link(env, link)
    await env.wait_cycles(12)


def receive_model(env, link, limit):
    """Receive model of one link fed every word sent on it since reset."""
    model = lk.LinkRx(link, sc.stimulus.Scanner().crystals_per_link, limit, env.reset_timebase)
    for word, last, timebase in env.sent[link]:
        model.feed(word, last, timebase & TIME_MASK)
    return model


def compare_receive(check, what, link, seen, model):
    for index in RECEIVE_COUNTERS:
        check.eq(f"{what}: link {link} {lk.LINK_COUNTER_NAMES[index]} vs the receive model", seen[index],
                 model.counters[index])


@cocotb.test()
async def test_rejected_items_keep_reference(dut):
    """Time extension and Receive checks: a single of another link is not allowed to move R, and a single or heartbeat
    that fails the time check does not move R. Each rejected item sits almost half the stamp range from R, on either
    side, and is followed by a single of the link stamped a few thousand LSB on the other side of R. Extended from R
    that single passes the time check, while extended from the rejected item it would land 2^36 LSB away and fail it.
    The counter moves equal the rules applied by hand and the receive model."""
    env = Env(dut, seed=401)
    link = 1

    async def body():
        bench, check, _ = await bench_up(env, 401)
        cpl = bench.scanner.crystals_per_link
        limit = bench.cfg.watchdog_limit
        other = (link + 1) * cpl + 7
        await quiet_link(env, link)
        before = await env.link_counters(link)

        # Anchor R with a heartbeat, then send the rejected item and a single across R from it
        async def case(what, kind, offset, then, expected):
            anchor = env.timebase.now - 6000
            await send(env, link, lk.heartbeat_packet(env.next_sequence(link), anchor))
            start = await env.link_counters(link)
            own = own_single(bench, link, 8 + len(cases), anchor + then)
            if kind == "heartbeat":
                rejected = (anchor + offset) & TIME_MASK
                packets = [lk.heartbeat_packet(env.next_sequence(link), rejected),
                           lk.singles_packet(env.next_sequence(link), [own])]
            else:
                crystal = other if kind == "foreign" else link * cpl + 20 + len(cases)
                rejected = extend((anchor + offset) & STAMP_MASK, anchor)
                packets = [lk.singles_packet(env.next_sequence(link), [(crystal, 420, rejected & STAMP_MASK), own])]

            # Require the single to pass from R and to fail from the rejected item
            now = env.timebase.now
            check.true(f"{what}: single fails the time check from R",
                       distance(extend(own[2], anchor), now) < limit // 2)
            check.true(f"{what}: single passes the time check from the rejected item",
                       distance(extend(own[2], rejected), now) > limit)
            cases.append(what)
            await send(env, link, *packets)
            end = await env.link_counters(link)
            check_moves(check, what, link, end, start, expected)
            env.log.info("%s: R anchored at 0x%012x, moves %s", what, anchor & TIME_MASK,
                         {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(end, start)) if m})

        cases = []
        ahead, behind = HALF_STAMP - 100, -(HALF_STAMP - 100)
        singles = {"PACKETS": 1, "SINGLES": 2}
        heartbeat = {"PACKETS": 2, "SINGLES": 1, "TIME_ERRORS": 1}
        await case("single of another link ahead", "foreign", ahead, -3000, {**singles, "RANGE_ERRORS": 1})
        await case("single of another link behind", "foreign", behind, 3000, {**singles, "RANGE_ERRORS": 1})
        await case("single failing the time check ahead", "single", ahead, -3000, {**singles, "TIME_ERRORS": 1})
        await case("single failing the time check behind", "single", behind, 3000, {**singles, "TIME_ERRORS": 1})
        await case("heartbeat failing the time check ahead", "heartbeat", ahead, -3000, heartbeat)
        await case("heartbeat failing the time check behind", "heartbeat", behind, 3000, heartbeat)

        # Let the kept singles leave the reorder buffer, then compare the whole run
        await resume_then_quiet(env, link)
        after = await env.link_counters(link)
        compare_receive(check, "after the cases", link, after, receive_model(env, link, bench.cfg.watchdog_limit))
        moved = dict(zip(lk.LINK_COUNTER_NAMES, moves(after, before)))
        check.eq("TIME_ERRORS over the run", moved["TIME_ERRORS"], 4)
        check.eq("LATE_SINGLES over the run", moved["LATE_SINGLES"], 0)
        check.eq("ENERGY_REJECTS over the run", moved["ENERGY_REJECTS"], 0)
        check.eq("RELEASED over the run, the six singles of the link", moved["RELEASED"], 6)
        check.eq("WATCHDOG over the run", moved["WATCHDOG"], 0)
        check.finish()

    await watchdog(body(), 40000, "test_rejected_items_keep_reference")


@cocotb.test()
async def test_stall_kept_by_rejected_items(dut):
    """Link watchdog: a stalled lane stays stalled until an accepted single or heartbeat. Heartbeats that fail the
    time check ahead of and behind the time base, a heartbeat with a bad CRC, a single of another link, a single that
    fails the time check, an epoch packet, a heartbeat with a framing error and an empty singles packet each leave
    LINK_STALLED set and WATCHDOG and LINK_WATCHDOG alone, where ending the stall would enter it again and count. A
    heartbeat at the time base then ends it. The receive counters equal the receive model."""
    env = Env(dut, seed=402)
    link = 2
    limit = 40000

    async def body():
        bench, check, _ = await bench_up(env, 402, sc.Config(watchdog_limit=limit))
        cpl = bench.scanner.crystals_per_link
        base = link * cpl
        await quiet_link(env, link)

        # Wait for the stall, then clear the interrupt sources
        for _ in range(40):
            if await env.read(regs.LINK_STALLED) >> link & 1:
                break
            await env.wait_cycles(20)
        check.eq("LINK_STALLED of the quiet link", await env.read(regs.LINK_STALLED) >> link & 1, 1)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        before = await env.link_counters(link)
        env.log.info("link %d stalled by cycle %d, WATCHDOG %d", link, env.cycle, before[lk.WATCHDOG])

        def now():
            return env.timebase.now

        def peek():
            return env.sequence[link]

        def used():
            return env.next_sequence(link)

        cases = [
            ("heartbeat ahead of the time check", lambda: lk.heartbeat_packet(used(), now() + 4 * limit)),
            ("heartbeat behind the time check", lambda: lk.heartbeat_packet(used(), now() - 4 * limit)),
            ("heartbeat with a bad CRC", lambda: lk.heartbeat_packet(peek(), now(), crc_xor=0x4)),
            ("single of another link", lambda: lk.singles_packet(used(), [((link + 1) % 4 * cpl + 3, 420, now())])),
            ("single ahead of the time check", lambda: lk.singles_packet(used(), [(base + 3, 420, now() + 4 * limit)])),
            ("epoch packet", lambda: lk.epoch_packet(used(), now() >> 36)),
            ("heartbeat of two words", lambda: lk.packet(lk.TYPE_HEARTBEAT, peek(), [now(), now()])),
            ("empty singles packet", lambda: lk.singles_packet(used(), [])),
        ]
        for what, make in cases:
            await send(env, link, make(), settle=40)
            stalled = await env.read(regs.LINK_STALLED) >> link & 1
            count = await env.read(regs.link_counter(link, lk.WATCHDOG))
            check.eq(f"LINK_STALLED after the {what}", stalled, 1)
            check.eq(f"WATCHDOG after the {what}", count, before[lk.WATCHDOG])
            env.log.info("%s: LINK_STALLED %d, WATCHDOG %d", what, stalled, count)
        status = await env.read(regs.INT_STATUS)
        check.eq(f"LINK_WATCHDOG after the rejected items (INT_STATUS 0x{status:x})",
                 status & regs.IRQ_LINK_WATCHDOG, 0)
        rejected = await env.link_counters(link)
        check_moves(check, "rejected items", link, rejected, before,
                    {"PACKETS": 6, "SINGLES": 2, "TIME_ERRORS": 3, "RANGE_ERRORS": 1, "CRC_ERRORS": 1,
                     "LOST_SINGLES": 1, "FRAMING_ERRORS": 1})

        # End the stall with a heartbeat at the time base, and keep the link sending
        env.queue_packet(link, lk.heartbeat_packet(used(), now()), env.cycle)
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(60)
        check.eq("LINK_STALLED after a heartbeat at the time base", await env.read(regs.LINK_STALLED) >> link & 1, 0)
        await env.wait_cycles(3 * limit // 325)
        check.eq("WATCHDOG after the stall ended", await env.read(regs.link_counter(link, lk.WATCHDOG)),
                 before[lk.WATCHDOG])
        check.eq("LINK_STALLED with the link sending", await env.read(regs.LINK_STALLED), 0)

        # Quiet the link before the comparison with the receive model
        await quiet_link(env, link)
        await env.wait_cycles(12)
        after = await env.link_counters(link)
        compare_receive(check, "after the stall", link, after, receive_model(env, link, limit))
        check.finish()

    await watchdog(body(), 40000, "test_stall_kept_by_rejected_items")


# Watchdog limit of the stall tests, and a time base step past half the stamp range, so that a stamp extended from
# the last time accepted before the stall lands 2^35 - 2^20 LSB off
STALL_LIMIT = 40000
STALL_JUMP = (1 << 40) + (1 << 35) + (1 << 20)


async def stall_then_step(env, check, link, steps):
    """Stall a quiet link, then step the time base by each of steps with every link quiet, letting the other links
    send heartbeats after each step. Return the time base at which the stall was read and the count of words the
    link had sent by then."""
    await quiet_link(env, link)
    await stall_link(env, link)
    seen, index = env.timebase.now, len(env.sent[link])
    env.log.info("link %d stalled by cycle %d at time base 0x%012x", link, env.cycle, seen & TIME_MASK)

    # Step with every link quiet, so no packet meets a step
    for step in steps:
        await quiet_links(env)
        await env.wait_cycles(40)
        env.jump_timebase(step)
        env.log.info("time base stepped by 0x%x LSB to 0x%012x at cycle %d", step, env.timebase.now & TIME_MASK,
                     env.cycle)
        for other in range(env.links):
            env.auto_heartbeat[other] = other != link
        env.wake_lanes()
        await env.wait_cycles(300)
    check.eq(f"LINK_STALLED of link {link} after the time base steps", await env.read(regs.LINK_STALLED) >> link & 1,
             1)
    return seen, index


def stalled_replay(env, link, seen, index):
    """Replay a link through the receive model, told at the time base seen, after index words, that the lane is
    stalled. Return the model, N before the stall and the times of the singles accepted after it."""
    model = lk.LinkRx(link, CRYSTALS, STALL_LIMIT, env.reset_timebase)
    sent = env.sent[link]
    for word, last, timebase in sent[:index]:
        model.feed(word, last, timebase & TIME_MASK)
    stale = model.newest
    model.watch(seen)
    accepted = []
    for word, last, timebase in sent[index:]:
        accepted += [item.time for item in model.feed(word, last, timebase & TIME_MASK)
                     if isinstance(item, lk.RxSingle)]
    return model, stale, accepted


def near_singles(bench, link, now, first_local):
    """Three singles of link calibrated to 2,000 to 1,000 LSB behind now."""
    return [own_single(bench, link, first_local + n, now - 2000 + 500 * n) for n in range(3)]


def check_stale_extension(check, what, entries, reference, now):
    for entry in entries:
        check.true(f"{what}: single 0x{entry[2] & STAMP_MASK:x} passes the time check from R 0x{reference:x}",
                   distance(extend(entry[2] & STAMP_MASK, reference), now) > STALL_LIMIT)


async def check_stall_release(check, env, link, before, seen, index, entries, expected):
    """Check that the singles end the stall, then let heartbeats release them and compare the counters with the
    receive model, which must accept the singles at their sent times."""
    check.eq("LINK_STALLED after the singles", await env.read(regs.LINK_STALLED) >> link & 1, 0)
    await resume_then_quiet(env, link)
    after = await env.link_counters(link)
    model, _, accepted = stalled_replay(env, link, seen, index)
    env.log.info("link %d moves after the stall %s, model accepted %s", link,
                 {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(after, before)) if m},
                 [hex(t) for t in accepted])
    check.eq("times of the singles accepted by the model", accepted, [entry[2] & TIME_MASK for entry in entries])
    compare_receive(check, "after the stall", link, after, model)
    heartbeats = sum(1 for _, last, _ in env.sent[link][index:] if last) - expected["PACKETS"]
    check_moves(check, "stalled lane", link, after, before,
                {**expected, "PACKETS": expected["PACKETS"] + heartbeats, "RELEASED": len(accepted)})


@cocotb.test()
async def test_stalled_lane_reloads_reference(dut):
    """Time extension and Link watchdog: link 1 stalls and the time base steps by 2^40 + 2^35 + 2^20 LSB. A single of
    another link and a single ahead of the time check leave the lane stalled. Then a packet of three singles 2,000
    to 1,000 LSB behind the time base is taken. The first is accepted in a stalled cycle, extended from R loaded
    from the time base, and ends the stall, and the others extend from it. Extended from the time last accepted
    before the stall, each would land 2^35 - 2^20 LSB off and fail the time check. The counters equal the receive
    model."""
    env = Env(dut, seed=404)
    link = 1

    async def body():
        bench, check, _ = await bench_up(env, 404, sc.Config(watchdog_limit=STALL_LIMIT))
        cpl = bench.scanner.crystals_per_link
        seen, index = await stall_then_step(env, check, link, [STALL_JUMP])
        before = await env.link_counters(link)

        # Send the rejected items, which leave the lane stalled
        now = env.timebase.now
        foreign = ((link + 1) * cpl + 5, 420, now & STAMP_MASK)
        await send(env, link, lk.singles_packet(env.next_sequence(link), [foreign]),
                   lk.singles_packet(env.next_sequence(link), [own_single(bench, link, 8, now + 4 * STALL_LIMIT)]))
        check.eq("LINK_STALLED after the rejected items", await env.read(regs.LINK_STALLED) >> link & 1, 1)

        # Send three singles that pass the time check only from the reloaded R
        now = env.timebase.now
        entries = near_singles(bench, link, now, 9)
        model, stale, _ = stalled_replay(env, link, seen, index)
        check.true("receive model stalled before the singles", model.stalled)
        check_stale_extension(check, "stale R", entries, stale, now)
        await send(env, link, lk.singles_packet(env.next_sequence(link), entries))

        await check_stall_release(check, env, link, before, seen, index, entries,
                                  {"PACKETS": 3, "SINGLES": 5, "RANGE_ERRORS": 1, "TIME_ERRORS": 1})
        check.finish()

    await watchdog(body(), 40000, "test_stalled_lane_reloads_reference")


@cocotb.test()
async def test_epoch_taken_while_stalled(dut):
    """Time extension and Link watchdog: link 2 stalls and the time base steps by 2^40 + 2^35 + 2^20 LSB. The link
    sends an epoch packet naming the epoch of the time base before the step and, right behind it, three singles 2,000
    to 1,000 LSB behind the time base. The epoch packet moves R in the cycle it is taken and leaves the lane stalled,
    so R is loaded from the time base again before the singles, which pass the time check and end the stall. Extended
    from R as the epoch packet or the time accepted before the stall left it, each would fail. The counters equal the
    receive model."""
    env = Env(dut, seed=405)
    link = 2

    async def body():
        bench, check, _ = await bench_up(env, 405, sc.Config(watchdog_limit=STALL_LIMIT))
        seen, index = await stall_then_step(env, check, link, [STALL_JUMP])
        before = await env.link_counters(link)

        # Require the singles to fail from R kept or moved by the epoch packet
        now = env.timebase.now
        entries = near_singles(bench, link, now, 12)
        model, stale, _ = stalled_replay(env, link, seen, index)
        epoch = (stale >> 36) & lk.EPOCH_MASK
        moved = lk.epoch_reference(epoch, now & TIME_MASK)
        env.log.info("epoch 0x%x against the time base 0x%012x moves R to 0x%012x", epoch, now & TIME_MASK, moved)
        check.true("receive model stalled before the epoch packet", model.stalled)
        check_stale_extension(check, "stale R", entries, stale, now)
        check_stale_extension(check, "R moved by the epoch packet", entries, moved, now)

        # Send the epoch packet and the singles back to back
        await send(env, link, lk.epoch_packet(env.next_sequence(link), epoch),
                   lk.singles_packet(env.next_sequence(link), entries))

        await check_stall_release(check, env, link, before, seen, index, entries, {"PACKETS": 2, "SINGLES": 3})
        check.finish()

    await watchdog(body(), 40000, "test_epoch_taken_while_stalled")


@cocotb.test()
async def test_stall_kept_past_half_range(dut):
    """Link watchdog and Time extension: link 3 stalls, and the time base steps by 2^46 LSB and then by
    2^46 + 2^40 + 2^35 + 2^20 LSB, so that the time base minus N modulo 2^48 passes 2^47, where no stall would be
    entered. The lane stays stalled until an accepted single, with R following the time base, so three singles 2,000
    to 1,000 LSB behind the time base pass the time check and end the stall. A lane that left the stall, or kept R,
    would fail all three. The counters equal the receive model told of the stall when LINK_STALLED showed it."""
    env = Env(dut, seed=406)
    link = 3

    async def body():
        bench, check, _ = await bench_up(env, 406, sc.Config(watchdog_limit=STALL_LIMIT))
        seen, index = await stall_then_step(env, check, link, [1 << 46, (1 << 46) + STALL_JUMP])
        before = await env.link_counters(link)

        # Require a lag past half the time range and singles that fail from the stale R
        now = env.timebase.now
        entries = near_singles(bench, link, now, 15)
        model, stale, _ = stalled_replay(env, link, seen, index)
        lag = (now - stale) & TIME_MASK
        env.log.info("time base 0x%012x, N 0x%012x, lag 0x%x", now & TIME_MASK, stale, lag)
        check.true(f"lag 0x{lag:x} not past 2^47", lag >= 1 << 47)
        check.true("receive model stalled before the singles", model.stalled)
        check_stale_extension(check, "stale R", entries, stale, now)
        await send(env, link, lk.singles_packet(env.next_sequence(link), entries))

        await check_stall_release(check, env, link, before, seen, index, entries, {"PACKETS": 1, "SINGLES": 3})
        check.finish()

    await watchdog(body(), 40000, "test_stall_kept_past_half_range")


@cocotb.test()
async def test_enable_reloads_lane_times(dut):
    """Time extension, Link watchdog and Reorder: a link enable loads R and N from the time base of the write
    handshake and T from two cycles later. Link 3 is disabled, the time base jumps by 2^40 + 2^20 LSB, and the link is
    enabled again. The lane does not stall, its first packet extends near the new time base with no time error, and
    of two singles 8,000 LSB either side of the reloaded T - HORIZON the earlier is late and the later is released.
    A lane that kept R, N or T from before the disable would fail the time check, stall at once or take both."""
    env = Env(dut, seed=403)
    link = 3
    horizon = 10240

    async def body():
        bench, check, _ = await bench_up(env, 403)
        limit = bench.cfg.watchdog_limit

        # Disable the quiet link, then jump the time base with every link quiet
        await quiet_link(env, link)
        stale = env.timebase.now
        await env.write(regs.LINK_ENABLE, 0xF & ~(1 << link))
        await env.wait_cycles(20)
        await quiet_links(env)
        await env.wait_cycles(40)
        env.jump_timebase((1 << 40) + (1 << 20))
        env.log.info("time base jumped by 2^40 + 2^20 LSB at cycle %d with link %d disabled", env.cycle, link)
        for other in range(env.links):
            env.auto_heartbeat[other] = other != link
        env.wake_lanes()
        await env.wait_cycles(300)
        before = await env.link_counters(link)

        # Enable the link and check that it does not stall
        enabled_at = len(env.sent[link])
        await env.write(regs.LINK_ENABLE, 0xF)
        reloaded = env.timebase.now
        env.log.info("link %d enabled, time base 0x%012x after the write", link, reloaded & TIME_MASK)
        await env.wait_cycles(30)
        check.eq("LINK_STALLED of the enabled link", await env.read(regs.LINK_STALLED) >> link & 1, 0)

        # Send singles either side of the reloaded floor and one near the time base
        floor = reloaded - horizon
        singles = [own_single(bench, link, 12, floor - 8000), own_single(bench, link, 13, floor + 8000),
                   own_single(bench, link, 14, env.timebase.now - 2000)]
        for entry in singles:
            check.true("a single passes the time check from a stale R",
                       distance(extend(entry[2], stale), env.timebase.now) > limit)
        check.true("the late single is not late behind a stale T",
                   not precedes((floor - 8000) & TIME_MASK, (stale - horizon) & TIME_MASK))
        await send(env, link, lk.singles_packet(env.next_sequence(link), singles))
        check.eq("LINK_STALLED after the first packet", await env.read(regs.LINK_STALLED) >> link & 1, 0)
        await resume_then_quiet(env, link)
        after = await env.link_counters(link)
        env.log.info("link %d moves after the enable %s", link,
                     {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(after, before)) if m})
        heartbeats = sum(1 for _, last, _ in env.sent[link][enabled_at:] if last) - 1
        check_moves(check, "first packet after the enable", link, after, before,
                    {"PACKETS": 1 + heartbeats, "SINGLES": 3, "LATE_SINGLES": 1, "RELEASED": 2})

        # Compare the receive counters with a model that reloads R and N at the enable
        model = lk.LinkRx(link, bench.scanner.crystals_per_link, limit, env.reset_timebase)
        for index, (word, last, timebase) in enumerate(env.sent[link]):
            if index == enabled_at:
                model.disable()
                model.enable(reloaded)
            model.feed(word, last, timebase & TIME_MASK)
        compare_receive(check, "after the enable", link, after, model)
        check.finish()

    await watchdog(body(), 40000, "test_enable_reloads_lane_times")


@cocotb.test()
async def test_bad_header_with_tlast(dut):
    """Receive checks: a framing error that ends on a word with tlast discards through that word, so the packet
    behind it is taken. One-word packets with a wrong sync, type 0, a count of 31, an epoch count of 0 and a heartbeat
    count of 2 on their header with tlast set, and a packet whose tlast comes on its first payload word, are each
    followed at once by a good packet, which must be counted in full with no sequence gap. Then a gap across the
    sequence wrap from an expected 0xFFFE to 0x0002 counts 4 lost packets. The counter moves equal the rules applied
    by hand and the receive model."""
    env = Env(dut, seed=404)
    link = 0

    async def body():
        bench, check, _ = await bench_up(env, 404)
        await quiet_link(env, link)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = await env.link_counters(link)
        local = iter(range(20, 60))

        def peek():
            return env.sequence[link]

        def good_singles(count):
            now = env.timebase.now
            return lk.singles_packet(env.next_sequence(link), [own_single(bench, link, next(local), now - 4000 + 60 * n)
                                                               for n in range(count)])

        def lone_header(**fields):
            values = dict(ptype=lk.TYPE_SINGLES, sequence=peek(), count=2)
            values.update(fields)
            return [(lk.header(**values), 1)]

        def good_heartbeat():
            return lk.heartbeat_packet(env.next_sequence(link), env.timebase.now - 500)

        def early_tlast():
            now = env.timebase.now
            words = lk.singles_packet(peek(), [own_single(bench, link, 60 + n, now - 3000) for n in range(3)])
            words[1] = (words[1][0], 1)
            return words[:2]

        cases = [
            ("wrong sync", lambda: lone_header(sync=0xB0C4), lambda: good_singles(2), 2),
            ("type 0", lambda: lone_header(ptype=0), good_heartbeat, 0),
            ("count 31", lambda: lone_header(count=31), lambda: good_singles(3), 3),
            ("epoch count 0", lambda: lone_header(ptype=lk.TYPE_EPOCH, count=0), lambda: good_singles(1), 1),
            ("heartbeat count 2", lambda: lone_header(ptype=lk.TYPE_HEARTBEAT, count=2), good_heartbeat, 0),
            ("tlast on the first payload word", early_tlast, lambda: good_singles(2), 2),
        ]
        released = 0
        for what, bad, good, count in cases:
            before = await env.link_counters(link)
            await send(env, link, bad(), good())
            after = await env.link_counters(link)
            check_moves(check, what, link, after, before, {"PACKETS": 1, "SINGLES": count, "FRAMING_ERRORS": 1})
            released += count
            env.log.info("%s: moves %s", what, {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(after, before)) if m})
        status = await env.read(regs.INT_STATUS)
        check.true(f"LINK_ERROR not raised by the framing errors (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_LINK_ERROR)

        # Jump the sequence to 0xFFFD, then skip from an expected 0xFFFE to 0x0002
        expected = peek()
        gaps = 1 + (expected != 0xFFFD)
        env.sequence[link] = 0xFFFD
        before = await env.link_counters(link)
        await send(env, link, good_heartbeat())
        env.sequence[link] = 0x0002
        await send(env, link, good_heartbeat())
        after = await env.link_counters(link)
        check_moves(check, f"sequence 0x{expected:04x} to 0xfffd, then 0xfffe to 0x0002", link, after, before,
                    {"PACKETS": 2, "SEQUENCE_GAPS": gaps, "LOST_PACKETS": ((0xFFFD - expected) & 0xFFFF) + 4})

        # Compare the whole run with the receive model
        await resume_then_quiet(env, link)
        final = await env.link_counters(link)
        compare_receive(check, "after the cases", link, final, receive_model(env, link, bench.cfg.watchdog_limit))
        check.eq("RELEASED over the run", moves(final, start)[lk.RELEASED], released)
        check.eq("LATE_SINGLES over the run", moves(final, start)[lk.LATE_SINGLES], 0)
        check.finish()

    await watchdog(body(), 40000, "test_bad_header_with_tlast")


# Energy rejects across a link disable
REJECT_LINK = 1
PAYLOAD = lk.MAX_PAYLOAD
# Offsets of the disable's write from the packet's trailer, in cycles, chosen to cut the payload at every depth
DISABLE_OFFSETS = tuple(range(-4, PAYLOAD + 8))


@cocotb.test()
async def test_energy_rejects_across_disable(dut):
    """Receive checks: an accepted single is calibrated whatever the link enable, and counted in ENERGY_REJECTS as
    usual. With no frame armed, link 1 sends a packet of 30 singles whose calibrated energies all fall outside the
    window, and LINK_ENABLE disables the link at a handshake H swept across the packet's payload. The words with
    k + i < H - 2 (k the trailer handshake) are accepted, up to cycle H + 2, and their ENERGY_REJECTS land after
    the disable has reached the link. ENERGY_REJECTS grows by exactly that count in every round, SINGLES by 30
    whenever the trailer came by H, and the link's counters over every round equal the model with each change at
    its write handshake. CALIB_LATE is not exercised, because at this build a swap's late check expires 2 x
    WATCHDOG_LIMIT (at most 1,000,000 LSB) after S, before the swap frame's dump of 4,108 beats ends and unlocks
    LINK_ENABLE, so no disable can meet a single that the late check drops."""
    env = Env(dut, seed=903)

    async def body():
        bench = sc.Bench(env, sc.Config(watchdog_limit=500000))
        give_plain_calibration(bench, bench.scanner.locals())
        await bench.bring_up()
        check = sc.Checker(env.log)
        picks = random.Random(903)
        log = EnableWatch(env, ALL_LINKS)
        lane = env.lanes[REJECT_LINK]
        locals_ = bench.scanner.locals()
        middle_cuts = 0

        for offset in DISABLE_OFFSETS:
            await env.wait_cycles(300)
            before = await env.link_counters(REJECT_LINK)

            # Queue a packet of rejected singles stamped just behind the time base
            stamp = env.timebase.now - 3000
            singles = [(REJECT_LINK * CRYSTALS + picks.choice(locals_), picks.choice((40, 150, 280, 720, 900, 1000)),
                        stamp + 20 * i) for i in range(PAYLOAD)]
            header_index = len(lane.words)
            env.queue_packet(REJECT_LINK, lk.singles_packet(env.next_sequence(REJECT_LINK), singles), env.cycle)
            await env.wait_until(lambda: len(env.sent[REJECT_LINK]) > header_index, 400, "packet header", step=1)

            # Disable the link about offset cycles after the trailer
            await env.wait_cycles(max(PAYLOAD + 1 + offset - 3, 0))
            await env.write(regs.LINK_ENABLE, ALL_LINKS & ~(1 << REJECT_LINK))
            await env.wait_cycles(60)
            handshake = log.changes[REJECT_LINK][-1].cycle
            trailer = header_index + PAYLOAD + 1
            if len(env.sent[REJECT_LINK]) <= trailer:
                raise AssertionError("trailer of the rejected packet not sent")
            k = with_cycles(env, env.sent[REJECT_LINK][trailer:trailer + 1])[0][3]
            accepted = min(max(handshake - 2 - k, 0), PAYLOAD) if k <= handshake else 0
            middle_cuts += 0 < accepted < PAYLOAD
            after = await env.link_counters(REJECT_LINK)
            grown = [(a - b) & 0xFFFFFFFF for a, b in zip(after, before)]
            env.log.info("trailer at cycle %d, disable at %d: %d words accepted, ENERGY_REJECTS +%d, SINGLES +%d",
                         k, handshake, accepted, grown[lk.ENERGY_REJECTS], grown[lk.SINGLES])
            check.eq(f"ENERGY_REJECTS with the trailer at {k} and the disable at {handshake}",
                     grown[lk.ENERGY_REJECTS], accepted)
            check.eq(f"SINGLES with the trailer at {k} and the disable at {handshake}", grown[lk.SINGLES],
                     PAYLOAD if k <= handshake else 0)
            check.eq(f"RELEASED with the disable at {handshake}", grown[lk.RELEASED], 0)

            # Enable the link again
            await env.write(regs.LINK_ENABLE, ALL_LINKS)
        check.true(f"only {middle_cuts} disables cut the payload between its first and last word", middle_cuts >= 20)

        # Compare the link's counters with the model
        await env.wait_cycles(300)
        counters = await env.link_counters(REJECT_LINK)
        model = pipeline.link_model(bench.settings, REJECT_LINK, with_cycles(env, env.sent[REJECT_LINK]),
                                    bench.banks()[REJECT_LINK], log.changes[REJECT_LINK])
        for name in ("SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "TIME_ERRORS", "ENERGY_REJECTS",
                     "CALIB_LATE", "RELEASED"):
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {REJECT_LINK} {name} against the model", counters[j], model.rx.counters[j])
        check.true("no ENERGY_REJECTS counted", counters[lk.ENERGY_REJECTS] > 0)
        check.finish()

    await watchdog(body(), 100000, "test_energy_rejects_across_disable")


@cocotb.test()
async def test_step_near_half_range_stalls_lane(dut):
    """Link watchdog: links 1 and 2 each take a single 1,000 LSB behind the time base, and with every link quiet the
    time base steps forward so that it runs 2^47 + 500 LSB past the later of the two N. N then looks less than
    2^47 - 500 LSB ahead, so both lanes stall and load R from the time base. Link 1 sends three singles 2,000 to 1,000 LSB behind the new time
    base, and link 2 sends the same after an epoch packet of the new time base. Every single keeps its sent time, as
    the receive model applies the watchdog rule both ways. A lane that did not stall would extend them from the stale
    R, or from the end of the epoch that the epoch packet gives it, and count them in TIME_ERRORS."""
    env = Env(dut, seed=407)
    links = (1, 2)

    async def body():
        bench, check, _ = await bench_up(env, 407)
        limit = bench.cfg.watchdog_limit

        # Anchor R and N on both links with every link quiet
        await quiet_links(env)
        before = {link: await env.link_counters(link) for link in links}
        marks = {link: len(env.sent[link]) for link in links}
        anchors = {}
        for link in links:
            anchors[link] = own_single(bench, link, 8, env.timebase.now - 1000)
            await send(env, link, lk.singles_packet(env.next_sequence(link), [anchors[link]]))
        stale = {link: receive_model(env, link, limit).newest for link in links}

        # Step the time base forward to 2^47 + 500 LSB past the later N
        step = (1 << 47) + 500 - min((env.timebase.now - stale[link]) & TIME_MASK for link in links)
        check.true(f"step 0x{step:x} is forward", 0 < step < 1 << 47)
        env.jump_timebase(step)
        now = env.timebase.now
        env.log.info("time base stepped by 0x%x LSB to 0x%012x at cycle %d, N 0x%012x and 0x%012x", step,
                     now & TIME_MASK, env.cycle, stale[links[0]], stale[links[1]])
        for link in links:
            lag = (now - stale[link]) & TIME_MASK
            check.true(f"link {link}: lag 0x{lag:x} at least 2^47 and short of 2^48 - WATCHDOG_LIMIT",
                       1 << 47 <= lag < (1 << 48) - limit)
        for other in range(env.links):
            env.auto_heartbeat[other] = other not in links
        env.wake_lanes()
        await env.wait_cycles(40)
        stalled = await env.read(regs.LINK_STALLED)
        for link in links:
            check.eq(f"LINK_STALLED of link {link} after the step", stalled >> link & 1, 1)

        # Require singles that fail the time check from the stale R and from R moved by the epoch packet
        now = env.timebase.now
        entries = {link: [own_single(bench, link, 9 + n, now - 2000 + 500 * n) for n in range(3)] for link in links}
        epoch = (now >> 36) & lk.EPOCH_MASK
        moved = lk.epoch_reference(epoch, stale[links[1]])
        env.log.info("epoch 0x%x moves the stale R of link %d to 0x%012x", epoch, links[1], moved)
        for link in links:
            for entry in entries[link]:
                check.true(f"link {link}: single fails the time check from the stale R",
                           distance(extend(entry[2] & STAMP_MASK, stale[link]), now) > limit)
        for entry in entries[links[1]]:
            check.true(f"link {links[1]}: single fails the time check from R moved by the epoch packet",
                       distance(extend(entry[2] & STAMP_MASK, moved), now) > limit)

        # Send the singles, behind the epoch packet on the second link
        await send(env, links[0], lk.singles_packet(env.next_sequence(links[0]), entries[links[0]]))
        await send(env, links[1], lk.epoch_packet(env.next_sequence(links[1]), epoch),
                   lk.singles_packet(env.next_sequence(links[1]), entries[links[1]]))
        stalled = await env.read(regs.LINK_STALLED)
        for link in links:
            check.eq(f"LINK_STALLED of link {link} after its singles", stalled >> link & 1, 0)

        # Let heartbeats release the singles, then compare with the receive model
        await resume_links(env)
        await quiet_links(env)
        await env.wait_cycles(12)
        for link, packets in zip(links, (2, 3)):
            after = await env.link_counters(link)
            model = lk.LinkRx(link, bench.scanner.crystals_per_link, limit, env.reset_timebase)
            accepted = []
            for index, (word, last, timebase) in enumerate(env.sent[link]):
                items = model.feed(word, last, timebase & TIME_MASK)
                if index >= marks[link]:
                    accepted += [item.time for item in items if isinstance(item, lk.RxSingle)]
            sent = [entry[2] & TIME_MASK for entry in [anchors[link]] + entries[link]]
            check.eq(f"link {link}: times the receive model accepts", accepted, sent)
            compare_receive(check, f"link {link} after the step", link, after, model)
            heartbeats = sum(1 for _, last, _ in env.sent[link][marks[link]:] if last) - packets
            env.log.info("link %d moves over the test %s", link,
                         {n: m for n, m in zip(lk.LINK_COUNTER_NAMES, moves(after, before[link])) if m})
            check_moves(check, f"link {link} over the test", link, after, before[link],
                        {"PACKETS": packets + heartbeats, "SINGLES": 4, "WATCHDOG": 1, "RELEASED": 4})
        check.finish()

    await watchdog(body(), 40000, "test_step_near_half_range_stalls_lane")


# Forward steps of the time base that add up to exactly 2^48
WRAP_STEP = 1 << 44
WRAP_STEPS = 16
WRAP_STEP_CYCLES = 100
WRAP_STEP_SETTLE = 400

# Singles of the burst on the busy link, 50 LSB apart within one horizon, sent this far past the frame's stop
BURST_SINGLES = 200
BURST_AFTER_STOP = 20_000
SIDE_PAIRS = 60


def side_pairs(bench, rng, frame, links, count):
    """Pairs on the given links at random times inside the frame, each within 200 LSB."""
    cpl = bench.scanner.crystals_per_link
    locals_ = bench.scanner.locals()
    events = []
    for _ in range(count):
        first, second = (int(link) for link in rng.choice(links, 2, replace=False))
        time = int(rng.integers(frame.start + 1000, frame.stop - 1000))
        for link, at in ((first, time), (second, time + int(rng.integers(-200, 201)))):
            local = locals_[int(rng.integers(len(locals_)))]
            events.append(stimulus.Event(bench.raw_for(link, local, at), link * cpl + local,
                                         int(rng.integers(340, 521))))
    return events


def burst_after_stop(bench, link):
    """Forced singles of one link delivered together past the frame's stop, in time order within one horizon."""
    cpl = bench.scanner.crystals_per_link

    def forced(frame):
        delivery = frame.stop + BURST_AFTER_STOP
        return [(delivery, stimulus.Event(bench.raw_for(link, 5, delivery - 12000 + 50 * n), link * cpl + 5, 420))
                for n in range(BURST_SINGLES)]
    return forced


def tready_of(env, link):
    return int(env.dut.s_link_tready.value) >> link & 1


async def words_across_wrap(env, seed, busy, extra):
    """Hold the histogram memory from the arm of a frame with pairs on three links, so that the merge stops, and
    send a burst past the stop on the fourth link, which fills its lane and its receive buffer. With every link
    quiet, step the time base WRAP_STEPS times by WRAP_STEP, the last step extra LSB longer, then release the memory.
    The words that waited in the receive buffer are time errors and reach neither the gate nor the histograms, and
    the frame and a frame after it equal the model."""
    rng = np.random.default_rng(seed)
    bench = sc.Bench(env, held_bench_config(stimulus.Scanner(links=env.links)))
    await bench.bring_up()
    check = sc.Checker(env.log)
    env.heartbeat_cycles = HEARTBEAT_CYCLES
    done_limit = 20000 + DUMP_CYCLES
    others = [link for link in range(env.links) if link != busy]
    hold = HistogramHold(env)

    # Arm with the memory held, pairs on the other links and a burst on the busy one
    env.tready_low = [0] * env.links
    env.tready_low_watch = True
    hold.hold()
    frame = await arm_held_frame(bench, rng, lambda f: side_pairs(bench, rng, f, others, SIDE_PAIRS), STEPPED_LEAD,
                                 HELD_SPAN, forced=burst_after_stop(bench, busy))
    env.log.info("frame %d: %d pairs on links %s and a burst of %d singles on link %d", frame.number, SIDE_PAIRS,
                 others, BURST_SINGLES, busy)
    try:
        await env.wait_until(lambda: not tready_of(env, busy), 6000, f"tready of link {busy} low", step=1)
    except AssertionError as error:
        check.true(f"{error}, so its receive buffer never filled (MERGED "
                   f"{(await env.stage_counters())[IDX['MERGED']]})", False)
        check.finish()
    env.log.info("tready of link %d low from cycle %d", busy, env.cycle)

    # Quiet every link once the other links have sent their traffic
    await env.wait_until(lambda: all(env.lanes[link].ptr >= env.lanes[link].plan_end for link in others), 6000,
                         "end of the other links' traffic")
    for link in range(env.links):
        env.auto_heartbeat[link] = False
    await env.wait_until(lambda: all(link_idle(env, link) for link in others), 400, "other links quiet", step=1)
    await env.wait_cycles(16)

    # Step the time base with the receive buffer held full
    check.eq(f"tready of link {busy} before the steps", tready_of(env, busy), 0)
    stepped_from = env.timebase.now
    for step in range(WRAP_STEPS):
        env.jump_timebase(WRAP_STEP + (extra if step == WRAP_STEPS - 1 else 0))
        await env.wait_cycles(WRAP_STEP_CYCLES)
    env.log.info("time base stepped 0x%x LSB in %d steps from 0x%012x, now 0x%012x at cycle %d",
                 WRAP_STEPS * WRAP_STEP + extra, WRAP_STEPS, stepped_from & TIME_MASK, env.timebase.now & TIME_MASK,
                 env.cycle)
    await env.wait_cycles(WRAP_STEP_SETTLE)
    ready = int(env.dut.s_link_tready.value)
    check.eq("tready at the release", ready, ALL_LINKS & ~(1 << busy))
    check.eq("tready low cycles of the other links", [env.tready_low[link] for link in others], [0] * len(others))

    # Release the memory and the links
    end = len(env.sent[busy])
    released_at = env.timebase.now
    hold.release()
    resume_heartbeats(env)
    try:
        await finish_frame(bench, frame, done_limit + 20000)
    except AssertionError as error:
        stage = await env.stage_counters()
        counts = ", ".join(f"{name} {stage[IDX[name]]}" for name in ("MERGED", "AFTER_STOP", "PROMPT_PAIRS"))
        check.true(f"held frame: {error} ({counts})", False)
        check.finish()
    env.tready_low_watch = False

    # Compare the frame with the model, which judges the words of the full receive buffer at the end of the wait
    waits = env.tready_waits[busy]
    env.log.info("link %d: %d words handshaked before the release, tready low stretches %s", busy, end, waits)
    check.true(f"link {busy}: no stretch of tready low ended after the release", any(t > released_at for _, t in waits))
    bench.judge_waits = True
    sub, prediction, stage, links = await full_check(bench, frame)
    check.errors += [f"held frame: {e}" for e in sub.errors]
    waited = prediction.link_counters[busy][lk.TIME_ERRORS]
    check.true(f"link {busy}: no word waited in its receive buffer (TIME_ERRORS {waited})", waited > 0)
    for link in others:
        check.eq(f"link {link} TIME_ERRORS", links[link][lk.TIME_ERRORS], 0)
    env.log.info("held frame: MERGED %d (model %d), AFTER_STOP %d (model %d), PROMPT_PAIRS %d (model %d)",
                 stage[IDX["MERGED"]], prediction.stage[IDX["MERGED"]], stage[IDX["AFTER_STOP"]],
                 prediction.stage[IDX["AFTER_STOP"]], stage[IDX["PROMPT_PAIRS"]], prediction.stage[IDX["PROMPT_PAIRS"]])

    # Run a frame after the wrap on cleared histograms
    bench.zero_histograms()
    frame = await arm_held_frame(bench, rng, lambda f: bench.phantom(rng, f.start, f.stop, points=[(0.0, 0.0, 1)])[0],
                                 STEPPED_LEAD, int(1500 * CLOCK_LSB))
    try:
        await finish_frame(bench, frame, done_limit + 6000)
    except AssertionError as error:
        check.true(f"frame after the wrap: {error}", False)
        check.finish()
    sub, prediction, stage, _ = await full_check(bench, frame)
    check.errors += [f"frame after the wrap: {e}" for e in sub.errors]
    every_link_inside(check, "frame after the wrap", prediction, env.links)
    env.log.info("frame after the wrap: %d singles merged, %d prompt pairs, %d mismatches in all",
                 stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(check.errors))
    check.finish()


@cocotb.test()
async def test_held_words_across_wrap(dut):
    """Time base sampling: a burst fills link 3's lane and receive buffer while the histogram memory holds the merge,
    and the time base steps sixteen times by 2^44 LSB, exactly 2^48 in all, with every link quiet. Once the memory
    answers, the words that waited in the receive buffer are time errors, none of their singles reaches the gate or
    the histograms, and the held frame and a frame after it equal the model."""
    env = Env(dut, seed=611)
    await watchdog(words_across_wrap(env, 611, 3, 0), 120000, "test_held_words_across_wrap")


@cocotb.test()
async def test_held_words_across_wrap_and_300(dut):
    """As test_held_words_across_wrap, with the burst on link 1 and the last step 300 LSB longer, 2^48 + 300 LSB in
    all."""
    env = Env(dut, seed=613)
    await watchdog(words_across_wrap(env, 613, 1, 300), 120000, "test_held_words_across_wrap_and_300")


@cocotb.test()
async def test_quiet_link_across_wrap(dut):
    """Link watchdog: link 2 sends nothing, no heartbeat either, while the time base steps sixteen times by 2^44 LSB,
    exactly 2^48 in all, with the other links sending heartbeats after each step. Link 2 stalls at the first step
    and stays stalled, so WATCHDOG counts one entry and LINK_STALLED shows it, while each other link counts one stall
    a step. A frame armed after the steps with traffic on the other links closes and equals the model, and a
    heartbeat of link 2 then ends its stall."""
    env = Env(dut, seed=617)
    quiet = 2
    others = [link for link in range(LINKS) if link != quiet]

    async def body():
        bench, check, rng = await bench_up(env, 617)
        before = [await env.read(regs.link_counter(link, lk.WATCHDOG)) for link in range(env.links)]
        await quiet_link(env, quiet)

        # Step with no packet on its way, and let the other links send heartbeats after each step
        for step in range(WRAP_STEPS):
            for link in others:
                env.auto_heartbeat[link] = False
            await env.wait_until(lambda: all(link_idle(env, link) for link in range(env.links)), 2000,
                                 "links between packets", step=1)
            await env.wait_cycles(16)
            env.jump_timebase(WRAP_STEP)
            for link in others:
                env.auto_heartbeat[link] = True
            env.wake_lanes()
            await env.wait_cycles(WRAP_STEP_SETTLE)
        env.log.info("time base stepped 2^48 LSB in %d steps, now 0x%012x at cycle %d", WRAP_STEPS,
                     env.timebase.now & TIME_MASK, env.cycle)
        after = [await env.read(regs.link_counter(link, lk.WATCHDOG)) for link in range(env.links)]
        expected = [1 if link == quiet else WRAP_STEPS for link in range(env.links)]
        check.eq("WATCHDOG moves across the steps", moves(after, before), expected)
        check.eq("LINK_STALLED after the steps", await env.read(regs.LINK_STALLED), 1 << quiet)

        # Run a frame on the other links
        try:
            frame = await bench.run_frame(point_and_line(bench, rng, links=others), rng, lead_cycles=900,
                                          frame_cycles=3000, traffic_links=others, done_limit=20000 + DUMP_CYCLES)
        except AssertionError as error:
            check.true(f"frame after the steps: {error}", False)
            check.finish()
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += [f"frame after the steps: {e}" for e in sub.errors]
        seen = sorted({single.link for single in prediction.inside})
        check.eq("links with a single inside the frame in the model", seen, others)
        check.eq("LINK_STALLED after the frame", await env.read(regs.LINK_STALLED), 1 << quiet)

        # End the stall with heartbeats
        env.auto_heartbeat[quiet] = True
        env.wake_lanes()
        await env.wait_cycles(300)
        check.eq("LINK_STALLED once link 2 sends again", await env.read(regs.LINK_STALLED), 0)
        check.eq("link 2 WATCHDOG entries in all", moves([await env.read(regs.link_counter(quiet, lk.WATCHDOG))],
                                                         [before[quiet]]), [1])
        env.log.info("frame after the steps: %d singles merged, %d prompt pairs, %d mismatches in all",
                     stage[IDX["MERGED"]], stage[IDX["PROMPT_PAIRS"]], len(check.errors))
        check.finish()

    await watchdog(body(), 60000, "test_quiet_link_across_wrap")
