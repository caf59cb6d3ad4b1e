"""Reference model self-tests"""

import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import calib, coinc, link as lk, lmode, lor, pipeline, stats, stimulus, stream  # noqa: E402
from model.timebase import TIME_MASK, TimeBase, extend, precedes, sext  # noqa: E402

LINKS = 4
C = 8192


def rx(link=0, limit=250000, timebase=1 << 40):
    return lk.LinkRx(link, C, limit, timebase)


def feed(receiver, words, timebase=1 << 40):
    out = []
    for word, last in words:
        out += receiver.feed(word, last, timebase)
    return out


# CRC
def test_crc_matches_zlib():
    assert zlib.crc32(b"123456789") == 0xCBF43926
    rng = np.random.default_rng(1)
    for _ in range(50):
        words = [int(w) for w in rng.integers(0, 2**63, int(rng.integers(1, 32)), dtype=np.uint64)]
        raw = b"".join(w.to_bytes(8, "little") for w in words)
        assert lk.crc32_words(words) == zlib.crc32(raw)


def test_crc_byte_order():
    # bits 7:0 of the header go first
    word = 0x0102030405060708
    assert lk.crc32_words([word]) == zlib.crc32(bytes([8, 7, 6, 5, 4, 3, 2, 1]))


# Receive checks
def test_good_packet_and_sequence():
    r = rx(link=2)
    t = 1 << 40
    s = [(2 * C + 5, 300, t & 0xFFFFFFFFF), (2 * C + 6, 301, (t + 100) & 0xFFFFFFFFF)]
    out = feed(r, lk.singles_packet(7, s))
    assert [o.time for o in out] == [t, t + 100]
    assert r.counters[lk.PACKETS] == 1 and r.counters[lk.SINGLES] == 2
    # skip two sequence numbers
    feed(r, lk.heartbeat_packet(10, t + 200))
    assert r.counters[lk.SEQUENCE_GAPS] == 1 and r.counters[lk.LOST_PACKETS] == 2
    # wrap of the sequence number is not a gap
    feed(r, lk.heartbeat_packet(11, t + 300))
    assert r.counters[lk.SEQUENCE_GAPS] == 1


def test_sequence_modular_gap():
    r = rx()
    feed(r, lk.heartbeat_packet(0xFFFE, 1 << 40))
    feed(r, lk.heartbeat_packet(0x0001, 1 << 40))
    assert r.counters[lk.LOST_PACKETS] == 2


def test_crc_error_counts_lost_singles():
    r = rx()
    t = 1 << 40
    words = lk.singles_packet(1, [(5, 1, t), (6, 1, t), (7, 1, t)], crc_xor=1)
    assert feed(r, words) == []
    assert r.counters[lk.CRC_ERRORS] == 1 and r.counters[lk.LOST_SINGLES] == 3
    # expected sequence unchanged: the next good packet sets it
    feed(r, lk.heartbeat_packet(40, t))
    assert r.counters[lk.SEQUENCE_GAPS] == 0


@pytest.mark.parametrize("kind", ["sync", "type0", "type4", "count31", "epoch_count", "early_last", "late_last"])
def test_framing_errors_resync(kind):
    r = rx()
    t = 1 << 40
    if kind == "sync":
        bad = lk.singles_packet(1, [(5, 1, t)], sync=0xB0C4)
    elif kind == "type0":
        bad = lk.packet(0, 1, [5])
    elif kind == "type4":
        bad = lk.packet(4, 1, [5])
    elif kind == "count31":
        bad = lk.packet(1, 1, [5] * 31)
    elif kind == "epoch_count":
        bad = lk.packet(2, 1, [1, 2])
    elif kind == "early_last":
        bad = lk.singles_packet(1, [(5, 1, t), (6, 1, t)])
        bad[1] = (bad[1][0], 1)
    else:
        bad = lk.singles_packet(1, [(5, 1, t)])
        bad[-1] = (bad[-1][0], 0)
        bad.append((0x1234, 1))
    feed(r, bad)
    # words after an early tlast are taken as a new packet and fail again
    assert r.counters[lk.FRAMING_ERRORS] == (2 if kind == "early_last" else 1)
    out = feed(r, lk.singles_packet(2, [(9, 1, t)]))
    assert [o.crystal for o in out] == [9]
    assert r.counters[lk.PACKETS] == 1


def test_range_and_time_errors():
    r = rx(link=1, limit=1000)
    t = 1 << 40
    s = [(0 * C + 3, 1, t), (1 * C + 3, 1, t + 1001), (1 * C + 4, 1, t + 1000)]
    out = feed(r, lk.singles_packet(1, s), timebase=t)
    assert [o.crystal for o in out] == [C + 4]
    assert r.counters[lk.RANGE_ERRORS] == 1 and r.counters[lk.TIME_ERRORS] == 1
    assert r.counters[lk.SINGLES] == 3


def test_epoch_sets_reference():
    now = (6 << 36) - 1000
    r = rx(timebase=now - 1000)
    feed(r, lk.epoch_packet(1, 6), timebase=now)
    assert r.reference == 6 << 36
    out = feed(r, lk.singles_packet(2, [(1, 1, (1 << 36) - 50)]), timebase=now)
    assert out[0].time == (6 << 36) - 50


# Time extension and order
def test_extension():
    ref = 0x123_4567_89AB
    assert extend(ref & 0xFFFFFFFFF, ref) == ref
    assert extend((ref + 1000) & 0xFFFFFFFFF, ref) == ref + 1000
    assert extend((ref - 1000) & 0xFFFFFFFFF, ref) == ref - 1000
    # exactly 2^35 away extends downwards
    assert extend((ref + (1 << 35)) & 0xFFFFFFFFF, ref) == ref - (1 << 35)
    assert extend((ref + (1 << 35) - 1) & 0xFFFFFFFFF, ref) == ref + (1 << 35) - 1
    # wrap of 48 bits
    assert extend(5, TIME_MASK - 10) == (TIME_MASK - 10 + 16) & TIME_MASK


def test_precedes():
    assert precedes(1, 2) and not precedes(2, 1) and not precedes(5, 5)
    assert precedes(TIME_MASK, 0)
    assert precedes(0, (1 << 47) - 1) and not precedes(0, 1 << 47)


def test_timebase_accumulator():
    tb = TimeBase(0)
    assert [tb.tick() for _ in range(4)] == [325, 651, 976, 1302]


# Calibration
def test_calibration_formula():
    e = calib.CalibEntry(time_offset=-3, energy_gain=1100, energy_offset=-7, window_low=400, window_high=600)
    assert calib.CalibEntry.unpack(e.pack()) == e
    assert e.apply(100, 500) == (97, 530, True)
    assert e.apply(0, 0)[0] == TIME_MASK - 2
    assert e.apply(1, 1023)[1:] == (1023, False)
    assert calib.CalibEntry(energy_offset=-100).apply(0, 50)[1] == 0


def test_bank_swap_rule():
    banks = calib.CalibBanks()
    old, new = calib.CalibEntry(time_offset=1), calib.CalibEntry(time_offset=2)
    banks.active[0] = old
    banks.write_shadow(0, new)
    banks.arm_swap(1000)
    assert banks.entry(0, 999) is old
    assert banks.entry(0, 1000) is new
    banks.complete_swap()
    assert banks.entry(0, 5) is new and banks.shadow[0] is old


# Grouping
def _s(time, link, energy=400, arrival=0):
    return stream.Single(time, link, link * C + 1, energy, arrival)


def test_prompt_grouping():
    accept = coinc.default_accept(LINKS)
    st = [_s(0, 0), _s(500, 1), _s(501, 2), _s(2000, 0), _s(2100, 0), _s(5000, 1), _s(5400, 2, 300),
          _s(5450, 3, 350)]
    pairs, c = coinc.prompt(st, 500, coinc.TAKE_ALL, accept, 32)
    got = [(p.first.time, p.second.time) for p in pairs]
    # window edge inside: 0 pairs with 500 but not 501
    assert got == [(0, 500), (500, 501), (5000, 5400), (5000, 5450), (5400, 5450)]
    # groups: 0,500,2000(same sector),5000(k=2),5400 -> 5
    assert c == [5, 5, 1, 1, 0]
    pairs, c = coinc.prompt(st, 500, coinc.HIGHEST, accept, 32)
    assert [(p.first.time, p.second.time) for p in pairs][2] == (5000, 5450)
    pairs, c = coinc.prompt(st, 500, coinc.DISCARD, accept, 32)
    assert len(pairs) == 3 and c[coinc.REJECTS] == 1


def test_highest_tie_earliest():
    st = [_s(0, 0, 400), _s(10, 1, 300), _s(20, 2, 300)]
    pairs, _ = coinc.prompt(st, 500, coinc.HIGHEST, coinc.default_accept(LINKS), 32)
    assert (pairs[0].first.time, pairs[0].second.time) == (0, 10)


def test_overflow_depth():
    st = [_s(i, i % 4) for i in range(5)]
    _, c = coinc.prompt(st, 500, coinc.TAKE_ALL, coinc.default_accept(LINKS), 4)
    # opener 0 has k=4 >= M
    assert c[coinc.OVERFLOWS] == 1 and c[coinc.GROUPS] == 4 and c[coinc.MULTIPLES] == 2


def test_delayed_grouping():
    st = [_s(0, 0), _s(12500, 1), _s(13000, 2), _s(13001, 3)]
    pairs, c = coinc.delayed(st, 500, 12500, coinc.TAKE_ALL, coinc.default_accept(LINKS), 32)
    assert [(p.first.time, p.second.time) for p in pairs] == [(12500, 12500), (12500, 13000)]
    assert pairs[0].pair_class == coinc.DELAYED


# Binning
def test_tof_bin_edges():
    assert lor.tof_bin(-20, 40, 13) == 6
    assert lor.tof_bin(19, 40, 13) == 6
    assert lor.tof_bin(20, 40, 13) == 7
    assert lor.tof_bin(-21, 40, 13) == 5
    assert lor.tof_bin(-261, 40, 13) == 0
    assert lor.tof_bin(-500, 40, 13) == 0
    assert lor.tof_bin(500, 40, 13) == 12
    assert lor.tof_bin(0, 40, 1) == 0
    # even bin count: zero sits on an edge
    assert lor.tof_bin(0, 40, 4) == 2 and lor.tof_bin(-1, 40, 4) == 1


def _geometry():
    g = lor.Geometry(transaxial_count=8, radial_bins=5, tof_width=40, tof_bins=3, local_bits=13)
    g.module_base = [0, 4, 0, 0] + [0] * 20
    g.crystal_map = {k: (k >> 2, k & 3) for k in range(16)}
    g.ring_diff = {d + 256: lor.ring_entry(abs(d) <= 1, 10) for d in range(-3, 4)}
    return g


def test_sinogram_hand_worked():
    g = _geometry()
    # crystal a: link 0 local 1 (ring 0, ta 1); b: link 1 local 6 (ring 1, ta 4 + 2 = 6)
    a = stream.Single(1000, 0, 1, 400, 0)
    b = stream.Single(1010, 1, C + 6, 410, 0)
    drops = [0, 0]
    item = lor.bin_pair(g, coinc.Pair(0, 1000, b, a), drops)
    # canonical a is the lower crystal; tof = 1010 - 1000
    assert (item.crystal_a, item.crystal_b, item.tof) == (1, C + 6, 10)
    # s = 7, q = 4 - 5 = -1, view 3, radial -1 + 2 = 1, plane 10 + 0 + 1 = 11, bin = (20 + 120) // 80 = 1
    assert (item.plane, item.view, item.radial, item.tof_bin) == (11, 3, 1, 1)
    assert item.index == ((11 * 4 + 3) * 5 + 1) * 3 + 1
    assert lor.address(0x100, item.index) == 0x100 + 2 * item.index


def test_sinogram_wrap_and_drops():
    g = _geometry()
    drops = [0, 0]
    # ta 3 and ta 6: s = 9 -> 1, q = -(4 - 3) = -1
    a = stream.Single(0, 0, 3, 400, 0)
    b = stream.Single(0, 1, C + 2, 400, 0)
    item = lor.bin_pair(g, coinc.Pair(0, 0, a, b), drops)
    assert (item.view, item.radial) == (0, 1)
    # ta 1 and ta 2: q = 4 - 1 = 3 > h
    c = stream.Single(0, 0, 2, 400, 0)
    assert lor.bin_pair(g, coinc.Pair(0, 0, a, c), drops) is None and drops == [0, 1]
    # ring difference 2 is invalid
    d = stream.Single(0, 1, C + 8 + 2, 400, 0)
    assert lor.bin_pair(g, coinc.Pair(0, 0, a, d), drops) is None and drops == [1, 1]


def test_canonical_equal_crystal_keeps_opener():
    a = stream.Single(0, 0, 3, 400, 0)
    b = stream.Single(30, 0, 3, 410, 1)
    assert lor.canonical(coinc.Pair(0, 0, a, b)) == (a, b)
    assert lor.canonical(coinc.Pair(0, 0, b, a)) == (b, a)
    # one crystal with itself always has |q| = V > h
    drops = [0, 0]
    assert lor.bin_pair(_geometry(), coinc.Pair(0, 0, a, b), drops) is None and drops == [0, 1]


# Records
def test_record_round_trip():
    b = lor.Binned(1, 0xABCDEF012345, 0x3FFFF, 12, 1023, 5, -500, 40, 0, 0, 0, 0)
    d = lmode.decode(lmode.event_record(b))
    assert (d["time"], d["crystal_a"], d["crystal_b"], d["energy_a"], d["energy_b"], d["tof"], d["tof_bin"],
            d["pair_class"]) == (0xABCDEF012345, 0x3FFFF, 12, 1023, 5, -500, 40, 1)
    assert lmode.unused_bits_clear(lmode.event_record(b))
    assert lmode.decode(lmode.frame_close_record(5, 3, 1 << 30, 7))["lost_prompt"] == (1 << 24) - 1


def test_time_tags_in_records():
    f = stream.Frame(1000, 1000 + 3 * lmode.TAG_PERIOD, 4)
    ev = lor.Binned(0, 1000 + lmode.TAG_PERIOD, 1, 2, 3, 4, 0, 0, 0, 0, 0, 0)
    recs = [lmode.decode(r)["type"] for r in lmode.frame_records(f, [ev])]
    assert recs == ["frame_open", "time_tag", "event", "time_tag", "frame_close"]


# Gate
def test_frame_gate():
    f = stream.Frame(1000, 2000)
    st = [_s(t, 0) for t in (10, 999, 1000, 1999, 2000, 5000)]
    inside, c = stream.gate(st, f)
    assert [s.time for s in inside] == [1000, 1999]
    assert c == [2, 2, 0, 2]


def test_merge_order():
    lanes = [[_s(5, 0, arrival=0), _s(3, 0, arrival=1)], [_s(3, 1, arrival=0), _s(5, 1, arrival=1)],
             [_s(3, 2, arrival=0), _s(3, 2, arrival=1)]]
    lanes[2][1].crystal = 99
    merged = stream.merge(lanes)
    assert [(s.time, s.link, s.arrival) for s in merged] == [(3, 0, 1), (3, 1, 0), (3, 2, 0), (3, 2, 1),
                                                           (5, 0, 0), (5, 1, 1)]


# Whole pipeline on a phantom
def test_pipeline_phantom():
    rng = np.random.default_rng(5)
    scanner = stimulus.Scanner()
    t0 = (1 << 36) - 2_000_000
    begin, end = t0 + 20000, t0 + 4_000_000
    evs, truth = stimulus.pairs(rng, scanner, 2e6, begin, end, [(0.0, 0.0, 1), (50.0, 20.0, 2)])
    evs += stimulus.singles(rng, scanner, 1e6, begin, end)
    module = stimulus.ModuleModel(scanner, rng)
    tbf = lambda c: t0 + (651 * c) // 2  # noqa: E731
    plans = module.plan(evs, tbf, 0, 14000)
    words = {l: [] for l in range(4)}
    for l, plan in plans.items():
        for cycle, pkt in zip(plan.cycles, plan.packets):
            words[l] += [(w, last, tbf(cycle)) for w, last in pkt]
    settings = pipeline.Settings()
    g = settings.geometry
    g.transaxial_count, g.radial_bins, g.tof_bins = scanner.transaxial_count, 31, 7
    g.module_base = [scanner.module_base(l) for l in range(4)] + [0] * 20
    g.crystal_map = {k: scanner.map_entry(k) for k in scanner.locals()}
    g.ring_diff = {d + 256: lor.ring_entry(True, 0) for d in range(-3, 4)}
    banks = []
    for _ in range(4):
        b = calib.CalibBanks()
        b.active = {k: calib.CalibEntry(window_low=0, window_high=1023) for k in scanner.locals()}
        banks.append(b)
    frame = stream.Frame(begin + 100000, end - 100000, 1)
    p = pipeline.predict(settings, [words[l] for l in range(4)], banks, frame)
    assert not p.at_risk
    assert sum(c[lk.PACKETS] for c in p.link_counters) == sum(len(pl.packets) for pl in plans.values())
    assert sum(len(l) for l in p.lanes) == len(evs)
    assert all(p.merged[i].key() <= p.merged[i + 1].key() for i in range(len(p.merged) - 1))
    # every true pair inside the frame with both ends kept shows up with its TOF
    found = {(b.crystal_a, b.crystal_b, b.event_time) for b in p.binned}
    assert p.stage[3] == len(p.inside) and len(p.binned) > 50
    hits = 0
    for t1, c1, t2, c2 in truth:
        if frame.contains(min(t1, t2)) and frame.contains(max(t1, t2)):
            a, b = (c1, c2) if c1 < c2 else (c2, c1)
            hits += (a, b, min(t1, t2)) in found
    assert hits > 0.8 * len(p.binned) * 0.5
    for b in p.binned:
        assert abs(b.tof) <= settings.window
    assert p.hist_prompt.total() + p.hist_prompt.saturated == p.stage[20]


# Lane swap rule
def test_bank_swap_lane_completion():
    old, new = calib.CalibEntry(time_offset=1), calib.CalibEntry(time_offset=2)
    banks = calib.CalibBanks(horizon=100, watchdog_limit=100000)
    banks.active[0] = old
    banks.schedule_swap(5000, 3, {0: new})
    banks.word(2)
    assert banks.select(0, 4999, 4000) == (old, False)
    banks.word(3)
    # pending: the raw time selects the bank
    assert banks.select(0, 4999, 4000) == (old, False)
    assert banks.select(0, 5000, 4000) == (new, False)
    banks.observe(5099, 4100)
    assert banks.completions == 0
    banks.observe(5100, 4100)
    assert banks.completions == 1
    # completed: a raw time before S is late, shortly after completion it is timing dependent
    assert banks.select(0, 4999, 4100) == (None, True)
    assert banks.at_risk
    banks.at_risk.clear()
    assert banks.select(0, 4999, 4100 + banks.RISK_LSB) == (None, True) and not banks.at_risk
    assert banks.select(0, 5000, 4100) == (new, False)
    # the late check expires at twice the watchdog limit past S
    assert banks.select(0, 4999, 5000 + 199999)[1]
    assert banks.select(0, 4999, 5000 + 200000) == (new, False)
    assert banks.select(0, 4000, 5000 + 200001) == (new, False)


def test_bank_swap_arm_ends_late_check():
    banks = calib.CalibBanks(horizon=0, watchdog_limit=10**6)
    banks.active[0], banks.shadow[0] = calib.CalibEntry(1), calib.CalibEntry(2)
    banks.arm_swap(100)
    banks.observe(100, 0)
    assert banks.select(0, 99, 1000)[1]
    banks.arm_swap(500)
    assert banks.select(0, 99, 1000) == (banks.active[0], False)


def test_bank_swap_long_times():
    # S just below the wrap of 2^48, decided on long times and not on serial order
    banks = calib.CalibBanks(horizon=0, watchdog_limit=1000)
    old, new = calib.CalibEntry(time_offset=1), calib.CalibEntry(time_offset=2)
    banks.active[0], banks.shadow[0] = old, new
    swap = TIME_MASK - 10
    banks.arm_swap(swap)

    # Pending: the raw time selects the bank
    assert banks.select(0, swap - 5, swap + 10) == (old, False)
    assert banks.select(0, swap, swap + 10) == (new, False)

    # A floor at S completes the swap, and a raw time before S is late until the expiry
    banks.observe(swap - 1, None)
    assert banks.completions == 0
    banks.observe(swap, None)
    assert banks.completions == 1
    assert banks.select(0, swap - 5, swap + 20)[1]

    # With the time base 2^47 past S a raw time after S keeps the new bank, where serial order puts it before S
    timebase = swap + (1 << 47) + 100
    raw = (swap + (1 << 47) + 5) & TIME_MASK
    assert precedes(raw, swap)
    assert banks.select(0, raw, timebase) == (new, False)


def test_bank_swap_after_steps_while_pending():
    # Steps of the time base 2^47 + 2^44 past S with the lane floor still behind S, as the unit bench runs them
    banks = calib.CalibBanks(horizon=100, watchdog_limit=100000)
    old, new = calib.CalibEntry(time_offset=1), calib.CalibEntry(time_offset=2)
    banks.active[0], banks.shadow[0] = old, new
    base = 0x0E40_0000_0000
    swap = base + 40000
    banks.arm_swap(swap)
    banks.observe(base - 5000, base)
    timebase = base + (1 << 47) + (1 << 44)
    raws = [(timebase - n * 500) & TIME_MASK for n in range(20)]
    assert all(precedes(raw, swap) for raw in raws)
    assert all(banks.select(0, raw, timebase) == (new, False) for raw in raws)
    assert banks.completions == 0

    # The stall's synthetic heartbeat then completes the swap, past the late check's expiry
    banks.stall(timebase)
    assert banks.completions == 1 and banks.late_time is None
    assert banks.select(0, raws[0], timebase) == (new, False)


def test_stalled_lane_completes_swap_after_step():
    # After a step of 2^47 - 500 LSB every new time reads as before T, so only the stall's synthetic heartbeats
    # can carry T past S
    settings = pipeline.Settings()
    old, new = calib.CalibEntry(time_offset=1), calib.CalibEntry(time_offset=2)
    banks = calib.CalibBanks(settings.horizon, settings.watchdog_limit)
    banks.active[0] = old
    start = 1 << 40
    swap_time = start + 90000
    banks.schedule_swap(swap_time, 0, {0: new})
    model = pipeline.LinkModel(settings, 0, banks, start)
    sent = 0

    def send(words, timebase):
        nonlocal sent
        for word, last in words:
            model.feed(word, last, timebase, index=sent)
            sent += 1

    # Arm the swap with a heartbeat before the step
    send(lk.heartbeat_packet(0, start + 2000), start + 10000)
    assert banks.swap_time == swap_time and banks.completions == 0

    # Step past S and send a single from the new time base
    stepped = start + 20000 + (1 << 47) - 500
    assert not precedes(stepped, swap_time) and not precedes(stepped - settings.watchdog_limit, swap_time)
    send(lk.singles_packet(1, [(0, 500, stepped)]), stepped)
    assert banks.swap_time is None and banks.completions == 1
    assert model.singles[-1].time48 == (stepped + 2) & TIME_MASK

    # Take the new bank once the time base is 2^47 past S, where raw times read as before S
    later = stepped + 200000
    assert precedes(later & TIME_MASK, swap_time)
    send(lk.singles_packet(2, [(0, 500, later)]), later)
    assert model.rx.counters[lk.CALIB_LATE] == 0
    assert model.singles[-1].time48 == (later + 2) & TIME_MASK


# Reorder capacity
def test_lane_overflow_and_late():
    lane = [_s(1000 + i, 0, arrival=i) for i in range(40)]
    assert stream.reorder(lane, 10240, depth=32) == ([], 8, [])
    assert stream.reorder(lane[:32], 10240, depth=32) == ([], 0, [])

    # A single behind the newest time by more than HORIZON and the margin is late
    behind = _s(1000 + 39 - 10240 - stream.LATE_MARGIN - 1, 0, arrival=40)
    late, overflows, at_risk = stream.reorder(lane[32:] + [behind], 10240, depth=32)
    assert late == [behind] and overflows == 0 and at_risk == []

    # An overflow raises the floor, so a later single before the released one is late
    raised = _s(1000, 0, arrival=41)
    late, overflows, at_risk = stream.reorder(lane + [raised], 10240, depth=32)
    assert overflows == 8 and late == [raised]


# Gate tags
def test_gate_edges_and_levels():
    edges = lmode.gate_edges([(100, 0x1), (150, 0x1), (200, 0x3), (300, 0x0)])
    assert [(e.stamp, e.levels, e.changed) for e in edges] == [(100, 1, 1), (200, 3, 2), (300, 0, 3)]
    assert lmode.gate_levels_at(edges, 99) == 0
    assert lmode.gate_levels_at(edges, 200) == 3
    assert lmode.gate_levels_at(edges, 299) == 3


def test_gate_tags_in_records():
    start = 1000
    f = stream.Frame(start, start + 2 * lmode.TAG_PERIOD, 2)
    tag_time = start + lmode.TAG_PERIOD
    events = [lor.Binned(0, t, 1, 2, 3, 4, 0, 0, 0, 0, 0, 0) for t in (start + 10, tag_time, tag_time + 5)]
    edges = lmode.gate_edges([(start - 50, 0x2), (start + 10, 0x3), (tag_time, 0x1), (tag_time + 6, 0x0),
                              (f.stop, 0x4)])
    recs = [lmode.decode(r) for r in lmode.frame_records(f, events, edges=edges)]
    kinds = [(r["type"], r.get("time")) for r in recs[1:-1]]
    assert kinds == [("gate_tag", start + 10), ("event", start + 10), ("time_tag", tag_time),
                     ("gate_tag", tag_time), ("event", tag_time), ("event", tag_time + 5),
                     ("gate_tag", tag_time + 6)]
    tags = [r for r in recs if r["type"] == "gate_tag"]
    assert [(t["levels"], t["changed"]) for t in tags] == [(3, 1), (1, 2), (0, 1)]
    assert all(lmode.unused_bits_clear(r) for r in lmode.frame_records(f, events, edges=edges))


def test_gate_tags_on_long_times():
    # An edge stamped almost 2^48 LSB before the start reads inside by elapsed time only
    start = (1 << 48) + 1000
    f = stream.Frame(start, start + 100000, 3)
    edges = lmode.gate_edges([(1500, 0x1), (start + 500, 0x0)])
    short = [lmode.decode(r)["type"] for r in lmode.frame_records(f, [], edges=edges)]
    assert short == ["frame_open", "gate_tag", "gate_tag", "frame_close"]
    exact = [lmode.decode(r) for r in lmode.frame_records(f, [], edges=edges, long_times=True)]
    assert [(r["type"], r.get("time")) for r in exact[1:-1]] == [("gate_tag", (start + 500) & TIME_MASK)]


# Statistics
def test_stats_layout_and_counts():
    inside = [_s(10, 1), _s(20, 1), _s(30, 3)]
    counts = stats.per_crystal(inside, C)
    assert counts == {(1, 1): 2, (3, 1): 1}
    assert stats.dump_beats(24, 8192) == 24628
    base = 0x1000
    assert stats.crystal_address(base, 4, C, 2, 5) == base + 4 * (2 * C + 5)
    assert stats.link_counter_address(base, 4, C, 1, 3) == base + 16 * C + 64 + 12
    assert stats.stage_counter_address(base, 4, C, 7) == base + 16 * C + 256 + 28
    memory = {}

    def read(address, length):
        return bytes(memory.get(address + i, 0) for i in range(length))

    for (l, k), n in counts.items():
        for i, b in enumerate(n.to_bytes(4, "little")):
            memory[stats.crystal_address(base, 4, C, l, k) + i] = b
    memory[stats.stage_counter_address(base, 4, C, 3)] = 9
    dump = stats.Dump(read, base, 4, C)
    assert dump.crystals == counts and dump.stage[3] == 9 and dump.links[0] == [0] * 16


# Link disable and enable
def _singles(sequence, times, link=0):
    return lk.singles_packet(sequence, [(link * C + 7, 400, t & 0xFFFFFFFFF) for t in times])


def _wait(timebase):
    return lk.Wait(timebase, timebase, timebase)


def test_waited_words_take_their_time_check_late():
    # The last three payload words wait in the receive buffer while the time base steps 2^48 and runs on 400,000 LSB
    t0 = 1 << 40
    r = rx(limit=100000, timebase=t0)
    words = _singles(0, [t0 - 3000 + 100 * n for n in range(6)])
    later = _wait(t0 + (1 << 48) + 400000)
    out = []
    for index, (word, last) in enumerate(words):
        out += r.feed(word, last, t0, waited=later if 4 <= index < 7 else None)
    assert [item.time for item in out] == [t0 - 3000 + 100 * n for n in range(3)]
    assert r.counters[lk.TIME_ERRORS] == 3 and r.stalled

    # Across exactly 2^48 with no run of the time base they pass, because the time check's distance is modular
    r = rx(limit=100000, timebase=t0)
    out = []
    wrap = _wait(t0 + (1 << 48))
    for index, (word, last) in enumerate(words):
        out += r.feed(word, last, t0, waited=wrap if 4 <= index < 7 else None)
    assert len(out) == 6 and r.counters[lk.TIME_ERRORS] == 0
    assert [item.waited for item in out[3:]] == [wrap] * 3


def test_buffer_waits_keep_payload_words_only():
    # Thirty heartbeat packets fill words 0 to 89, and the header and payload of a 31st fill words 90 and 91
    words = []
    for n in range(31):
        words += [(w, last, 1000 * (3 * n + i)) for i, (w, last) in enumerate(lk.heartbeat_packet(n, 5000 * n))]
    words = words[:92] + [(word, last, 200_000 + 1000 * i) for i, (word, last, _) in enumerate(words[92:])]
    held, open_words = lk.buffered_words(words, 92)
    assert open_words == 2 and held == [3 * n + 1 for n in range(30)]

    # A stretch ending at 200,000 judges the held words one a cycle, then the open packet's word behind them
    waited = lk.buffer_waits([(92, 200_000)], words)
    assert sorted(waited) == [3 * n + 1 for n in range(31)]
    assert waited[1].timebase == 200_000 and waited[88].timebase == 200_000 + 29 * lk.CYCLE_LSB
    assert waited[91].timebase == 200_000 + 30 * lk.CYCLE_LSB

    # Packets of 30, 30 and 3 singles and an open heartbeat leave the first packet's last 30 singles in the buffer
    words = [(w, last, 0) for w, last in _singles(0, range(30)) + _singles(1, range(30)) + _singles(2, range(3))]
    words += [(w, last, 0) for w, last in lk.heartbeat_packet(3, 9)][:2]
    held, open_words = lk.buffered_words(words, len(words))
    assert open_words == 2 and held == list(range(1, 31)) + list(range(33, 63)) + [65, 66, 67]


def test_waited_word_near_the_limit_is_at_risk():
    # A word judged 1000 LSB inside the limit can fail when its check comes up to ten cycles later
    t0 = 1 << 40
    r = rx(limit=100000, timebase=t0)
    words = _singles(0, [t0])
    near = lk.Wait(t0 + 99000, t0 + 99000, t0 + 99000 + 10 * lk.CYCLE_LSB)
    out = []
    for index, (word, last) in enumerate(words):
        out += r.feed(word, last, t0, waited=near if index == 1 else None)
    assert len(out) == 1 and r.at_risk == [(0, t0, (t0 + 99000) & TIME_MASK)]

    # Far from the limit at both ends it is not
    r = rx(limit=100000, timebase=t0)
    for index, (word, last) in enumerate(words):
        r.feed(word, last, t0, waited=_wait(t0 + 400000) if index == 1 else None)
    assert r.counters[lk.TIME_ERRORS] == 1 and r.at_risk == []


def test_disable_drops_open_packet_and_resyncs():
    # The rest of a packet cut by a disable with no word during it is one framing error
    r = rx()
    t = 1 << 40
    cut = _singles(3, [t, t + 10])
    feed(r, cut[:2])
    r.disable()
    r.enable(t)
    assert feed(r, cut[2:]) == []
    assert r.counters[lk.FRAMING_ERRORS] == 1 and r.counters[lk.PACKETS] == 0
    out = feed(r, _singles(50, [t + 20]))
    assert [o.time for o in out] == [t + 20]
    assert r.counters[lk.PACKETS] == 1 and r.counters[lk.SEQUENCE_GAPS] == 0


def test_words_while_disabled_are_not_counted():
    # Ending on tlast, the next word after the enable is a header
    r = rx()
    t = 1 << 40
    feed(r, _singles(1, [t]))
    r.disable()
    assert feed(r, _singles(2, [t + 5]) + lk.heartbeat_packet(3, t + 6, crc_xor=1)) == []
    r.enable(t)
    out = feed(r, _singles(9, [t + 30]))
    assert [o.time for o in out] == [t + 30]
    assert r.counters[lk.PACKETS] == 2 and r.counters[lk.SINGLES] == 2
    assert r.counters[lk.CRC_ERRORS] == 0 and r.counters[lk.SEQUENCE_GAPS] == 0


def test_enable_inside_a_packet_skips_to_tlast():
    # A last word without tlast while disabled drops words through the next tlast without counting
    r = rx()
    t = 1 << 40
    packet = _singles(1, [t, t + 1, t + 2])
    r.disable()
    feed(r, packet[:2])
    r.enable(t)
    assert feed(r, packet[2:]) == []
    assert r.counters[lk.FRAMING_ERRORS] == 0 and r.counters[lk.PACKETS] == 0
    assert [o.time for o in feed(r, _singles(2, [t + 9]))] == [t + 9]


def test_enable_keeps_skipping_after_framing_error():
    # Skipping to tlast at the disable, with no word during it, goes on after the enable
    r = rx()
    t = 1 << 40
    bad = _singles(1, [t, t + 1])
    bad[0] = (bad[0][0] ^ 1 << 60, 0)
    feed(r, bad[:2])
    assert r.counters[lk.FRAMING_ERRORS] == 1
    r.disable()
    r.enable(t)
    assert feed(r, bad[2:]) == []
    assert r.counters[lk.FRAMING_ERRORS] == 1
    assert [o.time for o in feed(r, _singles(2, [t + 9]))] == [t + 9]


def test_enable_reloads_reference():
    # R follows the time base at the enable, not the last single before the disable
    old = (7 << 36) + 100
    r = rx(timebase=old)
    feed(r, _singles(1, [old]), timebase=old)
    r.disable()
    now = (9 << 36) + 500
    r.enable(now)
    assert r.reference == now and r.newest == now
    out = feed(r, _singles(2, [now - 200]), timebase=now)
    assert [o.time for o in out] == [now - 200]


# Stall reload of R
STALL_LIMIT = 40000
JUMP = (1 << 40) + (1 << 35) + (1 << 20)
LAST_ACCEPTED = (7 << 36) + 100


def stalled_rx():
    r = rx(limit=STALL_LIMIT, timebase=LAST_ACCEPTED)
    feed(r, _singles(1, [LAST_ACCEPTED]), timebase=LAST_ACCEPTED)
    return r


def test_stalled_lane_follows_time_base():
    # A single after a jump of more than 2^35 extends from the time base, not from the last single
    r = stalled_rx()
    now = LAST_ACCEPTED + JUMP
    out = feed(r, _singles(2, [now - 300, now - 200]), timebase=now)
    assert [o.time for o in out] == [now - 300, now - 200]
    assert not r.stalled and r.reference == now - 200 and r.counters[lk.TIME_ERRORS] == 0


def test_lane_inside_limit_keeps_reference():
    r = stalled_rx()
    r.watch(LAST_ACCEPTED + STALL_LIMIT)
    assert not r.stalled and r.reference == LAST_ACCEPTED
    r.watch(LAST_ACCEPTED + STALL_LIMIT + 1)
    assert r.stalled and r.reference == LAST_ACCEPTED + STALL_LIMIT + 1


def test_lane_stalled_with_newest_ahead():
    # N on the limit ahead of the time base keeps the lane running, and one LSB more stalls it
    r = stalled_rx()
    r.watch(LAST_ACCEPTED - STALL_LIMIT)
    assert not r.stalled and r.reference == LAST_ACCEPTED
    r.watch(LAST_ACCEPTED - STALL_LIMIT - 1)
    assert r.stalled and r.reference == LAST_ACCEPTED - STALL_LIMIT - 1


def test_step_near_half_range_stalls():
    # A forward step of 2^47 - 500 with N 1,000 behind makes N look ahead, and the singles after it keep their times
    r = stalled_rx()
    now = (LAST_ACCEPTED + 1000 + (1 << 47) - 500) & TIME_MASK
    r.watch(now)
    assert r.stalled
    out = feed(r, _singles(2, [now - 300, now - 200]), timebase=now)
    assert [o.time for o in out] == [now - 300, now - 200]
    assert not r.stalled and r.counters[lk.TIME_ERRORS] == 0


def test_rejected_items_keep_stall():
    r = stalled_rx()
    now = LAST_ACCEPTED + JUMP
    other = lk.singles_packet(2, [(C + 3, 400, now & 0xFFFFFFFFF)])
    ahead = _singles(3, [now + 4 * STALL_LIMIT])
    assert feed(r, other + ahead, timebase=now) == []
    assert r.stalled and r.counters[lk.RANGE_ERRORS] == 1 and r.counters[lk.TIME_ERRORS] == 1
    assert [o.time for o in feed(r, _singles(4, [now - 500]), timebase=now)] == [now - 500]


def test_epoch_while_stalled_lasts_one_packet():
    # The epoch of the LAST_ACCEPTED time moves R, and the next word loads it from the time base again
    r = stalled_rx()
    now = LAST_ACCEPTED + JUMP
    feed(r, lk.epoch_packet(2, LAST_ACCEPTED >> 36), timebase=now)
    assert r.stalled and r.reference == lk.epoch_reference(LAST_ACCEPTED >> 36, now & TIME_MASK)
    out = feed(r, _singles(3, [now - 400]), timebase=now + 700)
    assert [o.time for o in out] == [now - 400]
    assert r.counters[lk.TIME_ERRORS] == 0


def test_disable_and_enable_end_stall():
    r = stalled_rx()
    r.watch(LAST_ACCEPTED + JUMP)
    assert r.stalled
    r.disable()
    r.enable(LAST_ACCEPTED + JUMP)
    assert not r.stalled and r.reference == LAST_ACCEPTED + JUMP


# Lane flush and reload
def test_lane_disable_discards_held_singles():
    horizon = 10240
    released = [_s(100000, 0, arrival=0), _s(100100, 0, arrival=1)]
    held = _s(115000, 0, arrival=2)
    result = stream.lane(released + [120000, held, stream.LaneDisable(0)], horizon)
    assert result.discarded == [held]
    assert result.flushed == released
    assert result.late == [] and result.at_risk == []


def test_lane_enable_reloads_floor():
    # T - HORIZON restarts from the time base at the enable, so an earlier single is late
    horizon = 10240
    before, late, kept, unsure = (_s(150000, 0, arrival=0), _s(189000, 0, arrival=1), _s(195000, 0, arrival=2),
                                  _s(190000, 0, arrival=3))
    arrivals = [before, 160000, stream.LaneDisable(0), stream.LaneEnable(200000, spread=1000), late, kept, unsure]
    result = stream.lane(arrivals, horizon)
    assert result.late == [late]
    assert result.enable_risk == [unsure]
    assert result.discarded == [before] and result.flushed == []


# Frame gate with floors
def test_gate_floor_opens_and_closes_empty_frame():
    f = stream.Frame(1000, 2000)
    passed, c, opened, closed = stream.frame_gate([stream.Floor(900), stream.Floor(2100)], f, previous=800)
    assert passed == [] and c == [0, 0, 0, 0] and opened and closed
    # a floor before the start alone leaves the frame armed
    assert stream.frame_gate([stream.Floor(900)], f, previous=800)[2:] == (False, False)


def test_gate_previous_item_inside_frame():
    f = stream.Frame(1000, 2000)
    # the previous item inside the frame and the next past the stop
    assert stream.frame_gate([stream.Floor(2100)], f, previous=1500)[2:] == (True, True)
    # a single past the stop counts after stop
    passed, c, opened, closed = stream.frame_gate([_s(2100, 0)], f, previous=1500)
    assert c == [0, 1, 0, 0] and closed
    # a step back before the start is not a wrap, and the next floor past the stop is
    assert stream.frame_gate([stream.Floor(500)], f, previous=1500)[2:] == (False, False)
    assert stream.frame_gate([stream.Floor(500), stream.Floor(2100)], f, previous=1500)[2:] == (True, True)


def test_gate_previous_item_past_stop():
    f = stream.Frame(1000, 2000)
    # an item further past the stop without a wrap leaves the frame armed
    passed, c, opened, closed = stream.frame_gate([stream.Floor(2200), _s(2300, 0)], f, previous=2100)
    assert c == [1, 0, 0, 0] and not opened
    # after a step back before the start the frame opens on its first single
    passed, c, opened, closed = stream.frame_gate([stream.Floor(500), _s(1500, 0), stream.Floor(2500)], f,
                                                  previous=2100)
    assert [s.time for s in passed] == [1500] and c == [0, 0, 0, 1] and opened and closed


def test_gate_raised_floors():
    f = stream.Frame(1000, 2000)
    step = stream.HEAD_STEP
    far = 900 + 2 * step + 200

    # A floor 2^47 or more past the last item comes after raised floors at most 2^46 apart
    items = stream.raise_floors([stream.Floor(far)], 900)
    assert [(i.time, i.raised) for i in items] == [(900 + step, True), (900 + 2 * step, True), (far, False)]
    assert stream.raise_floors([stream.Floor(900 + step)], 900) == [stream.Floor(900 + step)]

    # The first raised floor passes the armed frame, which opens and closes at once
    assert stream.frame_gate(items, f, previous=900)[2:] == (True, True)
    # without it the floor 2^47 past the start reads as not yet past the frame
    assert stream.frame_gate([stream.Floor(far)], f, previous=900)[2:] == (False, False)

    # A raised floor inside the frame does not open it, and the item after it passes the frame
    wide = stream.Frame(1000, 1000 + step + 1000)
    items = stream.raise_floors([_s(900 + 2 * step - 10, 0)], 900)
    passed, c, opened, closed = stream.frame_gate(items, wide, previous=900)
    assert passed == [] and c == [0, 1, 0, 0] and opened and closed
    assert stream.frame_gate(items[:1], wide, previous=900)[2:] == (False, False)

    # An infinite floor lifts the limit
    items = stream.raise_floors([stream.Floor(), stream.Floor(far)], 900)
    assert items == [stream.Floor(), stream.Floor(far)]


def test_gate_infinite_floor():
    # A merge with no lane opens and closes an armed frame at once
    f = stream.Frame(1000, 2000)
    assert stream.frame_gate([stream.Floor()], f, previous=500)[2:] == (True, True)
    # and closes an open one
    passed, c, opened, closed = stream.frame_gate([_s(1200, 0), stream.Floor(), _s(1300, 0)], f, previous=500)
    assert c == [0, 1, 0, 1] and closed


def test_gate_long_times_behind_start():
    # A single held almost 2^48 LSB behind the start reads inside by elapsed time, and is before the start on long times
    f = stream.Frame((1 << 48) + 1000, (1 << 48) + 2000)
    held = [_s(1100, 0), stream.Floor(1500), _s((1 << 48) + 1200, 1), stream.Floor((1 << 48) + 2100)]
    passed, c, opened, closed = stream.frame_gate(held, f, previous=900)
    assert [s.time for s in passed] == [1100, (1 << 48) + 1200] and c == [0, 0, 0, 2]
    passed, c, opened, closed = stream.frame_gate_long(held, f, previous=900)
    assert [s.time for s in passed] == [(1 << 48) + 1200] and c == [1, 0, 0, 1] and opened and closed


def test_gate_long_times_pass_whole_frame():
    # On long times an armed frame passes whole at the first item past the stop, and a single there is after stop
    f = stream.Frame(1000, 2000)
    passed, c, opened, closed = stream.frame_gate_long([stream.Floor(500), _s(2500, 0)], f, previous=400)
    assert c == [0, 1, 0, 0] and opened and closed
    # but not without a previous item
    passed, c, opened, closed = stream.frame_gate_long([_s(2500, 0)], f, previous=stream.NO_ITEM)
    assert c == [1, 0, 0, 0] and not opened


# Pipeline with a link enabled again
def _pipeline_settings(link_enable=0x3):
    return pipeline.Settings(link_enable=link_enable, links=4)


def _identity_banks():
    banks = []
    for _ in range(4):
        b = calib.CalibBanks()
        b.active = {k: calib.CalibEntry() for k in range(16)}
        banks.append(b)
    return banks


def test_pipeline_reenabled_link():
    # Link 1 is disabled after two packets, sends one packet while disabled and is enabled again between packets.
    # Its single still held at the disable is discarded, the packet sent while disabled is not counted, and the
    # first packet after the enable is taken whatever its sequence number.
    t0 = 1 << 40
    tick = 326
    words = [[], []]
    sequence = [0, 100]

    def send(link, times, cycle):
        packet = _singles(sequence[link], times, link)
        sequence[link] += 1
        words[link].extend((w, last, t0 + (cycle + n) * tick) for n, (w, last) in enumerate(packet))

    # Heartbeats on link 0 keep the merge floor moving
    for n in range(40):
        words[0].extend((w, last, t0 + (10 * n + k) * tick) for k, (w, last) in enumerate(
            lk.heartbeat_packet(n, t0 + 10 * n * tick)))
    send(1, [t0 + 10], 0)
    send(1, [t0 + 40 * tick], 40)
    disabled_at = len(words[1])
    send(1, [t0 + 60 * tick], 60)
    enabled_at = len(words[1])
    send(1, [t0 + 150 * tick, t0 + 151 * tick], 150)
    words[1].extend((w, last, t0 + (250 + n) * tick) for n, (w, last) in enumerate(
        lk.heartbeat_packet(sequence[1], t0 + 250 * tick)))
    changes = [[], [pipeline.LinkEnable(disabled_at, False, t0 + 50 * tick),
                    pipeline.LinkEnable(enabled_at, True, t0 + 100 * tick)]]
    frame = stream.Frame(t0 + 140 * tick, t0 + 170 * tick, 1)
    p = pipeline.predict(_pipeline_settings(), words, _identity_banks(), frame, enables=changes)
    counters = p.link_counters[1]
    assert counters[lk.PACKETS] == 4 and counters[lk.SINGLES] == 4
    assert counters[lk.FRAMING_ERRORS] == 0 and counters[lk.SEQUENCE_GAPS] == 0
    assert counters[lk.RELEASED] == 3 and counters[lk.LATE_SINGLES] == 0
    assert [(s.link, s.time) for s in p.inside] == [(1, t0 + 150 * tick), (1, t0 + 151 * tick)]
    assert p.changed_links == (1,) and p.gate_opened and p.gate_closed


def test_pipeline_no_link_enabled_at_arm():
    # A frame armed while no link is enabled opens and closes at once
    t0 = 1 << 40
    words = [[(w, last, t0 + n) for n, (w, last) in enumerate(lk.heartbeat_packet(0, t0))], []]
    changes = [[pipeline.LinkEnable(len(words[0]), False, t0 + 100)], []]
    frame = stream.Frame(t0 + 10**6, t0 + 2 * 10**6, 1)
    p = pipeline.predict(_pipeline_settings(0x1), words, _identity_banks(), frame, enables=changes,
                         marks=[len(words[0]), 0], armed_at=t0 + 200)
    assert p.gate_opened and p.gate_closed and p.stage[:4] == [0, 0, 0, 0]


def test_pipeline_swap_completes_on_disabled_lane():
    # A swap armed while the lane is disabled completes at once
    t0 = 1 << 40
    beats = lk.heartbeat_packet(0, t0) + lk.heartbeat_packet(1, t0)
    words = [[(w, last, t0 + n) for n, (w, last) in enumerate(beats)]]
    banks = _identity_banks()
    banks[0].schedule_swap(t0 + 10**6, 3, {k: calib.CalibEntry(time_offset=5) for k in range(16)})
    changes = [[pipeline.LinkEnable(1, False, t0 + 1)]]
    pipeline.predict(_pipeline_settings(), words, banks, stream.Frame(t0 + 10**7, t0 + 2 * 10**7), enables=changes)
    assert banks[0].completions == 1 and banks[0].active[0].time_offset == 5


# Link enable changes at their write handshake cycles
def _cycled(packets, t0, tick=326):
    """Words of back-to-back packets from cycle 0 on, as (word, tlast, timebase, cycle)."""
    words = [w for packet in packets for w in packet]
    return [(w, last, t0 + n * tick, n) for n, (w, last) in enumerate(words)]


def _window_banks(low=0):
    b = calib.CalibBanks()
    b.active = {k: calib.CalibEntry(window_low=low) for k in range(16)}
    return b


def _change(words, cycle, enabled, t0, tick=326):
    index = sum(1 for w in words if w[3] <= cycle)
    return pipeline.LinkEnable(index, enabled, t0 + cycle * tick, cycle=cycle, lane_timebase=t0 + (cycle + 2) * tick)


def test_accept_cycles_follow_the_word_before():
    # A short packet right behind a long one waits for the long one's payload words
    t0 = 1 << 40
    r = rx(timebase=t0)
    words = _cycled([_singles(0, [t0 + n for n in range(10)]), _singles(1, [t0 + 20])], t0)
    out = []
    for word, last, timebase, cycle in words:
        out += r.feed(word, last, timebase, cycle)
    first_trailer, second_trailer = 11, 14
    assert [o.cycle for o in out[:10]] == [first_trailer + 5 + i for i in range(10)]
    assert out[10].cycle == max(second_trailer + 5, out[9].cycle + 1)


def test_disable_discards_payload_words_not_yet_accepted():
    # Payload word i of a packet with its trailer in cycle k is discarded when k + i >= H - 2, counted in SINGLES
    # and in no later counter, so ENERGY_REJECTS counts only the words accepted by cycle H + 2
    t0 = 1 << 40
    words = _cycled([_singles(0, [t0 + n for n in range(4)])], t0)
    trailer = 5
    disable = trailer + 2 + 2
    changes = [_change(words, disable, False, t0)]
    model = pipeline.link_model(_pipeline_settings(0x1), 0, words, _window_banks(low=500), changes)
    counters = model.rx.counters
    assert counters[lk.PACKETS] == 1 and counters[lk.SINGLES] == 4
    assert counters[lk.ENERGY_REJECTS] == 2 and counters[lk.RELEASED] == 0
    assert model.rx.cut_words == 2


@pytest.mark.parametrize("gap, survivors", [(3, 2), (5, 1), (6, 0)])
def test_short_disable_keeps_singles_still_on_their_way(gap, survivors):
    # With the enable at H' <= H + 5, the singles accepted from H' - 3 to H + 2 reach the reorder buffer after it
    t0 = 1 << 40
    tick = 326
    words = _cycled([_singles(0, [t0 + 40 * tick + n for n in range(6)])], t0, tick)
    trailer = 7
    disable = trailer + 4
    enable = disable + gap
    changes = [_change(words, disable, False, t0, tick), _change(words, enable, True, t0, tick)]
    model = pipeline.link_model(_pipeline_settings(0x1), 0, words, _window_banks(), changes)
    accepted = [trailer + 5 + i for i in range(6) if trailer + 5 + i <= disable + 2]
    kept = [a for a in accepted if a >= enable - 3]
    assert len(kept) == survivors
    assert model.rx.counters[lk.SINGLES] == 6 and model.rx.cut_words == 6 - len(accepted)
    assert model.rx.counters[lk.RELEASED] == survivors
    assert [s.time - t0 - 40 * tick for s in model.singles] == [a - trailer - 5 for a in kept]
    assert len(model.dropped) == len(accepted) - survivors and len(model.survived) == survivors


def test_enable_loads_lane_two_cycles_after_the_handshake():
    # T takes the time base two cycles after the handshake, so a single just behind it less HORIZON is late
    t0 = 1 << 40
    tick = 326
    horizon = _pipeline_settings().horizon
    enable = 20
    lane_time = t0 + (enable + 2) * tick
    words = _cycled([lk.heartbeat_packet(0, t0)] + [_singles(1 + n, [lane_time - horizon + d]) for n, d in
                                                     enumerate((-1, 0))], t0, tick)
    # The words before the enable arrive while the link is disabled, so the enable is placed after them
    words = [(w, last, t0 + (enable + 1 + n) * tick, enable + 1 + n) for n, (w, last, _, _) in enumerate(words)]
    changes = [pipeline.LinkEnable(0, True, t0 + enable * tick, cycle=enable, lane_timebase=lane_time)]
    model = pipeline.link_model(_pipeline_settings(0x0), 0, words, _window_banks(), changes)
    assert model.rx.counters[lk.LATE_SINGLES] == 1 and model.rx.counters[lk.RELEASED] == 1


def test_gate_without_previous_item_opens_only_inside():
    # A gate that has taken no item since reset does not pass a frame on an item past the stop
    f = stream.Frame(1000, 2000)
    passed, c, opened, closed = stream.frame_gate([_s(2100, 0), stream.Floor(2200)], f, previous=stream.NO_ITEM)
    assert c == [1, 0, 0, 0] and not opened and not closed
    passed, c, opened, closed = stream.frame_gate([_s(1100, 0), stream.Floor(2200)], f, previous=stream.NO_ITEM)
    assert c == [0, 0, 0, 1] and opened and closed


def test_gate_floor_stepping_back_closes_open_frame():
    # A floor stepping back before the start inside an open frame closes it, and later singles are after stop
    f = stream.Frame(1000, 2000)
    passed, c, opened, closed = stream.frame_gate([_s(1100, 0), stream.Floor(900), _s(1200, 1)], f, previous=950)
    assert [s.time for s in passed] == [1100] and c == [0, 1, 0, 1] and closed
