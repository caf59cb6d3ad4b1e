"""cocotb tests of the link receiver against its reference model."""

import cocotb
from cocotb.triggers import FallingEdge

from link_rx_bench import LINK_INDEX, LOCAL_BITS, LinkRxBench
from link_rx_model import (CRC_ERRORS, FRAMING_ERRORS, ITEM_MARKER, ITEM_SINGLE, LOST_PACKETS, LOST_SINGLES,
                           MASK36, MASK48, PACKETS, RANGE_ERRORS, SEQUENCE_GAPS, SINGLES, TIME_ERRORS,
                           TYPE_EPOCH, TYPE_HEARTBEAT, TYPE_SINGLES, WATCHDOG, build_packet, single_word)

TIMEOUT = {"timeout_time": 20, "timeout_unit": "ms"}


def packet_source(bench, count, make):
    """Feed count packets made just in time, so their stamps follow the time base."""
    remaining = [count]

    def source():
        if remaining[0] == 0:
            bench.source = None
            return None
        remaining[0] -= 1
        return make()

    return source


async def run_cases(dut, bench, cases):
    """Send the named packets of cases in order, drain, check everything against the model and return its counters."""
    queue = list(cases)

    def source():
        if not queue:
            bench.source = None
            return None
        name, make = queue.pop(0)
        dut._log.info("cycle %d: sending %s", bench.cycle, name)
        return make()

    bench.source = source
    await bench.drain()
    counters = bench.model.counters
    dut._log.info("model counters: %s", counters)
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    return counters


def single_at(bench, time, link=LINK_INDEX):
    crystal = (link << LOCAL_BITS) | bench.rng.randrange(1 << LOCAL_BITS)
    return single_word(crystal, bench.rng.randrange(1024), time & MASK36)


@cocotb.test(**TIMEOUT)
async def test_random_traffic(dut):
    """Random good packets with idle gaps and output backpressure."""
    bench = LinkRxBench(dut, seed=11, timebase=0x0123_4567_89AB)
    await bench.start()
    bench.idle_probability = 0.2
    bench.ready_probability = 0.85
    bench.send(bench.epoch_packet())
    bench.source = packet_source(bench, 250, bench.random_packet)
    await bench.drain()
    dut._log.info("sent %d packets in %d cycles", bench.model.counters[0], bench.cycle)
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    assert bench.model.counters[TIME_ERRORS] == 0 and bench.model.counters[WATCHDOG] == 0


@cocotb.test(**TIMEOUT)
async def test_error_cases(dut):
    """Every receive check, each between good packets."""
    bench = LinkRxBench(dut, seed=12, timebase=0x0777_0000_1234)
    await bench.start()
    bench.idle_probability = 0.1
    bench.ready_probability = 0.9
    limit = bench.limit
    rng = bench.rng

    def good():
        return bench.singles_packet(rng.randrange(1, 12))

    def wrap_sequence():
        bench.sequence = 0xFFFE
        return bench.singles_packet(3)

    def after_gap():
        bench.sequence = 0x0002
        return bench.singles_packet(2)

    def foreign_crystals():
        payload = bench.singles_payload(6)
        payload[1] = single_at(bench, bench.module_time(), link=7)
        payload[4] = single_at(bench, bench.module_time(), link=LINK_INDEX + 1)
        return build_packet(TYPE_SINGLES, bench.next_sequence(), payload)

    def time_errors():
        payload = bench.singles_payload(5)
        payload[0] = single_at(bench, bench.timebase - 2 * limit)
        payload[2] = single_at(bench, bench.timebase + limit + 200_000)
        return build_packet(TYPE_SINGLES, bench.next_sequence(), payload)

    def bogus_epoch():
        return bench.epoch_packet(((bench.timebase >> 36) + 1) & 0xFFF)

    cases = [
        ("good", good),
        ("bad CRC", lambda: bench.singles_packet(7, crc_error=True)),
        ("good", good),
        ("bad sync", lambda: build_packet(TYPE_SINGLES, bench.next_sequence(),
                                          bench.singles_payload(4), sync=0xB0C4)),
        ("type 0", lambda: build_packet(0, bench.next_sequence(), bench.singles_payload(2))),
        ("type 4", lambda: build_packet(4, bench.next_sequence(), [bench.timebase])),
        ("good", good),
        ("count 31", lambda: bench.singles_packet(31)),
        ("good", good),
        ("tlast early", lambda: bench.singles_packet(5, last_early=True)),
        ("good", good),
        ("tlast missing", lambda: bench.singles_packet(4, last_missing=True)),
        ("swallowed", good),
        ("good", good),
        ("count below words", lambda: build_packet(TYPE_SINGLES, bench.next_sequence(),
                                                   bench.singles_payload(6), count=3)),
        ("good", good),
        ("epoch count 2", lambda: build_packet(TYPE_EPOCH, bench.next_sequence(), [1, 1])),
        ("heartbeat count 0", lambda: build_packet(TYPE_HEARTBEAT, bench.next_sequence(), [])),
        ("tlast on header", lambda: [(build_packet(TYPE_SINGLES, bench.next_sequence(), [])[0][0],
                                      True)]),
        ("good", good),
        ("heartbeat", bench.heartbeat_packet),
        ("heartbeat bad CRC", lambda: bench.heartbeat_packet(crc_error=True)),
        ("wrap 0xfffe", wrap_sequence),
        ("gap to 2", after_gap),
        ("good", good),
        ("foreign crystals", foreign_crystals),
        ("time errors", time_errors),
        ("heartbeat far ahead", lambda: bench.heartbeat_packet(bench.timebase + (1 << 40))),
        ("heartbeat far behind", lambda: bench.heartbeat_packet(bench.timebase - 3 * limit)),
        ("bogus epoch", bogus_epoch),
        ("singles after bogus epoch", lambda: bench.singles_packet(3)),
        ("heartbeat restores reference", bench.heartbeat_packet),
        ("good", good),
        ("empty singles packet", lambda: bench.singles_packet(0)),
        ("good", good),
    ]
    counters = await run_cases(dut, bench, cases)
    for index in (CRC_ERRORS, FRAMING_ERRORS, SEQUENCE_GAPS, LOST_PACKETS, LOST_SINGLES,
                  RANGE_ERRORS, TIME_ERRORS):
        assert counters[index] > 0, f"case for counter {index} not exercised"
    assert counters[LOST_PACKETS] >= 3, "sequence wrap gap not counted"


@cocotb.test(**TIMEOUT)
async def test_epoch_rollover_in_window(dut):
    """Singles straddle an epoch boundary and some of the previous epoch follow the epoch packet."""
    boundary_epoch = 0x4A5
    boundary = boundary_epoch << 36
    bench = LinkRxBench(dut, seed=13, timebase=boundary - 120_000)
    await bench.start()
    bench.ready_probability = 0.9
    true_times = []

    def singles(times):
        payload = [single_at(bench, time) for time in times]
        true_times.extend(time & MASK48 for time in times)
        return build_packet(TYPE_SINGLES, bench.next_sequence(), payload)

    phase = {"step": 0}

    def source():
        rng = bench.rng
        if bench.timebase < boundary + 15_000:
            times = sorted(bench.module_time(20_000) for _ in range(rng.randrange(1, 10)))
            return singles(times)
        if phase["step"] == 0:
            phase["step"] = 1
            dut._log.info("cycle %d: epoch packet %#x at time base %#x", bench.cycle,
                          boundary_epoch, bench.timebase)
            return bench.epoch_packet(boundary_epoch)
        if phase["step"] == 1:
            phase["step"] = 2
            late = [boundary - rng.randrange(1, 20_000) for _ in range(8)]
            late += [boundary, boundary - 1, boundary + 1]
            return singles(late)
        if phase["step"] < 12:
            phase["step"] += 1
            return singles([bench.module_time(20_000) for _ in range(rng.randrange(1, 10))])
        bench.source = None
        return None

    bench.source = source
    await bench.drain()
    bench.check_outputs(bench.model.items)
    observed = [item.time for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    assert observed == true_times, "extended times differ from the module times"
    before = sum(1 for time in true_times if time < boundary)
    dut._log.info("%d singles before and %d at or after the boundary", before,
                  len(true_times) - before)
    assert before > 0 and len(true_times) - before > 0
    bench.check_counters()
    bench.check_events()
    assert bench.model.counters[TIME_ERRORS] == 0


@cocotb.test(**TIMEOUT)
async def test_reset_timebase_above_2_47(dut):
    """Reset with the time base above 2^47, then again just below the 2^48 wrap."""
    bench = LinkRxBench(dut, seed=14, timebase=(1 << 47) + 0x1234_5678)
    await bench.start()
    bench.ready_probability = 0.9
    bench.source = packet_source(bench, 40, bench.random_packet)
    await bench.drain()
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    assert bench.model.counters[TIME_ERRORS] == 0 and bench.model.counters[WATCHDOG] == 0
    singles = [item for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    assert singles and all(item.time >= 1 << 47 for item in singles)

    dut._log.info("second reset with the time base 40,000 LSB below the wrap")
    bench.timebase = MASK48 + 1 - 40_000
    await bench.reset()
    bench.clear_observations()
    await bench.release_reset()
    bench.source = packet_source(bench, 40, bench.random_packet)
    await bench.drain()
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    wrapped = [item for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE and item.time < 1 << 40]
    dut._log.info("%d singles after the wrap", len(wrapped))
    assert wrapped, "traffic did not cross the wrap"
    assert bench.model.counters[TIME_ERRORS] == 0 and bench.model.counters[WATCHDOG] == 0


def stall_runs(cycles):
    runs = []
    for cycle in cycles:
        if runs and cycle == runs[-1][1] + 1:
            runs[-1][1] = cycle
        else:
            runs.append([cycle, cycle])
    return runs


@cocotb.test(**TIMEOUT)
async def test_silent_link_watchdog_resume(dut):
    """A link goes silent past the watchdog limit, then for 0.3 s, and resumes each time."""
    limit = 40_000
    bench = LinkRxBench(dut, seed=15, timebase=0x0ABC_0000_0000, limit=limit)
    await bench.start()

    # Keep the module close behind the time base, because the limit is short
    module_time = bench.module_time
    bench.module_time = lambda spread=2_000: module_time(min(spread, 2_000))
    bench.idle_probability = 0.5

    def make():
        if bench.rng.random() < 0.3:
            return bench.heartbeat_packet()
        return bench.singles_packet(bench.rng.randrange(1, 6))

    async def traffic(count):
        bench.source = packet_source(bench, count, make)
        while bench.source is not None or bench.pending:
            await bench.step()

    await traffic(20)
    dut._log.info("cycle %d: link silent", bench.cycle)
    await bench.run(700)
    assert bench.model.stalled, "model did not stall"
    dut._log.info("cycle %d: link resumes", bench.cycle)
    await traffic(20)
    await bench.run(50)
    assert not bench.model.stalled

    dut._log.info("cycle %d: outage of 0.3 s", bench.cycle)
    await bench.run(20)
    bench.timebase = (bench.timebase + 37_500_000_000) & MASK48
    await bench.run(300)
    dut._log.info("cycle %d: link resumes after the outage", bench.cycle)
    await traffic(20)
    await bench.drain()

    synthetic = bench.check_outputs(bench.model.items, allow_synthetic=True)
    bench.check_counters()
    bench.check_events()
    counters = bench.model.counters
    assert counters[WATCHDOG] == 2, f"model counted {counters[WATCHDOG]} stalls"
    assert counters[TIME_ERRORS] == 0

    runs = stall_runs(bench.stalled_cycles)
    dut._log.info("stall runs %s, synthetic heartbeats at %s", runs, synthetic)
    assert len(runs) == 2
    for start, end in runs:
        inside = [cycle for cycle in synthetic if start < cycle <= end + 2]
        assert inside, f"no synthetic heartbeat in stall {start}..{end}"
        assert inside[0] - start <= 3, "first synthetic heartbeat late"
        gaps = [b - a for a, b in zip(inside, inside[1:])]
        assert all(gap <= 16 for gap in gaps), f"synthetic heartbeat gaps {gaps}"
        assert end - inside[-1] <= 16
    outside = [cycle for cycle in synthetic
               if not any(start < cycle <= end + 2 for start, end in runs)]
    assert not outside, f"synthetic heartbeats outside a stall: {outside}"


@cocotb.test(**TIMEOUT)
async def test_tready_full_backpressure(dut):
    """tready falls only with 64 words held, and everything drains once the output moves."""
    # Items wait long in the buffer here, so a long limit keeps their stamps within it
    bench = LinkRxBench(dut, seed=16, timebase=0x0222_0000_0000, limit=1_000_000)
    await bench.start()
    bench.hold_output = True
    for _ in range(4):
        bench.send(bench.singles_packet(30))
    first_low = None
    for _ in range(200):
        await bench.step()
        held = bench.payload_accepted - len(bench.outputs)
        if not int(dut.link_tready.value):
            assert held >= 64, f"cycle {bench.cycle}: tready low with {held} words held"
            if first_low is None:
                first_low = held
    assert first_low is not None, "tready never fell with the output stalled"
    dut._log.info("tready fell with %d payload words held", first_low)
    assert first_low <= 64 + 8, f"tready fell late, {first_low} words held"
    low_cycles = bench.tready_low
    assert low_cycles > 0
    bench.hold_output = False
    bench.ready_probability = 0.5
    await bench.drain()
    bench.check_counters()
    bench.check_outputs(bench.model.items)
    bench.check_events()


@cocotb.test(**TIMEOUT)
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a packet with items pending, then a packet in the first cycle after."""
    bench = LinkRxBench(dut, seed=17, timebase=0x0333_0000_0000)
    await bench.start()
    bench.ready_probability = 0.7
    bench.source = packet_source(bench, 1000, bench.random_packet)
    await bench.run(300)
    while not (bench.pending and len(bench.pending) < 10 and len(bench.pending) > 2):
        await bench.step()
    before = bench.model.items
    outputs_before = list(bench.outputs)
    dut._log.info("cycle %d: reset with %d words of the packet left", bench.cycle, len(bench.pending))
    bench.source = None
    await bench.reset(cycles=3)
    bench.check_outputs(before, prefix_only=True, outputs=outputs_before)
    bench.clear_observations()
    accepted = await bench.release_reset(first_packet=bench.singles_packet(6))
    assert accepted, "tready low in the first cycle after reset"
    bench.source = packet_source(bench, 60, bench.random_packet)
    await bench.drain()
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()


@cocotb.test(**TIMEOUT)
async def test_back_to_back_full_packets(dut):
    """Full singles packets with no idle cycle stream through with tready high throughout."""
    packets = 60
    bench = LinkRxBench(dut, seed=18, timebase=0x0444_0000_0000)
    await bench.start()
    bench.source = packet_source(bench, packets, lambda: bench.singles_packet(30))
    start = bench.cycle
    await bench.drain()
    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    words = packets * 32
    last = bench.outputs[-1][0] - start
    dut._log.info("%d link words, last single out after %d cycles, tready low %d cycles", words, last,
                  bench.tready_low)
    assert bench.model.counters[SINGLES] == packets * 30
    assert bench.tready_low == 0, "tready fell with the output always ready"
    # The last packet's 30 singles leave only after its trailer, and 16 cycles cover the pipeline
    assert last <= words + 30 + 16, f"last single out after {last} cycles for {words} link words"


def crystal_packet(bench, crystals):
    """A good singles packet of the given local crystals."""
    payload = [single_word((LINK_INDEX << LOCAL_BITS) | crystal, bench.rng.randrange(1024),
                           bench.module_time() & MASK36) for crystal in crystals]
    return build_packet(TYPE_SINGLES, bench.next_sequence(), payload)


def local_crystals(bench):
    mask = (1 << LOCAL_BITS) - 1
    return [item.crystal & mask for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]


@cocotb.test(**TIMEOUT)
async def test_disable_mid_packet(dut):
    """A disable between two payload words drops the packet, and the rest after the enable is a framing error."""
    bench = LinkRxBench(dut, seed=19, timebase=0x0555_0000_0000)
    await bench.start()

    # Send a good packet and the first half of a 4-single packet
    bench.send(crystal_packet(bench, [1]))
    await bench.drain(idle_cycles=20)
    split = crystal_packet(bench, [10, 11, 12, 13])
    bench.send(split[:3])
    await bench.drain(idle_cycles=8)

    # Toggle the enable while the source is quiet
    dut._log.info("cycle %d: link disabled after the header and 2 payload words", bench.cycle)
    await bench.set_enable(0)
    await bench.run(6)
    await bench.set_enable(1)
    await bench.run(6)
    dut._log.info("cycle %d: link enabled, sending the rest of the packet", bench.cycle)

    # Finish the old packet and send one more
    bench.send(split[3:])
    bench.send(crystal_packet(bench, [50]))
    await bench.drain()

    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    crystals = local_crystals(bench)
    dut._log.info("crystals out %s", crystals)
    assert crystals == [1, 50], f"crystals out {crystals}, expected [1, 50]"
    counters = bench.read_counters()
    assert counters[PACKETS] == 2 and counters[SINGLES] == 2, \
        f"PACKETS {counters[PACKETS]} SINGLES {counters[SINGLES]}, expected 2 and 2"
    assert counters[FRAMING_ERRORS] == 1, f"FRAMING_ERRORS {counters[FRAMING_ERRORS]}, expected 1"


@cocotb.test(**TIMEOUT)
async def test_disable_with_source_running(dut):
    """Words sent while the link is disabled are dropped without a count, up to and including tlast."""
    bench = LinkRxBench(dut, seed=20, timebase=0x0666_0000_0000)
    await bench.start()

    # Send a good packet and the first half of a 4-single packet
    bench.send(crystal_packet(bench, [1]))
    await bench.drain(idle_cycles=20)
    split = crystal_packet(bench, [10, 11, 12, 13])
    bench.send(split[:3])
    await bench.drain(idle_cycles=8)

    # Finish the packet while disabled
    await bench.set_enable(0)
    dut._log.info("cycle %d: link disabled, sending the rest of the packet", bench.cycle)
    bench.send(split[3:])
    await bench.drain(idle_cycles=8)
    await bench.set_enable(1)
    await bench.run(6)

    # Send one more packet with a sequence gap, which the first packet after the enable never counts
    bench.sequence = (bench.sequence + 7) & 0xFFFF
    dut._log.info("cycle %d: link enabled, sending the next packet", bench.cycle)
    bench.send(crystal_packet(bench, [50]))
    await bench.drain()

    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    crystals = local_crystals(bench)
    dut._log.info("crystals out %s", crystals)
    assert crystals == [1, 50], f"crystals out {crystals}, expected [1, 50]"
    counters = bench.read_counters()
    assert counters[PACKETS] == 2 and counters[SINGLES] == 2, \
        f"PACKETS {counters[PACKETS]} SINGLES {counters[SINGLES]}, expected 2 and 2"
    for name, index in (("FRAMING_ERRORS", FRAMING_ERRORS), ("SEQUENCE_GAPS", SEQUENCE_GAPS)):
        assert counters[index] == 0, f"{name} {counters[index]}, expected 0"


@cocotb.test(**TIMEOUT)
async def test_limit_edges_and_ignored_bits(dut):
    """Times exactly on the watchdog limit, a stamp exactly 2^35 from the reference, and set ignored bits."""
    epoch = 0x3C1
    timebase = (epoch << 36) | (1 << 35)
    bench = LinkRxBench(dut, seed=16, timebase=timebase)
    bench.timebase_step = 0
    await bench.start()
    bench.ready_probability = 0.9
    limit = bench.limit

    def singles(times, **options):
        return build_packet(TYPE_SINGLES, bench.next_sequence(), [single_at(bench, t) for t in times], **options)

    def heartbeat(time, high=0):
        return build_packet(TYPE_HEARTBEAT, bench.next_sequence(), [(high << 48) | (time & MASK48)])

    def epoch_packet(value, high=0):
        return build_packet(TYPE_EPOCH, bench.next_sequence(), [(high << 12) | (value & 0xFFF)])

    # List the cases in sending order
    cases = [
        ("singles on the lower limit and one beyond", lambda: singles([timebase - limit, timebase - limit - 1])),
        ("heartbeat on the lower limit", lambda: heartbeat(timebase - limit)),
        ("heartbeat one beyond the lower limit", lambda: heartbeat(timebase - limit - 1)),
        ("heartbeat on the upper limit", lambda: heartbeat(timebase + limit)),
        ("heartbeat one beyond the upper limit", lambda: heartbeat(timebase + limit + 1)),
        ("single on the upper limit and one beyond", lambda: singles([timebase + limit, timebase + limit + 1])),
        ("epoch above the time base", lambda: epoch_packet(epoch + 1)),
        ("stamp 2^35 below the reference", lambda: singles([timebase])),
        ("epoch below the time base", lambda: epoch_packet(epoch - 1)),
        ("epoch of the time base, from the one below", lambda: epoch_packet(epoch)),
        ("stamp 2^35 above the reference", lambda: singles([timebase])),
        ("epoch of the time base again", lambda: epoch_packet(epoch)),
        ("stamp just under 2^35 above the reference", lambda: singles([timebase - 1])),
        ("reserved header bits set", lambda: build_packet(TYPE_SINGLES, bench.next_sequence(),
                                                          [single_at(bench, timebase - 5)], reserved=0xFFFF)),
        ("trailer high bits set", lambda: singles([timebase - 7, timebase - 3], trailer_high=0xFFFF_FFFF)),
        ("heartbeat with bits 63:48 set", lambda: heartbeat(timebase - 9, high=0xFFFF)),
        ("epoch with bits 63:12 set", lambda: epoch_packet(epoch, high=(1 << 52) - 1)),
        ("single after the marked epoch", lambda: singles([timebase - 11])),
    ]
    counters = await run_cases(dut, bench, cases)

    # Expect four drops beyond the limits and one at the tie, from the rules alone
    assert counters[TIME_ERRORS] == 5, f"model counted {counters[TIME_ERRORS]} time errors"
    assert counters[PACKETS] == len(cases) and counters[FRAMING_ERRORS] == counters[CRC_ERRORS] == 0
    singles_out = [item.time for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    assert singles_out == [timebase - limit, timebase + limit, timebase, timebase - 1, timebase - 5,
                           timebase - 7, timebase - 3, timebase - 11], f"singles out: {singles_out}"


@cocotb.test(**TIMEOUT)
async def test_sequence_steps(dut):
    """A repeated sequence number counts 65,535 lost packets, the wrap to zero counts none, and rejected packets
    leave the expected number alone."""
    bench = LinkRxBench(dut, seed=17, timebase=0x0456_0000_9000)
    await bench.start()
    bench.ready_probability = 0.9

    def at(sequence, count=2, **defects):
        def make():
            bench.sequence = sequence
            return bench.singles_packet(count, **defects)
        return make

    cases = [
        ("first packet, any number", at(0x1234)),
        ("repeat of 0x1234", at(0x1234)),
        ("next after the repeat", at(0x1235)),
        ("0xfffe", at(0xFFFE)),
        ("0xffff", at(0xFFFF)),
        ("wrap to zero", at(0x0000)),
        ("bad CRC with a far number", at(0x8000, crc_error=True)),
        ("framing error with a far number", at(0x9000, last_early=True)),
        ("expected number after both", at(0x0001)),
        ("one behind", at(0x0001)),
    ]
    counters = await run_cases(dut, bench, cases)

    # Expect two steps back of 65,535 each and the jump to 0xfffe, from the modulo rule alone
    lost = 2 * 0xFFFF + (0xFFFE - 0x1236)
    assert counters[SEQUENCE_GAPS] == 3 and counters[LOST_PACKETS] == lost, f"model counters {counters}"

    # Count the trailer behind the early tlast as a second framing error, because it is taken as a header
    assert counters[CRC_ERRORS] == 1 and counters[FRAMING_ERRORS] == 2 and counters[PACKETS] == 8


@cocotb.test(**TIMEOUT)
async def test_enable_while_skipping(dut):
    """A link that is skipping to tlast when disabled, or that saw a packet start while disabled, drops words
    through the next tlast after the enable without counting them."""
    bench = LinkRxBench(dut, seed=23, timebase=0x0777_0000_0000)
    await bench.start()

    # Leave the parser skipping after a trailer without tlast
    bench.send(crystal_packet(bench, [1]))
    bench.send(bench.singles_packet(2, last_missing=True))
    await bench.drain(idle_cycles=12)
    dut._log.info("cycle %d: link disabled while skipping to tlast", bench.cycle)
    await bench.set_enable(0)
    await bench.run(6)
    await bench.set_enable(1)
    await bench.run(6)

    # End the skip with the words of another packet, then send a good one
    dut._log.info("cycle %d: link enabled, sending the words that end the skip", bench.cycle)
    bench.send(crystal_packet(bench, [20, 21]))
    bench.send(crystal_packet(bench, [30]))
    await bench.drain(idle_cycles=12)

    # Start a packet while disabled and finish it after the enable
    split = crystal_packet(bench, [40, 41, 42])
    await bench.set_enable(0)
    dut._log.info("cycle %d: link disabled, sending the first half of a packet", bench.cycle)
    bench.send(split[:3])
    await bench.drain(idle_cycles=8)
    await bench.set_enable(1)
    await bench.run(6)
    dut._log.info("cycle %d: link enabled, sending the rest of the packet and one more", bench.cycle)
    bench.send(split[3:])
    bench.send(crystal_packet(bench, [50]))
    await bench.drain()

    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    crystals = local_crystals(bench)
    dut._log.info("crystals out %s", crystals)
    assert crystals == [1, 30, 50], f"crystals out {crystals}, expected [1, 30, 50]"

    # Count only the framing error of the missing tlast, from the enable rules alone
    counters = bench.read_counters()
    assert counters[PACKETS] == 3 and counters[SINGLES] == 3, \
        f"PACKETS {counters[PACKETS]} SINGLES {counters[SINGLES]}, expected 3 and 3"
    assert counters[FRAMING_ERRORS] == 1, f"FRAMING_ERRORS {counters[FRAMING_ERRORS]}, expected 1"


@cocotb.test(**TIMEOUT)
async def test_disable_after_trailer(dut):
    """A disable that reaches the link d cycles after a trailer handshake passes on the payload words accepted
    by then, word i being accepted d - 5 - i cycles before, and discards the rest without counting."""
    bench = LinkRxBench(dut, seed=24, timebase=0x0888_0000_0000)
    await bench.start()
    crystals = list(range(30))
    for delay in (4, 5, 10, 40):
        bench.clear_observations()
        bench.send(crystal_packet(bench, crystals))

        # Step until the trailer has its handshake, then drop the enable delay cycles later
        while bench.pending:
            await bench.step()
        for _ in range(delay - 1):
            await bench.step()
        await bench.set_enable(0)
        await bench.run(8)
        await bench.set_enable(1)
        await bench.drain(idle_cycles=20)

        # Expect the words with k + 5 + i at or before the first disabled cycle k + delay
        passed = max(0, min(len(crystals), delay - 4))
        out = local_crystals(bench)
        dut._log.info("disable %d cycles after the trailer: %d singles out, %d expected", delay, len(out), passed)
        assert out == crystals[:passed], f"singles out {out}, expected the first {passed}"

    bench.check_counters()
    counters = bench.read_counters()
    assert counters[PACKETS] == 4 and counters[SINGLES] == 120, f"counters {counters}"


@cocotb.test(**TIMEOUT)
async def test_time_check_cycles(dut):
    """Payload word i is time-checked against the time base of cycle k + 2 + i, and a lane silent after its last
    acceptance enters the stall in the first cycle c whose time base of c - 2 is past the limit."""
    limit = 20_000
    bench = LinkRxBench(dut, seed=25, timebase=0x0999_0000_0000, limit=limit)
    await bench.start()
    timebases = {}
    advance = bench.advance_timebase

    def tracked():
        advance()
        timebases[bench.cycle] = bench.timebase

    bench.advance_timebase = tracked
    step = bench.timebase_step

    # Place word i on the limit for even i and one LSB beyond it for odd i, the header going out next cycle
    count = 10
    header = bench.cycle + 1
    trailer = header + count + 1
    now, base = bench.timebase, bench.cycle

    def timebase_of(cycle):
        return (now + (cycle - base) * step) & MASK48

    times = [(timebase_of(trailer + 2 + i) - limit - (i % 2)) & MASK48 for i in range(count)]
    payload = [single_word((LINK_INDEX << LOCAL_BITS) | i, 100 + i, time & MASK36) for i, time in enumerate(times)]
    bench.send(build_packet(TYPE_SINGLES, bench.next_sequence(), payload))
    await bench.run(trailer + 40 - bench.cycle)
    assert timebases[trailer + 2] == timebase_of(trailer + 2), "time base prediction is off"

    # Expect the even words out and the odd ones counted as time errors
    out = [(item.crystal & ((1 << LOCAL_BITS) - 1), item.time) for _, item, _ in bench.outputs
           if item.kind == ITEM_SINGLE]
    expected = [(i, times[i]) for i in range(0, count, 2)]
    dut._log.info("singles out %s", [i for i, _ in out])
    assert out == expected, f"singles out {out}, expected {expected}"
    counters = bench.read_counters()
    assert counters[TIME_ERRORS] == count // 2, f"TIME_ERRORS {counters[TIME_ERRORS]}, expected {count // 2}"

    # Expect the stall entry from the newest time, the last accepted word being accepted in cycle k + 5 + i
    last = count - 2
    accepted = trailer + 5 + last
    newest = times[last]
    entry = accepted + 1
    while not (entry - 1 > accepted and ((timebase_of(entry - 2) - newest) & MASK48) > limit):
        entry += 1
    first_stalled = bench.stalled_cycles[0] if bench.stalled_cycles else None
    dut._log.info("trailer in cycle %d, last acceptance %d, stall entry expected %d, stalled first seen %s",
                  trailer, accepted, entry, first_stalled)
    assert first_stalled == entry + 1, f"LINK_STALLED first in cycle {first_stalled}, expected {entry + 1}"
    assert counters[WATCHDOG] == 1, f"WATCHDOG {counters[WATCHDOG]}, expected 1"


@cocotb.test(**TIMEOUT)
async def test_synthetic_heartbeat_meets_item(dut):
    """A stalled lane owes a synthetic heartbeat in the cycle a single leaves time extension, with the output ready
    and with short holds on it."""
    limit = 50_000
    trials = 48
    bench = LinkRxBench(dut, seed=26, timebase=0x0A5A_0000_0000, limit=limit)
    await bench.start()
    rng = bench.rng

    # Keep every stamp inside the limit at its own check, which comes up to 70 cycles after the stamp is drawn
    module_time = bench.module_time
    bench.module_time = lambda spread=2_000: module_time(min(spread, 2_000))

    # Hold the output for at most 3 cycles in a row, so a held heartbeat keeps a time the bench knows
    low_run = [0]
    held = [False]

    def short_holds():
        if held[0] and low_run[0] < 3 and rng.random() < 0.4:
            low_run[0] += 1
            return 0
        low_run[0] = 0
        return 1

    bench.choose_ready = short_holds

    async def stall():
        waited = 0
        while not (bench.model.stalled and bench.stalled_cycles and bench.stalled_cycles[-1] == bench.cycle):
            await bench.step()
            waited += 1
            assert waited < 400, f"cycle {bench.cycle}: lane never stalled"

    for trial in range(trials):
        await stall()

        # Send the packet that ends it, one cycle later each trial
        delay = trial % 24
        held[0] = trial >= trials // 2
        await bench.run(delay)
        if trial % 4 == 3:
            bench.send(bench.heartbeat_packet())
        bench.send(bench.singles_packet(rng.randrange(3, 31)))
        dut._log.info("trial %d: packet %d cycles after the stall, output %s", trial, delay,
                      "held at times" if held[0] else "always ready")
        while bench.pending:
            await bench.step()

    # Let the last packet out and the lane stall again
    await stall()
    await bench.run(20)

    # Compare with the model
    synthetic = bench.check_outputs(bench.model.items, allow_synthetic=True)
    bench.check_counters()
    bench.check_events()
    counters = bench.model.counters
    assert counters[WATCHDOG] == trials + 1, f"model counted {counters[WATCHDOG]} stalls, expected {trials + 1}"
    assert counters[TIME_ERRORS] == 0
    assert len(synthetic) >= trials, f"{len(synthetic)} synthetic heartbeats over {trials} stalls"


# Epoch packets

def late_in_epoch(epoch, offset):
    """Time base offset LSB into the second half of the epoch."""
    return (epoch << 36) + (1 << 35) + offset


async def epoch_bench(dut, seed, timebase, **options):
    """Start a bench, with an empty list for the true times of the singles it is sent."""
    bench = LinkRxBench(dut, seed=seed, timebase=timebase, **options)
    await bench.start()
    return bench, []


def singles_sent(bench, times, sent):
    """A good singles packet at the given true times, which are added to sent."""
    sent.extend(time & MASK48 for time in times)
    return build_packet(TYPE_SINGLES, bench.next_sequence(), [single_at(bench, time) for time in times])


def singles_behind(bench, count, sent):
    """Singles 3,000 LSB behind the time base and 500 LSB apart."""
    return singles_sent(bench, [bench.timebase - 3_000 + 500 * index for index in range(count)], sent)


def check_true_times(bench, sent):
    observed = [item.time for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    bench.log.info("%d singles out, %d sent", len(observed), len(sent))
    assert observed == sent, f"extended times {[hex(t) for t in observed]}, sent {[hex(t) for t in sent]}"
    time_errors = bench.read_counters()[TIME_ERRORS]
    assert time_errors == 0, f"TIME_ERRORS {time_errors}, expected 0"


def check_stalled_run(bench, sent, watchdog):
    """Check outputs, counters and events with the model, the true times of the singles sent and the stall count;
    return the counters."""
    bench.check_outputs(bench.model.items, allow_synthetic=True)
    bench.check_counters()
    bench.check_events()
    check_true_times(bench, sent)
    counters = bench.read_counters()
    assert counters[WATCHDOG] == watchdog, f"WATCHDOG {counters[WATCHDOG]}, expected {watchdog}"
    return counters


async def run_epoch_cases(dut, bench, sent, cases):
    """Run the cases, check the true times of the singles sent, and expect no time error or error event."""
    counters = await run_cases(dut, bench, cases)
    check_true_times(bench, sent)
    assert counters[TIME_ERRORS] == 0 and bench.error_events == 0


def watch_leaving(dut):
    """Record the kind of the word leaving time extension in every cycle, None when no word leaves."""
    stage = dut.u_dut.u_time
    leaving = []

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            if int(stage.leave.value):
                leaving.append((int(stage.stage3_kind_q.value), int(stage.stalled_i.value)))
            else:
                leaving.append(None)

    cocotb.start_soon(watch())
    return leaving


def single_right_after_epoch(leaving, stalled=False):
    """True when an epoch left in some cycle, stalled as asked, and a single left in the next."""
    # Compare with the packet types, whose low bits are the stage kinds
    for this, following in zip(leaving, leaving[1:]):
        if this and following and this == (TYPE_EPOCH, int(stalled)) and following[0] == TYPE_SINGLES:
            return True
    return False


@cocotb.test(**TIMEOUT)
async def test_epoch_late_in_epoch(dut):
    """An epoch packet sent in the second half of its epoch, followed at once by five singles just behind the
    time base."""
    bench, sent = await epoch_bench(dut, 27, late_in_epoch(0x5D2, 1_500_000))
    await run_epoch_cases(dut, bench, sent, [
        ("epoch of the time base", bench.epoch_packet),
        ("five singles behind the time base", lambda: singles_behind(bench, 5, sent)),
    ])


@cocotb.test(**TIMEOUT)
async def test_epoch_after_reference(dut):
    """An epoch packet for the epoch after the reference's, then singles on both sides of the boundary."""
    epoch = 0x2E4
    boundary = (epoch + 1) << 36
    bench, sent = await epoch_bench(dut, 28, boundary + 3_000)
    await run_epoch_cases(dut, bench, sent, [
        ("single before the boundary", lambda: singles_sent(bench, [boundary - 20_000], sent)),
        ("epoch after the reference", lambda: bench.epoch_packet(epoch + 1)),
        ("singles on both sides of the boundary",
         lambda: singles_sent(bench, [boundary - 10_000, boundary - 1, boundary, boundary + 1_000], sent)),
        ("singles behind the time base", lambda: singles_behind(bench, 3, sent)),
    ])


@cocotb.test(**TIMEOUT)
async def test_epoch_before_reference(dut):
    """An epoch packet for the epoch before the reference's moves it to that epoch's end, and singles just before
    and after the boundary keep their times."""
    epoch = 0x9A0
    boundary = (epoch + 1) << 36
    bench, sent = await epoch_bench(dut, 29, boundary + 2_000)
    await run_epoch_cases(dut, bench, sent, [
        ("single after the boundary", lambda: singles_sent(bench, [boundary + 500], sent)),
        ("epoch before the reference", lambda: bench.epoch_packet(epoch)),
        ("singles just before the boundary", lambda: singles_sent(bench, [boundary - 5_000, boundary - 1], sent)),
        ("singles on the boundary and after it", lambda: singles_sent(bench, [boundary, boundary + 800], sent)),
        ("singles behind the time base", lambda: singles_behind(bench, 3, sent)),
    ])


@cocotb.test(**TIMEOUT)
async def test_epoch_repeated(dut):
    """The same epoch packet sent again and again in the second half of its epoch, with singles and a heartbeat
    between."""
    bench, sent = await epoch_bench(dut, 30, late_in_epoch(0x0C3, 4_000_000))
    await run_epoch_cases(dut, bench, sent, [
        ("epoch", bench.epoch_packet),
        ("same epoch", bench.epoch_packet),
        ("singles", lambda: singles_behind(bench, 4, sent)),
        ("heartbeat", lambda: bench.heartbeat_packet(bench.timebase - 2_000)),
        ("same epoch after the heartbeat", bench.epoch_packet),
        ("singles", lambda: singles_behind(bench, 2, sent)),
        ("same epoch", bench.epoch_packet),
        ("same epoch", bench.epoch_packet),
        ("same epoch", bench.epoch_packet),
        ("singles", lambda: singles_behind(bench, 3, sent)),
    ])


@cocotb.test(**TIMEOUT)
async def test_epoch_between_heartbeats(dut):
    """An epoch packet between two heartbeats leaves time extension in the cycle before a single, because a full
    packet ahead of them holds the words back in the receive buffer."""
    bench, sent = await epoch_bench(dut, 31, late_in_epoch(0x7F1, 2_500_000))
    leaving = watch_leaving(dut)
    await run_epoch_cases(dut, bench, sent, [
        ("full singles packet", lambda: singles_sent(bench, [bench.timebase - 9_000 + 200 * i for i in range(30)],
                                                     sent)),
        ("heartbeat", lambda: bench.heartbeat_packet(bench.timebase - 2_000)),
        ("epoch", bench.epoch_packet),
        ("singles", lambda: singles_behind(bench, 5, sent)),
        ("heartbeat", lambda: bench.heartbeat_packet(bench.timebase - 1_000)),
        ("singles", lambda: singles_behind(bench, 3, sent)),
    ])
    assert single_right_after_epoch(leaving), "no single left time extension in the cycle after the epoch"


@cocotb.test(**TIMEOUT)
async def test_epoch_while_stalled(dut):
    """A stalled lane takes an epoch packet late in its epoch and a single of its own in the next cycle, behind a
    packet of another link's singles that keeps the stall."""
    limit = 40_000
    bench, sent = await epoch_bench(dut, 32, late_in_epoch(0x466, 6_000_000), limit=limit)
    leaving = watch_leaving(dut)

    # Let the lane stall
    await bench.run(3 * limit // bench.timebase_step)
    assert bench.model.stalled and int(dut.stalled.value), "lane did not stall"
    dut._log.info("cycle %d: lane stalled", bench.cycle)

    # Queue the epoch and own singles behind 30 foreign ones
    foreign = [single_at(bench, bench.timebase - 5_000 + 100 * i, link=7) for i in range(30)]
    bench.send(build_packet(TYPE_SINGLES, bench.next_sequence(), foreign))
    bench.send(bench.epoch_packet())
    bench.send(singles_behind(bench, 4, sent))

    # Run until the lane has stalled again, because its heartbeats then keep the output busy
    while bench.pending:
        await bench.step()
    await bench.run(3 * limit // bench.timebase_step)

    counters = check_stalled_run(bench, sent, 2)
    assert single_right_after_epoch(leaving, stalled=True), \
        "no single left time extension in the cycle after an epoch of the stalled lane"
    assert counters[RANGE_ERRORS] == 30, f"RANGE_ERRORS {counters[RANGE_ERRORS]}, expected 30"


# Time base steps near half the time range

async def step_past_half_range(dut, seed, with_epoch):
    """Accept a single at 2^30 with the time base held at 2^30 + 1,000, step the time base forward by 2^47 - 500
    LSB, then send singles just behind the new time base, after an epoch packet of it when asked."""
    newest = 1 << 30
    bench = LinkRxBench(dut, seed=seed, timebase=newest + 1_000)
    bench.timebase_step = 0
    await bench.start()
    sent = []

    # Accept the single that sets R and N
    bench.send(singles_sent(bench, [newest], sent))
    await bench.drain()
    assert bench.model.newest == newest and not bench.stalled_cycles, "single at 2^30 not taken cleanly"

    # Step the time base, then let it run on
    bench.timebase = (bench.timebase + (1 << 47) - 500) & MASK48
    bench.timebase_step = 325
    dut._log.info("cycle %d: time base steps to %#x, %#x past N", bench.cycle, bench.timebase,
                  (bench.timebase - newest) & MASK48)
    await bench.run(10)

    # Send the singles, behind an epoch packet of the new time base in the variant
    if with_epoch:
        epoch = (bench.timebase >> 36) & 0xFFF
        dut._log.info("cycle %d: epoch packet %#x", bench.cycle, epoch)
        bench.send(bench.epoch_packet(epoch))
    bench.send(singles_behind(bench, 4, sent))
    await bench.drain()

    check_stalled_run(bench, sent, 1)
    assert not int(dut.stalled.value) and not bench.model.stalled, "lane still stalled after the singles"


@cocotb.test(**TIMEOUT)
async def test_step_past_half_range(dut):
    """A forward step of the time base by 2^47 - 500 LSB leaves N looking 2^47 - 500 LSB ahead of it. The lane
    stalls, R follows the time base and the singles sent after the step keep their times."""
    await step_past_half_range(dut, 33, with_epoch=False)


@cocotb.test(**TIMEOUT)
async def test_step_past_half_range_epoch(dut):
    """As test_step_past_half_range, with an epoch packet of the new time base ahead of the singles, taken while the
    lane is stalled."""
    await step_past_half_range(dut, 34, with_epoch=True)


@cocotb.test(**TIMEOUT)
async def test_lag_edges_either_way(dut):
    """With the time base held, N exactly WATCHDOG_LIMIT ahead of it keeps the lane running and one LSB more stalls
    it, and N exactly 2^47 behind it stalls the lane."""
    limit = 40_000
    timebase = 0x0BCD_0000_0000
    bench = LinkRxBench(dut, seed=35, timebase=timebase, limit=limit)
    bench.timebase_step = 0
    await bench.start()
    sent = []

    def set_limit(value):
        bench.limit = bench.model.limit = value
        dut.watchdog_limit.value = value

    # Put N on the limit ahead of the time base
    bench.send(singles_sent(bench, [timebase + limit], sent))
    await bench.drain()
    assert bench.model.newest == timebase + limit
    assert not bench.stalled_cycles, f"lane stalled with N on the limit, cycles {bench.stalled_cycles[:3]}"

    # Lower the limit by one LSB
    dut._log.info("cycle %d: limit lowered to %d", bench.cycle, limit - 1)
    set_limit(limit - 1)
    await bench.run(20)
    assert bench.model.stalled and int(dut.stalled.value), "lane not stalled with N one LSB past the limit ahead"

    # End the stall from the time base, then step it exactly 2^47
    set_limit(limit)
    await bench.run(4)
    bench.send(singles_sent(bench, [timebase - 1_000], sent))
    await bench.drain()
    assert not bench.model.stalled and not int(dut.stalled.value), "single did not end the stall"
    bench.timebase = (bench.timebase + (1 << 47)) & MASK48
    dut._log.info("cycle %d: time base steps 2^47 past N", bench.cycle)
    await bench.run(20)
    assert bench.model.stalled and int(dut.stalled.value), "lane not stalled with N 2^47 behind"

    # Resume from the new time base
    bench.send(singles_sent(bench, [bench.timebase - 2_000], sent))
    await bench.drain()
    check_stalled_run(bench, sent, 2)


# Eras

ERA_STEP = 1 << 48


def steps_of(total, near=1_000):
    """Forward steps that add up to total, each leaving the 48-bit time base within near of where the step before
    left it, so only the era tells them apart."""
    steps = []
    while total >= ERA_STEP:
        steps += [ERA_STEP - near, near]
        total -= ERA_STEP
    if total:
        steps.append(total)
    return steps


async def apply_steps(bench, steps):
    """Step the time base forward by each amount in turn, one cycle apart."""
    for amount in steps:
        bench.timebase = (bench.timebase + amount) & MASK48
        await bench.step()
    bench.log.info("cycle %d: time base stepped to %#x in era %d", bench.cycle, bench.timebase, bench.era)


def items_in_era(bench, kind, era):
    return [item for _, item, _ in bench.outputs if item.kind == kind and item.era == era]


async def hold_across_steps(dut, seed, steps):
    """Hold the output while a packet of 12 singles waits in the lane and the time base steps forward, then let it
    go. The two singles already past their time check fail it against the R that the stalled lane loaded in the new
    era, and the eight still in the receive buffer take their check and R in the new era."""
    bench = LinkRxBench(dut, seed=seed, timebase=0x0ACE_0000_0000)
    bench.timebase_step = 0
    await bench.start()

    # Set R and N with a first packet
    bench.send(bench.singles_packet(3))
    await bench.drain(idle_cycles=20)
    before = len(bench.model.items)

    # Hold the output, which still takes two items while the two words behind them pass their time check
    bench.hold_output = True
    bench.model.hold_output(slots=2, checked=2)
    bench.send(bench.singles_packet(12))
    while bench.pending:
        await bench.step()
    await bench.run(20)

    # Step the time base and let the lane stall behind the hold
    await apply_steps(bench, steps)
    await bench.run(40)
    assert bench.model.stalled and int(dut.stalled.value), "lane not stalled behind the hold"

    # Let the words go
    dut._log.info("cycle %d: output released", bench.cycle)
    bench.hold_output = False
    bench.model.release_output(bench.long_timebase)
    await bench.drain()

    bench.check_outputs(bench.model.items, allow_synthetic=True)
    bench.check_counters()
    bench.check_events()
    counters = bench.model.counters
    assert counters[TIME_ERRORS] == 2 and counters[WATCHDOG] == 1, f"model counters {counters}"
    later = bench.model.items[before + 2:]
    dut._log.info("%d singles after the hold, eras %s", len(later), sorted({item.era for item in later}))
    assert len(later) == 8 and all(item.era == bench.era for item in later)


@cocotb.test(**TIMEOUT)
async def test_hold_across_whole_era(dut):
    """A held lane while the time base steps forward by exactly 2^48 LSB in two steps."""
    await hold_across_steps(dut, 36, steps_of(ERA_STEP))


@cocotb.test(**TIMEOUT)
async def test_hold_across_whole_era_and_more(dut):
    """As test_hold_across_whole_era, with steps of 2^48 + 300 LSB in all."""
    await hold_across_steps(dut, 37, steps_of(ERA_STEP + 300, near=700))


@cocotb.test(**TIMEOUT)
async def test_quiet_whole_era_steps(dut):
    """A quiet lane stalls after forward steps of the time base that add up to 2^48 LSB, 2^48 - 20,000, 2^48 +
    20,000 and 2^49, though each step leaves the 48-bit time base within the limit of N, and singles sent after each
    stall come out in the new era."""
    limit = 40_000
    bench = LinkRxBench(dut, seed=38, timebase=0x0F00_0000_0000, limit=limit)
    await bench.start()
    cases = [
        ("2^48", steps_of(ERA_STEP)),
        ("2^48 - 20,000", [ERA_STEP - 20_000]),
        ("2^48 + 20,000", steps_of(ERA_STEP, near=1_000)[:1] + [21_000]),
        ("2^49", steps_of(2 * ERA_STEP)),
    ]
    sent = []
    expected_eras = []
    for number, (name, steps) in enumerate(cases, start=1):
        # Set N just behind the time base
        bench.send(bench.heartbeat_packet(bench.timebase - 1_000))
        await bench.drain(idle_cycles=10)
        assert not bench.model.stalled, f"lane stalled before the {name} steps"

        dut._log.info("cycle %d: steps of %s in all", bench.cycle, name)
        await apply_steps(bench, steps)
        await bench.run(10)
        assert bench.model.stalled and int(dut.stalled.value), f"lane not stalled after steps of {name}"

        # Resume in the new era
        expected_eras += [bench.era] * 3
        bench.send(singles_behind(bench, 3, sent))
        await bench.drain()
        assert bench.read_counters()[WATCHDOG] == number, f"no stall counted for {name}"

    check_stalled_run(bench, sent, len(cases))
    eras = [item.era for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    dut._log.info("single eras %s, time base eras %s", eras, expected_eras)
    assert eras == expected_eras, f"single eras {eras}, time base eras {expected_eras}"


@cocotb.test(**TIMEOUT)
async def test_eras_across_wrap(dut):
    """Singles and heartbeats just before and after a wrap of the time base, sent while it is on either side."""
    bench = LinkRxBench(dut, seed=39, timebase=MASK48 + 1 - 150_000)
    await bench.start()
    rng = bench.rng
    sent = []
    across = []

    def source():
        # Stop once the time base is well past the wrap
        if bench.era == 1 and bench.timebase > 120_000:
            bench.source = None
            return None
        if rng.random() < 0.25:
            return bench.heartbeat_packet()
        times = sorted(bench.module_time(20_000) for _ in range(rng.randrange(1, 8)))
        return singles_sent(bench, times, sent)

    def crafted(name, times, heartbeat=None):
        """Times on the other side of the wrap from the time base, recorded with the era of the time base."""
        kept = [time & MASK48 for time in times] + ([] if heartbeat is None else [heartbeat & MASK48])
        across.append((name, bench.era, kept))
        packets = [singles_sent(bench, times, sent)]
        if heartbeat is not None:
            packets.append(bench.heartbeat_packet(heartbeat))
        return packets

    # Send traffic until the time base is 20,000 LSB short of the wrap
    bench.source = source
    while not (bench.era == 0 and bench.timebase >= MASK48 + 1 - 20_000):
        await bench.step()
    bench.source = None
    while bench.pending:
        await bench.step()

    # Send singles and a heartbeat past the wrap while the time base is before it
    for packet in crafted("ahead of the wrap", [bench.timebase - 3_000, 4_999, 5_000], heartbeat=8_000):
        bench.send(packet)
    while bench.era == 0:
        await bench.step()

    # Send singles and a heartbeat before the wrap while the time base is past it
    while bench.pending:
        await bench.step()
    for packet in crafted("behind the wrap", [MASK48 + 1 - 30_000, MASK48, 0, (bench.timebase - 100) & MASK48],
                          heartbeat=MASK48 - 4_000):
        bench.send(packet)
    bench.source = source
    await bench.drain()

    bench.check_outputs(bench.model.items)
    bench.check_counters()
    bench.check_events()
    check_true_times(bench, sent)
    for kind, name in ((ITEM_SINGLE, "singles"), (ITEM_MARKER, "heartbeats")):
        counts = [len(items_in_era(bench, kind, era)) for era in (0, 1)]
        dut._log.info("%s in eras 0 and 1: %s", name, counts)
        assert all(counts), f"{name} in eras 0 and 1: {counts}"

    # Expect some crafted items of each group in another era than the time base they were sent at
    by_time = {item.time: item.era for _, item, _ in bench.outputs}
    for name, timebase_era, times in across:
        eras = [by_time[time] for time in times]
        dut._log.info("%s, time base in era %d: eras %s", name, timebase_era, eras)
        assert any(era != timebase_era for era in eras), f"no item {name} in another era"


@cocotb.test(**TIMEOUT)
async def test_synthetic_heartbeat_eras_across_wrap(dut):
    """A stalled lane gives synthetic heartbeats past the wrap while the time base is before it (HORIZON above
    WATCHDOG_LIMIT), and, after a reset, before the wrap while the time base is past it."""
    phases = [
        ("ahead", 5_000, 40_000, MASK48 + 1 - 100_000),
        ("behind", 40_000, 10_240, MASK48 + 1 - 20_000),
    ]
    bench = None
    for name, limit, horizon, timebase in phases:
        if bench is None:
            bench = LinkRxBench(dut, seed=40, timebase=timebase, limit=limit, horizon=horizon)
            await bench.start()
        else:
            bench.timebase = timebase
            await bench.reset()
            bench.limit = bench.model.limit = limit
            bench.horizon = horizon
            dut.watchdog_limit.value = limit
            dut.horizon.value = horizon
            bench.clear_observations()
            await bench.release_reset()
        offset = horizon - limit

        # Stay quiet across the wrap, then end the stall
        while not (bench.era == 1 and bench.timebase > abs(offset) + 40_000):
            await bench.step()
        assert bench.model.stalled and int(dut.stalled.value), f"{name}: lane not stalled"
        sent = []
        bench.send(singles_behind(bench, 2, sent))
        while bench.pending:
            await bench.step()
        await bench.run(60)
        synthetic = bench.check_outputs(bench.model.items, allow_synthetic=True)
        bench.check_counters()
        bench.check_events()
        check_true_times(bench, sent)

        # Count the heartbeats whose era differs from that of the time base they were made from
        items = [item for cycle, item, _ in bench.outputs if cycle in synthetic]
        across = [item for item in items if ((item.long() - offset) >> 48) & 0xFFFF != item.era]
        dut._log.info("%s: %d synthetic heartbeats, %d across the wrap from their time base, eras %s", name,
                      len(items), len(across), sorted({item.era for item in items}))
        assert across, f"{name}: no synthetic heartbeat across the wrap"


# Epoch packets across a wrap

@cocotb.test(**TIMEOUT)
async def test_epoch_across_wrap(dut):
    """Epoch packets for the epoch after and before the reference's across a wrap of the time base, with singles on
    both sides of the wrap after each."""
    bench, sent = await epoch_bench(dut, 41, MASK48 + 1 - 60_000)

    # Run on past the wrap with a single before it
    bench.send(singles_sent(bench, [MASK48 + 1 - 50_000], sent))
    while not (bench.era == 1 and bench.timebase > 3_000):
        await bench.step()
    await run_epoch_cases(dut, bench, sent, [
        ("single before the wrap", lambda: singles_sent(bench, [MASK48 + 1 - 20_000], sent)),
        ("epoch 0, after the reference's", lambda: bench.epoch_packet(0)),
        ("singles on both sides of the wrap",
         lambda: singles_sent(bench, [MASK48 + 1 - 10_000, MASK48, 0, 1_000], sent)),
        ("singles behind the time base", lambda: singles_behind(bench, 2, sent)),
        ("single after the wrap", lambda: singles_sent(bench, [500], sent)),
        ("epoch 0xfff, before the reference's", lambda: bench.epoch_packet(0xFFF)),
        ("singles just before the wrap", lambda: singles_sent(bench, [MASK48 + 1 - 5_000, MASK48], sent)),
        ("singles on the wrap and after it", lambda: singles_sent(bench, [0, 800], sent)),
        ("singles behind the time base", lambda: singles_behind(bench, 3, sent)),
    ])
    eras = sorted({item.era for _, item, _ in bench.outputs})
    dut._log.info("eras out %s", eras)
    assert eras == [0, 1], f"eras out {eras}"


@cocotb.test(**TIMEOUT)
async def test_epoch_walk_whole_era(dut):
    """Epoch packets that walk R forward to the start of its epoch in the next era in three moves, and back from the
    end of an epoch to the same time in the era before in two moves of exactly 2^47 LSB, of which one crosses the
    wrap, leave R in another era than the time base, so the next single fails the time check. A heartbeat then sets R
    again."""
    epoch = 0x100
    bench, sent = await epoch_bench(dut, 42, (epoch << 36) + 2_000_000)

    def singles(count):
        return lambda: singles_behind(bench, count, sent)

    def stale_single():
        return build_packet(TYPE_SINGLES, bench.next_sequence(), [single_at(bench, bench.timebase - 1_500)])

    def heartbeat():
        return bench.heartbeat_packet(bench.timebase - 1_000)

    walks = {
        "forward": [epoch + 0x7FF, epoch + 0xFFE, epoch],
        "back": [epoch - 1, epoch - 1 + 0x800, epoch - 1],
    }
    cases = [("singles", singles(2))]
    for name, epochs in walks.items():
        cases += [(f"{name} walk to epoch {value & 0xFFF:#x}", lambda value=value: bench.epoch_packet(value & 0xFFF))
                  for value in epochs]
        cases += [(f"single after the {name} walk", stale_single), ("heartbeat", heartbeat), ("singles", singles(2))]
    counters = await run_cases(dut, bench, cases)

    # Expect the single after each walk dropped, from the model
    observed = [item.time for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    assert observed == sent, f"singles out {[hex(t) for t in observed]}, sent {[hex(t) for t in sent]}"
    assert counters[TIME_ERRORS] == len(walks), f"model counted {counters[TIME_ERRORS]} time errors"


@cocotb.test(**TIMEOUT)
async def test_held_output_waits_on_a_full_buffer(dut):
    """With the output held, tready falls once the last 64 payload words taken wait, whatever the packet sizes. A step
    of the time base during the hold makes exactly those words and the words taken after the hold time errors, while
    every earlier single comes out."""
    bench = LinkRxBench(dut, seed=43, timebase=0x0555_0000_0000)
    await bench.start()

    # Fill the buffer behind the held output
    sizes = [30, 7, 19, 30, 12, 30]
    bench.hold_output = True
    for count in sizes:
        bench.send(bench.singles_packet(count))
    taken = None
    for _ in range(400):
        await bench.step()
        if not int(dut.link_tready.value):
            taken = bench.payload_accepted
            break
    assert taken is not None, "tready never fell with the output held"
    dut._log.info("cycle %d: tready low after %d payload words", bench.cycle, taken)

    # Step far from every epoch multiple while the output is held
    await bench.run(20)
    assert bench.payload_accepted == taken, "the link took a word with the buffer full"
    bench.timebase = (bench.timebase + (1 << 40) + (1 << 30)) & MASK48
    await bench.run(40)

    # Release the output and end the stall with a heartbeat
    bench.hold_output = False
    await bench.run(400)
    bench.send(bench.heartbeat_packet())
    await bench.drain()

    # Expect the singles taken before the last 64 payload words and no later one
    singles = [item for _, item, _ in bench.outputs if item.kind == ITEM_SINGLE]
    errors = bench.read_counters()[TIME_ERRORS]
    dut._log.info("%d singles out, %d time errors, %d payload words sent", len(singles), errors, sum(sizes))
    assert len(singles) == taken - 64, f"{len(singles)} singles out, expected {taken - 64}"
    assert errors == sum(sizes) - (taken - 64), f"TIME_ERRORS {errors}, expected {sum(sizes) - (taken - 64)}"
