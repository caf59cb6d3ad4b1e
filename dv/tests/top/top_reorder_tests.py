"""Reorder tests of bx_top at 4 links"""

import numpy as np

import cocotb

import scenario as sc
from env import Env, watchdog
from model import regs, stimulus
from model import link as lk
from top_support import CLOCK_LSB, IDX, arm_next, bench_up, full_check, quiet_links


def quiet_around(events, cpl, link, times, span):
    """Drop the phantom singles of one link within span of the given times."""
    return [e for e in events if e.crystal // cpl != link or all(abs(e.time - t) > span for t in times)]


# Locals of the late threshold test: the singles that move T, and the single behind the new threshold
LEAD_LOCAL, BEHIND_LOCAL = 5, 6


def single_of(bench, link, local, time):
    """Payload entry of a single on link that calibrates to time with the active bank."""
    return (link * bench.scanner.crystals_per_link + local, 420, bench.raw_for(link, local, time))


@cocotb.test()
async def test_late_singles_and_reorder_overflow(dut):
    """Singles far behind their lane floor are dropped as late, and a burst of 40 singles on one link overflows
    its reorder buffer and a window group."""
    env = Env(dut, seed=43)

    async def body():
        bench, _, rng = await bench_up(env, 43)
        cpl = bench.scanner.crystals_per_link
        lag = 150000
        burst_link, burst_local, burst_size = 1, 21, 40

        def make(start, stop, first_time):
            events, _ = bench.phantom(rng, first_time, stop + 100000, 6e6, 2e6)
            burst_at = start + 300000
            events = quiet_around(events, cpl, burst_link, [burst_at], 40000)
            return events

        def forced(start, stop):
            out = []

            # Send singles stamped well before the lane floor
            for link in range(4):
                for n in range(3):
                    delivery = start + 120000 + 200000 * n + 5000 * link
                    local = 3 * n + link
                    out.append((delivery, sc.stimulus.Event(delivery - lag, link * cpl + local, 420)))

            # Send a burst on one crystal in time order, so the buffer releases its oldest single each time
            burst_at = start + 300000
            for n in range(burst_size):
                stamp = bench.raw_for(burst_link, burst_local, burst_at + 10 * n)
                out.append((burst_at + 9000, sc.stimulus.Event(stamp, burst_link * cpl + burst_local, 430)))
            return out

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3500, forced=forced)
        check, prediction, stage, links = await full_check(bench, frame)
        for link in range(4):
            late = prediction.link_counters[link][lk.LATE_SINGLES]
            check.true(f"model has no late single on link {link}", late >= 3)
            check.eq(f"link {link} OVERFLOWS", links[link][lk.OVERFLOWS], prediction.link_counters[link][lk.OVERFLOWS])
        overflows = prediction.link_counters[burst_link][lk.OVERFLOWS]
        check.true(f"model burst overflowed the reorder buffer {overflows} times, expected at least 8", overflows >= 8)
        check.true("model burst did not overflow a prompt group", prediction.stage[IDX["PROMPT_OVERFLOWS"]] > 0)
        env.log.info("late singles per link %s, reorder overflows %d, prompt group overflows %d",
                     [links[l][lk.LATE_SINGLES] for l in range(4)], links[burst_link][lk.OVERFLOWS],
                     stage[IDX["PROMPT_OVERFLOWS"]])
        check.finish()

    await watchdog(body(), 40000, "test_late_singles_and_reorder_overflow")


@cocotb.test()
async def test_reorder_overflow_order(dut):
    """A full reorder buffer meeting a single older than every held one releases that single and raises the floor,
    so the older singles behind it are late, and at equal times it releases the held single, so the equal-time
    singles keep their arrival order into the window engine."""
    env = Env(dut, seed=78)

    async def body():
        bench = sc.Bench(env, sc.Config(prompt_policy=sc.coinc.HIGHEST))
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(78)
        cpl = bench.scanner.crystals_per_link
        falling, equal = 40, 36
        times = {}

        def make(start, stop, first_time):
            times["equal"] = start + 200_000
            times["falling"] = start + 260_000
            events, _ = bench.phantom(rng, first_time, stop + 100_000, 6e6, 2e6)
            events = quiet_around(events, cpl, 2, [times["equal"]], 40_000)
            events = quiet_around(events, cpl, 1, [times["falling"]], 40_000)
            events = [e for e in events if abs(e.time - times["equal"]) > 2000]
            events.append(stimulus.Event(bench.raw_for(0, 50, times["equal"] + 100), 50, 430))
            return events

        def forced(start, stop):
            out = []

            # Send singles of one calibrated time on link 2, one crystal each, in crystal order
            t = times["equal"]
            for local in range(equal):
                out.append((t + 9000, stimulus.Event(bench.raw_for(2, local, t), 2 * cpl + local, 420)))

            # Send singles of one crystal on link 1 in falling time order
            t = times["falling"]
            for n in range(falling):
                out.append((t + 9000, stimulus.Event(bench.raw_for(1, 21, t - 10 * n), cpl + 21, 420)))
            return out

        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3500, forced=forced)
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors

        # Confirm the model saw each case
        counters = prediction.link_counters
        check.eq("model OVERFLOWS and LATE_SINGLES of the falling run",
                 (counters[1][lk.OVERFLOWS], counters[1][lk.LATE_SINGLES]), (1, falling - 33))
        check.eq("model OVERFLOWS of the equal-time run", counters[2][lk.OVERFLOWS], equal - 32)
        for link in range(4):
            check.eq(f"link {link} OVERFLOWS", links[link][lk.OVERFLOWS], counters[link][lk.OVERFLOWS])
        order = [b.crystal_b for b in prediction.binned if b.event_time == times["equal"]]
        check.true(f"model pairs at the equal time {order} not in arrival order",
                   len(order) >= 20 and order == sorted(order))
        env.log.info("link 1 overflows %d, late %d; link 2 overflows %d; %d pairs at the equal time",
                     links[1][lk.OVERFLOWS], links[1][lk.LATE_SINGLES], links[2][lk.OVERFLOWS], len(order))
        check.finish()

    await watchdog(body(), 40000, "test_reorder_overflow_order")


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
        number = await arm_next(bench, start, stop)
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
