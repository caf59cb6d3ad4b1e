"""Independent checks of the top-level tests"""

import dataclasses

from . import coinc, lmode, lor, stimulus
from . import link as lk
from .timebase import TIME_MASK, sext, unwrap

ENGINE_NAMES = ("GROUPS", "PAIRS", "MULTIPLES", "REJECTS", "OVERFLOWS")
# Crystals per link of the 4-link bench build
CRYSTALS_PER_LINK = 8192
# Cycles from a packet's trailer until its last single has moved the lane's newest time
STALL_LATENCY = 48


# Read the table by its bit rule, not coinc.sector_accepted, so a table transposed in the model and the RTL fails.
def accepted(table, a, b):
    return bool(table[min(a, b)] >> max(a, b) & 1)


# Group by the specification's rule instead of coinc, so a grouping fault shared by the model and the RTL fails.
def decide(opener, partners, policy, table, depth, counts):
    """Count one group by the grouping rule, and return the partners that pair with the opener."""
    k = len(partners)
    if k == 0:
        return []
    counts["GROUPS"] += 1
    if k >= depth:
        counts["OVERFLOWS"] += 1
        return []
    if k >= 2:
        counts["MULTIPLES"] += 1
        if policy == coinc.DISCARD:
            return []
    good = [p for p in partners if accepted(table, opener.link, p.link)]
    counts["REJECTS"] += k - len(good)
    if k >= 2 and policy == coinc.HIGHEST and good:
        good = [max(good, key=lambda p: (p.energy, -partners.index(p)))]
    counts["PAIRS"] += len(good)
    return good


# Pair in merge order with the DELAY copy, not by coinc.prompt and coinc.delayed, to check the engines of both.
def expected_engines(placed, window, delay, depth, table, prompt_policy, delayed_policy):
    """Engine counters and pairs of the singles as placed, in stream order (time, link, placement)."""
    stream = sorted(placed, key=lambda s: (s.time, s.link))
    prompt = dict.fromkeys(ENGINE_NAMES, 0)
    delayed = dict.fromkeys(ENGINE_NAMES, 0)
    pairs = []
    for i, opener in enumerate(stream):
        partners = [s for s in stream[i + 1:] if s.time - opener.time <= window]
        pairs += [(0, opener, p) for p in decide(opener, partners, prompt_policy, table, depth, prompt)]
    for single in stream:
        copy = dataclasses.replace(single, time=single.time + delay)
        partners = [s for s in stream if 0 <= s.time - copy.time <= window]
        pairs += [(1, copy, p) for p in decide(copy, partners, delayed_policy, table, depth, delayed)]
    return prompt, delayed, pairs


# Bin by the specification's formula instead of lor.tof_bin, so a binning fault shared by the model and the RTL fails.
def spec_bin(tof, width, bins):
    n = 2 * tof + bins * width
    return 0 if n < 0 else min(n // (2 * width), bins - 1)


# Index by the Sinogram index rules, not lor.bin_pair, so an addressing fault shared by the model and the RTL fails.
def spec_index(settings, crystal_a, crystal_b, tof, plane=None):
    """Sinogram index of a canonical pair, or its drop reason ("ring" or "radial"). The plane comes from RING_DIFF
    unless it is given."""
    g = settings.geometry
    bits = g.local_bits

    def place(crystal):
        ring, transaxial = g.crystal_map[crystal & ((1 << bits) - 1)]
        ta = g.module_base[crystal >> bits] + transaxial
        return ring, ta - g.transaxial_count if ta >= g.transaxial_count else ta

    (ring_a, ta), (ring_b, tb) = place(crystal_a), place(crystal_b)
    if plane is None:
        entry = g.ring_diff[ring_b - ring_a + 256]
        if not entry >> 31:
            return "ring"
        plane = (sext(entry & 0x3FFFF, 18) + ring_a + ring_b) % (1 << 18)

    # Fold the view and radial offset
    views = g.transaxial_count // 2
    s, q = ta + tb, views - abs(ta - tb)
    if s >= g.transaxial_count:
        s, q = s - g.transaxial_count, -q
    half = (g.radial_bins - 1) // 2
    if abs(q) > half:
        return "radial"
    tof_bin = spec_bin(tof, g.tof_width, g.tof_bins)
    return ((plane * views + (s >> 1)) * g.radial_bins + q + half) * g.tof_bins + tof_bin


# The model keeps only the plane after its modulo, so the signed sum is rebuilt here.
def plane_sums(geometry, binned):
    """Signed plane sums of binned pairs, before the modulo, with their class."""
    out = []
    for item in binned:
        ring_a, _ = lor.locate(geometry, item.crystal_a)
        ring_b, _ = lor.locate(geometry, item.crystal_b)
        offset = sext(geometry.ring_diff[ring_b - ring_a + 256], 18)
        out.append((offset + ring_a + ring_b, item.pair_class))
    return out


# Drop by the geometry rules instead of lor.bin_pair, so a drop fault shared by the model and the RTL fails.
def spec_drop(bench, crystal_a, crystal_b):
    """Drop reason of a pair by the Geometry rules (None when kept)."""
    cpl = bench.scanner.crystals_per_link
    columns = bench.scanner.columns
    geometry = bench.settings.geometry
    positions = []
    for crystal in sorted((crystal_a, crystal_b)):
        link, local = divmod(crystal, cpl)
        ta = link * columns + local % columns
        positions.append((local // columns, ta % geometry.transaxial_count))
    (ring_a, ta), (ring_b, tb) = positions
    if ring_b - ring_a in bench.cfg.invalid_deltas:
        return "RING_DROPS"
    n = geometry.transaxial_count
    q = n // 2 - abs(ta - tb)
    if ta + tb >= n:
        q = -q
    if abs(q) > (geometry.radial_bins - 1) // 2:
        return "RADIAL_DROPS"
    return None


# Calibrate by the formula, not CalibEntry.apply, so a clamp or window fault shared by the model and the RTL fails.
def calibrated_energy(fields, raw):
    """Calibrated energy of a raw energy under the entry fields, and whether the window keeps it."""
    total = (raw * fields["energy_gain"] >> 10) + fields["energy_offset"]
    energy = min(max(total, 0), 1023)
    return energy, fields["window_low"] <= energy <= fields["window_high"]


# The model calibrates forward only, so the stimulus is stamped by inverting each bank.
def stamped_for_swap(bench, events, start):
    """Stamp events as their crystals would, so that either bank takes its own time offset back out."""
    out = []
    for event in events:
        link, local = divmod(event.crystal, bench.scanner.crystals_per_link)
        raw = event.time - bench.calib[link][local].time_offset
        new = event.time - bench.shadow[link][local].time_offset
        out.append(stimulus.Event(new if new >= start else raw, event.crystal, event.energy))
    return out


# The model calibrates forward only, so the stimulus is stamped by inverting each bank.
def delayed_by_crystal(bench, event, swap_time):
    """Stamp an event as its crystal would, so that calibration takes the time offset back out."""
    link, local = divmod(event.crystal, CRYSTALS_PER_LINK)
    raw = event.time - bench.calib[link][local].time_offset
    if swap_time is not None:
        new = event.time - bench.shadow[link][local].time_offset
        if new >= swap_time:
            raw = new
    return stimulus.Event(raw, event.crystal, event.energy)


# The model gives no cycles, so the entry cycle comes from the stall rule.
def crossing_cycle(env, newest, limit):
    """First cycle in which the time base presented is more than limit past the newest time of a lane."""
    cycle = env.cycle
    while env.timebase_of_cycle(cycle) - newest <= limit:
        cycle += 1
    return cycle


# The model does not size buffers from a descriptor, so the length rule is applied here.
def buffer_size(length):
    """Bytes the block takes from a descriptor length field."""
    return (length & 0xFFFFE0) or 32


# The model cannot know which events a full ring loses, because the buffer return has no specified latency.
def with_losses(prediction, seen, frame, edges=()):
    """Return the model's records as a frame that lost events writes them, and the events lost by class. The model's
    events missing from seen are the lost ones. The first record written after each run of them gets a loss record
    and a gate state record in front of it, and the frame close record carries the totals."""
    kept = iter(r for r in seen if lmode.record_type(r) == lmode.EVENT)
    wanted = next(kept, None)
    records, lost, run = [], [0, 0], [0, 0]
    for record in prediction.records:
        kind = lmode.record_type(record)
        if kind == lmode.EVENT and record != wanted:
            pair_class = lmode.decode(record)["pair_class"]
            lost[pair_class] += 1
            run[pair_class] += 1
            continue
        if kind == lmode.EVENT:
            wanted = next(kept, None)
        if kind == lmode.FRAME_CLOSE:
            record = lmode.frame_close_record(frame.stop, frame.number, *lost)

        # Report the run just ended in front of the record
        if any(run):
            time = lmode.record_time(record)
            levels = lmode.gate_levels_at(edges, frame.start + frame.elapsed(time))
            records += [lmode.loss_record(run[0], run[1], 0, frame.number), lmode.gate_state_record(time, levels)]
            run = [0, 0]
        records.append(record)
    return records, lost


# Cut the records here instead of with lmode.held_close, so a fault in the model's close handling fails.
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


# The model does not count watchdog stalls, so their number is bounded from the stall rule.
def watchdog_bounds(env, link, limit):
    """Fewest and most stalls of one link since reset, replayed from the words it was sent.

    The lane enters a stall when the time base runs more than the limit past N, its newest accepted time, and
    any accepted single or heartbeat ends it. A gap whose lag at the next accepted packet's trailer is already
    past the limit is a sure stall. One whose lag stays below the limit even STALL_LATENCY cycles after that
    trailer is surely none, and one in between may go either way.
    """
    rx = lk.LinkRx(link, CRYSTALS_PER_LINK, limit, env.reset_timebase)
    newest = env.reset_timebase
    sure = possible = 0
    for word, last, timebase in env.sent[link]:
        items = [item for item in rx.feed(word, last, timebase & TIME_MASK)
                 if isinstance(item, (lk.RxSingle, lk.RxHeartbeat))]
        if not items:
            continue
        lag = timebase - newest
        if lag > limit:
            sure += 1
        elif lag + STALL_LATENCY * 326 > limit:
            possible += 1
        newest = unwrap(items[-1].time, timebase)
    lag = env.timebase.now - newest
    if lag + STALL_LATENCY * 326 > limit:
        possible += 1
    return sure, sure + possible


# The model has no histogram size, and the draw needs it before any model is built.
def histogram_counters(transaxial_count, radial_bins, tof_bins, planes):
    return planes * (transaxial_count // 2) * radial_bins * tof_bins


# Compare list mode with the true pairs of the stimulus, so a pairing fault shared by the model and the RTL fails.
def check_true_pairs(check, env, events, truth, frame, crystals_per_link):
    """Check that every true pair inside the frame is a prompt event with its TOF, and return their count."""
    found = {(e["crystal_a"], e["crystal_b"], e["tof"]) for e in events if e["pair_class"] == coinc.PROMPT}
    inside = missing = 0
    for t1, c1, t2, c2 in truth:
        if not (frame.contains(t1 & TIME_MASK) and frame.contains(t2 & TIME_MASK)):
            continue
        if c1 // crystals_per_link == c2 // crystals_per_link:
            continue
        inside += 1
        (ta, a), (tb, b) = sorted(((t1, c1), (t2, c2)), key=lambda item: item[1])
        missing += (a, b, tb - ta) not in found
    env.log.info("true pairs inside the frame: %d, %d of them missing from list mode", inside, missing)
    check.eq("true pairs missing from list mode with their TOF", missing, 0)
    return inside
