"""Probes where requests meet at the top level"""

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
from model.calib import CalibBanks, CalibEntry
from model.timebase import TICKS_PER_CLOCK_X2, TIME_MASK, unwrap
from top_tests import frame_records, full_check, point_and_line

IDX = pipeline.STAGE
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


def plan_traffic(bench, rng, events, first, last, cuts):
    """Queue events with a packet cut per link, given as {link: cycles}."""
    env = bench.env
    for cut in sorted(set(cuts.values())):
        module = stimulus.ModuleModel(bench.scanner, rng, cut_cycles=cut)
        module.sequence = env.sequence
        links = [l for l, c in cuts.items() if c == cut]
        env.queue_plan(module.plan(events, env.timebase_of_cycle, first, last, link_list=links))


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
                   enables=watch.changes if watch else None)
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


# Link disable and enable before an arm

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


# Dropped gate edges around frame boundaries

def edge_levels(start_level, count, salt):
    """Gate levels of count edges in a row, each different from the one before."""
    levels, level = [], start_level
    for n in range(count):
        level ^= 1 + (n * salt) % 15
        levels.append(level)
    return levels


def host_levels(check, what, records, edges, stop, initial=0):
    """Follow the gate levels a host reads from gate tags and gate state records, and compare them with the
    levels presented at each such record and at the frame close."""
    level = initial
    for record in records:
        fields = lmode.decode(record)
        if fields["type"] in ("gate_tag", "gate_state"):
            stamp = unwrap(fields["time"], edges[-1].stamp if edges else 0)
            truth = lmode.gate_levels_at(edges, stamp)
            check.eq(f"{what}: levels of the {fields['type']} record at 0x{fields['time']:012x}", fields["levels"],
                     truth)
            level = fields["levels"]
        if fields["type"] == "frame_close":
            truth = lmode.gate_levels_at(edges, stop - 1)
            check.eq(f"{what}: gate levels the host holds at frame close", level, truth)
    return level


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


def without(records, kinds):
    return [r for r in records if lmode.record_type(r) not in kinds]


@cocotb.test()
async def test_gate_drops_across_close(dut):
    """A run of dropped gate edges starts inside a frame and ends after its stop. The frame's loss records add up
    to LOST_OTHER and the close record's totals, and the levels the host reads are right at the close. The next
    frame writes every one of its edges."""
    env = Env(dut, seed=82)
    burst, depth, inside_count = 60, 16, 30

    async def body():
        # Hold the stream floor about 90 cycles behind the time base, so no edge leaves the FIFO during the burst
        bench = sc.Bench(env, sc.Config(horizon=30000))
        await bench.bring_up()
        rng = np.random.default_rng(82)
        check = sc.Checker(env.log)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Plan three spaced edges and a burst over the stop
        lead, frame_cycles = 900, 3000
        now = env.cycle
        spaced = edge_levels(0, 3, 5)
        for n, value in enumerate(spaced):
            env.plan_gate(now + lead + 400 + 500 * n, value)
        burst_first = now + lead + frame_cycles - inside_count
        for n, value in enumerate(edge_levels(spaced[-1], burst, 7)):
            env.plan_gate(burst_first + n, value)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=4e6), rng, lead_cycles=lead,
                                      frame_cycles=frame_cycles)
        lost_other = await env.read(regs.LOST_OTHER)
        sub, prediction, stage, links, records = await check_frame(bench, frame, skip_stage=("LOST_OTHER",),
                                                                   compare_records=False)
        check.errors += sub.errors

        # Split the burst at the stop and at the FIFO depth
        edges = lmode.gate_edges(env.gate_samples)
        run = edges[3:3 + burst]
        check.eq("burst edges presented", len(run), burst)
        crossing = sum(1 for e in run if frame.contains(e.stamp & TIME_MASK))
        dropped_inside = sum(1 for e in run[depth:] if frame.contains(e.stamp & TIME_MASK))
        env.log.info("burst: %d of %d edges inside the frame, %d of them dropped, LOST_OTHER %d at frame done",
                     crossing, burst, dropped_inside, lost_other)
        check.true(f"burst does not cross the stop ({crossing} of {burst} edges inside)", 16 < crossing < burst)
        check.true(f"LOST_OTHER {lost_other} outside the {dropped_inside} to {burst - depth} edges dropped",
                   dropped_inside <= lost_other <= burst - depth)

        # Check the losses, the gate tags and the levels at the close
        loss_totals(check, "frame over the stop", records, stage, lost_other)
        kept = [e for e in edges[:3] + run[:depth] if frame.contains(e.stamp & TIME_MASK)]
        tags = [r for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        check.eq("gate tags of the frame over the stop", [lmode.decode(r) for r in tags],
                 [lmode.decode(lmode.gate_tag_record(e.stamp, e.levels, e.changed)) for e in kept])
        host = host_levels(check, "frame over the stop", records, edges, frame.stop)
        expected = lmode.frame_records(frame, prediction.binned, edges=kept)
        sc.compare_records(check, without(records, (lmode.LOSS, lmode.GATE_STATE)), expected,
                           "records of the frame over the stop, without loss and gate state records")

        # Run a frame with spaced edges after the burst
        now = env.cycle
        later = edge_levels(edges[-1].levels, 4, 3)
        for n, value in enumerate(later):
            env.plan_gate(now + lead + 300 + 400 * n, value)
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=4e6), rng, lead_cycles=lead,
                                      frame_cycles=frame_cycles)
        lost_other = await env.read(regs.LOST_OTHER)
        sub, prediction, stage, links, records = await check_frame(bench, frame, skip_stage=("LOST_OTHER",))
        check.errors += [f"next frame: {e}" for e in sub.errors]
        edges = lmode.gate_edges(env.gate_samples)
        check.eq("LOST_OTHER of the next frame", lost_other, 0)
        loss_totals(check, "next frame", records, stage, lost_other)
        host_levels(check, "next frame", records, edges, frame.stop, host)
        env.log.info("next frame: %d gate tags, LOST_OTHER %d",
                     sum(1 for r in records if lmode.record_type(r) == lmode.GATE_TAG), lost_other)
        check.finish()

    await watchdog(body(), 45000, "test_gate_drops_across_close")


@cocotb.test()
async def test_gate_drops_across_arm(dut):
    """A run of dropped gate edges starts before an arm and ends inside the frame. The frame's loss record counts
    what LOST_OTHER counts, and its gate state record gives the levels after the last dropped edge."""
    env = Env(dut, seed=83)
    burst, depth = 80, 16

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=30000))
        await bench.bring_up()
        rng = np.random.default_rng(83)
        check = sc.Checker(env.log)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        watch = WriteWatch(env)
        write = await write_cycles(env)

        # Start the burst about 40 cycles before the arm's response and the frame about 20 cycles after it
        frame_cycles = 3000
        now = env.cycle
        arm_cycle = now + 6 * write
        levels = edge_levels(0, burst, 7)
        for n, value in enumerate(levels):
            env.plan_gate(arm_cycle - 40 + n, value)
        spaced = edge_levels(levels[-1], 3, 5)
        for n, value in enumerate(spaced):
            env.plan_gate(arm_cycle + 600 + 500 * n, value)
        start = env.timebase_of_cycle(arm_cycle + 20)
        stop = start + int(frame_cycles * LSB_PER_CYCLE)
        frame = await arm_frame(bench, start, stop)
        armed_at = watch.cycles[-1]
        watch.stop()

        # Send traffic from the arm on
        events = point_and_line(bench, rng, pair_rate=4e6)(start, stop, env.timebase_of_cycle(env.cycle + 52))
        bench.last_events = events
        bench.plan(events, rng, env.cycle + 2, env.cycle + frame_cycles + 600)
        await finish_frame(bench, frame, 20000 + frame_cycles + DUMP_CYCLES)
        lost_other = await env.read(regs.LOST_OTHER)
        sub, prediction, stage, links, records = await check_frame(bench, frame, skip_stage=("LOST_OTHER",),
                                                                   compare_records=False)
        check.errors += sub.errors

        # Bound LOST_OTHER by the dropped edges stamped inside the frame and those dropped after the arm's write
        edges = lmode.gate_edges(env.gate_samples)
        run = edges[:burst]
        first_cycle = arm_cycle - 40
        dropped_cycles = [first_cycle + n for n in range(depth, burst)]
        low = sum(1 for e in run[depth:] if frame.contains(e.stamp & TIME_MASK))
        high = sum(1 for c in dropped_cycles if c >= armed_at - write - 2)
        inside = sum(1 for e in run if frame.contains(e.stamp & TIME_MASK))
        env.log.info("burst: %d edges, %d inside the frame, arm response at cycle %d, LOST_OTHER %d (%d dropped "
                     "inside the frame, %d after the arm)", burst, inside, armed_at, lost_other, low, high)
        check.true(f"burst does not reach into the frame ({inside} edges inside)", 0 < inside < burst - depth)
        check.true(f"burst does not start before the arm (first edge at cycle {first_cycle}, arm response at "
                   f"{armed_at})", first_cycle + depth < armed_at - 2)
        check.true(f"LOST_OTHER {lost_other} outside the {low} to {high} edges dropped inside the frame or after the "
                   "arm",
                   low <= lost_other <= high)

        # Expect one loss record for the run, with LOST_OTHER, and the levels after its last edge
        loss_totals(check, "frame after the arm", records, stage, lost_other)
        host_levels(check, "frame after the arm", records, edges, frame.stop)
        reported = [lmode.GateEdge(run[-1].stamp, run[-1].levels, 0, lost_other)] + edges[burst:]
        expected = lmode.frame_records(frame, prediction.binned, edges=reported)
        sc.compare_records(check, records, expected, "records of the frame after the arm")
        check.finish()

    await watchdog(body(), 35000, "test_gate_drops_across_arm")


@cocotb.test()
async def test_gate_drops_between_frames(dut):
    """A run of dropped gate edges falls between two frames, and the next frame has edges from its first cycles
    on. Every edge stamped inside that frame is a gate tag or counted in LOST_OTHER, the loss records add up to
    LOST_OTHER, and the levels the host reads are right."""
    env = Env(dut, seed=87)
    burst = 40

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=30000))
        await bench.bring_up()
        rng = np.random.default_rng(87)
        check = sc.Checker(env.log)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Run a burst between frames, then arm with edges from the frame's first cycles on
        levels = edge_levels(0, burst, 7)
        first = env.cycle + 20
        for n, value in enumerate(levels):
            env.plan_gate(first + n, value)
        await env.wait_cycles(burst + 40)
        lead, frame_cycles = 900, 3000
        now = env.cycle
        for offset, value in zip((3, 40, 150, 500), edge_levels(levels[-1], 4, 5)):
            env.plan_gate(now + lead + offset, value)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=4e6), rng, lead_cycles=lead,
                                      frame_cycles=frame_cycles)
        lost_other = await env.read(regs.LOST_OTHER)
        sub, prediction, stage, links, records = await check_frame(bench, frame, skip_stage=("LOST_OTHER",),
                                                                   compare_records=False)
        check.errors += sub.errors

        # Account for every edge stamped inside the frame
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        expected_tags = {e.stamp & TIME_MASK: lmode.decode(lmode.gate_tag_record(e.stamp, e.levels, e.changed))
                         for e in inside}
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        for tag in tags:
            check.eq(f"gate tag at 0x{tag['time']:012x}", tag, expected_tags.get(tag["time"]))
        check.eq("gate tags + LOST_OTHER vs edges stamped inside the frame", len(tags) + lost_other, len(inside))
        env.log.info("burst of %d edges between the frames, %d edges inside the next frame, %d gate tags, "
                     "LOST_OTHER %d", burst, len(inside), len(tags), lost_other)
        loss_totals(check, "frame after the burst", records, stage, lost_other)
        host_levels(check, "frame after the burst", records, edges, frame.stop)
        kept = [e for e in inside if e.stamp & TIME_MASK in {t["time"] for t in tags}]
        expected = lmode.frame_records(frame, prediction.binned, edges=kept)
        sc.compare_records(check, without(records, (lmode.LOSS, lmode.GATE_STATE)), expected,
                           "records of the frame after the burst, without loss and gate state records")
        check.finish()

    await watchdog(body(), 35000, "test_gate_drops_between_frames")


# Merge floor ahead of the time base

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


# Requests between back-to-back frames under memory backpressure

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


def stamped_for_swap(bench, events, start):
    """Stamp events as their crystals would, so that either bank takes its own time offset back out."""
    out = []
    for event in events:
        link, local = divmod(event.crystal, bench.scanner.crystals_per_link)
        raw = event.time - bench.calib[link][local].time_offset
        new = event.time - bench.shadow[link][local].time_offset
        out.append(stimulus.Event(new if new >= start else raw, event.crystal, event.energy))
    return out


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


@cocotb.test()
async def test_stress_seed_5(dut):
    """Back-to-back frames with random requests between them, memory backpressure and a reset, seed 5."""
    await stress(dut, 5)


@cocotb.test()
async def test_stress_seed_12(dut):
    """Back-to-back frames with random requests between them, memory backpressure and a reset, seed 12."""
    await stress(dut, 12)


@cocotb.test()
async def test_stress_seed_4(dut):
    """Back-to-back frames as above with 10% ready gaps and a 300-cycle read latency, seed 4."""
    await stress(dut, 4)


@cocotb.test()
async def test_stress_reset_in_close_seed_23(dut):
    """Back-to-back frames on the small ring held now and then, with the reset after one frame's stop, during its
    close-out or dump, seed 23."""
    await stress(dut, 23, ring_size=4, buffer_length=256, holds=True, reset_late=True)


@cocotb.test()
async def test_stress_small_ring_seed_19(dut):
    """Back-to-back frames as above on a ring of four 256-byte buffers that the host holds now and then, so records
    are lost and frame close records wait for a buffer, seed 19."""
    await stress(dut, 19, ring_size=4, buffer_length=256, holds=True)


# Swap while a link is disabled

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
