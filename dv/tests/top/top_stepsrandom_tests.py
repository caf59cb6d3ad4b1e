"""Constrained-random time base steps of bx_top"""

import random
import time
from dataclasses import dataclass, field

import numpy as np

import cocotb

import invariants
import scenario as sc
import top_random_tests as random_tests
from env import Env, watchdog
from model import lmode, regs, stats, stimulus
from model.link import TIME_ERRORS, TREADY_LOW
from model.timebase import LSB_PS, TIME_MASK
from top_support import (HOLD_KINDS, IDX, LINKS, LSB_PER_CYCLE, HeldBench, MemoryHold, ScheduledTimeBase,
                         arm_frame, every_link_inside, frame_records, wait_for_cycle)

HALF_RANGE = 1 << 47
FULL_RANGE = 1 << 48
# Largest forward step in one cycle
STEP_MAX = HALF_RANGE - 1
# Largest total of the steps inside an open frame, so its time tags stay few
INSIDE_TOTAL_MAX = 1 << 36
# Largest step of a loaded episode, the range of its Poisson single rate on the loaded link, per LSB, and the range
# of its frame length in cycles, long enough that the load fills the held pipeline and its lane holds its input
LOADED_STEP_MAX = 1 << 46
LOADED_RATES = (1.8e-3, 2.2e-3)
LOADED_FRAME_CYCLES = (900, 1200)

# Seeds fixed before the first run. Seeds 3301 and 3323 take the steps of one frame or gap past 2^48, and seeds
# 3343, 3356 and 3371 each run one loaded episode in place of a stop episode.
SEEDS = (3301, 3307, 3314, 3323, 3338, 3343, 3356, 3371)
WRAP_SEEDS = (3301, 3323)
LOADED_SEEDS = (3343, 3356, 3371)

CUTS = (32, 40, 48)
# Cycles before a step in which no link may hand over a word, because its checks take a later time base
STEP_QUIET = 8
LEAD_LSB = 40_000
RING_SIZE = 16
BUFFER_LENGTH = 1024
DUMP_CYCLES = 3 * stats.dump_beats(LINKS, stimulus.Scanner.crystals_per_link)
DONE_LIMIT = 30_000 + DUMP_CYCLES


@dataclass
class Episode:
    kind: str
    steps: list
    holds: list
    runs: list
    frame_cycles: int
    pairs: int
    single_rate: float
    run_single_rate: float
    memory: str = None
    hold_from_arm: bool = True
    release_step: int = None
    release_delay: int = 0
    # Share of the frame that has passed at the first step of a stop episode
    stop_fraction: float = 1.0
    # Link and Poisson single rate per LSB of a loaded episode
    loaded_link: int = None
    loaded_rate: float = 0.0


@dataclass
class Draw:
    seed: int
    cut: int
    watchdog_limit: int
    hist_latency: int
    ready_busy: int
    episodes: list = field(default_factory=list)


def draw_steps(rand, low, high, size_max):
    """Forward steps, each from 1 to size_max LSB, adding up to a total drawn from low to high."""
    total = rand.randint(low, high)
    steps = [min(int(2 ** rand.uniform(8, 44)), size_max) for _ in range(rand.randint(1, 4))]
    while sum(steps) < total:
        left = total - sum(steps)
        kind = rand.choice(("large", "edge", "fixed"))
        if kind == "large":
            size = int(2 ** rand.uniform(40, 47))
        elif kind == "edge":
            size = size_max - rand.randint(0, 1 << 21)
        else:
            size = 1 << 44
        size = max(1, min(size, size_max, left))
        if left <= size_max and rand.random() < 0.25:
            size = left
        steps.append(size)
    rand.shuffle(steps)
    return steps


def draw_moves(rand, count, after_low=60, after_high=500):
    """Hold before each step (None for a run) and the run after it, in cycles."""
    holds = [rand.randint(10, 200) if rand.random() < 0.7 else None for _ in range(count)]
    runs = [rand.randint(after_low, after_high) for _ in range(count)]
    return holds, runs


def draw_episode(rand, kind, wrap):
    if kind in ("stop", "between"):
        low = FULL_RANGE if wrap else HALF_RANGE
        steps = draw_steps(rand, low + 1, low + (1 << 46), STEP_MAX)
    elif kind == "loaded":
        steps = draw_steps(rand, FULL_RANGE + 1, FULL_RANGE + (1 << 46), LOADED_STEP_MAX)
    elif kind == "ahead":
        steps = draw_steps(rand, HALF_RANGE + 1, FULL_RANGE - (1 << 30), STEP_MAX)
    else:
        steps = draw_steps(rand, 1 << 20, INSIDE_TOTAL_MAX, 1 << 34)
    holds, runs = draw_moves(rand, len(steps))
    episode = Episode(kind, steps, holds, runs, frame_cycles=rand.randint(300, 1200), pairs=rand.randint(20, 60),
                      single_rate=rand.choice((0.0, 1e6, 3e6)), run_single_rate=rand.choice((0.0, 0.3e6, 1e6)))
    if kind != "between" or rand.random() < 0.5:
        episode.memory = rand.choice(HOLD_KINDS + ("both",))
        episode.hold_from_arm = kind != "between" and rand.random() < 0.8
        episode.release_step = len(steps)
        if rand.random() < 0.25:
            episode.release_step = rand.randrange(len(steps) // 2, len(steps))
        episode.release_delay = rand.randint(0, 300)
    if kind == "stop":
        # Fill the engines and lanes of most stop episodes, so that singles wait in the lanes through the steps
        episode.pairs = rand.randint(40, 100)
        if rand.random() < 0.2:
            episode.memory = None
    episode.stop_fraction = rand.uniform(0.6, 1.3)
    if kind == "loaded":
        # Hold the histogram memory from the arm through every step, and send heartbeats only between the steps
        episode.memory = "hist"
        episode.hold_from_arm = True
        episode.release_step = len(steps)
        episode.run_single_rate = 0.0
        episode.loaded_link = rand.randrange(LINKS)
        episode.loaded_rate = rand.uniform(*LOADED_RATES)
        episode.frame_cycles = rand.randint(*LOADED_FRAME_CYCLES)
    return episode


def draw(seed):
    rand = random.Random(seed * 7919 + 17)
    plan = Draw(seed, cut=rand.choice(CUTS), watchdog_limit=rand.choice((100_000, 250_000)),
                hist_latency=rand.choice((20, 60, 120)), ready_busy=rand.choice((0, 0, 10, 25)))
    wrap = seed in WRAP_SEEDS

    # Draw two stop episodes in every seed, one other kind by seed, and one more of any kind, and put a loaded
    # episode in place of the second stop episode of a loaded seed
    others = ("inside", "ahead", "between")
    kinds = ["stop", others[SEEDS.index(seed) % 3] if seed in SEEDS else rand.choice(others), "stop"]
    kinds.append(rand.choice(("stop", "between", "ahead", "inside")))
    if seed in LOADED_SEEDS:
        kinds[2] = "loaded"
    rand.shuffle(kinds)
    plan.episodes = [draw_episode(rand, kind, wrap) for kind in kinds]
    return plan


def describe(plan):
    yield (f"cut {plan.cut} cycles, WATCHDOG_LIMIT {plan.watchdog_limit}, histogram read latency "
           f"{plan.hist_latency}, ready low {plan.ready_busy}%")
    for index, episode in enumerate(plan.episodes):
        hold = "no memory hold" if episode.memory is None else (
            f"memory hold {episode.memory} from {'the arm' if episode.hold_from_arm else 'the traffic'} to "
            f"{episode.release_delay} cycles after step {episode.release_step}")
        yield (f"episode {index}: {episode.kind}, {len(episode.steps)} steps adding up to 0x{sum(episode.steps):x} "
               f"LSB (largest 0x{max(episode.steps):x}), frame of {episode.frame_cycles} cycles with {episode.pairs} "
               f"pairs, {hold}")
        if episode.kind == "loaded":
            yield (f"episode {index}: link {episode.loaded_link} loaded with {episode.loaded_rate:.2e} singles per "
                   f"LSB up to the first step")


class SteppedRing(sc.RingHost):
    """Descriptor ring that also checks the completion reason of every returned buffer."""

    checked = 0
    status_problems = random_tests.RandomRing.status_problems


class SteppedBench(HeldBench):
    """Bench whose link enables never change and whose model judges the words that waited in a full receive buffer
    at the end of the wait."""

    def __init__(self, env, cfg):
        super().__init__(env, cfg)
        self.judge_waits = True

    def changed_links(self):
        return ()


class Segment:
    """A stretch of module traffic planned across holds and steps of the time base.

    Each step is taken half a packet cut after a cut, and no single is stamped in the two cuts before it, so the
    last packets before a step are heartbeats whose checks are done when the time base steps.
    """

    def __init__(self, env, cut, first, holds, steps, runs, lead=0, tail=0):
        self.env = env
        self.cut = cut
        self.first = first
        timebase = env.timebase
        phase = cut // 2
        cursor = first + lead
        self.step_cycles = []
        self.windows = []
        for hold, lsb, run in zip(holds, steps, runs):
            start = cursor + (hold or 0)
            step = start + (phase - (start - first)) % cut
            quiet_from = min(step - (hold or 0), step - phase - cut) - cut
            if hold:
                timebase.hold(step - hold, step - 1)
            timebase.step(step, lsb)
            self.step_cycles.append(step)
            self.windows.append((quiet_from, step))
            cursor = step + max(run, cut)
        self.last = cursor + tail

    def clock(self, cycle):
        return self.env.timebase.at(cycle)

    def stamp_ranges(self, first=None, last=None):
        """Stamp ranges of the segment's runs from cycle first to cycle last, clear of every step."""
        first = self.first + self.cut if first is None else first
        last = self.last if last is None else last
        ranges = []
        begin = self.clock(first)
        for quiet_from, step in self.windows:
            if step < first:
                continue
            if quiet_from > first:
                end = min(self.clock(quiet_from), self.clock(last)) - stimulus.DISORDER
                if end > begin:
                    ranges.append((begin, end))
            begin = max(begin, self.clock(step))
        end = self.clock(last) - stimulus.DISORDER
        if end > begin:
            ranges.append((begin, end))
        return ranges

    def plan(self, bench, rng, events):
        module = stimulus.ModuleModel(bench.scanner, rng, cut_cycles=self.cut)
        module.sequence = self.env.sequence
        self.env.queue_plan(module.plan(events, self.clock, self.first, self.last))
        self.env.log.info("segment of cycles %d to %d planned with %d events, steps in cycles %s", self.first,
                          self.last, len(events), self.step_cycles)

    async def watch_steps(self, problems):
        """Note every step before which a link still handed over a word."""
        env = self.env
        for step in self.step_cycles:
            await wait_for_cycle(env, step - STEP_QUIET)
            sent = [len(words) for words in env.sent]
            await wait_for_cycle(env, step)
            busy = [link for link in range(env.links) if len(env.sent[link]) != sent[link]]
            if busy:
                problems.append(f"links {busy} handed over words in the {STEP_QUIET} cycles before the step in "
                                f"cycle {step}, so the model cannot time their checks")
            env.log.info("time base stepped in cycle %d to 0x%012x", step, env.timebase.now & TIME_MASK)


def phantom(bench, rng, ranges, pairs_per_lsb, single_rate):
    events = []
    for begin, end in ranges:
        events += bench.phantom(rng, begin, end, pairs_per_lsb / 8e-12, single_rate)[0]
    return events


async def hold_memory(env, hold, start_cycle, stop_cycle):
    if start_cycle is not None:
        await wait_for_cycle(env, start_cycle)
        hold.start()
    await wait_for_cycle(env, stop_cycle)
    hold.stop()


async def arm(bench, watch, lead, length):
    """Arm the next frame with its start lead LSB ahead of the time base, lead counted from the first write."""
    env = bench.env
    await watch.rebase()
    bench.zero_histograms()
    bench.released_at_arm = await bench.released()
    start = env.timebase.now + lead
    return await arm_frame(bench, start, start + length)


async def run_episode(bench, rng, plan, episode, index, check, watch):
    env = bench.env
    cut = plan.cut
    frame = None
    hold = MemoryHold(env, episode.memory) if episode.memory else None
    what = f"episode {index} ({episode.kind})"
    frame_lsb = int(episode.frame_cycles * LSB_PER_CYCLE)
    pairs_per_lsb = episode.pairs / frame_lsb

    # Count the cycles of tready low on a loaded link from here
    if episode.kind == "loaded":
        tready_low = await env.read(regs.link_counter(episode.loaded_link, TREADY_LOW))

    # Arm the frame, from which a hold of the memory can start
    if episode.kind != "between":
        lead = LEAD_LSB + int(120 * LSB_PER_CYCLE)
        length = frame_lsb
        if episode.kind == "ahead":
            runs = sum(max(run, cut) + (hold_cycles or 0) + cut for hold_cycles, run in
                       zip(episode.holds, episode.runs))
            lead += sum(episode.steps) + int(runs * LSB_PER_CYCLE)
        if episode.kind == "inside":
            runs = sum(max(run, cut) + cut for run in episode.runs)
            length += sum(episode.steps) + int(runs * LSB_PER_CYCLE)
        frame = await arm(bench, watch, lead, length)
    if hold and episode.hold_from_arm:
        hold.start()

    # Lay out the steps after the frame's traffic, or around it
    first = env.cycle + 2
    lead = 0
    if episode.kind in ("stop", "loaded", "inside"):
        lead = int((frame.start - env.timebase.now) / LSB_PER_CYCLE)
    if episode.kind in ("stop", "loaded"):
        lead += int(episode.frame_cycles * episode.stop_fraction) + 50
    elif episode.kind == "inside":
        lead += episode.frame_cycles // 3
    segment = Segment(env, cut, first, episode.holds, episode.steps, episode.runs, lead=lead, tail=300)

    # Run on past the stop of a frame that the steps lead up to or lie in
    if episode.kind in ("ahead", "inside"):
        short = frame.stop - segment.clock(segment.last)
        segment.last += max(0, int(short / LSB_PER_CYCLE)) + 400
        if episode.kind == "ahead":
            check.true(f"{what}: the steps end 0x{segment.clock(segment.step_cycles[-1]) - frame.start:x} LSB past "
                       f"the start", segment.clock(segment.step_cycles[-1]) < frame.start - LEAD_LSB // 2)

    # Plan the traffic
    def singles(ranges):
        return [event for begin, end in ranges
                for event in stimulus.singles(rng, bench.scanner, episode.run_single_rate, begin, end)]

    if episode.kind in ("stop", "loaded"):
        events = phantom(bench, rng, segment.stamp_ranges(last=segment.step_cycles[0]), pairs_per_lsb,
                         episode.single_rate)
        events += singles(segment.stamp_ranges(first=segment.step_cycles[0]))
    elif episode.kind == "inside":
        events = phantom(bench, rng, segment.stamp_ranges(), pairs_per_lsb, episode.single_rate)
    elif episode.kind == "ahead":
        ranges = segment.stamp_ranges()
        events = phantom(bench, rng, [(max(begin, frame.start - 100_000), end) for begin, end in ranges
                                      if end > frame.start - 100_000], pairs_per_lsb, episode.single_rate)
        events += singles(ranges)
    else:
        events = singles(segment.stamp_ranges())

    # Load one link up to the first step of a loaded episode
    if episode.kind == "loaded":
        rate = episode.loaded_rate / (LSB_PS * 1e-12)
        load = [event for begin, end in segment.stamp_ranges(last=segment.step_cycles[0])
                for event in stimulus.singles(rng, bench.scanner, rate, begin, end, link_list=[episode.loaded_link])]
        env.log.info("%s: %d singles on link %d before the first step", what, len(load), episode.loaded_link)
        events += load
    segment.plan(bench, rng, events)

    # Release the memory at its drawn point
    holder = None
    if hold:
        release_at = (segment.step_cycles[episode.release_step] if episode.release_step < len(segment.step_cycles)
                      else segment.last) + episode.release_delay
        start_at = None if episode.hold_from_arm else segment.first + (segment.step_cycles[0] - segment.first) // 2
        holder = cocotb.start_soon(hold_memory(env, hold, start_at, release_at))

    # Take the steps
    problems = []
    await segment.watch_steps(problems)
    for problem in problems:
        check.true(f"{what}: {problem}", False)
    await env.wait_until(env.links_idle, segment.last - env.cycle + 4000, f"{what}: end of the planned traffic")
    if holder is not None:
        await holder
    env.log.info("%s: steps done at cycle %d, time base 0x%012x", what, env.cycle, env.timebase.now & TIME_MASK)

    # Log the held inputs and time errors of every link so far
    for link in range(env.links):
        env.log.info("%s: link %d TREADY_LOW %d, TIME_ERRORS %d", what, link,
                     await env.read(regs.link_counter(link, TREADY_LOW)),
                     await env.read(regs.link_counter(link, TIME_ERRORS)))

    # Check that the loaded lane held its input
    if episode.kind == "loaded":
        link = episode.loaded_link
        low = (await env.read(regs.link_counter(link, TREADY_LOW)) - tready_low) & 0xFFFFFFFF
        env.log.info("%s: tready of link %d low in %d cycles", what, link, low)
        check.true(f"{what}: tready of link {link} never low, so its lane never held its input", low > 0)
    if frame is None:
        await env.wait_cycles(400)
        return 0
    await env.wait_irq(regs.IRQ_FRAME_DONE, DONE_LIMIT)
    env.log.info("%s: frame %d done at cycle %d", what, frame.number, env.cycle)
    await env.wait_cycles(300 + bench.cfg.horizon // 300)
    await bench.ring.poll()
    loss_allowed = episode.memory in ("both", "lmode")
    return await check_frame(bench, frame, watch, check, what, loss_allowed)


async def final_frame(bench, rng, plan, check, watch):
    """Arm a frame after every step with singles and pairs on every link."""
    env = bench.env
    frame_cycles = 2500
    frame = await arm(bench, watch, LEAD_LSB + int(120 * LSB_PER_CYCLE), int(frame_cycles * LSB_PER_CYCLE))
    first = env.cycle + 2
    lead = int((frame.start - env.timebase.now) / LSB_PER_CYCLE)
    segment = Segment(env, plan.cut, first, [], [], [], lead=lead + frame_cycles, tail=400)
    events = phantom(bench, rng, segment.stamp_ranges(), 80 / (frame_cycles * LSB_PER_CYCLE), 2e6)
    segment.plan(bench, rng, events)
    await env.wait_irq(regs.IRQ_FRAME_DONE, DONE_LIMIT + segment.last - env.cycle)
    await env.wait_until(env.links_idle, 4000, "end of the last frame's traffic")
    await env.wait_cycles(300 + bench.cfg.horizon // 300)
    await bench.ring.poll()
    return await check_frame(bench, frame, watch, check, "frame after the steps", every_link=True)


async def check_frame(bench, frame, watch, check, what, loss_allowed=False, every_link=False):
    """Compare the frame with the model exactly when the model can time every single, and otherwise check it by
    the timing-free rules. Return the singles the model merges."""
    env = bench.env

    # Predict from every word sent up to the counter reads, which PACKETS is compared against
    stage, links = await bench.read_counters()
    prediction = bench.predict(frame)
    if prediction.at_risk:
        env.log.info("%s: %d singles of timing-dependent fate, checked by the timing-free rules", what,
                     len(prediction.at_risk))
        sub, stage, _ = await invariants.check_frame(bench, frame, watch, False)
        records = invariants.frame_slice(bench.ring.records(), frame.number)
    else:
        sub = sc.Checker(env.log)
        records = frame_records(bench, frame)
        lost = stage[IDX["LOST_PROMPT"]] + stage[IDX["LOST_DELAYED"]] + stage[IDX["LOST_OTHER"]]
        if lost:
            env.log.info("%s: %d records lost, list mode checked as an ordered subset of the model's", what, lost)
            random_tests.check_lossy(sub, bench, prediction, stage, links, records)
        else:
            sc.check_exact(sub, bench, prediction, stage, links, records)
        sc.check_invariants(sub, bench, stage, links, records, bench.settings)
        sc.check_stats(sub, bench, prediction, stage, links)
        sc.memory_violations(sub, env)
        for problem in bench.ring.status_problems(bench.cfg.idle_timeout) + bench.ring.check_buffers():
            sub.true(problem, False)
        if every_link:
            every_link_inside(sub, what, prediction, env.links)
    check.errors += [f"{what}: {error}" for error in sub.errors]

    # Expect no loss unless the list-mode memory was held, because the ring has room for every record
    if not loss_allowed:
        for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER"):
            check.eq(f"{what}: {name} with the list-mode memory never held", stage[IDX[name]], 0)
    closes = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
    if check.eq(f"{what}: frame close records", len(closes), 1):
        check.eq(f"{what}: frame close loss totals", (closes[0]["lost_prompt"], closes[0]["lost_delayed"]),
                 (stage[IDX["LOST_PROMPT"]], stage[IDX["LOST_DELAYED"]]))
    status = await env.read(regs.STATUS)
    check.eq(f"{what}: STATUS ARMED, OPEN and CLOSING", status & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), 0)
    env.log.info("%s: MERGED %d (model %d), PROMPT_PAIRS %d (model %d), DELAYED_PAIRS %d (model %d), %d records, "
                 "%d mismatches so far", what, stage[IDX["MERGED"]], prediction.stage[IDX["MERGED"]],
                 stage[IDX["PROMPT_PAIRS"]], prediction.stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]],
                 prediction.stage[IDX["DELAYED_PAIRS"]], len(records), len(check.errors))
    return prediction.stage[IDX["MERGED"]]


def budget(plan):
    cycles = 40_000
    for episode in plan.episodes:
        cycles += sum((hold or 0) + max(run, plan.cut) + 2 * plan.cut for hold, run in
                      zip(episode.holds, episode.runs))
        cycles += 2 * episode.frame_cycles + DONE_LIMIT // 2 + 3000
    return 2 * cycles + 20_000


async def run_seed(dut, seed):
    wall = time.monotonic()
    plan = draw(seed)
    env = Env(dut, links=LINKS, seed=seed)
    for line in describe(plan):
        env.log.info("seed %d: %s", seed, line)

    async def body():
        cfg = sc.Config(watchdog_limit=plan.watchdog_limit, ring_size=RING_SIZE, buffer_length=BUFFER_LENGTH)
        bench = SteppedBench(env, cfg)
        bench.ring = SteppedRing(env, RING_SIZE, BUFFER_LENGTH)
        env.hist.latency = plan.hist_latency
        env.set_busy(plan.ready_busy)
        await bench.bring_up()
        env.timebase = ScheduledTimeBase(env)
        env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)
        rng = np.random.default_rng(seed)
        check = sc.Checker(env.log)
        watch = invariants.CounterWatch(env, LINKS)
        merged = 0
        for index, episode in enumerate(plan.episodes):
            merged += await run_episode(bench, rng, plan, episode, index, check, watch)
            env.log.info("episode %d done at cycle %d after %.0f s", index, env.cycle, time.monotonic() - wall)
        merged += await final_frame(bench, rng, plan, check, watch)
        check.true("the model merges no single in any frame", merged > 0)
        env.log.info("seed %d: %d cycles, %.0f s", seed, env.cycle, time.monotonic() - wall)
        check.finish()

    await watchdog(body(), budget(plan), f"test_steps_seed_{seed}")


@cocotb.test()
async def test_steps_seed_3301(dut):
    """Random time base steps of seed 3301, past 2^48 in one frame or gap."""
    await run_seed(dut, 3301)


@cocotb.test()
async def test_steps_seed_3307(dut):
    """Random time base steps of seed 3307."""
    await run_seed(dut, 3307)


@cocotb.test()
async def test_steps_seed_3314(dut):
    """Random time base steps of seed 3314."""
    await run_seed(dut, 3314)


@cocotb.test()
async def test_steps_seed_3323(dut):
    """Random time base steps of seed 3323, past 2^48 in one frame or gap."""
    await run_seed(dut, 3323)


@cocotb.test()
async def test_steps_seed_3338(dut):
    """Random time base steps of seed 3338."""
    await run_seed(dut, 3338)


@cocotb.test()
async def test_steps_seed_3343(dut):
    """Random time base steps of seed 3343, with one link loaded while the histogram memory holds the lanes."""
    await run_seed(dut, 3343)


@cocotb.test()
async def test_steps_seed_3356(dut):
    """Random time base steps of seed 3356, with a loaded episode."""
    await run_seed(dut, 3356)


@cocotb.test()
async def test_steps_seed_3371(dut):
    """Random time base steps of seed 3371, with a loaded episode."""
    await run_seed(dut, 3371)
