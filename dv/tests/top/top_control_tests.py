"""Register, frame and interrupt tests of bx_top at 4 links"""

import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import lmode, lor, regs, stream
from model import link as lk
from model.calib import CalibEntry
from model.timebase import TIME_MASK
from top_support import (IDX, PortWatch, arm_next, bench_up, first_held, frame_records, full_check, issue_delays,
                         jump_quiet, point_and_line, quiet_link, read_entry, settle, stress, timed_read, timed_write)


def range_values(address, reg, held):
    """Values to write to one register: its field, the field + 1, all ones and the specification's range ends."""
    values = [0, 1, reg.field, 0xFFFFFFFF]
    if reg.field != 0xFFFFFFFF:
        values.append(reg.field + 1)
    ends = {
        regs.INT_ENABLE: [regs.IRQ_ALL, regs.IRQ_ALL + 1],
        regs.LINK_ENABLE: [0xF, 0x10],
        regs.HORIZON: [(1 << 20) - 1, 1 << 20],
        regs.WATCHDOG_LIMIT: [500000, 500001],
        regs.PROMPT_WINDOW: [61, 62, 1000, 1001],
        regs.DELAY: [2499, 2500, 125000, 125001],
        regs.POLICY: [0x2, 0x3, 0x200, 0x300, 0x202, 0x303, 0xFCFC],
        regs.TRANSAXIAL_COUNT: [2, 3, 4095, 4096, 4097, 4098],
        regs.RADIAL_BINS: [2, 3, held[regs.TRANSAXIAL_COUNT] - 2, held[regs.TRANSAXIAL_COUNT] - 1,
                           held[regs.TRANSAXIAL_COUNT], held[regs.TRANSAXIAL_COUNT] + 1],
        regs.TOF_WIDTH: [1023, 1024],
        regs.TOF_BINS: [41, 42],
        regs.RING_SIZE: [2, 3, 4, 2048, 4095, 4096, 4097, 8192, 1 << 31],
        regs.IDLE_TIMEOUT: [(1 << 24) - 1, 1 << 24],
    }
    if reg.name.startswith("MODULE_BASE"):
        values += [4095, 4096]
    elif reg.name.startswith("SECTOR_ACCEPT"):
        values += [0xF, 0x10]
    elif reg.name.endswith("_LO") and reg.read_mask != 0xFFFFFFFF:
        values += [0x1F, 0x20]
    values += ends.get(address, [])
    return list(dict.fromkeys(values))


def bad_crc_packet(env, bench, link):
    """A singles packet of one link with a wrong CRC and the next sequence number, which it does not use up."""
    cpl = bench.scanner.crystals_per_link
    stamp = env.timebase.now - 3000
    singles = [(link * cpl + 5, 420, stamp), (link * cpl + 6, 430, stamp + 40)]
    return lk.singles_packet(env.sequence[link], singles, crc_xor=0x1)


class CrcEvents:
    """Bad-CRC packets on one quiet link, which raise LINK_ERROR a fixed number of cycles after their trailer."""

    lead = 40

    def __init__(self, env, bench, watch, link):
        self.env, self.bench, self.watch, self.link = env, bench, watch, link
        self.sent = 0
        self.present = self.event = None

    async def send(self):
        """Queue one packet; return the cycle it was queued in and the index of its trailer."""
        cycle = await settle(self.env)
        trailer = len(self.watch.trailers[self.link])
        self.env.queue_packet(self.link, bad_crc_packet(self.env, self.bench, self.link), cycle + self.lead)
        self.sent += 1
        return cycle, trailer

    async def measure(self):
        """Measure the cycles from queueing to the trailer and from the trailer to irq."""
        rises = len(self.watch.irq_rises)
        cycle, trailer = await self.send()
        await self.env.wait_cycles(self.lead + 40)
        assert len(self.watch.irq_rises) > rises, "CRC error raised no irq"
        trailer = self.watch.trailers[self.link][trailer]
        self.present = trailer - (cycle + self.lead)
        self.event = self.watch.irq_rises[rises] - trailer
        self.env.log.info("bad trailer %d cycles after its earliest cycle, irq %d cycles after the trailer",
                          self.present, self.event)


async def interrupt_delay(env, watch, events, read_delay):
    """Return how many cycles irq follows INT_STATUS, from reads timed around LINK_ERROR events.

    A read returns the value held in the cycle after its read address is accepted.
    """
    held = {}
    for offset in (-3, -2, -1, 0, 1, 2):
        await env.write(regs.INT_STATUS, regs.IRQ_LINK_ERROR)
        cycle, trailer = await events.send()
        rise = cycle + events.lead + events.present + events.event
        accepted, value = await timed_read(env, watch, rise + offset - 1 - read_delay, regs.INT_STATUS)
        await env.wait_cycles(events.lead + 40)
        rise = watch.trailers[events.link][trailer] + events.event
        held[accepted + 1 - rise] = bool(value & regs.IRQ_LINK_ERROR)
    env.log.info("LINK_ERROR held in INT_STATUS by cycle from the irq rise: %s", sorted(held.items()))
    first = min((o for o, h in held.items() if h), default=None)
    assert first is not None and first - 1 in held, f"no cycle found where LINK_ERROR is first held: {held}"
    assert all(h == (o >= first) for o, h in held.items()), f"LINK_ERROR read held and then clear: {held}"
    return -first


HOLD = 1 << 62


async def hold_last_dump_response(env, bench, limit):
    """Hold the write response of the last statistics dump burst until every other response has gone; return the
    bench memory's response queue, which then holds only that response."""
    total = sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link)
    first_line = sc.STATS_BASE >> 5
    last_line = first_line + total - 1
    start = env.cycle
    seen = len(env.lmode.write_log)

    # Catch the last burst within the response latency of the bench memory
    while not any(line == last_line for _, _, line, _ in env.lmode.write_log[seen:]):
        seen = max(seen, len(env.lmode.write_log) - 32)
        if env.cycle - start > limit:
            raise AssertionError(f"last dump beat not written within {limit} cycles")
        await env.wait_cycles(4)
    queue = env.lmode.b_pending
    index = max((i for i, entry in enumerate(queue) if first_line <= entry[2] <= last_line), key=lambda i: queue[i][2])
    queue[index] = (HOLD,) + tuple(queue[index][1:])

    # Let every other response go
    await env.wait_until(lambda: len(queue) == 1 and env.lmode.b_current is None, 400, "other write responses",
                         step=1)
    await env.wait_cycles(40)
    return queue


def release_at(queue, cycle):
    queue[0] = (cycle,) + tuple(queue[0][1:])


async def host_timing(env, bench, watch):
    """Measure the host port delays and the irq delay on LINK_ERROR events of link 0, then let link 0 run again."""
    await env.write(regs.INT_ENABLE, regs.IRQ_LINK_ERROR)
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)
    await quiet_link(env, 0)
    events = CrcEvents(env, bench, watch, 0)
    await events.measure()
    write_delay, read_delay = await issue_delays(env, watch)
    delay = await interrupt_delay(env, watch, events, read_delay)
    env.log.info("irq follows INT_STATUS by %d cycles", delay)
    env.auto_heartbeat[0] = True
    env.wake_lanes()
    return write_delay, read_delay, delay


async def silent_frame(env, bench, number, ahead=60000):
    """Arm a frame that opens and closes at once, because no link is enabled."""
    start = env.timebase.now + ahead
    await bench.arm(start, start + 30000, number)


class StrayBeats:
    """Histogram R beats for IDs with no read outstanding, presented at a chosen cycle while the master is idle."""

    lead = 40

    def __init__(self, env, watch):
        self.env, self.watch = env, watch
        self.present = None

    async def send(self):
        """Queue one beat; return the cycle it was queued in and the index of its handshake."""
        slave = self.env.hist
        assert not slave.reads_pending and slave.read_current is None, "histogram reads in flight"
        cycle = await settle(self.env)
        slave.reads_pending.append([cycle + self.lead, 9, [0x5A5A], 0, 0])
        return cycle, len(self.watch.hist_beats)

    async def measure(self):
        cycle, beat = await self.send()
        await self.env.wait_cycles(self.lead + 20)
        assert len(self.watch.hist_beats) > beat, "stray beat not taken"
        self.present = self.watch.hist_beats[beat] - (cycle + self.lead)
        self.env.log.info("stray beat taken %d cycles after its ready cycle", self.present)

    async def prepare(self):
        """Nothing to ready, because a beat needs no earlier step."""

    async def release(self):
        """Queue one beat; return its planned handshake and a function giving the actual one once taken."""
        cycle, beat = await self.send()
        return cycle + self.lead + self.present, lambda: self.watch.hist_beats[beat]


async def counter_delay(env, watch, beats, read_delay):
    """Return the cycles from a stray beat's handshake to the first cycle HIST_ERRORS holds it."""
    address = regs.stage_counter(IDX["HIST_ERRORS"])
    held = {}
    for offset in (-1, 0, 1, 2, 3):
        before = await env.read(address)
        cycle, beat = await beats.send()
        taken = cycle + beats.lead + beats.present
        accepted, value = await timed_read(env, watch, taken + offset - 1 - read_delay, address)
        await env.wait_cycles(beats.lead + 20)
        held[accepted + 1 - watch.hist_beats[beat]] = value != before
    env.log.info("stray beat held in HIST_ERRORS by cycle from its handshake: %s", sorted(held.items()))
    first = min((o for o, h in held.items() if h), default=None)
    assert first is not None and first - 1 in held, f"no cycle found where HIST_ERRORS first holds the beat: {held}"
    assert all(h == (o >= first) for o, h in held.items()), f"HIST_ERRORS read held and then not: {held}"
    return first


async def arm_sweep(env, bench, watch, check, counter, events, delay, write_delay, number):
    """Arm a frame from six cycles before to two cycles after the cycle in which an event counts in a stage counter,
    with every link disabled so each frame closes at its arm, and check that the event survives only an arm whose
    clear comes before it. events.prepare() readies the next event, and events.release() presents it and returns its
    planned handshake and a function giving the actual one. The counter first holds an event delay cycles after its
    handshake."""
    address = regs.stage_counter(IDX[counter])
    limit = 3 * sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link)
    outcomes = {}
    for target in (-6, -5, -4, -3, -2, -1, 0, 1, 2):
        number += 1
        await events.prepare()
        start = env.timebase.now + 60000
        for register, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                                (regs.FRAME_STOP_LO, (start + 30000) & 0xFFFFFFFF),
                                (regs.FRAME_STOP_HI, (start + 30000) >> 32 & 0xFFFF), (regs.FRAME_NUMBER, number)):
            await env.write(register, value)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Take the event as counted in the cycle before the counter first holds it
        planned, actual = await events.release()
        counted = planned + delay - 1
        handshake, response = await timed_write(env, watch, counted + target - write_delay, regs.CONTROL,
                                                regs.CTRL_ARM)
        await env.wait_cycles(events.lead + 20)
        check.eq(f"arm at {target:+d}: response", response, regs.OKAY)
        check.eq(f"arm at {target:+d}: ARM_ERROR", await env.read(regs.ARM_ERROR), 0)
        counted = actual() + delay - 1
        offset = handshake - counted
        seen = await env.read(address)
        outcomes[offset] = seen
        env.log.info("arm handshake %+d cycles from the counted event: %s %d", offset, counter, seen)
        check.eq(f"{counter} after an arm {offset:+d} cycles from the counted event", seen,
                 int(regs.survives_arm_clear(counted, handshake)))
        await env.wait_irq(regs.IRQ_FRAME_DONE, limit)
        await bench.ring.poll()
    cut = {-regs.ARM_CLEAR_LAG - 1, -regs.ARM_CLEAR_LAG}
    check.true(f"arms placed at {sorted(outcomes)}, not at {sorted(cut)}", cut <= set(outcomes))


class HeldDescriptorRead:
    """A descriptor read started by a buffer returned between frames, its data held until a chosen cycle and then
    given an error response."""

    lead = 40

    def __init__(self, env, bench, watch):
        self.env, self.bench, self.watch = env, bench, watch
        self.entry = None

    async def prepare(self):
        """Return the buffers the block has completed and hold the descriptor read that follows."""
        env, slave = self.env, self.env.lmode
        await self.bench.ring.poll()
        known = {id(entry) for entry in slave.reads_pending}
        await env.write(regs.RING_CONSUMER, self.bench.ring.consumed)
        start = env.cycle
        while True:
            fresh = [entry for entry in slave.reads_pending if id(entry) not in known]
            if fresh:
                break
            if env.cycle - start > 300:
                raise AssertionError(f"no descriptor read within 300 cycles of RING_CONSUMER "
                                     f"{self.bench.ring.consumed}")
            await settle(env)
        self.entry = fresh[0]
        self.entry[0] = HOLD
        self.entry[4] = regs.SLVERR
        env.log.info("descriptor read of %d held at cycle %d", self.bench.ring.consumed, env.cycle)

    async def release(self):
        """Present the held data lead cycles on; return the planned handshake and a function giving the actual."""
        cycle = await settle(self.env)
        self.entry[0] = cycle + self.lead
        index = len(self.watch.lmode_beats)
        return cycle + self.lead, lambda: self.watch.lmode_beats[index]


async def silent_frame_done(env, bench, number, limit):
    await silent_frame(env, bench, number)
    await env.wait_irq(regs.IRQ_FRAME_DONE, limit)
    await bench.ring.poll()


@dataclasses.dataclass
class FrameDoneTiming:
    """Cycles measured at the ports that place a host access around the cycle that raises FRAME_DONE."""

    write_delay: int
    read_delay: int
    irq_delay: int
    limit: int
    lead: int = 40
    done: int = None

    def cycle_of(self, released, target, delay):
        """Cycle to issue an access so that its handshake falls target cycles from frame done."""
        return released + self.done - self.irq_delay - 1 + target - delay


async def silent_frame_kept(env, bench, frames, number, ahead=60000):
    """Arm a frame that opens and closes at once, because no link is enabled, and keep it in frames."""
    start = env.timebase.now + ahead
    frames[number] = stream.Frame(start, start + 30000, number)
    await bench.arm(start, start + 30000, number)


async def release_frame_done(env, bench, watch, timing):
    """Hold the last dump response of an armed frame and release it lead cycles later; return the release cycle
    and the irq rises seen before it."""
    queue = await hold_last_dump_response(env, bench, timing.limit)
    cycle = await settle(env)
    rises = len(watch.irq_rises)
    release_at(queue, cycle + timing.lead)
    return cycle + timing.lead, rises


async def silent_frame_released(env, bench, watch, timing, frames, number):
    """Run a silent frame and release its last dump response; return the release cycle and the irq rises."""
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)
    await silent_frame_kept(env, bench, frames, number)
    return await release_frame_done(env, bench, watch, timing)


async def measure_frame_done(env, watch, timing, released, rises):
    """Take the cycles from the release of the last dump response to irq."""
    await env.wait_cycles(timing.lead + 40)
    assert len(watch.irq_rises) > rises, "FRAME_DONE raised no irq"
    timing.done = watch.irq_rises[rises] - released
    env.log.info("irq %d cycles after the last dump response, %d after INT_STATUS", timing.done, timing.irq_delay)


async def write_across_frame_done(env, bench, check, watch, timing, frames, number, address, name, writes, held):
    """Write a locked register once in each of a row of silent frames, at each (target, value) of writes, with the
    write handshake target cycles from the cycle that raises FRAME_DONE. A write in or before that cycle must get
    SLVERR and leave the register as it was, and a later one must be taken. Return the offsets from frame done at
    which the writes were placed, and the last frame number."""
    offsets = []
    for target, value in writes:
        number += 1
        released, rises = await silent_frame_released(env, bench, watch, timing, frames, number)
        handshake, response = await timed_write(env, watch, timing.cycle_of(released, target, timing.write_delay),
                                                   address, value)
        await env.wait_cycles(40)
        if not check.true(f"{name} write at {target:+d}: FRAME_DONE raised no irq", len(watch.irq_rises) > rises):
            continue

        # Place the write by the irq it saw, and check the outcome on its side of frame done
        offset = handshake - (watch.irq_rises[rises] - timing.irq_delay - 1)
        offsets.append(offset)
        seen = await env.read(address)
        env.log.info("%s write %+d cycles from frame done: response %d, %s 0x%x", name, offset, response, name, seen)
        check.eq(f"{name} write {offset:+d} cycles from frame done: response", response,
                 regs.OKAY if offset > 0 else regs.SLVERR)
        if offset > 0:
            held = value
        check.eq(f"{name} after a write {offset:+d} cycles from frame done", seen, held)
        await bench.ring.poll()
    return offsets, number


def check_silent_frames(check, bench, frames):
    """Check that each frame armed with no link enabled holds only its open and close records, whose fields carry
    the programmed start, stop and frame number and no loss, and that the records equal the model's."""
    written = sc.frames_of(bench.ring.records())
    edges = lmode.gate_edges(bench.env.gate_samples) if tb_env.GATES_BUILT else ()
    for number, frame in sorted(frames.items()):
        records = written.get(number, [])
        start, stop = frame.start & TIME_MASK, frame.stop & TIME_MASK
        check.eq(f"frame 0x{number:x} records against the programmed frame", [lmode.decode(r) for r in records],
                 [dict(type="frame_open", start=start, frame=number, stop=stop),
                  dict(type="frame_close", stop=stop, frame=number, lost_prompt=0, lost_delayed=0)])
        for record in records:
            check.true(f"frame 0x{number:x}: unused bits set in record 0x{record:032x}",
                       lmode.unused_bits_clear(record))
        sc.compare_records(check, records, lmode.frame_records(frame, [], edges=edges),
                           f"frame 0x{number:x} records against the model")
    return written


async def edge_at(env, time, levels):
    """Step the time base forward so that a coming cycle presents exactly time, and change the gates in it."""
    cycle = env.cycle + 20
    while env.timebase_of_cycle(cycle + 1) <= time:
        cycle += 1
    env.jump_timebase(time - env.timebase_of_cycle(cycle))
    env.plan_gate(cycle, levels)
    return cycle


async def read_before_write_data(env, check):
    """Present a HORIZON write with its data held back and then a read of HORIZON: the read is served first with
    the old value, and the write completes once its data arrive."""
    old = await env.read(regs.HORIZON)
    new = old + 1000
    data = env.host.write_if.w_channel
    data.pause = True
    write = env.host.init_write(regs.HORIZON, new.to_bytes(4, "little"))
    await env.wait_cycles(4)
    read = env.host.init_read(regs.HORIZON, 4)
    address_shown = data_shown = False
    for _ in range(100):
        if read.is_set():
            break
        await settle(env)
        address_shown |= bool(int(env.dut.s_axil_awvalid.value))
        data_shown |= bool(int(env.dut.s_axil_wvalid.value))
    served = read.is_set()
    check.true("write address not presented beside the read", address_shown)
    check.true("write data presented while held back", not data_shown)
    check.true("read not served while the write's data are held back", served)
    check.true("write answered before its data were presented", not write.is_set())
    data.pause = False
    await write.wait()
    if served:
        check.eq("read served ahead of the write", int.from_bytes(read.data.data, "little"), old)
    check.eq("write response once its data arrive", int(write.data.resp), regs.OKAY)
    check.eq("HORIZON after the write", await env.read(regs.HORIZON), new)
    await env.write(regs.HORIZON, old)


async def arm_refusals(env, bench, check):
    """Arms with the start passed and the stop ahead, or with the stop just before the start, are refused for
    their times, also while a frame is open. CONTROL bits above SWAP are ignored, and STATUS shows the frame
    armed, open, closing and done."""
    now = env.timebase.now
    check.eq("arm with the start passed", await bench.arm(now - 100_000, now + 200_000, 1, expect_error=None),
             regs.ARM_ERR_TIMES)
    check.true("ARM_REFUSED after an arm with the start passed", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
    now = env.timebase.now
    check.eq("arm with the stop one LSB before the start",
             await bench.arm(now + 300_000, now + 300_000 - 1, 2, expect_error=None), regs.ARM_ERR_TIMES)

    # Write CONTROL with every bit above SWAP set, without and then with ARM
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)
    check.eq("CONTROL with only unused bits set", await env.write_resp(regs.CONTROL, 0xFFFFFFFC), regs.OKAY)
    check.eq("STATUS.ARMED after CONTROL without ARM", await env.read(regs.STATUS) & regs.ST_ARMED, 0)
    check.eq("ARM_REFUSED after CONTROL without ARM", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED, 0)
    start = env.timebase.now + 100_000
    for address, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                           (regs.FRAME_STOP_LO, (start + 400_000) & 0xFFFFFFFF),
                           (regs.FRAME_STOP_HI, (start + 400_000) >> 32 & 0xFFFF), (regs.FRAME_NUMBER, 3)):
        await env.write(address, value)
    await env.write(regs.CONTROL, 0xFFFFFFFD)
    check.eq("ARM_ERROR of an arm with the unused CONTROL bits set", await env.read(regs.ARM_ERROR), 0)
    check.eq("STATUS.ARMED and SWAP_PENDING after that arm",
             await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_SWAP_PENDING), regs.ST_ARMED)

    # Arm again inside the open frame, whose start has passed and whose stop is ahead
    states = {"armed": await env.read(regs.STATUS)}
    await env.wait_until(lambda: env.timebase.now >= start + 150_000, 2000, "frame start", step=4)
    states["open"] = await env.read(regs.STATUS)
    await env.write(regs.CONTROL, regs.CTRL_ARM)
    check.eq("arm inside the open frame", await env.read(regs.ARM_ERROR), regs.ARM_ERR_TIMES | regs.ARM_ERR_BUSY)

    # Read STATUS while the frame closes and after it is done
    await env.wait_until(lambda: env.timebase.now >= start + 550_000, 2000, "frame stop", step=4)
    states["closing"] = await env.read(regs.STATUS)
    await env.wait_irq(regs.IRQ_FRAME_DONE, 20000)
    states["done"] = await env.read(regs.STATUS)
    await bench.ring.poll()
    expected = {"armed": regs.ST_ARMED, "open": regs.ST_ARMED | regs.ST_OPEN,
                "closing": regs.ST_ARMED | regs.ST_CLOSING, "done": 0}
    mask = regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING
    for state, value in states.items():
        check.eq(f"STATUS.ARMED, OPEN and CLOSING of a frame {state}", value & mask, expected[state])
    env.log.info("STATUS through the frame: %s", {state: hex(value) for state, value in states.items()})


async def stalled_reference(env, bench, check):
    """Keep link 2 silent across a jump of 2^40 in the time base, so its lane stalls and takes R from the time
    base. Its first packet afterwards holds singles, which extend near the time base and pass the time check."""
    link = 2
    cpl = bench.scanner.crystals_per_link
    for l in range(env.links):
        env.auto_heartbeat[l] = False
    await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 400,
                         "links quiet", step=1)
    await env.wait_cycles(50)
    before = await env.link_counters(link)
    env.jump_timebase(1 << 40)
    for l in range(env.links):
        env.auto_heartbeat[l] = l != link
    env.wake_lanes()
    await env.wait_cycles(300)
    check.true("link 2 not stalled after the jump", await env.read(regs.LINK_STALLED) >> link & 1)

    # Send singles stamped just behind the time base, then resume the heartbeats
    now = env.timebase.now
    count = 10
    env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [(link * cpl + n, 420, now - 3000 + 50 * n)
                                                                        for n in range(count)]), env.cycle)
    await env.wait_cycles(100)
    env.auto_heartbeat[link] = True
    env.wake_lanes()
    await env.wait_cycles(300)
    after = await env.link_counters(link)
    moves = {name: (after[j] - before[j]) & 0xFFFFFFFF for j, name in enumerate(lk.LINK_COUNTER_NAMES)}
    check.eq("link 2 SINGLES after the stalled jump", moves["SINGLES"], count)
    check.eq("link 2 TIME_ERRORS after the stalled jump", moves["TIME_ERRORS"], 0)
    check.eq("link 2 WATCHDOG after the stalled jump", moves["WATCHDOG"], 1)
    check.eq("LINK_STALLED after link 2 resumed", await env.read(regs.LINK_STALLED), 0)
    env.log.info("link 2 moves after the stalled jump: %s", {n: v for n, v in moves.items() if v})


async def reset_mid_packet(env, bench, check):
    """Reset while link 0 is inside a packet and let its source carry on with the rest of it: after reset the link
    gives one framing error, drops the rest of the packet and resyncs after its trailer."""
    link = 0
    cpl = bench.scanner.crystals_per_link
    lane = env.lanes[link]
    env.auto_heartbeat[link] = False
    await env.wait_until(lambda: lane.ptr >= len(lane.words) and not lane.valid, 400, "link 0 quiet", step=1)
    now = env.timebase.now
    first = len(lane.words)
    env.queue_packet(link, lk.singles_packet(env.next_sequence(link), [(n, 420, now - 8000 + 200 * n)
                                                                        for n in range(lk.MAX_PAYLOAD)]), env.cycle)
    await env.wait_until(lambda: lane.ptr >= first + 12, 200, "middle of the packet", step=1)
    rest = list(zip(lane.words[lane.ptr + 1:], lane.lasts[lane.ptr + 1:]))
    env.log.info("reset with %d words of the packet still to send on link %d", len(rest), link)

    async def carry_on():
        env.queue_packet(link, rest, env.cycle)

    # Leave a HORIZON write waiting for its data when the reset comes
    data = env.host.write_if.w_channel
    data.pause = True
    env.host.init_write(regs.HORIZON, (4321).to_bytes(4, "little"))
    await env.wait_cycles(4)
    bench.ring.running = False
    env.ring_task.cancel()
    await env.reset(host_first=carry_on)
    data.pause = False
    check.true("an output was active while rst_n was low", not env.quiet_error())
    responses = 0
    for _ in range(100):
        await settle(env)
        responses += int(env.dut.s_axil_bvalid.value)
    check.eq("write responses after reset to the write cut by it", responses, 0)
    check.eq("HORIZON after reset", await env.read(regs.HORIZON), 10240)
    env.auto_heartbeat[link] = True
    env.wake_lanes()
    await env.wait_cycles(400)

    # Stop every link, then compare its counters with the receive model fed the words sent since reset
    for l in range(env.links):
        env.auto_heartbeat[l] = False
    await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes), 400,
                         "links quiet", step=1)
    await env.wait_cycles(20)
    for l in range(env.links):
        receiver = lk.LinkRx(l, cpl, bench.cfg.watchdog_limit, env.reset_timebase)
        for word, last, timebase in env.sent[l]:
            receiver.feed(word, last, timebase & sc.TIME_MASK)
        counters = await env.link_counters(l)
        for name in ("PACKETS", "SINGLES", "CRC_ERRORS", "FRAMING_ERRORS", "SEQUENCE_GAPS", "LOST_PACKETS",
                     "LOST_SINGLES", "RANGE_ERRORS", "TIME_ERRORS"):
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {l} {name} after reset", counters[j], receiver.counters[j])
        if l == link:
            check.eq("model framing errors of the packet cut by reset", receiver.counters[lk.FRAMING_ERRORS], 1)
            check.true("model counted no packet after the cut one", receiver.counters[lk.PACKETS] > 0)
            env.log.info("link %d after reset: %d packets, %d framing error", l, counters[lk.PACKETS],
                         counters[lk.FRAMING_ERRORS])


async def arm_with_write_behind(env, watch, frames, number, value):
    """Arm a silent frame with a LINK_ENABLE write presented right behind the CONTROL write, and keep the frame in
    frames; return the cycles between their write handshakes and the responses of both."""
    start = env.timebase.now + 60000
    stop = start + 30000
    frames[number] = stream.Frame(start, stop, number)
    for address, data in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                          (regs.FRAME_STOP_LO, stop & 0xFFFFFFFF), (regs.FRAME_STOP_HI, stop >> 32 & 0xFFFF),
                          (regs.FRAME_NUMBER, number)):
        await env.write(address, data)

    # Queue both writes at once, so the second waits only for the host port
    count = len(watch.writes)
    arm = env.host.init_write(regs.CONTROL, regs.CTRL_ARM.to_bytes(4, "little"))
    behind = env.host.init_write(regs.LINK_ENABLE, value.to_bytes(4, "little"))
    await arm.wait()
    await behind.wait()
    await settle(env)
    gap = watch.writes[count + 1] - watch.writes[count]
    return gap, int(arm.data.resp), int(behind.data.resp)


def locked_writes(bench):
    """Locked registers with a legal value other than the one held, and the value each must read back."""
    cfg, geometry = bench.cfg, bench.settings.geometry
    links = bench.scanner.links
    return [
        (regs.FRAME_START_LO, 0x1234_5600, None), (regs.FRAME_START_HI, 0x77, None),
        (regs.FRAME_STOP_LO, 0x1234_5600, None), (regs.FRAME_STOP_HI, 0x77, None), (regs.FRAME_NUMBER, 0x99, None),
        (regs.LINK_ENABLE, 0x7, cfg.link_enable), (regs.HORIZON, cfg.horizon + 1, cfg.horizon),
        (regs.WATCHDOG_LIMIT, cfg.watchdog_limit - 1, cfg.watchdog_limit),
        (regs.PROMPT_WINDOW, cfg.window - 1, cfg.window), (regs.DELAY, 4000, bench.settings.delay),
        (regs.POLICY, 0x200, cfg.prompt_policy | cfg.delayed_policy << 8),
        (regs.TRANSAXIAL_COUNT, 66, geometry.transaxial_count), (regs.RADIAL_BINS, 29, geometry.radial_bins),
        (regs.TOF_WIDTH, 41, geometry.tof_width), (regs.TOF_BINS, 9, geometry.tof_bins),
        (regs.HIST_BASE_P_LO, sc.HIST_BASE_PROMPT + 0x20, sc.HIST_BASE_PROMPT), (regs.HIST_BASE_P_HI, 1, 0),
        (regs.HIST_BASE_D_LO, sc.HIST_BASE_DELAYED + 0x20, sc.HIST_BASE_DELAYED), (regs.HIST_BASE_D_HI, 1, 0),
        (regs.RING_BASE_LO, 0x20, sc.RING_BASE), (regs.RING_BASE_HI, 1, 0), (regs.RING_SIZE, 4, cfg.ring_size),
        (regs.PRODUCER_ADDR_LO, sc.PRODUCER_ADDRESS + 4, sc.PRODUCER_ADDRESS), (regs.PRODUCER_ADDR_HI, 1, 0),
        (regs.IDLE_TIMEOUT, 100, cfg.idle_timeout), (regs.STATS_BASE_LO, sc.STATS_BASE + 0x20, sc.STATS_BASE),
        (regs.STATS_BASE_HI, 1, 0),
        (regs.module_base(1), 7, geometry.module_base[1]), (regs.module_base(links + 1), 7, 0),
        (regs.sector_accept(0), 0x2, bench.settings.sector_accept[0]), (regs.sector_accept(links + 1), 0x3, 0),
        (regs.ring_diff(256), 0x8000_0001, geometry.ring_diff[256]),
        (regs.crystal_map(3), 0x0205, lor.map_entry(*geometry.crystal_map[3])),
    ]


async def irq_after(env, cycles=3):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
    return int(env.dut.irq.value)


@cocotb.test()
async def test_register_access_rules(dut):
    """Reset values, SLVERR cases, masks, W1C and the configuration lock."""
    env = Env(dut, seed=23)

    async def body():
        check = sc.Checker(env.log)

        async def rd(address, what=None):
            value, resp = await env.read_resp(address)
            check.eq(f"read 0x{address:x} {what or ''} response", resp, regs.OKAY)
            return value

        async def wr(address, value, what=None):
            resp = await env.write_resp(address, value)
            check.eq(f"write 0x{address:x} = 0x{value:x} {what or ''} response", resp, regs.OKAY)

        await env.reset()
        table = regs.register_table()
        env.log.info("reading %d registers for their reset values", len(table))
        for address, reg in sorted(table.items()):
            if reg.reset is None or address == regs.STATUS:
                continue
            if reg.name.startswith("LINK_COUNTER") and address & 0x3F in (4 * lk.PACKETS, 4 * lk.TREADY_LOW):
                # heartbeats are already arriving
                continue
            value, resp = await env.read_resp(address)
            check.eq(f"{reg.name} reset read response", resp, regs.OKAY)
            expected = 0 if reg.access == "WO" else reg.reset & reg.read_mask
            if address == regs.INT_STATUS:
                # INIT_DONE may already have fired
                value &= ~regs.IRQ_INIT_DONE
            check.eq(f"{reg.name} reset value", value, expected)
        check.eq("ID through an alias in bits 31:24", await rd(0xA5000000 | regs.ID), regs.ID_VALUE)

        env.log.info("unmapped addresses")
        for address in regs.unmapped_offsets() + [0x140000, 0x20000]:
            value, resp = await env.read_resp(address)
            check.eq(f"read 0x{address:x} response", resp, regs.SLVERR)
            check.eq(f"read 0x{address:x} data", value, 0)
            check.eq(f"write 0x{address:x} response", await env.write_resp(address, 1), regs.SLVERR)

        env.log.info("read-only registers")
        for address in (regs.ID, regs.BUILD, regs.STATUS, regs.ARM_ERROR, regs.TIMEBASE_LO, regs.RING_PRODUCER,
                        regs.LOST_PROMPT, regs.stage_counter(3), regs.link_counter(1, 0)):
            before = await rd(address) if address not in (regs.TIMEBASE_LO, regs.STATUS) else None
            check.eq(f"write to read-only 0x{address:x}", await env.write_resp(address, 0x55), regs.SLVERR)
            if before is not None:
                check.eq(f"read-only 0x{address:x} unchanged", await rd(address), before)

        env.log.info("range checks")
        cases = [(regs.HORIZON, [0, 1 << 20], [1, (1 << 20) - 1]), (regs.WATCHDOG_LIMIT, [0, 500001], [1, 500000]),
                 (regs.PROMPT_WINDOW, [61, 1001], [62, 1000]), (regs.DELAY, [2499, 125001], [2500, 125000]),
                 (regs.POLICY, [0x3, 0x300], [0x2, 0x200, 0x101]),
                 (regs.TRANSAXIAL_COUNT, [0, 3, 4098], [2, 4096, 1024]), (regs.RADIAL_BINS, [0, 2, 1024], [1, 1023, 511]),
                 (regs.TOF_WIDTH, [0, 1024], [1, 1023, 40]), (regs.TOF_BINS, [0, 42], [1, 41, 13]),
                 (regs.RING_SIZE, [0, 1, 3, 8192], [4096, 2]), (regs.IDLE_TIMEOUT, [1 << 24], [(1 << 24) - 1, 0]),
                 (regs.module_base(1), [4096], [4095, 0])]
        for address, bad, good in cases:
            for value in bad:
                before = await rd(address)
                check.eq(f"out-of-range write 0x{address:x} = {value}", await env.write_resp(address, value),
                         regs.SLVERR)
                check.eq(f"0x{address:x} unchanged after a refused write", await rd(address), before)
            for value in good:
                check.eq(f"in-range write 0x{address:x} = {value}", await env.write_resp(address, value), regs.OKAY)
                check.eq(f"0x{address:x} read after write", await rd(address), value)

        env.log.info("strobes, masks and tables")
        before = await rd(regs.HORIZON)
        check.eq("partial-strobe write", await env.write_resp(regs.HORIZON, 0x77, length=2), regs.SLVERR)
        check.eq("HORIZON after a partial write", await rd(regs.HORIZON), before)
        await wr(regs.HIST_BASE_P_LO, 0x1234567F)
        check.eq("HIST_BASE_P_LO low bits", await rd(regs.HIST_BASE_P_LO), 0x12345660)
        for name in ("HIST_BASE_D_LO", "RING_BASE_LO", "STATS_BASE_LO"):
            address = getattr(regs, name)
            before = await rd(address)
            await wr(address, 0x2345671F)
            check.eq(f"{name} low bits", await rd(address), 0x23456700)
            await wr(address, before)
        await wr(regs.PRODUCER_ADDR_LO, 0x1003)
        check.eq("PRODUCER_ADDR_LO low bits", await rd(regs.PRODUCER_ADDR_LO), 0x1000)
        await wr(regs.LINK_ENABLE, 0xFFFFFFFF)
        check.eq("LINK_ENABLE bits above L", await rd(regs.LINK_ENABLE), 0xF)
        check.eq("SECTOR_ACCEPT row above L write", await env.write_resp(regs.sector_accept(5), 0xFF), regs.OKAY)
        check.eq("SECTOR_ACCEPT row above L", await rd(regs.sector_accept(5)), 0)
        await wr(regs.sector_accept(1), 0xFFFFFF)
        check.eq("SECTOR_ACCEPT bits at or above L", await rd(regs.sector_accept(1)) >> 4, 0)
        check.eq("CONTROL reads zero", await rd(regs.CONTROL), 0)
        entry = CalibEntry(-5, 1030, 3, 200, 800).pack() | 0
        await wr(regs.calib(2, 77), entry & 0xFFFFFFFF)
        await wr(regs.calib(2, 77, True), entry >> 32)
        check.eq("calibration low word", await rd(regs.calib(2, 77)), entry & 0xFFFFFFFF)
        check.eq("calibration high word", await rd(regs.calib(2, 77, True)), entry >> 32)
        await wr(regs.crystal_map(100), 0xABCD)
        check.eq("crystal map entry", await rd(regs.crystal_map(100)), 0xABCD)
        await wr(regs.ring_diff(256), lor.ring_entry(True, -3))
        check.eq("ring-difference entry", await rd(regs.ring_diff(256)) & 0x8003FFFF,
                 lor.ring_entry(True, -3))
        tb_before = env.timebase.now
        low = await rd(regs.TIMEBASE_LO)
        high = await rd(regs.TIMEBASE_HI)
        seen = high << 32 | low
        check.true(f"TIMEBASE 0x{seen:x} outside [0x{tb_before:x}, 0x{env.timebase.now:x}]",
                   tb_before & TIME_MASK <= seen <= env.timebase.now & TIME_MASK)

        env.log.info("W1C and interrupt output")
        await wr(regs.INT_ENABLE, 0)
        await wr(regs.CONTROL, regs.CTRL_ARM)
        status = await rd(regs.INT_STATUS)
        check.true("ARM_REFUSED set", status & regs.IRQ_ARM_REFUSED)
        check.eq("irq with sources disabled", int(dut.irq.value), 0)
        await wr(regs.INT_ENABLE, regs.IRQ_ARM_REFUSED)
        await env.wait_cycles(2)
        check.eq("irq with ARM_REFUSED enabled", int(dut.irq.value), 1)
        await wr(regs.INT_STATUS, 0)
        check.true("writing zero keeps the bit", await rd(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        await wr(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)
        check.eq("W1C clears the bit", await rd(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED, 0)
        await env.wait_cycles(2)
        check.eq("irq after clearing", int(dut.irq.value), 0)

        env.log.info("configuration lock")
        await wr(regs.LINK_ENABLE, 0xF)
        await wr(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.wait_init_done()
        bench = sc.Bench(env)
        bench.ring.install()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        start = env.timebase.now + 600_000
        await bench.arm(start, start + 200_000, 9)
        for address in (regs.HORIZON, regs.FRAME_START_LO, regs.LINK_ENABLE, regs.module_base(0),
                        regs.sector_accept(0), regs.crystal_map(3), regs.ring_diff(256), regs.RING_SIZE):
            before = await rd(address)
            check.eq(f"locked write 0x{address:x}", await env.write_resp(address, before ^ 2), regs.SLVERR)
            check.eq(f"locked 0x{address:x} unchanged", await rd(address), before)
        check.eq("RING_CONSUMER is never locked", await env.write_resp(regs.RING_CONSUMER, 0), regs.OKAY)
        check.eq("INT_ENABLE is not locked", await env.write_resp(regs.INT_ENABLE, regs.IRQ_FRAME_DONE), regs.OKAY)
        check.eq("calibration write while armed without swap", await env.write_resp(regs.calib(0, 1), 5), regs.OKAY)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        check.eq("HORIZON unlocked after frame done", await env.write_resp(regs.HORIZON, 20000), regs.OKAY)
        check.finish()

    await watchdog(body(), 25000, "test_register_access_rules")


@cocotb.test()
async def test_register_range_walk(dut):
    """Every writable register takes its field value, the field + 1, all ones and its range ends; the response and
    the read-back follow the register model."""
    env = Env(dut, seed=57)

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        await env.wait_init_done()
        table = regs.register_table()
        held = {address: reg.reset for address, reg in table.items()}
        accesses = 0

        # Clear interrupt sources by W1C, one of them raised by a refused arm
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        before = await env.read(regs.INT_STATUS)
        check.true(f"ARM_REFUSED not raised by an arm of a zero-length frame (INT_STATUS 0x{before:x})",
                   before & regs.IRQ_ARM_REFUSED)
        for value in (0, 1 << 10, regs.IRQ_ARM_REFUSED, 0xFFFFFFFF):
            check.eq(f"INT_STATUS write 0x{value:x} response", await env.write_resp(regs.INT_STATUS, value), regs.OKAY)
            seen, response = await env.read_resp(regs.INT_STATUS)
            check.eq(f"INT_STATUS read response after writing 0x{value:x}", response, regs.OKAY)
            check.eq(f"INT_STATUS after writing 0x{value:x}", seen, before & ~value & regs.IRQ_ALL)
            before = seen
            accesses += 2
        env.log.info("INT_STATUS walked")

        # Walk the writable registers in address order
        writable = [(address, reg) for address, reg in sorted(table.items()) if reg.access == "RW"]
        for address, reg in writable:
            for value in range_values(address, reg, held):
                accepted = reg.accepts(value, held)
                response = await env.write_resp(address, value)
                check.eq(f"{reg.name} write 0x{value:x} response", response, regs.OKAY if accepted else regs.SLVERR)
                if accepted:
                    held[address] = value
                seen, read_response = await env.read_resp(address)
                check.eq(f"{reg.name} read response after writing 0x{value:x}", read_response, regs.OKAY)
                check.eq(f"{reg.name} read after writing 0x{value:x}", seen, held[address] & reg.read_mask)
                accesses += 2

            # Put the reset value back
            check.eq(f"{reg.name} reset value write", await env.write_resp(address, reg.reset), regs.OKAY)
            held[address] = reg.reset
            accesses += 1
        env.log.info("%d registers walked in %d accesses", len(writable) + 1, accesses)

        # Walk RADIAL_BINS again at a small N
        for count in (6, 2):
            await env.write(regs.TRANSAXIAL_COUNT, count)
            held[regs.TRANSAXIAL_COUNT] = count
            reg = table[regs.RADIAL_BINS]
            for value in range(0, count + 3):
                accepted = reg.accepts(value, held)
                check.eq(f"RADIAL_BINS write {value} at N {count} response",
                         await env.write_resp(regs.RADIAL_BINS, value), regs.OKAY if accepted else regs.SLVERR)
                if accepted:
                    held[regs.RADIAL_BINS] = value
                check.eq(f"RADIAL_BINS read after writing {value} at N {count}", await env.read(regs.RADIAL_BINS),
                         held[regs.RADIAL_BINS])
                accesses += 2
        env.log.info("RADIAL_BINS walked at N 6 and 2, %d accesses in all", accesses)
        check.finish()

    await watchdog(body(), 40000, "test_register_range_walk")


@cocotb.test()
async def test_clear_meets_event(dut):
    """A W1C write to LINK_ERROR with its handshake two cycles before, one cycle before, in, and one and two
    cycles after the cycle in which a CRC error raises the bit: the bit stays set unless the write comes later."""
    env = Env(dut, seed=58)

    async def body():
        bench, check, _ = await bench_up(env, 58, swap_frame=False)
        env.ring_task.cancel()
        watch = PortWatch(env)
        link = 0
        await env.write(regs.INT_ENABLE, regs.IRQ_LINK_ERROR)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        crc_before = await env.read(regs.link_counter(link, lk.CRC_ERRORS))

        # Measure the event, the host port and the irq delay
        await quiet_link(env, link)
        events = CrcEvents(env, bench, watch, link)
        await events.measure()
        write_delay, read_delay = await issue_delays(env, watch)
        delay = await interrupt_delay(env, watch, events, read_delay)
        env.log.info("irq follows INT_STATUS by %d cycles", delay)

        # Sweep the clear across the cycle that raises the bit
        outcomes = {}
        for target in (-2, -1, 0, 1, 2):
            if not await env.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR:
                await events.send()
                await env.wait_cycles(events.lead + 40)
            check.true(f"LINK_ERROR not set before the clear at {target:+d}",
                       await env.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR)
            # Take the bit as raised in the cycle before INT_STATUS first holds it
            cycle, trailer = await events.send()
            raised = cycle + events.lead + events.present + events.event - delay - 1
            handshake, response = await timed_write(env, watch, raised + target - write_delay, regs.INT_STATUS,
                                                    regs.IRQ_LINK_ERROR)
            await env.wait_cycles(events.lead + 40)
            check.eq(f"clear at {target:+d}: response", response, regs.OKAY)
            raised = watch.trailers[link][trailer] + events.event - delay - 1
            offset = handshake - raised
            still_set = bool(await env.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR)
            outcomes[offset] = still_set
            env.log.info("clear handshake %+d cycles from the event: LINK_ERROR %s, irq %d", offset,
                         "set" if still_set else "clear", int(dut.irq.value))
            check.eq(f"LINK_ERROR after a clear {offset:+d} cycles from the event", still_set, offset <= 0)
            check.eq(f"irq after a clear {offset:+d} cycles from the event", int(dut.irq.value), int(still_set))
        check.true(f"clears placed at {sorted(outcomes)}, not at -1, 0 and +1", {-1, 0, 1} <= set(outcomes))

        # Count every bad packet once
        env.auto_heartbeat[link] = True
        env.wake_lanes()
        check.eq("CRC_ERRORS of the bad packets",
                 (await env.read(regs.link_counter(link, lk.CRC_ERRORS)) - crc_before) & 0xFFFFFFFF, events.sent)
        watch.stop()
        check.finish()

    await watchdog(body(), 30000, "test_clear_meets_event")


@cocotb.test()
async def test_arm_meets_frame_done(dut):
    """An arm with its handshake two cycles before, one cycle before, in, and one and two cycles after the cycle
    that raises FRAME_DONE: it is refused with ARM_ERROR bit 0 up to and including that cycle, and accepted
    after it."""
    env = Env(dut, seed=59)

    async def body():
        bench, check, _ = await bench_up(env, 59, swap_frame=False)
        env.ring_task.cancel()
        watch = PortWatch(env)
        lead = 40
        limit = 3 * sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link)

        # Measure the host port and the irq delay
        write_delay, read_delay, delay = await host_timing(env, bench, watch)

        # Disable every link, so each frame opens and closes at its arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Measure the cycles from the last dump response to irq
        number = 0x70
        await silent_frame(env, bench, number)
        queue = await hold_last_dump_response(env, bench, limit)
        check.eq("FRAME_DONE while the last dump write waits for its response",
                 await env.read(regs.INT_STATUS) & regs.IRQ_FRAME_DONE, 0)
        check.true("STATUS.ARMED low while the last dump write waits for its response",
                   await env.read(regs.STATUS) & regs.ST_ARMED)
        cycle = await settle(env)
        rises = len(watch.irq_rises)
        release_at(queue, cycle + lead)
        await env.wait_cycles(lead + 40)
        assert len(watch.irq_rises) > rises, "FRAME_DONE raised no irq"
        done = watch.irq_rises[rises] - (cycle + lead)
        env.log.info("irq %d cycles after the last dump response is presented", done)
        await bench.ring.poll()

        # Sweep the arm across the cycle that raises FRAME_DONE
        # Each timed arm reuses the frame registers of the frame before it, which are locked until frame done, so
        # that frame starts far enough ahead to leave the timed arm's start ahead of the time base too.
        outcomes = {}
        for target in (-2, -1, 0, 1, 2):
            number += 1
            await env.write(regs.INT_STATUS, regs.IRQ_ALL)
            await silent_frame(env, bench, number, ahead=1 << 40)
            queue = await hold_last_dump_response(env, bench, limit)
            cycle = await settle(env)
            rises = len(watch.irq_rises)
            release_at(queue, cycle + lead)
            raised = cycle + lead + done - delay - 1
            handshake, response = await timed_write(env, watch, raised + target - write_delay, regs.CONTROL,
                                                    regs.CTRL_ARM)
            await env.wait_cycles(40)
            check.eq(f"arm at {target:+d}: response", response, regs.OKAY)
            if not check.true(f"arm at {target:+d}: FRAME_DONE raised no irq", len(watch.irq_rises) > rises):
                continue
            offset = handshake - (watch.irq_rises[rises] - delay - 1)
            status = await env.read(regs.INT_STATUS)
            error = await env.read(regs.ARM_ERROR)
            armed = await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_CLOSING)
            refused = bool(status & regs.IRQ_ARM_REFUSED)
            outcomes[offset] = refused
            env.log.info("arm handshake %+d cycles from frame done: %s, ARM_ERROR 0x%x, STATUS.ARMED or CLOSING 0x%x",
                         offset, "refused" if refused else "accepted", error, armed)
            if offset <= 0:
                check.true(f"arm {offset:+d} cycles from frame done accepted", refused)
                check.eq(f"ARM_ERROR of an arm {offset:+d} cycles from frame done", error, regs.ARM_ERR_BUSY)
                check.eq(f"STATUS.ARMED after an arm {offset:+d} cycles from frame done", armed, 0)
            else:
                check.true(f"arm {offset:+d} cycles from frame done refused", not refused)
                check.eq(f"ARM_ERROR of an arm {offset:+d} cycles from frame done", error, 0)

            # Let an accepted arm run its frame
            if not refused:
                await env.write(regs.INT_STATUS, regs.IRQ_FRAME_DONE)
                await env.wait_irq(regs.IRQ_FRAME_DONE, limit)
            await bench.ring.poll()
        check.true(f"arms placed at {sorted(outcomes)}, not at -1, 0 and +1", {-1, 0, 1} <= set(outcomes))
        watch.stop()
        check.finish()

    await watchdog(body(), 80000, "test_arm_meets_frame_done")


@cocotb.test()
async def test_swap_without_arm(dut):
    """CONTROL.SWAP written without ARM is acknowledged with OKAY and arms nothing: no frame, no pending swap, no
    interrupt source, and the shadow bank still takes writes."""
    env = Env(dut, seed=63)

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        await env.wait_init_done()
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        check.eq("CONTROL.SWAP alone", await env.write_resp(regs.CONTROL, regs.CTRL_SWAP), regs.OKAY)
        await env.wait_cycles(200)
        check.eq("STATUS after CONTROL.SWAP alone", await env.read(regs.STATUS), regs.ST_INIT_DONE)
        check.eq("INT_STATUS after CONTROL.SWAP alone", await env.read(regs.INT_STATUS), 0)
        check.eq("ARM_ERROR after CONTROL.SWAP alone", await env.read(regs.ARM_ERROR), 0)
        value = CalibEntry(12, 1000, -4, 250, 750).pack()
        check.eq("shadow low word after CONTROL.SWAP alone", await env.write_resp(regs.calib(1, 7), value & 0xFFFFFFFF),
                 regs.OKAY)
        check.eq("shadow high word after CONTROL.SWAP alone", await env.write_resp(regs.calib(1, 7, True), value >> 32),
                 regs.OKAY)
        check.eq("shadow entry after CONTROL.SWAP alone", await read_entry(env, 1, 7), value)
        env.log.info("CONTROL.SWAP alone armed nothing")
        check.finish()

    await watchdog(body(), 20000, "test_swap_without_arm")


@cocotb.test()
async def test_arm_meets_stage_event(dut):
    """An accepted arm with its handshake from six cycles before to two cycles after the cycle in which a stray
    histogram beat counts in HIST_ERRORS. The arm clears the counter in the third cycle after its handshake, so the
    beat is cleared when it counts in that cycle or before and is counted when it counts later."""
    env = Env(dut, seed=68)

    async def body():
        bench, check, _ = await bench_up(env, 68, swap_frame=False)
        env.ring_task.cancel()
        watch = PortWatch(env)

        # Disable every link, so no pair reaches the histogram and each frame opens and closes at its arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Measure the host port and the counter delay
        write_delay, read_delay = await issue_delays(env, watch)
        beats = StrayBeats(env, watch)
        await beats.measure()
        delay = await counter_delay(env, watch, beats, read_delay)
        env.log.info("HIST_ERRORS holds a stray beat %d cycles after its handshake", delay)

        # Sweep the arm across the cycle that counts the beat
        await arm_sweep(env, bench, watch, check, "HIST_ERRORS", beats, delay, write_delay, 0x70)
        watch.stop()
        check.finish()

    await watchdog(body(), 60000, "test_arm_meets_stage_event")


@cocotb.test()
async def test_arm_meets_list_mode_error(dut):
    """An accepted arm from six cycles before to two cycles after the cycle in which an error response to a
    descriptor read counts in LMODE_ERRORS, which counts through a late register. The arm clears the counter in
    the third cycle after its handshake, so the response is cleared when it counts in that cycle or before."""
    env = Env(dut, seed=69)

    async def body():
        bench, check, _ = await bench_up(env, 69, sc.Config(ring_size=2), swap_frame=False)
        env.ring_task.cancel()
        bench.ring.returning = False
        watch = PortWatch(env)
        address = regs.stage_counter(IDX["LMODE_ERRORS"])
        limit = 3 * sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link)

        # Disable every link, so each frame opens and closes at its arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        write_delay, read_delay = await issue_delays(env, watch)
        held = HeldDescriptorRead(env, bench, watch)
        number = 0x70
        await silent_frame_done(env, bench, number, limit)

        # Measure when LMODE_ERRORS holds an error response, one frame per response
        async def response():
            await held.prepare()
            return await held.release()

        # Arm the next frame only after the probe read, because its arm clears LMODE_ERRORS
        async def recover():
            nonlocal number
            await env.wait_cycles(held.lead + 20)
            number += 1
            await silent_frame_done(env, bench, number, limit)

        delay = await first_held(env, watch, response, address, read_delay, recover, guess=3, settle_cycles=20)
        env.log.info("LMODE_ERRORS holds an error response %d cycles after its handshake", delay)

        # Sweep the arm across the cycle that counts the response, each arm's frame completing the next buffer
        await arm_sweep(env, bench, watch, check, "LMODE_ERRORS", held, delay, write_delay, number)
        watch.stop()
        check.finish()

    await watchdog(body(), 90000, "test_arm_meets_list_mode_error")


@cocotb.test()
async def test_config_write_meets_frame_done(dut):
    """HORIZON writes with their handshake from two cycles before to two cycles after the cycle that raises
    FRAME_DONE are refused as locked up to and including that cycle and taken after it, and reads of STATUS and
    INT_STATUS timed around that cycle see ARMED fall in the cycle FRAME_DONE is set. Each frame, armed with no link
    enabled, writes only its open and close records with the programmed start, stop and frame number."""
    env = Env(dut, seed=75)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up(swap_frame=False)
        env.ring_task.cancel()
        check = sc.Checker(env.log)
        watch = PortWatch(env)
        frames = {}

        # Measure the host port and the irq delay
        timing = FrameDoneTiming(*await host_timing(env, bench, watch),
                                 limit=3 * sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link))

        # Disable every link, so each frame opens and closes at its arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        number = 0x71

        # Measure the cycles from the last dump response to irq
        await measure_frame_done(env, watch, timing,
                                 *await silent_frame_released(env, bench, watch, timing, frames, number))
        await bench.ring.poll()

        # Sweep a HORIZON write across the cycle that raises FRAME_DONE
        writes = [(target, 20000 + 16 * (target + 2)) for target in (-2, -1, 0, 1, 2)]
        offsets, number = await write_across_frame_done(env, bench, check, watch, timing, frames, number,
                                                        regs.HORIZON, "HORIZON", writes, await env.read(regs.HORIZON))
        check.true(f"writes placed at {sorted(offsets)}, not at -1, 0 and +1", {-1, 0, 1} <= set(offsets))

        # Read STATUS and INT_STATUS one cycle before and in the cycle that raises FRAME_DONE
        reads = {}
        for address, target in ((regs.STATUS, -1), (regs.STATUS, 0), (regs.INT_STATUS, -1), (regs.INT_STATUS, 0)):
            number += 1
            released, rises = await silent_frame_released(env, bench, watch, timing, frames, number)
            accepted, value = await timed_read(env, watch, timing.cycle_of(released, target, timing.read_delay),
                                                  address)
            await env.wait_cycles(40)
            if not check.true(f"read at {target:+d}: FRAME_DONE raised no irq", len(watch.irq_rises) > rises):
                continue
            offset = accepted - (watch.irq_rises[rises] - timing.irq_delay - 1)
            reads[(address, offset)] = value
            if address == regs.STATUS:
                check.eq(f"STATUS.ARMED read {offset:+d} cycles from frame done", bool(value & regs.ST_ARMED),
                         offset < 0)
            else:
                check.eq(f"INT_STATUS.FRAME_DONE read {offset:+d} cycles from frame done",
                         bool(value & regs.IRQ_FRAME_DONE), offset >= 0)
            await bench.ring.poll()
        for address in (regs.STATUS, regs.INT_STATUS):
            check.true(f"reads of 0x{address:x} placed at {sorted(o for a, o in reads if a == address)}, not at -1 "
                       f"and 0", {(address, -1), (address, 0)} <= set(reads))
        env.log.info("reads around frame done: %s", {f"0x{a:x} {o:+d}": hex(v) for (a, o), v in reads.items()})
        watch.stop()

        # Check the records of every frame against the programmed frames and the model
        await bench.ring.poll()
        written = check_silent_frames(check, bench, frames)
        check.eq("frames written", sorted(written), sorted(frames))
        env.log.info("frames 0x%x to 0x%x each wrote their open and close records", min(frames), max(frames))
        check.finish()

    await watchdog(body(), 120000, "test_config_write_meets_frame_done")


@cocotb.test()
async def test_timebase_latch_and_tags(dut):
    """TIMEBASE_HI keeps the high bits latched by the TIMEBASE_LO read across a jump of the time base. In a frame of
    two tag periods, gate edges stamped exactly at the start and at the first tag time are written, the second
    after its tag, and an edge stamped exactly at the stop is not."""
    env = Env(dut, seed=76)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up(swap_frame=False)
        check = sc.Checker(env.log)

        # Latch the high bits, then jump the time base by 2^40
        before = env.timebase.now
        low = await env.read(regs.TIMEBASE_LO)
        after = env.timebase.now
        latched = next(t for t in ((before & ~0xFFFFFFFF) | low, ((before & ~0xFFFFFFFF) | low) + (1 << 32))
                       if before <= t <= after)
        await jump_quiet(env, 1 << 40)
        check.eq("TIMEBASE_HI after a jump since the TIMEBASE_LO read", await env.read(regs.TIMEBASE_HI),
                 (latched >> 32) & 0xFFFF)
        check.eq("TIMEBASE_HI read again", await env.read(regs.TIMEBASE_HI), (latched >> 32) & 0xFFFF)
        before = env.timebase.now
        low = await env.read(regs.TIMEBASE_LO)
        high = await env.read(regs.TIMEBASE_HI)
        check.true(f"TIMEBASE 0x{high << 32 | low:x} read after the jump, time base 0x{before & sc.TIME_MASK:x}",
                   0 <= ((high << 32 | low) - before) & sc.TIME_MASK < 1 << 20)
        env.log.info("TIMEBASE_HI 0x%x latched before the jump, 0x%x after", (latched >> 32) & 0xFFFF, high)

        # Arm a frame two tag periods and a little long
        tag = lmode.TAG_PERIOD
        start = env.timebase.now + 100_000
        stop = start + 2 * tag + 300_000
        number = await arm_next(bench, start, stop)

        # Present gate edges stamped exactly at the start, the first tag and the stop
        edges = []
        for name, time, levels in (("start", start, 0x3), ("first tag", start + tag, 0x5), ("stop", stop, 0xC)):
            if time - env.timebase.now > 400_000:
                await jump_quiet(env, time - 300_000 - env.timebase.now)
            edges.append(await edge_at(env, time, levels))
            env.log.info("gate edge 0x%x planned at the %s, cycle %d", levels, name, edges[-1])
            await env.wait_until(lambda: env.timebase.now >= time + 100_000, 2000, f"{name} passed", step=8)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        await env.wait_cycles(200)
        await bench.ring.poll()
        frame = sc.stream.Frame(start, stop, number)

        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        records = [lmode.decode(r) for r in frame_records(bench, frame)]
        check.eq("record types of the frame", [r["type"] for r in records],
                 ["frame_open", "gate_tag", "time_tag", "gate_tag", "time_tag", "frame_close"])
        tags = [r for r in records if r["type"] == "time_tag"]
        check.eq("time tag indices and times", [(r["index"], r["time"]) for r in tags],
                 [(k, (start + k * tag) & sc.TIME_MASK) for k in (1, 2)])
        check.eq("gate tag times and levels", [(r["time"], r["levels"]) for r in records if r["type"] == "gate_tag"],
                 [(start & sc.TIME_MASK, 0x3), ((start + tag) & sc.TIME_MASK, 0x5)])
        env.log.info("frame %d records: %s", number, [r["type"] for r in records])
        check.finish()

    await watchdog(body(), 40000, "test_timebase_latch_and_tags")


@cocotb.test()
async def test_host_port_and_reset_cases(dut):
    """A read served ahead of a write whose data are held back, arms refused for their start and stop times, a
    lane that takes R from the time base while stalled, and a reset in the middle of a link packet whose source
    carries on and of a host write, which gets no response."""
    env = Env(dut, seed=77)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up(swap_frame=False)
        check = sc.Checker(env.log)
        await read_before_write_data(env, check)
        env.log.info("read served ahead of a write without data")
        await arm_refusals(env, bench, check)
        env.log.info("arm refusals checked")
        await stalled_reference(env, bench, check)
        await reset_mid_packet(env, bench, check)
        check.finish()

    await watchdog(body(), 40000, "test_host_port_and_reset_cases")


@cocotb.test()
async def test_link_enable_locked_in_frame(dut):
    """A LINK_ENABLE write that disables link 3 while a frame with traffic on every link is open gets SLVERR and
    changes nothing, so the frame matches the model with link 3 enabled throughout, and the same write after frame
    done is taken. LINK_ENABLE writes right behind an arm's write handshake and in the cycle before and the cycle of
    frame done are refused, and one in the cycle after frame done is taken. Each of those frames, armed with no link
    enabled, writes only its open and close records with the programmed start, stop and frame number."""
    env = Env(dut, seed=79)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(79)
        all_links = (1 << env.links) - 1
        disabled = all_links & ~(1 << 3)
        times = {}
        seen = {}

        def make(start, stop, first_time):
            times["start"], times["stop"] = start, stop
            events, _ = bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000)
            return events

        async def disable_in_frame():
            # Write LINK_ENABLE a third of the way into the open frame
            await env.wait_until(lambda: "start" in times and env.timebase.now >= times["start"]
                                 + (times["stop"] - times["start"]) // 3, 6000, "a third of the frame", step=8)
            seen["status"] = await env.read(regs.STATUS)
            seen["time"] = env.timebase.now
            seen["response"] = await env.write_resp(regs.LINK_ENABLE, disabled)
            seen["held"] = await env.read(regs.LINK_ENABLE)
            env.log.info("LINK_ENABLE 0x%x written at time 0x%x: response %d, reads 0x%x", disabled, seen["time"],
                         seen["response"], seen["held"])

        # Run a frame with traffic on every link and the write inside it
        task = cocotb.start_soon(disable_in_frame())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3000)
        await task
        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors
        check.eq("STATUS.ARMED and OPEN at the LINK_ENABLE write", seen["status"] & (regs.ST_ARMED | regs.ST_OPEN),
                 regs.ST_ARMED | regs.ST_OPEN)
        check.eq("response to LINK_ENABLE written in the open frame", seen["response"], regs.SLVERR)
        check.eq("LINK_ENABLE after the refused write", seen["held"], all_links)
        later = sum(1 for s in prediction.inside if s.link == 3 and s.time > seen["time"])
        check.true(f"too few singles of link 3 inside the frame after the write ({later})", later >= 10)
        env.log.info("frame %d: %d singles of link 3 inside the frame after the refused disable", frame.number, later)

        # Write the same value after frame done
        check.eq("response to LINK_ENABLE written after frame done",
                 await env.write_resp(regs.LINK_ENABLE, disabled), regs.OKAY)
        check.eq("LINK_ENABLE after frame done", await env.read(regs.LINK_ENABLE), disabled)
        env.ring_task.cancel()
        await bench.ring.poll()

        # Measure the host port and the irq delay
        watch = PortWatch(env)
        timing = FrameDoneTiming(*await host_timing(env, bench, watch),
                                 limit=3 * sc.stats.dump_beats(env.links, bench.scanner.crystals_per_link))

        # Disable every link, so each later frame opens and closes at its arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        packets = [await env.read(regs.link_counter(link, lk.PACKETS)) for link in range(env.links)]

        # Arm with an enable of every link right behind, and measure the cycles from the last dump response to irq
        frames = {}
        number = 0x70
        gap, armed, response = await arm_with_write_behind(env, watch, frames, number, all_links)
        check.eq("response to the arm", armed, regs.OKAY)
        check.eq("ARM_ERROR of the arm", await env.read(regs.ARM_ERROR), 0)
        check.eq(f"response to LINK_ENABLE written {gap} cycles after the arm", response, regs.SLVERR)
        check.eq(f"LINK_ENABLE after a write {gap} cycles after the arm", await env.read(regs.LINK_ENABLE), 0)
        env.log.info("LINK_ENABLE write handshake %d cycles after the arm's, response %d", gap, response)
        await measure_frame_done(env, watch, timing, *await release_frame_done(env, bench, watch, timing))
        await bench.ring.poll()

        # Sweep a LINK_ENABLE write across the cycle that raises FRAME_DONE
        writes = ((-1, all_links), (0, all_links), (1, 1))
        offsets, number = await write_across_frame_done(env, bench, check, watch, timing, frames, number,
                                                        regs.LINK_ENABLE, "LINK_ENABLE", writes, 0)
        check.eq("LINK_ENABLE writes placed from frame done", offsets, [-1, 0, 1])
        watch.stop()

        # Check that links 1 to 3 counted no packet while disabled
        for link in range(1, env.links):
            check.eq(f"link {link} PACKETS while disabled", await env.read(regs.link_counter(link, lk.PACKETS)),
                     packets[link])

        # Check the records of every frame armed with no link enabled against the programmed frames and the model
        check_silent_frames(check, bench, frames)
        check.finish()

    await watchdog(body(), 90000, "test_link_enable_locked_in_frame")


@cocotb.test()
async def test_table_access_rules(dut):
    """Crystal map writes drop bits 31:16, ring-difference entries keep all 32 bits, a table write with partial
    strobes is refused and changes nothing, a refused calibration low word is not staged, the last entry of each
    table is mapped and the offset past the crystal map is not, and address bits 31:24 are ignored for writes."""
    env = Env(dut, seed=306)

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        cpl = sc.stimulus.Scanner().crystals_per_link

        # Write the crystal map with bits 31:16 set
        env.log.info("crystal map and ring-difference fields")
        for local, value in ((5, 0xFFFF_ABCD), (cpl - 1, 0x1234_8001)):
            check.eq(f"crystal map {local} write 0x{value:x}", await env.write_resp(regs.crystal_map(local), value),
                     regs.OKAY)
            check.eq(f"crystal map {local} read", await env.read(regs.crystal_map(local)), value & 0xFFFF)

        # Write ring-difference entries with the bits between the valid bit and the offset set
        for index, value in ((0, 0xFFFF_FFFF), (256, 0x7FFC_0000), (511, 0x8001_2345)):
            check.eq(f"ring difference {index} write 0x{value:x}", await env.write_resp(regs.ring_diff(index), value),
                     regs.OKAY)
            check.eq(f"ring difference {index} read", await env.read(regs.ring_diff(index)), value)

        # Refuse table writes with partial strobes
        env.log.info("partial strobes on table writes")
        for what, address in (("crystal map", regs.crystal_map(5)), ("ring difference", regs.ring_diff(511)),
                              ("calibration low word", regs.calib(2, 40)),
                              ("calibration high word", regs.calib(2, 40, True))):
            before = await env.read(address)
            for length in (1, 2, 3):
                check.eq(f"{what} write of {length} bytes", await env.write_resp(address, 0x5A5A_5A5A, length=length),
                         regs.SLVERR)
            check.eq(f"{what} after the refused writes", await env.read(address), before)

        # Stage a low word, refuse another by its strobes, and pair the high word with the first
        env.log.info("refused low word left unstaged")
        staged = CalibEntry(time_offset=-17, energy_gain=1111, energy_offset=9, window_low=120, window_high=880).pack()
        refused = CalibEntry(time_offset=33, energy_gain=999, energy_offset=-4, window_low=10, window_high=20).pack()
        await env.write(regs.calib(3, cpl - 1), staged & 0xFFFFFFFF)
        check.eq("low word with partial strobes", await env.write_resp(regs.calib(3, 7), refused & 0xFFFFFFFF,
                                                                       length=2), regs.SLVERR)
        await env.write(regs.calib(3, cpl - 1, True), staged >> 32)
        low = await env.read(regs.calib(3, cpl - 1))
        high = await env.read(regs.calib(3, cpl - 1, True))
        check.eq("last entry of link 3 after the refused low word", high << 32 | low, staged)

        # Check the ends of the table windows
        value, response = await env.read_resp(regs.crystal_map(cpl))
        check.eq("read past the crystal map: response and data", (response, value), (regs.SLVERR, 0))
        check.eq("write past the crystal map", await env.write_resp(regs.crystal_map(cpl), 1), regs.SLVERR)

        # Write through an alias in bits 31:24 and read through another
        env.log.info("aliased writes")
        for alias in (0x5A00_0000, 0xFF00_0000):
            value = 0x3000 + (alias >> 24)
            check.eq(f"HORIZON write through alias 0x{alias:x}", await env.write_resp(alias | regs.HORIZON, value),
                     regs.OKAY)
            check.eq(f"HORIZON after the alias write 0x{alias:x}", await env.read(0x0100_0000 | regs.HORIZON), value)
        check.eq("crystal map write through an alias", await env.write_resp(0xC300_0000 | regs.crystal_map(9), 0x77),
                 regs.OKAY)
        check.eq("crystal map after the alias write", await env.read(regs.crystal_map(9)), 0x77)
        check.finish()

    await watchdog(body(), 5000, "test_table_access_rules")


@cocotb.test()
async def test_lock_and_interrupt_rules(dut):
    """Every locked register and table written inside an open frame under traffic (SLVERR, value kept, entries at
    or above L too), unlocked writes taken, an arm refused in the frame, irq_o against INT_ENABLE and the W1C
    rules, and the locked writes taken after frame done. The frame equals the model."""
    env = Env(dut, seed=407)

    async def body():
        bench, check, rng = await bench_up(env, 407)
        writes = locked_writes(bench)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)

        # Start a long frame and wait for it to open
        task = cocotb.start_soon(bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900,
                                                 frame_cycles=4000))
        await env.wait_until(lambda: bench.marks is not None, 2000, "frame arm", step=8)
        held = {address: await env.read(address) for address, _, _ in writes}
        while not await env.read(regs.STATUS) & regs.ST_OPEN:
            await env.wait_cycles(50)
        opened = env.cycle
        env.log.info("frame open by cycle %d, writing %d locked registers", opened, len(writes))

        # Write every locked register
        for address, value, expected in writes:
            resp = await env.write(address, value, expect=None)
            check.eq(f"response to the locked write of 0x{address:04x}", resp, regs.SLVERR)
            seen = await env.read(address)
            check.eq(f"0x{address:04x} after the locked write", seen, held[address])
            if expected is not None:
                check.eq(f"0x{address:04x} against the programmed value", seen, expected)

        # Write the registers that never lock
        await env.write(regs.RING_CONSUMER, bench.ring.consumed)
        entry = bench.calib[1][9].pack()
        await env.write(regs.calib(1, 9), entry & 0xFFFFFFFF)
        await env.write(regs.calib(1, 9, True), entry >> 32)
        check.eq("shadow entry written in the frame", await env.read(regs.calib(1, 9)) |
                 await env.read(regs.calib(1, 9, True)) << 32, entry)

        # Arm inside the frame and check irq_o against INT_ENABLE
        timebase = env.timebase.now
        start = await env.read(regs.FRAME_START_LO) | await env.read(regs.FRAME_START_HI) << 32
        stop = await env.read(regs.FRAME_STOP_LO) | await env.read(regs.FRAME_STOP_HI) << 32
        reasons = regs.ARM_ERR_BUSY | (regs.ARM_ERR_TIMES if regs.arm_times_refused(start, stop, timebase) else 0)
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        check.eq("ARM_ERROR of the arm in the frame", await env.read(regs.ARM_ERROR), reasons)
        status = await env.read(regs.INT_STATUS)
        check.true(f"ARM_REFUSED not set (INT_STATUS 0x{status:x})", status & regs.IRQ_ARM_REFUSED)
        check.eq("irq_o with ARM_REFUSED masked", await irq_after(env), 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE | regs.IRQ_ARM_REFUSED)
        check.eq("irq_o once ARM_REFUSED is enabled", await irq_after(env), 1)
        await env.write(regs.INT_STATUS, 0)
        await env.write(regs.INT_STATUS, 0xFFFF_FC00)
        check.eq("irq_o after writes of zeros and bits above 9", await irq_after(env), 1)
        status = await env.read(regs.INT_STATUS)
        check.true(f"ARM_REFUSED cleared by a write without its bit (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_ARM_REFUSED)
        await env.write(regs.INT_STATUS, regs.IRQ_ARM_REFUSED)
        check.eq("irq_o after ARM_REFUSED is cleared", await irq_after(env), 0)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        check.true(f"frame closed at cycle {env.cycle} before the locked writes were done",
                   await env.read(regs.STATUS) & regs.ST_OPEN)
        env.log.info("locked writes and interrupt checks done by cycle %d", env.cycle)

        frame = await task
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Write each locked register again after frame done, and put the value back
        links = bench.scanner.links
        beyond = (regs.module_base(links + 1), regs.sector_accept(links + 1))
        for address, value, _ in writes:
            check.eq(f"response to 0x{address:04x} after frame done", await env.write(address, value, expect=None),
                     regs.OKAY)
            if address not in beyond:
                check.eq(f"0x{address:04x} after frame done", await env.read(address), value)
            await env.write(address, held[address])
        check.finish()

    await watchdog(body(), 40000, "test_lock_and_interrupt_rules")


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
