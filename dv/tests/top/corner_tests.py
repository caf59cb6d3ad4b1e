"""Borax-CP corner case tests"""

import cocotb

import scenario as sc
from env import LINE, Env, watchdog
from feature_tests import (PRIME, PRIME_ENTRY, PROBE, PROBE_ENTRY, MovedRing, SteppedTimeBase, bench_up, quiet_links,
                           with_records)
from model import lmode, pipeline, regs
from model import link as lk
from top_tests import frame_records, full_check

IDX = pipeline.STAGE
CLOCK_LSB = 325.5
PAGE = 4096


@cocotb.test()
async def test_tags_frame_without_links(dut):
    """A frame two time tag periods and one LSB long, armed with no link enabled. Its open and close items reach list
    mode back to back, and both time tags of the frame are written between the frame open and frame close records.

    A tag period is 125,000,000 LSB, about 384,025 cycles of the time base. The frame closes at once, so its length
    costs no simulation time, and it is the shortest frame that holds two tags."""
    env = Env(dut, seed=91)

    async def body():
        bench, check, _ = await bench_up(env, 91)

        # Disable every link before the arm
        await env.write(regs.LINK_ENABLE, 0)
        bench.settings.link_enable = 0
        await env.wait_cycles(200)
        counters_before = [await env.link_counters(link) for link in range(env.links)]

        # Arm the frame with no link enabled
        start = env.timebase_of_cycle(env.cycle + 400)
        stop = start + 2 * lmode.TAG_PERIOD + 1
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        armed_at = env.cycle
        await bench.arm(start, stop, number)
        bench.marks = env.marks()
        bench.last_events = []
        frame = sc.stream.Frame(start, stop, number)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        env.log.info("frame %d of %d LSB done %d cycles after its arm", number, stop - start, env.cycle - armed_at)
        await env.wait_cycles(300)
        await bench.ring.poll()

        # Compare the frame with the model, which gives every tag of the frame
        sub, prediction, stage, links = await full_check(bench, frame, exact_links=())
        check.errors += sub.errors
        records = frame_records(bench, frame)
        check.eq("record types of the frame", [lmode.record_type(r) for r in records],
                 [lmode.FRAME_OPEN, lmode.TIME_TAG, lmode.TIME_TAG, lmode.FRAME_CLOSE])
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.TIME_TAG]
        check.eq("time tags (time, index, frame)", [(t["time"], t["index"], t["frame"]) for t in tags],
                 [((start + k * lmode.TAG_PERIOD) & sc.TIME_MASK, k, number) for k in (1, 2)])
        check.true("model gate did not open and close the frame", prediction.gate_opened and prediction.gate_closed)

        # Check the disabled links counted nothing
        for link in range(env.links):
            check.eq(f"link {link} counters across the frame", links[link], counters_before[link])
        env.log.info("frame records %s", [lmode.decode(r)["type"] for r in records])
        check.finish()

    await watchdog(body(), 40000, "test_tags_frame_without_links")


class PageEndRing(MovedRing):
    """A ring whose buffers each start on the last beat of their own 4 KiB page."""

    def buffer_address(self, index):
        return self.buffer_base + (index % self.size) * PAGE + PAGE - LINE


async def move_ring(bench, ring, ring_base):
    """Hand the block a new ring between frames, starting at its current descriptor index."""
    env = bench.env
    env.ring_task.cancel()
    await bench.ring.poll()
    ring.consumed = bench.ring.consumed
    ring.install()
    await env.write(regs.RING_BASE_LO, ring_base)
    await env.write(regs.RING_SIZE, ring.size)
    bench.ring = ring
    env.ring_task = cocotb.start_soon(ring.service())


async def frame_behind_held_addresses(bench, rng, what, frame_cycles=1200, pair_rate=12e6):
    """Run one frame with the list-mode write addresses held from before the arm until its frame close item has
    reached list mode, then release them. Return the frame and the LOST_* registers read during the hold."""
    env, dut = bench.env, bench.env.dut

    # Hold the write addresses and arm
    start = env.timebase_of_cycle(env.cycle + 400)
    stop = start + int(frame_cycles * CLOCK_LSB)
    number = bench.frame_number
    bench.frame_number += 1
    bench.released_at_arm = await bench.released()
    bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
    dut.lmode_aw_hold.value = 1
    addresses = env.lmode.writes
    await bench.arm(start, stop, number)
    bench.marks = env.marks()
    first = env.timebase_of_cycle(env.cycle + 52)
    events = bench.phantom(rng, max(first, start - 100_000), stop + 60_000, pair_rate, 1e6)[0]
    bench.last_events = events
    bench.plan(events, rng, env.cycle + 2, env.cycle + 400 + frame_cycles + 300)
    env.log.info("%s: frame %d armed with list-mode write addresses held", what, number)

    # Wait for the frame close item to pass the gate and reach list mode
    await env.wait_until(env.links_idle, 20000, "end of link traffic")
    closing = 0
    while not closing:
        await env.wait_cycles(50)
        closing = await env.read(regs.STATUS) & regs.ST_CLOSING
    await env.wait_cycles(1500)
    lost = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]
    done = await env.read(regs.INT_STATUS) & regs.IRQ_FRAME_DONE
    held_for = env.lmode.writes - addresses
    env.log.info("%s: %d write addresses taken during the hold, LOST_* %s, releasing at cycle %d", what, held_for,
                 lost, env.cycle)

    # Release the write addresses and finish the frame
    dut.lmode_aw_hold.value = 0
    await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
    await env.wait_until(env.links_idle, 20000, "end of link traffic")
    await env.wait_cycles(400)
    await bench.ring.poll()
    return sc.stream.Frame(start, stop, number), lost, held_for, done


async def check_held_frame(bench, check, frame, lost_held, held_for, done, room):
    """Compare a frame run behind held write addresses with the model. room is the number of records the ring
    owns room for during the hold. Records beyond it are lost, as the Loss rule gives, when the frame has more
    records than that, and none is lost otherwise."""
    env = bench.env
    check.eq(f"frame {frame.number}: write addresses taken during the hold", held_for, 0)
    check.eq(f"frame {frame.number}: FRAME_DONE during the hold", done, 0)
    stage, links = await bench.read_counters()
    prediction = bench.predict(frame)
    check.true(f"frame {frame.number}: stimulus left {len(prediction.at_risk)} singles whose outcome depends on "
               "timing", not prediction.at_risk)
    records = frame_records(bench, frame)
    count = len(prediction.records)
    if count <= room:
        expected, lost, other = prediction.records, [0, 0], 0
    else:
        expected, lost, other = lmode.held_close(prediction.records, room, frame, 0)
    adjusted = with_records(prediction, expected, LOST_PROMPT=lost[0], LOST_DELAYED=lost[1], LOST_OTHER=other,
                            RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                            RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
    sc.check_exact(check, bench, adjusted, stage, links, records)
    sc.check_invariants(check, bench, stage, links, records, bench.settings)
    sc.check_stats(check, bench, prediction, stage, links)
    sc.memory_violations(check, env)
    for problem in bench.ring.check_buffers():
        check.true(problem, False)
    check.eq(f"frame {frame.number}: LOST_PROMPT, LOST_DELAYED and LOST_OTHER during the hold", lost_held,
             lost + [other])
    env.log.info("frame %d: %d records in the model, room for %d, %d written in %d buffers, lost %s and %d other",
                 frame.number, count, room, len(records), len(bench.ring.buffers), lost, other)
    return count


@cocotb.test()
async def test_small_buffers_write_stall(dut):
    """The memory holds off list-mode write addresses from before a frame arm until its frame close record has
    reached list mode, then releases them. Three rings take the frames in turn:

    - 64 buffers of 32 bytes, with room for 128 records, and fewer than 64 records in the frame,
    - 32 buffers of 64 bytes that each start on the last beat of a 4 KiB page, so every buffer takes two bursts,
      and fewer than 64 records in the frame,
    - 8 buffers of 32 bytes, with room for 16 records, and more records than that.

    Nothing may be lost while the ring owns a buffer with room and the 64-record queue has room, so the first two
    frames lose nothing. No buffer can complete while its data cannot be written, so in the third frame the records
    after the first 16 are lost, and the frame close record waits for a returned buffer behind a loss record and a
    gate state record."""
    env = Env(dut, seed=92)
    queue = 64

    async def body():
        bench, check, rng = await bench_up(env, 92, sc.Config(ring_size=64, buffer_length=32))

        # Fill many 32-byte buffers behind the hold
        frame, lost, held_for, done = await frame_behind_held_addresses(bench, rng, "32-byte buffers")
        count = await check_held_frame(bench, check, frame, lost, held_for, done, 64 * 2)
        check.true(f"32-byte buffers: {count} records do not fit the {queue}-record queue", count < queue)
        check.true(f"32-byte buffers: only {count} records", count > 30)

        # Fill buffers that start on the last beat of a page behind the hold
        bench.zero_histograms()
        await move_ring(bench, PageEndRing(env, 32, 64, 0x4000, 0x100000, 0), 0x4000)
        frame, lost, held_for, done = await frame_behind_held_addresses(bench, rng, "page-end buffers")
        count = await check_held_frame(bench, check, frame, lost, held_for, done, 32 * 4)
        check.true(f"page-end buffers: {count} records do not fit the {queue}-record queue", count < queue)
        check.true(f"page-end buffers: only {count} records", count > 30)
        split = sum(1 for b in bench.ring.buffers if b.bytes_written > LINE)
        check.true("no page-end buffer took records past its first beat", split > 0)

        # Run the ring full behind the hold
        bench.zero_histograms()
        await move_ring(bench, MovedRing(env, 8, 32, 0x6000, 0x200000, 0), 0x6000)
        frame, lost, held_for, done = await frame_behind_held_addresses(bench, rng, "ring of 8 buffers")
        count = await check_held_frame(bench, check, frame, lost, held_for, done, 8 * 2)
        check.true(f"ring of 8 buffers: only {count} records, too few to lose any", count > 8 * 2 + 4)
        check.finish()

    await watchdog(body(), 90000, "test_small_buffers_write_stall")


# Locals of the late threshold test: the singles that move T, and the single behind the new threshold
LEAD_LOCAL, BEHIND_LOCAL = 5, 6


def single_of(bench, link, local, time):
    """Payload entry of a single on link that calibrates to time with the active bank."""
    return (link * bench.scanner.crystals_per_link + local, 420, bench.raw_for(link, local, time))


@cocotb.test()
async def test_late_behind_new_threshold(dut):
    """An item that moves T is followed one cycle later by a single that precedes the new T - HORIZON and does not
    precede the lane floor already sent. Nothing the lane holds is earlier than that single, so it precedes the lane
    floor, is counted in LATE_SINGLES and never reaches the merge.

    - Link 0: 30 singles fill the receive buffer, so the heartbeat behind them and the single behind the heartbeat are
      accepted in consecutive cycles. The heartbeat moves T 100 LSB past the single's time + HORIZON.
    - Link 1: the first single of a packet moves T, and the second single, accepted in the next cycle, lies 100 LSB
      before the new T - HORIZON.
    - Link 3: as link 1, with the second single exactly at the new T - HORIZON, which does not precede it, so it is
      kept. The first single pairs with the first single of link 1 on the opposite module."""
    env = Env(dut, seed=93)

    async def body():
        bench, check, _ = await bench_up(env, 93)
        horizon = bench.cfg.horizon
        before = [await env.read(regs.link_counter(link, lk.LATE_SINGLES)) for link in range(env.links)]

        # Arm a frame
        start = env.timebase_of_cycle(env.cycle + 400)
        stop = start + int(2500 * CLOCK_LSB)
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await bench.arm(start, stop, number)
        bench.marks = env.marks()
        bench.last_events = []
        frame = sc.stream.Frame(start, stop, number)
        await env.wait_until(lambda: env.timebase.now > start + 3 * horizon, 2000, "frame start", step=8)

        # Quiet the links and send each a heartbeat of known time, whose floor is sent before the test packets
        await quiet_links(env)
        newest = env.timebase.now
        for link in (0, 1, 3):
            env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), newest), env.cycle + 1)
        await env.wait_cycles(40)

        # Send a heartbeat behind 30 singles, then the late single
        behind = newest - horizon + 4000
        queued = [(behind + 200 + 10 * j) for j in range(30)]
        cycle = env.cycle + 2
        env.queue_packet(0, lk.singles_packet(env.next_sequence(0), [single_of(bench, 0, LEAD_LOCAL, t)
                                                                     for t in queued]), cycle)
        env.queue_packet(0, lk.heartbeat_packet(env.next_sequence(0), behind + horizon + 100), cycle)
        env.queue_packet(0, lk.singles_packet(env.next_sequence(0), [single_of(bench, 0, BEHIND_LOCAL, behind)]),
                         cycle)

        # Send a single that moves T and the late single behind it
        lead = newest + 5000
        env.queue_packet(1, lk.singles_packet(env.next_sequence(1), [
            single_of(bench, 1, LEAD_LOCAL, lead), single_of(bench, 1, BEHIND_LOCAL, lead - horizon - 100)]), cycle)

        # Send a single that moves T and a single exactly at the new threshold, the first in a window with link 1
        lead = newest + 5200
        env.queue_packet(3, lk.singles_packet(env.next_sequence(3), [
            single_of(bench, 3, LEAD_LOCAL, lead), single_of(bench, 3, BEHIND_LOCAL, lead - horizon)]), cycle)
        await env.wait_cycles(100)
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()

        # Finish the frame
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(400)
        await bench.ring.poll()

        # Compare with the model, and check the late singles against the Reorder rule
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors
        expected = [1, 1, 0, 0]
        check.eq("model LATE_SINGLES moved per link",
                 [prediction.link_counters[link][lk.LATE_SINGLES] - before[link] for link in range(env.links)],
                 expected)
        check.eq("LATE_SINGLES moved per link", [links[link][lk.LATE_SINGLES] - before[link]
                                                 for link in range(env.links)], expected)
        crystals = {(s.link, s.crystal % bench.scanner.crystals_per_link) for s in prediction.inside}
        check.true("the single at the new threshold on link 3 was not merged", (3, BEHIND_LOCAL) in crystals)
        check.true("a late single was merged", not {(0, BEHIND_LOCAL), (1, BEHIND_LOCAL)} & crystals)
        env.log.info("LATE_SINGLES per link %s, %d singles merged", [links[link][lk.LATE_SINGLES]
                                                                    for link in range(env.links)],
                     stage[IDX["MERGED"]])
        check.finish()

    await watchdog(body(), 40000, "test_late_behind_new_threshold")


@cocotb.test()
async def test_swap_after_late_check_expiry(dut):
    """HORIZON is 50,000 and WATCHDOG_LIMIT 20,000, so a lane floor reaches the swap time S only once the time base
    is past S + 2 * WATCHDOG_LIMIT. The time base is held there while the swap is pending, and a heartbeat at
    S + HORIZON on each link then completes it. The late check has expired and stays off, so singles whose raw time
    precedes S pass calibration and CALIB_LATE stays 0.

    A single before S fails the time check once the time base is past S + WATCHDOG_LIMIT, so the time base is then
    stepped back to S and held while the singles arrive. Each link sends one single whose new-bank offset of 1023
    puts it at or after the lane floor S, which is merged, and one with offset 0, which precedes the floor and is
    counted in LATE_SINGLES."""
    env = Env(dut, seed=94)
    limit, horizon = 20000, 50000

    async def body():
        bench = sc.Bench(env, sc.Config(horizon=horizon, watchdog_limit=limit))
        env.heartbeat_cycles = 24
        await bench.bring_up()
        check = sc.Checker(env.log)
        cpl = bench.scanner.crystals_per_link
        env.timebase = SteppedTimeBase(env)
        timebase = env.timebase
        before = [[await env.read(regs.link_counter(link, j)) for j in (lk.CALIB_LATE, lk.LATE_SINGLES)]
                  for link in range(env.links)]

        # Load the incoming bank and arm the swap at S
        tables = [{PRIME: PRIME_ENTRY, PROBE: PROBE_ENTRY} for _ in range(env.links)]
        await bench.load_shadow(tables)
        await env.write(regs.INT_STATUS, regs.IRQ_SWAP_DONE)
        start = env.timebase_of_cycle(env.cycle + 300)
        stop = start + 200_000
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await bench.arm(start, stop, number, swap=True)
        bench.marks = env.marks()
        bench.swaps.append((start, bench.marks, tables))
        bench.last_events = []
        frame = sc.stream.Frame(start, stop, number)

        # Let the time base run past S + 2 * WATCHDOG_LIMIT, then quiet the links and hold it
        await env.wait_until(lambda: timebase.now >= start + 2 * limit + 1000, 2000, "S + 2 * WATCHDOG_LIMIT",
                             step=1)
        await quiet_links(env)
        timebase.held = True
        held = timebase.now
        await env.wait_cycles(50)
        status = await env.read(regs.STATUS)
        check.true(f"SWAP_PENDING clear with the time base {held - start} LSB past S", status & regs.ST_SWAP_PENDING)
        env.log.info("time base held %d LSB past S at cycle %d, swap pending", held - start, env.cycle)

        # Complete the swap with a heartbeat at S + HORIZON on each link
        for link in range(env.links):
            env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), start + horizon), env.cycle + 1)
        await env.wait_cycles(60)
        check.eq("SWAP_PENDING after the heartbeats at S + HORIZON",
                 await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        check.true("SWAP_DONE not raised", await env.read(regs.INT_STATUS) & regs.IRQ_SWAP_DONE)

        # Step the time base back to S and send singles before S
        timebase.steps[env.cycle + 1] = (start, True)
        await env.wait_cycles(4)
        for link in range(env.links):
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [
                (link * cpl + PRIME, 420, start - 100 - 10 * link), (link * cpl + PROBE, 420, start - 2)]),
                env.cycle + 1)
        await env.wait_cycles(60)
        env.log.info("singles before S sent with the time base held at S from cycle %d", env.cycle - 64)

        # Run the time base again and finish the frame
        timebase.held = False
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, cpl))
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(400)
        await bench.ring.poll()

        # Compare with the model, and check CALIB_LATE and LATE_SINGLES against the Bank selection and Reorder rules
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors
        for name, j, expected in (("CALIB_LATE", lk.CALIB_LATE, 0), ("LATE_SINGLES", lk.LATE_SINGLES, 1)):
            index = (lk.CALIB_LATE, lk.LATE_SINGLES).index(j)
            check.eq(f"model {name} moved per link", [prediction.link_counters[link][j] - before[link][index]
                                                      for link in range(env.links)], [expected] * env.links)
            check.eq(f"{name} moved per link", [links[link][j] - before[link][index] for link in range(env.links)],
                     [expected] * env.links)
        merged = sorted((s.link, s.crystal % cpl, s.time - start) for s in prediction.inside)
        check.eq("model singles merged (link, local, time - S)", merged,
                 [(link, PRIME, 923 - 10 * link) for link in range(env.links)])
        check.eq("MERGED", stage[IDX["MERGED"]], env.links)
        env.log.info("CALIB_LATE %s, LATE_SINGLES %s, %d singles merged",
                     [links[link][lk.CALIB_LATE] for link in range(env.links)],
                     [links[link][lk.LATE_SINGLES] for link in range(env.links)], stage[IDX["MERGED"]])
        check.finish()

    await watchdog(body(), 40000, "test_swap_after_late_check_expiry")
