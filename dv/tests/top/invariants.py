"""Timing-free frame checks of bx_top"""

from bisect import bisect_left, bisect_right
from collections import Counter

import scenario as sc
from model import coinc, lmode, lor, pipeline, regs, stream
from model import link as lk
from model.timebase import TIME_MASK, distance, unwrap

IDX = pipeline.STAGE

# Cycles from a packet's trailer until its last single or heartbeat has passed the time check
CHECK_LATENCY = 64
# Cycles the time base seen by the check may lag the one presented with the trailer
TIMEBASE_LAG = 4
LSB_PER_CYCLE = 326

LINK_ERROR_COUNTERS = ("CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "RANGE_ERRORS", "TIME_ERRORS")
REPLAYED_COUNTERS = ("SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "LOST_PACKETS", "LOST_SINGLES",
                     "RANGE_ERRORS")
CLASS_NAMES = ((coinc.PROMPT, "PROMPT"), (coinc.DELAYED, "DELAYED"))


def counter(name):
    return lk.LINK_COUNTER_NAMES.index(name)


class LinkReplay:
    """One link's traffic since reset, replayed without the time check and without swap completion.

    Every single that the block could accept is kept, calibrated with the bank its raw time selects. A single
    whose raw time precedes a pending swap's start keeps the old bank, because once the block has completed the
    swap such a single is either CALIB_LATE or, after the late check has expired, a time error.

    A kept single is sure to reach the merge unless it may fail the time check, may be CALIB_LATE, or lies more
    than HORIZON before the newest time of the items that may have come before it. The last rule holds only on a
    lane that neither stalls nor overflows, because both raise its floor past T - HORIZON.
    """

    def __init__(self, bench, link, limit, horizon):
        env = bench.env
        self.link = link
        self.rx = lk.LinkRx(link, bench.scanner.crystals_per_link, TIME_MASK, env.reset_timebase)
        banks = bench.banks()[link]
        banks.complete_swap = lambda timebase=None: None
        self.singles = []
        self.unsure = set()
        newest = env.reset_timebase
        # Count the time errors the block must make and those it may make
        self.sure = {"single": 0, "heartbeat": 0}
        self.possible = {"single": 0, "heartbeat": 0}
        sure_gap = limit + TIMEBASE_LAG * LSB_PER_CYCLE
        possible_gap = limit - CHECK_LATENCY * LSB_PER_CYCLE
        mark = bench.marks[link] if bench.marks else 0
        local_mask = bench.scanner.crystals_per_link - 1

        # Bound the time errors by the words sent around the counter read, because heartbeats still arrive
        before, after = bench.packet_spans[link]
        settled = env.sent[link][before - 1][2] - CHECK_LATENCY * LSB_PER_CYCLE if before else None

        for index, (word, last, timebase) in enumerate(env.sent[link]):
            banks.word(index)
            for item in self.rx.feed(word, last, timebase & TIME_MASK):
                kind = "heartbeat" if isinstance(item, lk.RxHeartbeat) else "single"
                gap = distance(item.time, timebase & TIME_MASK)
                self.sure[kind] += gap > sure_gap and settled is not None and timebase <= settled
                self.possible[kind] += gap > possible_gap and index < after
                if gap > sure_gap:
                    continue
                if kind == "heartbeat":
                    newest = max(newest, unwrap(item.time, timebase))
                    continue

                # Calibrate with the bank the raw time selects
                entry = banks.entry(item.crystal & local_mask, item.time, timebase)
                t_cal, e_cal, kept = entry.apply(item.time, item.energy)
                if not kept:
                    continue
                raw = unwrap(item.time, timebase)
                single = stream.Single(unwrap(t_cal, raw), link, item.crystal, e_cal, len(self.singles), raw,
                                       item.energy)
                unsure = (gap > possible_gap or single.time < newest - horizon
                          or (banks.swap_time is not None and raw < banks.swap_time))
                newest = max(newest, single.time)
                if index >= mark:
                    self.singles.append(single)
                    if unsure:
                        self.unsure.add(id(single))


def frame_slice(records, number):
    """Records from the end of the previous frame through the frame close of frame number."""
    start = 0
    for index, record in enumerate(records):
        if lmode.record_type(record) != lmode.FRAME_CLOSE:
            continue
        if lmode.decode(record)["frame"] == number:
            return records[start:index + 1]
        start = index + 1
    return records[start:]


async def error_counts(env, links):
    """WATCHDOG and the link error counters of every link."""
    names = ("WATCHDOG",) + LINK_ERROR_COUNTERS
    return [[await env.read(regs.link_counter(l, counter(name))) for name in names] for l in range(links)]


class CounterWatch:
    """Counters carried from frame to frame, and the interrupt sources they must raise.

    The counters are read on both sides of every INT_STATUS read and clear, so that an event landing between
    two reads is never blamed on the block.
    """

    def __init__(self, env, links):
        self.env = env
        self.links = links
        self.before = self.after = None
        self.overflows = [0] * links

    async def rebase(self):
        self.before = await error_counts(self.env, self.links)
        await self.env.write(regs.INT_STATUS, regs.IRQ_ALL & ~regs.IRQ_FRAME_DONE)
        self.after = await error_counts(self.env, self.links)

    @staticmethod
    def moved(old, new, column):
        if column is None:
            return any(a != b for row_old, row_new in zip(old, new) for a, b in zip(row_old[1:], row_new[1:]))
        return any(row_old[column] != row_new[column] for row_old, row_new in zip(old, new))

    async def check(self, check, number, lost, swap):
        now = await error_counts(self.env, self.links)
        status = await self.env.read(regs.INT_STATUS)
        later = await error_counts(self.env, self.links)

        # Check the sources that follow a counter
        for bit, name, column in ((regs.IRQ_LINK_WATCHDOG, "LINK_WATCHDOG", 0),
                                  (regs.IRQ_LINK_ERROR, "LINK_ERROR", None)):
            raised = bool(status & bit)
            if self.moved(self.after, now, column):
                check.true(f"frame {number}: {name} not raised although its counters moved", raised)
            if raised:
                check.true(f"frame {number}: {name} raised although no counter moved",
                           self.moved(self.before, later, column))

        # Check the sources that follow the frame
        check.true(f"frame {number}: BUFFER_DONE not raised", status & regs.IRQ_BUFFER_DONE)
        check.eq(f"frame {number}: LMODE_LOSS raised", bool(status & regs.IRQ_LMODE_LOSS), bool(lost))
        check.eq(f"frame {number}: SWAP_DONE raised", bool(status & regs.IRQ_SWAP_DONE), swap)
        for bit, name in ((regs.IRQ_ARM_REFUSED, "ARM_REFUSED"), (regs.IRQ_HIST_ERROR, "HIST_ERROR"),
                          (regs.IRQ_LMODE_ERROR, "LMODE_ERROR")):
            check.true(f"frame {number}: {name} raised without its cause", not status & bit)
        self.env.log.info("frame %d: INT_STATUS 0x%03x", number, status)


def check_link_conservation(check, replays, links):
    """Every single of a good packet is released or counted by exactly one drop counter."""
    for replay, counts in zip(replays, links):
        l = replay.link
        for name in REPLAYED_COUNTERS:
            check.eq(f"link {l} {name} vs its traffic", counts[counter(name)], replay.rx.counters[counter(name)])
        # TIME_ERRORS also counts heartbeats, so the singles' share is what the other counters leave
        accounted = sum(counts[counter(name)] for name in ("RANGE_ERRORS", "ENERGY_REJECTS", "CALIB_LATE",
                                                           "LATE_SINGLES", "RELEASED"))
        single_errors = counts[counter("SINGLES")] - accounted
        heartbeat_errors = counts[counter("TIME_ERRORS")] - single_errors
        check.log.info("link %d: time errors of %d singles (%d to %d from its traffic) and %d heartbeats (%d to %d)",
                       l, single_errors, replay.sure["single"], replay.possible["single"], heartbeat_errors,
                       replay.sure["heartbeat"], replay.possible["heartbeat"])
        check.true(f"link {l}: {single_errors} singles neither released nor counted as dropped, outside the "
                   f"{replay.sure['single']} to {replay.possible['single']} time errors of its traffic",
                   replay.sure["single"] <= single_errors <= replay.possible["single"])
        check.true(f"link {l}: {heartbeat_errors} heartbeat time errors left in TIME_ERRORS, outside the "
                   f"{replay.sure['heartbeat']} to {replay.possible['heartbeat']} of its traffic",
                   replay.sure["heartbeat"] <= heartbeat_errors <= replay.possible["heartbeat"])


def check_dump(check, dump, stage, links):
    """Dump copies of the counters against the registers read after frame done."""
    for index, (seen, now) in enumerate(zip(dump.stage, stage)):
        if index in (IDX["AFTER_STOP"], IDX["BETWEEN_FRAMES"], IDX["LMODE_ERRORS"]):
            check.true(f"dump stage counter {index}: {seen} above the later register value {now}", seen <= now)
        else:
            check.eq(f"dump stage counter {index}", seen, now)
    for l, (seen, now) in enumerate(zip(dump.links, links)):
        for j in range(16):
            check.true(f"dump link {l} counter {j}: {seen[j]} above the later register value {now[j]}",
                       seen[j] <= now[j])
    check.eq("per-crystal dump total vs MERGED", sum(dump.crystals.values()), stage[IDX["MERGED"]])


def binned_records(geometry, pairs):
    """Event records of the pairs that pass binning, with their binned form."""
    out = []
    for pair in pairs:
        item = lor.bin_pair(geometry, pair, [0, 0])
        if item is not None:
            out.append((lmode.event_record(item), item))
    return out


def possible_pairs(inside, window, delay, accept):
    """Every accepted pair the engines could emit from singles that may have reached the merge."""
    times = [s.time for s in inside]
    pairs = []
    for i, opener in enumerate(inside):
        j = i + 1
        while j < len(inside) and times[j] - opener.time <= window:
            if coinc.sector_accepted(accept, opener.link, inside[j].link):
                pairs.append(coinc.Pair(coinc.PROMPT, opener.time, opener, inside[j]))
            j += 1
    for single in inside:
        copy = stream.Single(single.time + delay, single.link, single.crystal, single.energy, single.arrival)
        for j in range(bisect_left(times, copy.time), bisect_right(times, copy.time + window)):
            if coinc.sector_accepted(accept, copy.link, inside[j].link):
                pairs.append(coinc.Pair(coinc.DELAYED, copy.time, copy, inside[j]))
    return pairs


def settled_pairs(merged, possible, settings, crowded):
    """Pairs that the merged singles must have given, whatever the singles that may or may not have joined them.

    A group whose window holds only merged singles is decided as the engine decides it. A take-all group whose
    window also holds singles of unknown fate still gives every accepted pair of merged singles, as long as all
    its possible partners stay below the window depth, because take-all decides each pair on its own. Under
    discard and highest such a group can give any of its pairs or none, so it is left out. The copies in crowded
    may have met the delay line full and give no expected pair.
    """
    times = [s.time for s in merged]
    keys = [s.key() for s in possible]
    possible_times = [s.time for s in possible]
    merged_ids = {id(s) for s in merged}
    unsettled = [s.time for s in possible if id(s) not in merged_ids]
    pairs, counters = [], [0] * 5
    depth, window, accept = settings.window_depth, settings.window, settings.sector_accept

    def settled(time):
        return bisect_left(unsettled, time) == bisect_right(unsettled, time + window)

    def take_all(opener, partners, most, policy, pair_class):
        if policy != coinc.TAKE_ALL or most >= depth:
            return
        pairs.extend(coinc.Pair(pair_class, opener.time, opener, partner) for partner in partners
                     if coinc.sector_accepted(accept, opener.link, partner.link))

    for i, opener in enumerate(merged):
        partners = []
        j = i + 1
        while j < len(merged) and times[j] - opener.time <= window:
            partners.append(merged[j])
            j += 1
        if settled(opener.time):
            coinc._decide(opener, partners, settings.prompt_policy, accept, depth, counters, coinc.PROMPT, pairs)
        else:
            most = bisect_right(possible_times, opener.time + window) - bisect_right(keys, opener.key())
            take_all(opener, partners, most, settings.prompt_policy, coinc.PROMPT)
    for single in merged:
        if id(single) not in crowded:
            copy = stream.Single(single.time + settings.delay, single.link, single.crystal, single.energy,
                                 single.arrival)
            partners = merged[bisect_left(times, copy.time):bisect_right(times, copy.time + window)]
            if settled(copy.time):
                coinc._decide(copy, partners, settings.delayed_policy, accept, depth, counters, coinc.DELAYED,
                              pairs)
            else:
                most = bisect_right(possible_times, copy.time + window) - bisect_left(possible_times, copy.time)
                take_all(copy, partners, most, settings.delayed_policy, coinc.DELAYED)
    return pairs


def delay_line_bounds(merged, possible, settings):
    """Fewest and most copies the delay line can drop, and the singles whose copy may be among them.

    When the copy of single i arrives, the engine's input floor is at most t_i, so every earlier copy j with
    t_j + DELAY + W above t_i and fewer than window_depth partners among the possible singles up to t_i is still
    waiting, if it was taken. At most delay_depth of those and copy i can be held, and the rest were dropped.
    A copy can meet a full line only when delay_depth earlier copies of possible singles lie within
    DELAY + W + DELAY_LINE_SLACK before it, the slack the model allows for the decision lag.
    """
    line, span, depth = settings.delay_depth, settings.delay + settings.window, settings.window_depth
    times = [s.time for s in merged]
    possible_times = [s.time for s in possible]
    fewest = 0
    start = 0
    for i, time in enumerate(times):
        while times[start] + span <= time:
            start += 1

        # Find the first copy of the window with fewer than depth partners, as later ones have fewer still
        low, high = start, i
        while low < high:
            middle = (low + high) // 2
            partners = bisect_right(possible_times, time) - bisect_left(possible_times, times[middle] + settings.delay)
            if partners < depth:
                high = middle
            else:
                low = middle + 1
        fewest = max(fewest, i - low + 1 - line)
    crowded = set()
    start = 0
    for i, time in enumerate(possible_times):
        while possible_times[start] + span + coinc.DELAY_LINE_SLACK < time:
            start += 1
        if i - start >= line:
            crowded.add(id(possible[i]))
    return fewest, len(crowded), crowded


def check_pairs(check, bench, frame, replays, disturbed, dump, stage, events):
    """List-mode events against the pairs of the singles that reached the merge, as far as the dump tells them.

    Returns the binned form of every possible event, and per class the records the settled groups must have given
    and the records any pair of possible singles could give.
    """
    settings, log = bench.settings, bench.env.log
    local_mask = bench.scanner.crystals_per_link - 1
    inside = sorted((s for r in replays for s in r.singles if frame.contains(s.time48)), key=stream.Single.key)
    unsure = set().union(*(r.unsure for r in replays))

    def crystal(single):
        return single.link, single.crystal & local_mask

    def sure(single):
        return id(single) not in unsure and single.link not in disturbed

    # Check each crystal's dump count against its possible and its sure singles
    possible = Counter(crystal(s) for s in inside)
    certain = Counter(crystal(s) for s in inside if sure(s))
    for key in set(possible) | set(dump.crystals):
        count = dump.crystals.get(key, 0)
        check.true(f"dump counts {count} singles of crystal {key}, outside the {certain[key]} sure and "
                   f"{possible[key]} possible to reach the merge", certain[key] <= count <= possible[key])

    # Take every sure single as merged, with the rest of a crystal the dump shows all merged or none merged
    every = {c for c in possible if dump.crystals.get(c, 0) == possible[c]}
    only_sure = {c for c in possible if c not in every and dump.crystals.get(c, 0) == certain[c]}
    merged = [s for s in inside if crystal(s) in every or sure(s)]
    reachable = [s for s in inside if crystal(s) not in only_sure or sure(s)]
    line_drops = stage[IDX["DELAY_LINE_DROPS"]]
    log.info("frame %d: %d singles could reach the merge, %d of them surely, %d merged as far as the dump tells, "
             "%d of unknown fate, %d delay-line drops", frame.number, len(inside), sum(certain.values()),
             len(merged), len(reachable) - len(merged), line_drops)

    # Check the delay line's drops against the copies that must and that can meet it full
    fewest, most, crowded = delay_line_bounds(merged, reachable, settings)
    log.info("frame %d: %d delay-line drops, %d to %d from the merged singles", frame.number, line_drops, fewest,
             most)
    check.true(f"DELAY_LINE_DROPS {line_drops} outside the {fewest} to {most} copies that must and that can meet "
               f"the line full", fewest <= line_drops <= most)
    check.true(f"DELAY_LINE_DROPS {line_drops} above MERGED {stage[IDX['MERGED']]}",
               line_drops <= stage[IDX["MERGED"]])

    # Check that every event is an accepted pair inside its window, written at most once
    candidates = binned_records(settings.geometry, possible_pairs(inside, settings.window, settings.delay,
                                                                  settings.sector_accept))
    allowed = Counter(record for record, _ in candidates)
    binned = dict(candidates)
    seen = Counter(events)
    for record, count in seen.items():
        if count > allowed[record]:
            check.true(f"event written {count} times, from {allowed[record]} pairs of singles that could reach "
                       f"the merge: {lmode.decode(record)}", False)

    # Check that every settled group gave its pairs, less the events list mode lost
    expected = Counter(record for record, _ in binned_records(
        settings.geometry, settled_pairs(merged, reachable, settings, crowded)))
    missing = expected - seen
    for cls, name in CLASS_NAMES:
        absent = [r for r in missing.elements() if lmode.decode(r)["pair_class"] == cls]
        lost = stage[IDX[f"LOST_{name}"]]
        check.true(f"{name}: {len(absent)} events of settled groups missing with {lost} lost, first "
                   f"{[lmode.decode(r) for r in absent[:2]]}", len(absent) <= lost)
    if len(merged) == len(reachable) and not line_drops:
        extra = seen - expected
        check.true(f"{sum(extra.values())} events beyond the pairs of the merged singles, first "
                   f"{[lmode.decode(r) for r in list(extra)[:2]]}", not extra)
    log.info("frame %d: %d events written, %d pairs possible, %d expected from settled groups", frame.number,
             len(events), len(candidates), sum(expected.values()))

    by_class = {}
    for cls, _ in CLASS_NAMES:
        by_class[cls] = (Counter({r: n for r, n in expected.items() if binned[r].pair_class == cls}),
                         Counter({r: n for r, n in allowed.items() if binned[r].pair_class == cls}))
    return binned, by_class


def check_pair_flow(check, stage, by_class):
    """Pairs leave the engines into binning drops or both outputs, and list mode writes or loses each event."""
    emitted = stage[IDX["PROMPT_PAIRS"]] + stage[IDX["DELAYED_PAIRS"]]
    dropped = stage[IDX["RING_DROPS"]] + stage[IDX["RADIAL_DROPS"]]
    delivered = sum(stage[IDX[f"RECORDS_{name}"]] + stage[IDX[f"LOST_{name}"]] for _, name in CLASS_NAMES)
    check.eq("PROMPT_PAIRS + DELAYED_PAIRS - RING_DROPS - RADIAL_DROPS vs events written + lost", emitted - dropped,
             delivered)
    for cls, name in CLASS_NAMES:
        expected, allowed = by_class[cls]
        total = stage[IDX[f"RECORDS_{name}"]] + stage[IDX[f"LOST_{name}"]]
        low, high = sum(expected.values()), sum(allowed.values())
        check.true(f"{name}: {total} events written + lost outside the {low} of settled groups and the {high} "
                   f"pairs of possible singles", low <= total <= high)


def check_histograms(check, bench, stage, events, binned, by_class):
    """Each counter holds its preload plus its pairs, saturated at 0xFFFF, with every increment past it counted.

    A counter's increments are at least its list-mode events and the pairs the settled groups gave it, and at most
    its events plus the class's lost events and the pairs any possible singles could give it.
    """
    for cls, name in CLASS_NAMES:
        base = sc.HIST_BASE_PROMPT if cls == coinc.PROMPT else sc.HIST_BASE_DELAYED
        initial = bench.hist_initial[cls]
        histogram = bench.histogram(base)
        lost = stage[IDX[f"LOST_{name}"]]
        saturated = stage[IDX[f"SATURATED_{name}"]]

        def addresses(records):
            out = Counter()
            for record, count in records.items():
                if record in binned and binned[record].pair_class == cls:
                    out[lor.address(base, binned[record].index)] += count
            return out

        written = addresses(Counter(events))
        expected, allowed = (addresses(records) for records in by_class[cls])
        problems = []
        fewest = most = 0
        for address in set(histogram) | set(initial) | set(written) | set(allowed):
            start, final = initial.get(address, 0), histogram.get(address, 0)
            low = max(written[address], expected[address])
            high = min(written[address] + lost, max(allowed[address], written[address]))
            fewest += max(0, start + low - 0xFFFF)
            most += max(0, start + high - 0xFFFF)
            if not min(start + low, 0xFFFF) <= final <= min(start + high, 0xFFFF):
                problems.append((hex(address), start, final, low, high))
        most = min(most, sum(max(0, initial.get(a, 0) + n - 0xFFFF) for a, n in written.items()) + lost)
        check.true(f"{name} histogram: {len(problems)} counters outside their preload plus the increments their "
                   f"pairs allow (address, preload, seen, fewest, most): {problems[:5]}", not problems)
        check.true(f"SATURATED_{name} {saturated} outside the {fewest} to {most} increments past 0xFFFF",
                   fewest <= saturated <= most)
        if saturated or fewest:
            check.log.info("%s: %d increments met a saturated counter, %d to %d from the counters and their pairs",
                           name, saturated, fewest, most)


def check_records(check, frame, records, stage):
    """Frame records and loss records of one frame."""
    kinds = Counter(lmode.record_type(r) for r in records)
    check.eq(f"frame {frame.number} close records", kinds[lmode.FRAME_CLOSE], 1)
    if not stage[IDX["LOST_OTHER"]]:
        check.eq(f"frame {frame.number} open records", kinds[lmode.FRAME_OPEN], 1)
    for record in records:
        fields = lmode.decode(record)
        if fields["type"] == "frame_open":
            check.eq("frame open record", (fields["start"], fields["stop"], fields["frame"]),
                     (frame.start & TIME_MASK, frame.stop & TIME_MASK, frame.number))
        if fields["type"] == "frame_close":
            check.eq("frame close record", (fields["stop"], fields["frame"], fields["lost_prompt"],
                                            fields["lost_delayed"]),
                     (frame.stop & TIME_MASK, frame.number, min(stage[IDX["LOST_PROMPT"]], lmode.SAT24),
                      min(stage[IDX["LOST_DELAYED"]], lmode.SAT24)))
    losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
    for key, name in (("prompt", "LOST_PROMPT"), ("delayed", "LOST_DELAYED"), ("other", "LOST_OTHER")):
        check.eq(f"loss records {key} total vs {name}", sum(d[key] for d in losses), stage[IDX[name]])
    for index, record in enumerate(records):
        if lmode.record_type(record) == lmode.LOSS:
            check.true("loss record not followed by a gate state record", index + 1 < len(records)
                       and lmode.record_type(records[index + 1]) == lmode.GATE_STATE)


async def check_frame(bench, frame, watch, swap):
    """Check one frame by the rules that hold whatever HORIZON, WATCHDOG_LIMIT and the memory timing."""
    env = bench.env
    check = sc.Checker(env.log)

    # Read the counters, the dump and the frame's records
    stage, links = await bench.read_counters()
    dump = bench.stats_dump()
    records = frame_slice(bench.ring.records(), frame.number)
    events = [r for r in records if lmode.record_type(r) == lmode.EVENT]
    lost = stage[IDX["LOST_PROMPT"]] + stage[IDX["LOST_DELAYED"]] + stage[IDX["LOST_OTHER"]]
    env.log.info("frame %d: %d merged, %d before start, %d after stop, %d records, %d lost", frame.number,
                 stage[IDX["MERGED"]], stage[IDX["BEFORE_START"]], stage[IDX["AFTER_STOP"]], len(records), lost)
    for l, counts in enumerate(links):
        env.log.info("link %d: %s", l, ", ".join(f"{name} {counts[j]}" for j, name in
                                                 enumerate(lk.LINK_COUNTER_NAMES) if counts[j]))

    # Check conservation, order, windows, sectors and the histogram sums
    settings = bench.settings
    replays = [LinkReplay(bench, l, settings.watchdog_limit, settings.horizon) for l in range(bench.scanner.links)]
    check_link_conservation(check, replays, links)
    sc.check_invariants(check, bench, stage, links, records, settings)
    check_dump(check, dump, stage, links)

    # Trust no lane floor on a link that has ever stalled, or that overflowed since the last frame
    disturbed = {l for l, counts in enumerate(links) if counts[counter("WATCHDOG")]
                 or counts[counter("OVERFLOWS")] != watch.overflows[l]}
    watch.overflows = [counts[counter("OVERFLOWS")] for counts in links]

    # Check the pairs and the histograms behind them
    binned, by_class = check_pairs(check, bench, frame, replays, disturbed, dump, stage, events)
    check_pair_flow(check, stage, by_class)
    check_histograms(check, bench, stage, events, binned, by_class)

    # Check the records, the ring and the memory ports
    check_records(check, frame, records, stage)
    for problem in bench.ring.status_problems(bench.cfg.idle_timeout) + bench.ring.check_buffers():
        check.true(problem, False)
    check.eq("RING_PRODUCER vs producer index in memory", await env.read(regs.RING_PRODUCER),
             bench.ring.produced())
    sc.memory_violations(check, env)
    for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER"):
        check.eq(f"{name} register", await env.read(getattr(regs, name)), stage[IDX[name]])

    # Check that the frame has let go and raised what it owes
    status = await env.read(regs.STATUS)
    check.eq(f"frame {frame.number} STATUS ARMED, OPEN and CLOSING",
             status & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), 0)
    await watch.check(check, frame.number, lost, swap)
    await watch.rebase()
    return check, stage, events
