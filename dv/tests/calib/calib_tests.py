"""cocotb tests of the calibration unit against its reference model."""

import cocotb

from calib_bench import ARM_LATENCY, LOCAL_BITS, CalibBench
from calib_model import (CALIB_LATE, ENERGY_REJECTS, ITEM_SINGLE, MASK48, MASK64, era_of, long_near,
                         long_precedes, long_time, pack_entry, precedes, sext)

TIMEOUT = {"timeout_time": 20, "timeout_unit": "ms"}
CRYSTALS = 1 << LOCAL_BITS


def random_indices(bench, count):
    return sorted(bench.rng.sample(range(CRYSTALS), count))


@cocotb.test(**TIMEOUT)
async def test_random_calibration(dut):
    """Random entries and singles with markers, host reads and writes during traffic, backpressure."""
    bench = CalibBench(dut, seed=21, timebase=0x0456_0000_0000)
    await bench.start()
    indices = random_indices(bench, 96)
    await bench.load_banks(indices)
    dut._log.info("cycle %d: banks loaded, active bank %d", bench.cycle, bench.model.active)
    bench.in_probability = 0.8
    bench.ready_probability = 0.8
    rng = bench.rng
    for round_number in range(6):
        for _ in range(300):
            if rng.random() < 0.1:
                bench.inputs.append(bench.marker(bench.timebase - rng.randrange(20_000)))
            else:
                bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000),
                                                 rng.choice(indices)))
        for _ in range(12):
            if rng.random() < 0.5:
                bench.read_entry(rng.choice(indices))
            else:
                bench.write_entry(rng.choice(indices), bench.random_entry())
        while bench.inputs:
            await bench.step()
        dut._log.info("round %d: %d items out", round_number, len(bench.outputs))
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.read_checks > 10
    assert bench.model.counters[ENERGY_REJECTS] > 0


@cocotb.test(**TIMEOUT)
async def test_energy_window_edges(dut):
    """Energies on both window edges, clamping at 0 and 1023, and gains around unity."""
    bench = CalibBench(dut, seed=22, timebase=0x0100_0000_0000)
    await bench.start()
    entries = {
        1: pack_entry(0, 1024, 0, 100, 200),
        2: pack_entry(-1024, 1024, -1024, 0, 0),
        3: pack_entry(1023, 4095, 1023, 1023, 1023),
        4: pack_entry(5, 1023, 0, 0, 1023),
        5: pack_entry(-5, 1025, 0, 0, 1023),
        6: pack_entry(0, 0, 7, 7, 7),
        7: pack_entry(0, 2048, -1, 1, 1022),
    }
    for index, entry in entries.items():
        bench.write_entry(index, entry)
    await bench.settle()
    await bench.arm(bench.timebase)
    await bench.set_floor(bench.timebase)
    time = bench.timebase
    energies = {
        1: [99, 100, 101, 199, 200, 201, 0, 1023],
        2: [0, 1, 1023, 512],
        3: [1023, 1, 0, 500],
        4: [0, 1, 1023, 1022, 513],
        5: [0, 1023, 1, 1022],
        6: [0, 1023],
        7: [0, 1, 2, 511, 512, 1023],
    }
    for index, values in energies.items():
        for energy in values:
            bench.inputs.append(bench.single(time, index, energy))
    bench.ready_probability = 0.6
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    kept = [item.energy for _, item in bench.outputs]
    dut._log.info("kept energies %s", kept)
    assert 100 in kept and 200 in kept and 99 not in kept and 201 not in kept
    assert 1023 in kept and 0 in kept


@cocotb.test(**TIMEOUT)
async def test_bank_swap_in_flight(dut):
    """Singles on both sides of the swap time pass while the swap is pending, each in its own bank."""
    bench = CalibBench(dut, seed=23, timebase=0x0789_0000_0000)
    await bench.start()
    indices = random_indices(bench, 32)
    await bench.load_banks(indices)
    bench.in_probability = 0.9
    bench.ready_probability = 0.7
    rng = bench.rng

    # Write a shadow entry during traffic, then swap to it
    for _ in range(200):
        bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000), rng.choice(indices)))
    await bench.run(40)
    changed = indices[0]
    bench.write_entry(changed, pack_entry(77, 1024, 0, 0, 1023))
    await bench.settle()

    swap_time = bench.timebase + 300_000
    dut._log.info("cycle %d: swap armed at %#x", bench.cycle, swap_time)
    await bench.arm(swap_time)
    await bench.step()
    assert int(dut.swap_pending.value) == 1
    sides = [0, 0]
    for _ in range(400):
        offset = rng.choice([0, -1, 1, rng.randrange(-50_000, 50_000)])
        sides[offset >= 0] += 1
        bench.inputs.append(bench.single(swap_time + offset, rng.choice(indices)))
    bench.inputs.append(bench.single(swap_time, changed, 300))
    bench.inputs.append(bench.single(swap_time - 1, changed, 300))
    await bench.settle()
    dut._log.info("%d singles before and %d at or after the swap time went through while pending",
                  sides[0], sides[1])
    assert sides[0] > 0 and sides[1] > 0

    # The single at exactly the swap time uses the entry written during traffic
    times = [item.time for _, item in bench.outputs if item.crystal & (CRYSTALS - 1) == changed]
    assert (swap_time + 77) & MASK48 in times, "single at the swap time missed the new entry"
    assert (swap_time - 1 + 77) & MASK48 not in times, "single before the swap time used the new entry"

    dut._log.info("cycle %d: floor one below the swap time", bench.cycle)
    await bench.set_floor(swap_time - 1)
    assert int(dut.swap_pending.value) == 1
    # Complete the swap while the output is stalled and singles at the swap time fill the pipeline
    await bench.settle()
    while precedes(bench.timebase, swap_time):
        await bench.step()
    bench.ready_probability = 0.0
    bench.in_probability = 1.0
    for step in range(8):
        bench.inputs.append(bench.single(swap_time + step, changed, 400))
    start = bench.cycle
    while int(dut.in_ready.value) or len(bench.inputs) > 4:
        await bench.step()
        assert bench.cycle - start < 100, "cycle watchdog: pipeline never filled"
    assert int(dut.out_valid.value) == 1 and int(dut.swap_pending.value) == 1
    dut._log.info("cycle %d: floor at the swap time with %d singles held", bench.cycle, 8 - len(bench.inputs))
    bench.floor = swap_time
    await bench.run(4)
    bench.model.floor(bench.floor_long)
    assert int(dut.swap_pending.value) == 0 and not bench.model.pending
    bench.ready_probability = 0.7
    bench.in_probability = 0.9
    await bench.settle()
    held = [item.time for _, item in bench.outputs[-8:]]
    assert held == [(swap_time + step + 77) & MASK48 for step in range(8)], \
        "singles held across the swap completion missed the new entry"

    # After completion a single before the swap time is late
    for _ in range(100):
        offset = rng.choice([0, 1, rng.randrange(1, 50_000), -1, -rng.randrange(1, 50_000)])
        bench.inputs.append(bench.single(swap_time + offset, rng.choice(indices)))
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.model.counters[CALIB_LATE] > 0


@cocotb.test(**TIMEOUT)
async def test_swap_expiry(dut):
    """The late drop ends once the time base is twice the limit past the swap time."""
    limit = 100_000
    bench = CalibBench(dut, seed=24, timebase=0x0ABC_0000_0000, limit=limit)
    await bench.start()
    indices = random_indices(bench, 16)
    await bench.load_banks(indices)
    rng = bench.rng
    swap_time = bench.timebase + 5_000
    await bench.arm(swap_time)
    await bench.set_floor(swap_time)
    assert bench.model.late_check

    async def send_early(count):
        for _ in range(count):
            bench.inputs.append(bench.single(swap_time - rng.randrange(1, 30_000), rng.choice(indices)))
            bench.inputs.append(bench.single(swap_time + rng.randrange(0, 30_000), rng.choice(indices)))
        await bench.settle()

    await send_early(20)
    late_before = bench.model.counters[CALIB_LATE]
    assert late_before == 20

    dut._log.info("time base one LSB short of twice the limit past the swap time")
    bench.timebase_step = 0
    bench.timebase = (swap_time + 2 * limit - 1) & MASK48
    await bench.run(6)
    await send_early(20)
    assert bench.model.counters[CALIB_LATE] == 40

    dut._log.info("time base at twice the limit past the swap time")
    bench.timebase = (swap_time + 2 * limit) & MASK48
    await bench.run(6)
    assert not bench.model.late_check
    await send_early(20)
    assert bench.model.counters[CALIB_LATE] == 40

    dut._log.info("time base 2^47 past the swap time: singles near it must not be dropped")
    bench.timebase_step = 325
    bench.timebase = (swap_time + (1 << 47) + 1000) & MASK48
    await bench.run(6)
    for _ in range(40):
        bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000), rng.choice(indices)))
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.model.counters[CALIB_LATE] == 40
    assert len(bench.model.items) + bench.model.counters[ENERGY_REJECTS] == 120


@cocotb.test(**TIMEOUT)
async def test_swap_completed_before_time_base(dut):
    """A lane floor ahead of the time base completes the swap before S, and the late check lasts until S + 2 limit."""
    limit = 100_000
    bench = CalibBench(dut, seed=26, timebase=0x0DEF_0000_0000, limit=limit)
    await bench.start()
    indices = random_indices(bench, 16)
    await bench.load_banks(indices)
    rng = bench.rng

    # Hold the time base 20,000 LSB short of S and raise the floor to S, as a short horizon with positive time
    # offsets can
    bench.timebase_step = 0
    swap_time = (bench.timebase + 20_000) & MASK48
    await bench.arm(swap_time)
    await bench.run(4)
    bench.floor = swap_time
    await bench.run(4)
    bench.model.floor(bench.floor_long)
    assert int(dut.swap_pending.value) == 0 and not bench.model.pending, "swap not completed at the floor"
    dut._log.info("cycle %d: swap completed with the time base %d LSB before S", bench.cycle,
                  (swap_time - bench.timebase) & MASK48)

    async def send(count):
        for _ in range(count):
            bench.inputs.append(bench.single(bench.timebase - rng.randrange(0, 5_000), rng.choice(indices)))
        await bench.settle()

    # Singles before S stay late while the time base is before S and until it is twice the limit past S
    await send(30)
    assert bench.model.counters[CALIB_LATE] == 30, "model kept a single before S"
    bench.timebase = (swap_time + 2 * limit - 1) & MASK48
    await bench.run(6)
    bench.inputs.append(bench.single(swap_time - 1, indices[0]))
    await bench.settle()
    assert bench.model.counters[CALIB_LATE] == 31

    # Twice the limit past S the check has expired
    bench.timebase = (swap_time + 2 * limit) & MASK48
    await bench.run(6)
    assert not bench.model.late_check
    bench.inputs.append(bench.single(swap_time - 1, indices[0]))
    bench.inputs.append(bench.single(swap_time - 3_000, indices[1]))
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.model.counters[CALIB_LATE] == 31



@cocotb.test(**TIMEOUT)
async def test_swap_completed_after_expiry(dut):
    """The lane floor reaches S only once the time base is more than twice the limit past S, so the late check has
    expired before the swap completes, and singles before S that stream through the completion are all kept."""
    limit = 1_000
    bench = CalibBench(dut, seed=28, timebase=0x0E10_0000_0000, limit=limit)
    await bench.start()

    # Give both banks the same entries, so the bank a single takes does not change its result
    indices = random_indices(bench, 16)
    entry = pack_entry(7, 1024, 0, 0, 1023)
    for index in indices:
        bench.write_entry(index, entry)
    await bench.settle()
    await bench.arm(bench.timebase + 1000)
    await bench.set_floor(bench.timebase + 1000)
    for index in indices:
        bench.write_entry(index, entry)
    await bench.settle()

    # Arm with the floor behind S, then move the time base past S + 2 limit
    swap_time = (bench.timebase + 20_000) & MASK48
    await bench.arm(swap_time)
    await bench.run(4)
    bench.timebase = (swap_time + 2 * limit + 5_000) & MASK48
    await bench.run(6)
    assert int(dut.swap_pending.value) == 1, "swap completed with the floor behind S"
    assert not bench.model.late_check

    # Stream singles before S, one a cycle, and raise the floor to S in the middle of them
    sent = 60
    for number in range(sent):
        bench.inputs.append(bench.single(swap_time - 1 - number, indices[number % len(indices)]))
    await bench.run(20)
    dut._log.info("cycle %d: floor raised to S with the time base %d LSB past it", bench.cycle,
                  (bench.timebase - swap_time) & MASK48)
    bench.floor = swap_time
    bench.model.floor(bench.floor_long)
    while bench.inputs:
        await bench.step()
    await bench.run(30)
    assert int(dut.swap_pending.value) == 0 and not bench.model.pending, "swap not completed at the floor"
    late = bench.read_counters()[CALIB_LATE]
    dut._log.info("%d of %d singles out, CALIB_LATE %d", len(bench.outputs), sent, late)
    assert bench.model.counters[CALIB_LATE] == 0
    bench.check_counters()
    bench.check_outputs()

# Largest swap lead the frame arm accepts, and the lag of a lane floor behind the time base at the largest
# watchdog limit and horizon and the most negative time offset
SWAP_LEAD_LIMIT = (1 << 47) - (1 << 24)
FLOOR_LAG = 500_000 + (1 << 20) - 1 + 1024
OLD_OFFSET = 11
NEW_OFFSET = -13


def signed48(value):
    value &= MASK48
    return value - (1 << 48) if value >> 47 else value


async def load_offset_banks(bench):
    """Give 16 random entries OLD_OFFSET in the active bank and NEW_OFFSET in the shadow bank, and return them."""
    indices = random_indices(bench, 16)
    for index in indices:
        bench.write_entry(index, pack_entry(OLD_OFFSET, 1024, 0, 0, 1023))
    await bench.settle()
    await bench.arm(bench.timebase + 1000)
    await bench.set_floor(bench.timebase + 1000)
    for index in indices:
        bench.write_entry(index, pack_entry(NEW_OFFSET, 1024, 0, 0, 1023))
    await bench.settle()
    return indices


async def swap_far_ahead(dut, lead, seed):
    """Arm a swap lead LSB ahead of the time base with the lane floor lagging it, send singles behind the time base,
    and return the bench, S, whether the swap stayed pending and the time offset each single got."""
    bench = CalibBench(dut, seed=seed, timebase=0x0F00_0000_0000)
    await bench.start()
    rng = bench.rng

    # Load both banks with one time offset each
    indices = await load_offset_banks(bench)

    # Arm with the floor as far behind the time base as a healthy lane can be
    bench.timebase = (bench.timebase + 4 * FLOOR_LAG) & MASK48
    bench.floor = (bench.timebase - FLOOR_LAG) & MASK48
    await bench.run(4)
    swap_time = (bench.timebase + lead) & MASK48
    await bench.arm(swap_time)
    await bench.run(4)
    bench.model.floor(bench.floor_long)
    pending = int(dut.swap_pending.value) == 1
    dut._log.info("cycle %d: swap armed %#x LSB ahead of the time base, floor %d LSB behind it, pending %d",
                  bench.cycle, lead, FLOOR_LAG, pending)

    # Send singles up to the watchdog limit behind the time base
    sent = [bench.single(bench.timebase - rng.randrange(0, 500_000), rng.choice(indices), energy=512)
            for _ in range(60)]
    bench.inputs.extend(sent)
    await bench.settle()
    pending = pending and int(dut.swap_pending.value) == 1
    offsets = [signed48(item.time - single.time) for (_, item), single in zip(bench.outputs, sent)]
    dut._log.info("%d singles out, %d with the old bank offset, swap pending %d", len(offsets),
                  offsets.count(OLD_OFFSET), pending)
    return bench, swap_time, pending, offsets


@cocotb.test(**TIMEOUT)
async def test_swap_far_ahead(dut):
    """A swap armed at the largest lead the frame arm accepts stays pending, and singles behind the time base keep
    the old bank until the floor reaches S."""
    bench, swap_time, pending, offsets = await swap_far_ahead(dut, SWAP_LEAD_LIMIT - 1, seed=27)
    assert pending and bench.model.pending, "swap completed with S almost 2^47 ahead"
    assert offsets == [OLD_OFFSET] * 60, f"singles before S took offsets {sorted(set(offsets))}"
    bench.check_outputs()

    # Bring the time base and the floor to S
    dut._log.info("time base and floor at S")
    bench.timebase = (swap_time + 1000) & MASK48
    bench.floor = swap_time
    await bench.run(4)
    bench.model.floor(bench.floor_long)
    assert int(dut.swap_pending.value) == 0 and not bench.model.pending, "swap not completed at S"
    indices = sorted({single.crystal & (CRYSTALS - 1) for single in bench.model.items})
    bench.inputs.append(bench.single(swap_time, indices[0], energy=512))
    bench.inputs.append(bench.single(swap_time - 1, indices[0], energy=512))
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.outputs[-1][1].time == (swap_time + NEW_OFFSET) & MASK48, "single at S missed the new bank"
    assert bench.model.counters[CALIB_LATE] == 1


@cocotb.test(**TIMEOUT)
async def test_reset_mid_traffic(dut):
    """Reset with singles and a table request in flight, then both in the first cycle after reset."""
    bench = CalibBench(dut, seed=25, timebase=0x0333_0000_0000)
    await bench.start()
    indices = random_indices(bench, 16)
    await bench.load_banks(indices)
    bench.ready_probability = 0.6
    rng = bench.rng
    for _ in range(200):
        bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000), rng.choice(indices)))
    for index in indices[:4]:
        bench.read_entry(index)
    await bench.run(60)
    dut._log.info("cycle %d: reset with %d items queued", bench.cycle, len(bench.inputs))
    await bench.reset()

    # Banks are undefined after reset: write the shadow bank in the first cycle after reset
    index = indices[0]
    bench.clear_observations()
    bench.write_entry(index, pack_entry(3, 1024, 0, 0, 1023))
    bench.inputs.append(bench.marker(bench.timebase))
    in_taken, table_taken = await bench.release_reset()
    assert in_taken and table_taken, "input or table request refused in the first cycle after reset"
    await bench.settle()
    await bench.arm(bench.timebase)
    await bench.set_floor(bench.timebase)
    for _ in range(50):
        bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000), index))
    bench.write_entry(indices[1], pack_entry(-3, 1000, 2, 0, 1023))
    bench.read_entry(indices[1])
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    assert bench.responses == 3 and bench.read_checks == 1


async def floor_round(bench, name, swap_time, singles, floor_cycle=None, hold=False):
    """Stream singles one a cycle and raise the floor to S in floor_cycle, or while the output is held.

    Return the cycle in which each single left stage 1, and the cycle in which the floor reached S.
    """
    dut = bench.dut
    bench.inputs.extend(singles)
    bench.ready_probability = 0.0 if hold else 1.0
    accepted, ready, judged = [], {}, []
    held_since = None
    start = bench.cycle
    while len(judged) < len(singles):
        upcoming = bench.cycle + 1

        # Raise the floor in its cycle, or three cycles into the hold, and release the output three cycles later
        if floor_cycle is None and held_since is not None and upcoming == held_since + 3:
            floor_cycle = upcoming
        if upcoming == floor_cycle:
            bench.floor = swap_time
        if hold and floor_cycle is not None and upcoming == floor_cycle + 3:
            bench.ready_probability = 1.0
            bench.ready_burst = 0

        in_taken, _ = await bench.step()
        ready[bench.cycle] = int(dut.in_ready.value)
        if in_taken:
            accepted.append(bench.cycle)
        if hold and held_since is None and accepted and not ready[bench.cycle]:
            held_since = bench.cycle
            dut._log.info("cycle %d: output held, single %d in stage 1", bench.cycle, len(accepted) - 1)

        # A single leaves stage 1 in the first cycle after its handshake in which the input is ready
        while len(judged) < len(accepted):
            later = [cycle for cycle in range(accepted[len(judged)] + 1, bench.cycle + 1) if ready[cycle]]
            if not later:
                break
            judged.append(later[0])
        assert bench.cycle - start < 200, f"{name}: cycle watchdog, {len(judged)} of {len(singles)} judged"
    await bench.settle()
    return judged, floor_cycle


def expected_offsets(singles, judged, floor_cycle, swap_time, expired, banks):
    """Offsets by the Bank selection rule with the floor of each single's own cycle, None for a late single.

    banks holds the offsets of the active and the shadow bank at the arm.
    """
    active, shadow = banks
    offsets = []
    for single, cycle in zip(singles, judged):
        before = precedes(single.time, swap_time)
        if not before or (cycle >= floor_cycle and expired):
            offsets.append(shadow)
        elif cycle < floor_cycle:
            offsets.append(active)
        else:
            offsets.append(None)
    return offsets


@cocotb.test(**TIMEOUT)
async def test_floor_at_bank_selection(dut):
    """Singles on both sides of S leave stage 1 in the cycles around the one in which the lane floor reaches S.
    Each one takes its bank, or is dropped in CALIB_LATE, by the floor of its own cycle, also when it is held in
    stage 1 while the floor moves and when the late check has expired before the swap completes."""
    limit = 100_000
    bench = CalibBench(dut, seed=29, timebase=0x0E20_0000_0000, limit=limit)
    await bench.start()

    # Load both banks with one time offset each
    indices = await load_offset_banks(bench)
    bench.exact_floor = True

    rounds = (("floor in cycle 6, even", 6, False, False), ("floor in cycle 7, odd", 7, False, False),
              ("floor while held", None, True, False), ("check expired", 6, False, True))
    late_total = 0
    banks = (OLD_OFFSET, NEW_OFFSET)
    for name, place, hold, expired in rounds:
        # Arm with the floor behind S, then let the time base pass S
        swap_time = (bench.timebase + 1000) & MASK48
        bench.floor = (swap_time - 5000) & MASK48
        await bench.run(2)
        await bench.arm(swap_time)
        if expired:
            bench.timebase = (swap_time + 2 * limit + 5000) & MASK48
        await bench.run(6)
        assert int(dut.swap_pending.value) == 1 and bench.model.pending, f"{name}: swap not pending"
        assert bench.model.late_check != expired, f"{name}: model late check {bench.model.late_check}"

        # Send singles before and at or after S, alternately, or only before S behind a held output
        if hold:
            singles = [bench.single(swap_time - 1 - number, indices[number % 16], energy=512)
                       for number in range(14)]
        else:
            singles = [bench.single(swap_time - 1 - number // 2 if number % 2 == 0 else swap_time + number // 2,
                                    indices[number % 16], energy=512) for number in range(16)]
        first = bench.cycle + 1
        floor_cycle = None if place is None else first + 1 + place
        outputs_before = len(bench.outputs)
        judged, floor_cycle = await floor_round(bench, name, swap_time, singles, floor_cycle, hold)
        assert not bench.model.pending and int(dut.swap_pending.value) == 0, f"{name}: swap not complete"

        # Compare with the rule and with the model
        want = expected_offsets(singles, judged, floor_cycle, swap_time, expired, banks)
        places = [cycle - floor_cycle for cycle in judged]
        dut._log.info("%s: singles left stage 1 at %s from the floor cycle, expected offsets %s", name, places, want)
        if hold:
            assert max(places) >= 3 and min(places) < 0, f"{name}: no single held across the floor cycle"
        else:
            assert {-2, -1, 0, 1, 2} <= set(places), f"{name}: no single near the floor cycle"
        kept = [single for single, offset in zip(singles, want) if offset is not None]
        got = [signed48(item.time - single.time)
               for (_, item), single in zip(bench.outputs[outputs_before:], kept)]
        assert len(bench.outputs) - outputs_before == len(kept), \
            f"{name}: {len(bench.outputs) - outputs_before} singles out, rule keeps {len(kept)}"
        assert got == [offset for offset in want if offset is not None], f"{name}: offsets {got}"
        late_total += want.count(None)
        assert bench.model.counters[CALIB_LATE] == late_total, "model disagrees with the rule"
        if expired:
            assert want.count(None) == 0
        else:
            assert 0 < want.count(None) and banks[0] in want
        bench.check_outputs()
        bench.check_counters()
        banks = banks[::-1]
    dut._log.info("%d singles dropped in CALIB_LATE over %d rounds", late_total, len(rounds))


@cocotb.test(**TIMEOUT)
async def test_late_check_step_past_expiry(dut):
    """A step of the time base from less than twice the limit past S to 2^47 or more past it ends the late check,
    and singles behind the new time base are kept, however bit 47 of their distance to S reads."""
    limit = 100_000
    bench = CalibBench(dut, seed=30, timebase=0x0E30_0000_0000, limit=limit)
    await bench.start()
    indices = random_indices(bench, 16)
    await bench.load_banks(indices)
    rng = bench.rng

    # Complete a swap and hold the time base just past S
    swap_time = (bench.timebase + 5_000) & MASK48
    await bench.arm(swap_time)
    await bench.set_floor(swap_time)
    bench.timebase_step = 0
    await bench.run(6)
    dut._log.info("cycle %d: swap complete, time base held %d LSB past S", bench.cycle,
                  (bench.timebase - swap_time) & MASK48)
    assert bench.model.late_check, "late check off before the step"
    bench.inputs.append(bench.single(swap_time - 1, indices[0]))
    await bench.settle()
    assert bench.model.counters[CALIB_LATE] == 1

    # Step by 2^47 - 1 in one cycle, then run on at the usual rate
    for step in ((1 << 47) - 1, (1 << 46)):
        dut._log.info("cycle %d: time base steps by %#x LSB", bench.cycle, step)
        bench.timebase = (bench.timebase + step) & MASK48
        await bench.run(6)
        bench.timebase_step = 325
        assert not bench.model.late_check, "model kept the late check past the step"
        sent = 40
        for _ in range(sent):
            bench.inputs.append(bench.single(bench.timebase - rng.randrange(20_000), rng.choice(indices)))
        while bench.inputs:
            await bench.step()
        await bench.run(20)
        late = bench.read_counters()[CALIB_LATE]
        dut._log.info("%d singles sent 2^47 or more past S, CALIB_LATE %d", sent, late)
        bench.check_counters()
        bench.check_outputs()
        bench.timebase_step = 0
    assert bench.model.counters[CALIB_LATE] == 1


@cocotb.test(**TIMEOUT)
async def test_bank_after_steps_while_pending(dut):
    """Two steps of the time base on consecutive cycles take it 2^47 past S while the lane floor still precedes S.
    Singles stamped after the steps follow S and take the new bank, although their distance to S reads as before it
    in serial order."""
    bench = CalibBench(dut, seed=31, timebase=0x0E40_0000_0000)
    await bench.start()
    rng = bench.rng

    # Load both banks with one time offset each
    indices = await load_offset_banks(bench)

    # Arm 40,000 LSB ahead with the floor behind the time base, then step twice
    swap_time = (bench.timebase + 40_000) & MASK48
    await bench.arm(swap_time)
    for step in ((1 << 46) + (1 << 45), (1 << 46) + (1 << 45)):
        bench.timebase = (bench.timebase + step) & MASK48
        await bench.step()
    await bench.run(4)
    assert int(dut.swap_pending.value) == 1 and bench.model.pending, "swap completed with the floor behind S"
    dut._log.info("cycle %d: time base %#x LSB past S, floor behind S", bench.cycle,
                  (bench.timebase - swap_time) & MASK48)

    sent = [bench.single(bench.timebase - rng.randrange(0, 20_000), rng.choice(indices), energy=512)
            for _ in range(30)]
    bench.inputs.extend(sent)
    await bench.settle()
    offsets = [signed48(item.time - single.time) for (_, item), single in zip(bench.outputs[-30:], sent)]
    dut._log.info("%d singles out, %d with the new bank offset", len(offsets), offsets.count(NEW_OFFSET))
    bench.check_outputs()
    bench.check_counters()


def long_of(item):
    return long_time(item.time, item.era)


async def send_and_check_offsets(bench, singles, want, name):
    """Send singles, check them against the model and check the offset each kept single took against want."""
    outputs_before = len(bench.outputs)
    bench.inputs.extend(singles)
    await bench.settle()
    bench.check_outputs()
    bench.check_counters()
    kept = [single for single, offset in zip(singles, want) if offset is not None]
    got = [signed48(item.time - single.time) for (_, item), single in zip(bench.outputs[outputs_before:], kept)]
    bench.dut._log.info("%s: %d singles, offsets %s", name, len(singles), got)
    assert len(got) == len(kept), f"{name}: {len(got)} singles out, {len(kept)} expected"
    assert got == [offset for offset in want if offset is not None], f"{name}: offsets {got}, expected {want}"


@cocotb.test(**TIMEOUT)
async def test_bank_by_era_near_wrap(dut):
    """While a swap is pending, singles stamped a multiple of 2^48 LSB before or after S, a little either side of it,
    take the bank of their long time, both with the time base near S and after steps that take it 2^48 past S."""
    bench = CalibBench(dut, seed=32, timebase=0x0E50_0000_0000)
    await bench.start()
    rng = bench.rng
    indices = await load_offset_banks(bench)

    # Arm with the floor behind S
    swap_time = (bench.timebase + 40_000) & MASK48
    await bench.arm(swap_time)
    await bench.run(4)
    swap_era = bench.era_near(swap_time)
    swap_long = long_time(swap_time, swap_era)
    assert int(dut.swap_pending.value) == 1 and bench.model.pending and bench.model.swap_time == swap_long

    def round_singles(eras):
        singles, want = [], []
        for number in range(32):
            era = eras[number % len(eras)]
            distance = rng.choice([0, 1, rng.randrange(2, 3_000)])
            time = swap_time + distance if number % 2 else swap_time - distance
            single = bench.single(time, indices[number % 16], energy=512, era=era)
            singles.append(single)
            want.append(OLD_OFFSET if long_precedes(long_of(single), swap_long) else NEW_OFFSET)
        return singles, want

    # Send singles of the era of S and of the eras either side, with the time base near S
    singles, want = round_singles([swap_era, swap_era - 1, swap_era + 1])
    assert OLD_OFFSET in want and NEW_OFFSET in want
    await send_and_check_offsets(bench, singles, want, "time base near S")

    # Step the time base 2^48 + 2^20 LSB past S in steps below 2^47 while the floor stays behind S
    steps = [(1 << 46)] * 4 + [(1 << 20) + 40_000]
    for step in steps:
        bench.timebase = (bench.timebase + step) & MASK48
        await bench.step()
    await bench.run(4)
    assert int(dut.swap_pending.value) == 1 and bench.model.pending, "swap completed with the floor behind S"
    dut._log.info("cycle %d: time base %#x LSB past S, era %d of S %d", bench.cycle,
                  bench.timebase_long - swap_long, era_of(bench.timebase_long), swap_era)

    # Send singles stamped near the time base, and singles of the era of S held since then
    near = [bench.single(bench.timebase - rng.randrange(0, 20_000), rng.choice(indices), energy=512)
            for _ in range(16)]
    assert all(single.era == (swap_era + 1) & 0xFFFF for single in near)
    held, held_want = round_singles([swap_era])
    await send_and_check_offsets(bench, near + held, [NEW_OFFSET] * 16 + held_want, "time base 2^48 past S")


@cocotb.test(**TIMEOUT)
async def test_swap_completion_floor_era(dut):
    """A lane completes the swap by the long time of its floor: a floor a little past S in 48 bits but an era
    before it keeps the swap pending, one a little before S but an era after it completes the swap, and the floor
    of a disabled lane, 2^15 - 1 eras ahead, completes it at once. Floors 2^63 LSB from S sit on the boundary."""
    bench = CalibBench(dut, seed=33, timebase=0x0E60_0000_0000)
    await bench.start()
    indices = await load_offset_banks(bench)
    banks = [OLD_OFFSET, NEW_OFFSET]

    async def arm():
        """Put the floor behind the time base and arm 40,000 LSB ahead of it."""
        await bench.set_floor_long(long_near(bench.timebase - 10_000, bench.timebase_long))
        swap_time = (bench.timebase + 40_000) & MASK48
        await bench.arm(swap_time)
        await bench.run(4)
        swap_long = long_time(swap_time, bench.era_near(swap_time))
        assert int(dut.swap_pending.value) == 1 and bench.model.swap_time == swap_long
        return swap_time, swap_long

    async def move_floor(floor_long, swap_long, name):
        pending = long_precedes(floor_long, swap_long)
        dut._log.info("%s: floor %#x, S %#x, pending by the rule %d", name, floor_long, swap_long, pending)
        await bench.set_floor_long(floor_long)
        assert bench.model.pending == pending, f"{name}: model disagrees with the rule"
        assert int(dut.swap_pending.value) == int(pending), f"{name}: swap pending {int(dut.swap_pending.value)}"
        if not pending:
            banks.reverse()

    async def send_around(swap_time):
        """Send singles at S - 1 and S and check the bank each took, or that it was late."""
        singles = [bench.single(swap_time - 1, indices[0], energy=512), bench.single(swap_time, indices[1],
                                                                                     energy=512)]
        want = [banks[0], banks[1]] if bench.model.pending else [None, banks[0]]
        await send_and_check_offsets(bench, singles, want, "singles at S - 1 and S")

    # Move the floor to the eras either side of S
    swap_time, swap_long = await arm()
    await move_floor((swap_long - (1 << 48) + 5_000) & MASK64, swap_long, "era before S, 5,000 LSB past it")
    await send_around(swap_time)
    await move_floor((swap_long - (1 << 48) + (1 << 47)) & MASK64, swap_long, "era before S, 2^47 LSB past it")
    await move_floor((swap_long + (1 << 48) - 5_000) & MASK64, swap_long, "era after S, 5,000 LSB before it")
    await send_around(swap_time)

    # Complete at once on the floor of a disabled lane
    swap_time, swap_long = await arm()
    disabled = long_time(swap_time - 100, era_of(bench.timebase_long) + 0x7FFF)
    await move_floor(disabled, swap_long, "disabled lane")

    # Try floors 2^63 + 1 and 2^63 LSB past S
    swap_time, swap_long = await arm()
    await move_floor((swap_long + (1 << 63) + 1) & MASK64, swap_long, "2^63 + 1 LSB past S")
    await send_around(swap_time)
    await move_floor((swap_long + (1 << 63)) & MASK64, swap_long, "2^63 LSB past S")
    await send_around(swap_time)
    bench.check_counters()


@cocotb.test(**TIMEOUT)
async def test_late_check_across_eras(dut):
    """After a swap completes, singles of the eras either side of S are late by their long time. A swap armed with
    S just behind the time base places S almost 2^48 LSB ahead, and once steps of the time base adding up past
    2^48 bring the floor to S, its late check runs until the time base is twice the limit past S and then stays
    off."""
    limit = 100_000
    bench = CalibBench(dut, seed=34, timebase=0x0E70_0000_0000, limit=limit)
    await bench.start()
    rng = bench.rng
    indices = await load_offset_banks(bench)

    def singles_around(swap_time, eras, count=24):
        return [bench.single(swap_time + rng.choice([0, 1, rng.randrange(2, 3_000)]) * rng.choice([-1, 1]),
                             indices[number % 16], energy=512, era=eras[number % len(eras)])
                for number in range(count)]

    def late_rule(singles, swap_long, new_bank):
        return [None if long_precedes(long_of(single), swap_long) else new_bank for single in singles]

    # Complete a swap, then send singles of the eras either side of S
    swap_time = (bench.timebase + 5_000) & MASK48
    await bench.arm(swap_time)
    await bench.set_floor(swap_time)
    swap_long = bench.model.swap_time
    assert not bench.model.pending and bench.model.late_check
    swap_era = era_of(swap_long)
    singles = singles_around(swap_time, [swap_era, swap_era - 1, swap_era + 1])
    want = late_rule(singles, swap_long, NEW_OFFSET)
    assert None in want and NEW_OFFSET in want
    late_before = bench.model.counters[CALIB_LATE]
    await send_and_check_offsets(bench, singles, want, "eras around S")
    assert bench.model.counters[CALIB_LATE] - late_before == want.count(None)

    # Arm with S 1,000 LSB behind the time base sample of the arm cycle
    bench.timebase_step = 0
    await bench.run(2)
    swap_time = (bench.timebase - 1_000) & MASK48
    await bench.arm(swap_time)
    await bench.run(4)
    swap_long = bench.model.swap_time
    assert swap_long == (bench.timebase_long + (1 << 48) - 1_000) & MASK64, "model placed S behind the time base"
    assert int(dut.swap_pending.value) == 1 and bench.model.pending
    dut._log.info("cycle %d: S placed %#x LSB ahead of the time base", bench.cycle, swap_long - bench.timebase_long)

    # Step the time base to limit past S in three steps below 2^47, and complete the swap there
    total = swap_long - bench.timebase_long + limit
    for step in (total // 3, total // 3, total - 2 * (total // 3)):
        bench.timebase = (bench.timebase + step) & MASK48
        await bench.step()
    await bench.run(6)
    assert bench.timebase_long == swap_long + limit
    await bench.set_floor_long(swap_long)
    assert not bench.model.pending and bench.model.late_check, "late check off before twice the limit past S"
    swap_era = era_of(swap_long)
    singles = singles_around(swap_time, [swap_era])
    want = late_rule(singles, swap_long, OLD_OFFSET)
    assert None in want and OLD_OFFSET in want
    await send_and_check_offsets(bench, singles, want, "limit past S")

    # Hold the time base one LSB short of twice the limit past S, then at it
    for lead, name in ((2 * limit - 1, "one LSB short of twice the limit"), (2 * limit, "twice the limit")):
        bench.timebase = (swap_time + lead) & MASK48
        await bench.run(6)
        assert bench.model.late_check == (lead < 2 * limit)
        singles = [bench.single(swap_time - 1 - number, indices[number], energy=512) for number in range(8)]
        want = [None if bench.model.late_check else OLD_OFFSET] * 8
        await send_and_check_offsets(bench, singles, want, name)

    # Step 2^48 + 2^20 LSB on in steps below 2^47 and send singles held since S
    for step in [(1 << 46)] * 4 + [1 << 20]:
        bench.timebase = (bench.timebase + step) & MASK48
        await bench.step()
    await bench.run(6)
    assert not bench.model.late_check
    singles = singles_around(swap_time, [swap_era])
    await send_and_check_offsets(bench, singles, [OLD_OFFSET] * len(singles), "2^48 past S")


@cocotb.test(**TIMEOUT)
async def test_calibrated_era_across_wrap(dut):
    """Time offsets of both signs take calibrated times across a wrap of the time base, and the era of each
    calibrated time steps with it. Heartbeats keep their era, and the era itself wraps below 0."""
    bench = CalibBench(dut, seed=35, timebase=(1 << 48) - (1 << 20))
    await bench.start()
    rng = bench.rng

    # Give both banks the same offsets of both signs
    offsets = [1023, -1024, OLD_OFFSET, NEW_OFFSET, 0, 1, -1]
    indices = random_indices(bench, len(offsets))
    for _ in range(2):
        for index, offset in zip(indices, offsets):
            bench.write_entry(index, pack_entry(offset, 1024, 0, 0, 1023))
        await bench.settle()
        await bench.arm(bench.timebase + 1000)
        await bench.set_floor(bench.timebase + 1000)

    # Send singles and heartbeats near the wrap before and after the time base crosses it, then of era 0 and 2^16 - 1
    rounds = (("before the time base wraps", None), ("after it wraps", None), ("eras 0 and 2^16 - 1", (0, 0xFFFF)))
    for name, eras in rounds:
        if name == "after it wraps":
            bench.timebase = 0x100
            await bench.run(4)
        items = []
        for number in range(60):
            time = rng.choice([rng.randrange(0, 1100), MASK48 - rng.randrange(0, 1100)])
            era = None if eras is None else eras[time > (1 << 47)]
            if number % 10 == 9:
                items.append(bench.marker(time, era=era))
            else:
                items.append(bench.single(time, indices[number % len(offsets)], energy=512, era=era))
        outputs_before = len(bench.outputs)
        bench.inputs.extend(items)
        await bench.settle()
        bench.check_outputs()
        steps = {-1: 0, 0: 0, 1: 0}
        for (_, item), sent in zip(bench.outputs[outputs_before:], items):
            if sent.kind == ITEM_SINGLE:
                offset = offsets[indices.index(sent.crystal & (CRYSTALS - 1))]
                assert long_of(item) == (long_of(sent) + offset) & MASK64, f"{name}: {item} from {sent}"
                steps[sext((item.era - sent.era) & 0xFFFF, 16)] += 1
            else:
                assert item == sent, f"{name}: heartbeat {sent} came out as {item}"
        dut._log.info("%s: era steps down, none, up %s, time base era %d", name, list(steps.values()),
                      era_of(bench.timebase_long))
        assert len(bench.outputs) - outputs_before == len(items)
        assert steps[-1] > 0 and steps[1] > 0, f"{name}: no era step both ways"
    bench.check_counters()


@cocotb.test(**TIMEOUT)
async def test_step_past_swap_after_arm(dut):
    """A forward step of the time base across a wrap and past S in the cycle after the arm handshake leaves S in the
    era of the handshake. Singles at and after S take the new bank, and the swap completes when the floor reaches S."""
    bench = CalibBench(dut, seed=36, timebase=(1 << 48) - (1 << 24), limit=(1 << 20) - 1)
    await bench.start()
    rng = bench.rng
    indices = await load_offset_banks(bench)

    # Take the handshake 2^20 LSB before S, with S 500 LSB short of a wrap and the floor behind the time base
    lead = 1 << 20
    bench.timebase = (1 << 48) - 500 - lead - 4 * bench.timebase_step
    bench.floor = bench.timebase - 100_000
    await bench.run(4)
    swap_time = (bench.timebase + lead) & MASK48
    expected_long = (bench.timebase_long + lead) & MASK64
    handshake_era = era_of(bench.timebase_long)
    bench.request_arm(swap_time, ARM_LATENCY)

    # Step 2^21 LSB forward in the cycle after the handshake
    bench.timebase = (bench.timebase + 2 * lead) & MASK48
    await bench.run(ARM_LATENCY + 4)
    dut._log.info("cycle %d: S %#x in era %d, time base %#x in era %d", bench.cycle, swap_time, handshake_era,
                  bench.timebase, era_of(bench.timebase_long))
    assert era_of(bench.timebase_long) == (handshake_era + 1) & 0xFFFF, "time base did not cross the wrap"
    assert bench.model.swap_time == expected_long, "model placed S outside the era of the handshake"
    assert int(dut.swap_pending.value) == 1 and bench.model.pending

    # Send singles either side of S while the swap is pending
    def singles_around_swap():
        return [bench.single(swap_time + rng.choice([0, -1, 1, rng.randrange(-3_000, lead)]), indices[number % 16],
                             energy=512) for number in range(32)]

    singles = singles_around_swap()
    want = [OLD_OFFSET if long_precedes(long_of(single), expected_long) else NEW_OFFSET for single in singles]
    assert OLD_OFFSET in want and NEW_OFFSET in want
    await send_and_check_offsets(bench, singles, want, "pending after the step")

    # Bring the floor to S and check the late rule after completion
    await bench.set_floor_long(expected_long)
    assert int(dut.swap_pending.value) == 0, "swap still pending with the floor at S"
    assert bench.model.late_check, "late check off before the swap completed"
    singles = singles_around_swap()
    want = [None if long_precedes(long_of(single), expected_long) else NEW_OFFSET for single in singles]
    assert None in want and NEW_OFFSET in want
    await send_and_check_offsets(bench, singles, want, "completed")
