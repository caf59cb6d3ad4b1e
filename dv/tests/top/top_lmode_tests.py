"""List mode and host ring tests of bx_top at 4 links"""

import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge, Timer

import env as tb_env
import scenario as sc
from env import Env, LINE, watchdog
from model import lmode, pipeline, regs, stats
from model import link as lk
from model.checks import buffer_size, lost_tail, with_losses
from model.timebase import TIME_MASK, unwrap
from top_support import (ACCEPT, DUMP_CYCLES, FRAME_LENGTH, IDX, LSB_PER_CYCLE, PortWatch, ReadWatch, WriteWatch,
                         arm_frame, arm_next, bench_up, check_frame, finish_frame, frame_records, full_check, in_region,
                         jump_quiet, loss_totals, point_and_line, quiet_links, ramp_packets, settle, stepped_bench_up,
                         stress, wait_for_cycle, write_cycles)
from top_support import PortLog, arm_and_plan
from top_support import STEPPED_LEAD, arm_after_step


class WriteOrder:
    """Record the list-mode write handshakes at the ports, to check that each buffer's status follows its data
    responses and the producer index follows the status response."""

    def __init__(self, env):
        self.env = env
        self.addresses = []
        self.strobes = []
        self.responses = []
        self.running = True
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        beats = 0
        while self.running:
            await RisingEdge(dut.clk)
            fire = int(dut.mem_fire.value) >> 5
            if fire & 1:
                self.addresses.append((self.env.cycle, int(dut.m_axi_lmode_awaddr.value)))
            if fire & 2:
                # The first beat of each burst tells a status word from its neighbour
                if beats == 0:
                    self.strobes.append(int(dut.m_axi_lmode_wstrb.value))
                beats = 0 if int(dut.m_axi_lmode_wlast.value) else beats + 1
            if fire & 8:
                self.responses.append(self.env.cycle)

    def problems(self, ring):
        """Check every completed write against the ring's buffer and descriptor addresses."""
        out = []
        ring_end = sc.RING_BASE + 16 * ring.size
        pending = {}
        status_response = None
        statuses = producers = 0
        writes = list(zip(self.addresses, self.strobes, self.responses))
        for index, ((cycle, address), strobe, _) in enumerate(writes):
            if sc.BUFFER_BASE <= address < sc.BUFFER_BASE + ring.size * ring.length:
                pending.setdefault((address - sc.BUFFER_BASE) // ring.length, []).append(index)
            elif sc.RING_BASE <= address < ring_end:
                slot = (address - sc.RING_BASE) // 16 + (1 if strobe >> 16 else 0)
                late = [i for i in pending.pop(slot, []) if writes[i][2] >= cycle]
                if late:
                    out.append(f"status of slot {slot} written at cycle {cycle} before the data responses at "
                               f"{[writes[i][2] for i in late]}")
                status_response = writes[index][2]
                statuses += 1
            elif address == sc.PRODUCER_ADDRESS & ~31:
                producers += 1
                if status_response is None or status_response >= cycle:
                    out.append(f"producer index written at cycle {cycle} before the status response at "
                               f"{status_response}")
        return out, statuses, producers


class MixedRing(sc.RingHost):
    """Ring whose descriptors carry their own lengths, zero among them."""

    def __init__(self, env, lengths):
        super().__init__(env, len(lengths), max(lengths))
        self.lengths = lengths

    def descriptor(self, index):
        return lmode.descriptor(self.buffer_address(index), self.lengths[index % self.size])

    def check_buffers(self):
        # Check a zero length as the 32 bytes the block takes it for
        saved = self.buffers
        self.buffers = [dataclasses.replace(b, length=b.length or 32) for b in saved]
        problems = super().check_buffers()
        self.buffers = saved
        return problems


def with_records(prediction, records, **stage_changes):
    """Return the prediction with other records and with some stage counters replaced."""
    stage = list(prediction.stage)
    for name, value in stage_changes.items():
        stage[IDX[name]] = value
    return dataclasses.replace(prediction, records=records, stage=stage)


class MovedRing(sc.RingHost):
    """A ring at its own base with its own buffers, taking over at the block's current descriptor index."""

    def __init__(self, env, size, length, ring_base, buffer_base, first):
        super().__init__(env, size, length)
        self.ring_base = ring_base
        self.buffer_base = buffer_base
        self.consumed = first

    def buffer_address(self, index):
        return self.buffer_base + (index % self.size) * self.length

    def install(self):
        for index in range(self.consumed, self.consumed + self.size):
            self.env.memory.write(self.ring_base + 16 * (index % self.size),
                                  lmode.descriptor(self.buffer_address(index), self.length))

    async def poll(self):
        produced = self.produced()
        memory = self.env.memory
        while self.consumed != produced:
            self.buffers.append(lmode.read_buffer(memory.read, self.ring_base, self.size, self.consumed))
            memory.write(self.ring_base + 16 * (self.consumed % self.size),
                         lmode.descriptor(self.buffer_address(self.consumed + self.size), self.length))
            self.consumed = (self.consumed + 1) & 0xFFFFFFFF
        if self.returning:
            await self.give_back()


def group_by_buffer(buffers):
    """Group positions that share a buffer, in order: ["a", "a", "b"] gives [[0, 1], [2]]."""
    out = []
    for index, buffer in enumerate(buffers):
        if index and buffer == buffers[index - 1]:
            out[-1].append(index)
        else:
            out.append([index])
    return out


# A record goes into its buffer no earlier than the cycle after its trigger heartbeat is accepted, and the list-mode
# timing gives no later bound, so the idle expiry is bounded below only
IDLE_EXPIRY_LAG = ACCEPT + 1

TRAP = 0x0_6600_0000


async def check_with_loss(check, bench, frame, prediction, stage, links):
    """Check a frame that lost events against the model: the events written are an ordered subset of the model's,
    and every counter, both histograms and every record are exact once the lost events are known. Return the
    events lost by class."""
    env = bench.env
    records = frame_records(bench, frame)
    expected = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
    seen = [r for r in records if lmode.record_type(r) == lmode.EVENT]
    remaining = iter(expected)
    check.true("written events are not an ordered subset of the model's",
               all(any(r == e for e in remaining) for r in seen))

    # Which events are lost depends on when each record is written against when the host returns a buffer, and the
    # specification gives the latency of neither, so the lost events are taken from the records written. Every
    # count, loss record and gate state record then follows from them.
    edges = lmode.gate_edges(env.gate_samples) if tb_env.GATES_BUILT else ()
    written, lost = with_losses(prediction, records, frame, edges)
    changes = dict(LOST_PROMPT=lost[0], LOST_DELAYED=lost[1], LOST_OTHER=0,
                   RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                   RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
    counts = list(prediction.stage)
    for name, value in changes.items():
        counts[IDX[name]] = value
    sc.check_exact(check, bench, dataclasses.replace(prediction, records=written, stage=counts), stage, links,
                   records)
    check.eq("per-stage counters 26 to 31", stage[26:32], [0] * 6)
    check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER registers",
             [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)],
             [lost[0], lost[1], 0])

    # Compare the link counters that the frame check leaves out
    # The model keeps no watchdog and no receive buffer, so it expects no WATCHDOG and no TREADY_LOW. That holds
    # here because every link sends a heartbeat every 48 cycles and far less than a word a cycle.
    for link in range(env.links):
        for name in ("WATCHDOG", "TREADY_LOW", "OVERFLOWS"):
            j = lk.LINK_COUNTER_NAMES.index(name)
            check.eq(f"link {link} counter {name}", links[link][j], prediction.link_counters[link][j])

    # Read PACKETS again at a known cycle, because heartbeats keep arriving while the counters are read
    watch = WordsAtRead(env)
    for link in range(env.links):
        value = await env.read(regs.link_counter(link, lk.PACKETS))
        taken = watch.reads[-1][link]
        model = pipeline.link_model(bench.settings, link, env.sent[link], bench.banks()[link])
        expected = model.packets_after[taken - 1] if taken else 0
        check.eq(f"link {link} PACKETS read after {taken} words", value, expected)
    watch.stop()
    return lost


class WordsAtRead:
    """Words each link had taken by two cycles before each read address handshake.

    A packet is counted in the second cycle after its trailer handshake, and a read returns the value held in the
    cycle after its address handshake, so a read sees the packets whose trailer came at least two cycles before its
    own handshake.
    """

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        earlier = previous = [len(words) for words in self.env.sent]
        while True:
            await settle(self.env)
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.reads.append(earlier)
            earlier, previous = previous, [len(words) for words in self.env.sent]

    def stop(self):
        self.task.cancel()


class TrapRing(sc.RingHost):
    """Host that puts a trap descriptor into each slot it holds and writes the real one only just before it
    returns the slot, so a descriptor read before the block owns the slot sends records to the trap. RING_CONSUMER
    trails the buffers taken by lag, so the block owns only size - lag of them. The buffer at long_index is held
    for long_hold cycles, long enough for the block to fill the rest of the ring."""

    def __init__(self, env, size, length, hold, long_hold, lag):
        super().__init__(env, size, length)
        self.hold = hold
        self.long_hold = long_hold
        self.lag = lag
        self.long_index = None
        self.fullest = 0

    def install(self):
        for i in range(self.size):
            address, length = (self.buffer_address(i), self.length) if i < self.size - self.lag else (TRAP, 32)
            self.env.memory.write(sc.RING_BASE + 16 * i, lmode.descriptor(address, length))
        self.env.memory.write(sc.PRODUCER_ADDRESS, bytes(4))

    async def give_back(self):
        await self.env.write(regs.RING_CONSUMER, (self.consumed - self.lag) & 0xFFFFFFFF)

    async def service(self, period=16):
        self.running = True
        memory = self.env.memory
        while self.running:
            if self.produced() == self.consumed:
                await self.env.wait_cycles(period)
                continue

            # Take the buffer and leave the trap in its slot while the host holds it
            index = self.consumed
            self.buffers.append(lmode.read_buffer(memory.read, sc.RING_BASE, self.size, index))
            memory.write(sc.RING_BASE + 16 * (index % self.size), lmode.descriptor(TRAP, 32))
            hold = self.long_hold if index == self.long_index else self.hold
            for _ in range(0, hold, period):
                await self.env.wait_cycles(period)
                self.fullest = max(self.fullest, (self.produced() - index) & 0xFFFFFFFF)

            # Write the descriptor that the return hands to the block, then return the buffer
            handed = index + self.size - self.lag
            memory.write(sc.RING_BASE + 16 * (handed % self.size),
                         lmode.descriptor(self.buffer_address(handed), self.length))
            self.consumed = (index + 1) & 0xFFFFFFFF
            await self.give_back()

    async def poll(self):
        await self.env.wait_until(lambda: self.produced() == self.consumed, 20000, "buffers returned", step=16)


# Gate bursts longer than the 16-entry gate-edge FIFO, with no frame armed and between an arm and its start
GATE_BURST = 24
IDLE_LEVELS = [(3 * n + 1) & 0xF for n in range(GATE_BURST)]
ARMED_LEVELS = [(5 * n + 2) & 0xF for n in range(GATE_BURST)]


async def gate_burst(env, first, levels):
    """Present one gate level a cycle from first on, wait until the burst has passed and return its cycles."""
    for n, value in enumerate(levels):
        env.plan_gate(first + n, value)
    await wait_for_cycle(env, first + len(levels) + 40)
    return range(first, first + len(levels))


async def loss_state(env):
    """INT_STATUS.LMODE_LOSS, LOST_OTHER and per-stage counter 24."""
    return (bool(await env.read(regs.INT_STATUS) & regs.IRQ_LMODE_LOSS), await env.read(regs.LOST_OTHER),
            await env.read(regs.stage_counter(IDX["LOST_OTHER"])))


# Losses preset into the block as if a run had already lost that many events, so both counts pass 2^32
WRAP_PRESET = ((1 << 32) - 5, (1 << 32) - 1)
COUNTER_FIELD = (1 << 32) - 1


async def preset_loss_run(env):
    """Wait for the first dropped record and add WRAP_PRESET to the run's counts, to LOST_PROMPT and LOST_DELAYED,
    and to the frame totals, which then stop at 2^24 - 1. Return the cycle of the preset.

    The flops are read once the design has settled after a clock edge and written a third of a cycle later, so an
    increment made at that edge is kept and the next one adds to the preset value.
    """
    dut = env.dut
    pending = lmode_flop(dut, "u_place.loss_pending_q")
    await settle(env)
    while not int(pending.value):
        await settle(env)
    since = (lmode_flop(dut, "u_place.since_prompt_q"), lmode_flop(dut, "u_place.since_delayed_q"))
    totals = (lmode_flop(dut, "u_place.frame_lost_prompt_q"), lmode_flop(dut, "u_place.frame_lost_delayed_q"))
    counters = lmode_flop(dut, "counters_q")
    raw = int(counters.value)
    held = [int(flop.value) for flop in since]
    await Timer(tb_env.CLOCK_PS // 3, unit="ps")
    for flop, value, preset in zip(since, held, WRAP_PRESET):
        flop.value = (value + preset) & COUNTER_FIELD
    for flop in totals:
        flop.value = lmode.SAT24
    for index, preset in zip((2, 3), WRAP_PRESET):
        field = (raw >> 32 * index) & COUNTER_FIELD
        raw = raw & ~(COUNTER_FIELD << 32 * index) | ((field + preset) & COUNTER_FIELD) << 32 * index
    counters.value = raw
    env.log.info("loss counts preset at cycle %d", env.cycle)
    return env.cycle


# Descriptor fields the block must ignore
ADDRESS_JUNK = 0xA5B4C3 << 40 | 0x15
SLOT_STRIDE = 512
JUNK_LENGTHS = (0x0100_0064, 0xFF00_0030, 0x10, 0x1F, 0x8000_0047, 0x7F, 0, 0x0100_0040)


class JunkRing(sc.RingHost):
    """Ring whose descriptors set the ignored address and length bits, with lengths off the 32-byte grid."""

    def __init__(self, env, lengths):
        super().__init__(env, len(lengths), SLOT_STRIDE)
        self.lengths = lengths

    def descriptor(self, index):
        address = self.buffer_address(index) | ADDRESS_JUNK
        length = self.lengths[index % self.size]
        return address.to_bytes(8, "little") + length.to_bytes(4, "little") + bytes(4)

    def size_of(self, index):
        return buffer_size(self.lengths[index % self.size])

    def check_buffers(self):
        # Check each buffer against the size the block takes, not the raw length field
        saved = self.buffers
        self.buffers = [dataclasses.replace(b, length=self.size_of(b.index)) for b in saved]
        problems = super().check_buffers()
        self.buffers = saved
        return problems


DESCRIPTOR_RID = 0x1B


async def stray_list_mode_beat(env):
    """Present one list-mode R beat while no descriptor read is outstanding, with every memory ready held low so no
    read address can be taken in its cycle."""
    slave = env.lmode
    env.dut.mem_busy_percent.value = 100
    await env.wait_cycles(3)
    await env.wait_until(lambda: not slave.reads_pending and slave.read_current is None and not slave.r_on, 2000,
                         "list-mode reads drained", step=1)
    data = int.from_bytes(bytes((29 * i + 5) & 0xFF for i in range(32)), "little")
    entry = [env.cycle, 0, [data], 0, 0]
    slave.reads_pending.append(entry)
    slave.read_current = entry
    given = env.cycle
    await env.wait_until(lambda: entry not in slave.reads_pending, 500, "stray list-mode R beat taken", step=1)
    env.dut.mem_busy_percent.value = slave.busy
    env.log.info("stray list-mode R beat presented at cycle %d and taken by cycle %d", given, env.cycle)


async def no_link_arm(bench, start, stop):
    """Arm the bench's next frame with every link disabled; return the frame."""
    number = await arm_next(bench, start, stop)
    bench.last_events = []
    return sc.stream.Frame(start, stop, number)


def check_subset(check, what, seen, expected):
    it = iter(expected)
    check.true(f"{what}: written records are not an ordered subset of the model's",
               all(any(r == e for e in it) for r in seen))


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


def without(records, kinds):
    return [r for r in records if lmode.record_type(r) not in kinds]


INDEX_MASK = lmode.INDEX_MASK
CLOCK_LSB = 325.5

# Loss totals preset into the block, a few losses short of 2^24 - 1
LOSS_PRESET = (lmode.SAT24 - 40, lmode.SAT24 - 2)

# Descriptor index preset into the block, so the frame's buffers cross 2^32
FIRST_INDEX = (1 << 32) - 2


def lmode_flop(dut, path):
    """A flop of bx_lmode by its path below the unit."""
    scope = dut.dut.u_lmode
    for name in path.split("."):
        scope = getattr(scope, name)
    return scope


def counter_field(raw, index):
    return (raw >> 32 * index) & INDEX_MASK


# Every flop that holds the block's own descriptor index
INDEX_FLOPS = ("u_fetch.fetch_index_q", "u_fetch.receive_index_q", "u_place.buffer_index_q", "u_place.next_index_q",
               "u_write.producer_q", "u_write.producer_shown_q")

PAGE = 4096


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
async def test_ring_fills_mid_frame(dut):
    """The host stops returning buffers in mid-frame; records are lost and counted, histograms stay exact.

    Which records are lost depends on timing, so the list mode is checked by invariants: the written events are
    an ordered subset of the model's, and written plus lost equals the model count per class.
    """
    env = Env(dut, seed=17)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=4, buffer_length=256))
        await bench.bring_up()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        rng = np.random.default_rng(17)

        async def hold_ring():
            await env.wait_cycles(2500)
            bench.ring.returning = False
            env.log.info("host stops returning buffers at cycle %d", env.cycle)
            await env.wait_cycles(2500)
            bench.ring.returning = True
            await bench.ring.give_back()
            env.log.info("host returns buffers again at cycle %d", env.cycle)

        async def toggle_gates():
            # gate edges before the stall, during the loss and after it
            base = env.cycle + 1300
            for n, offset in enumerate((0, 700, 2100, 2900, 3600, 4300, 5600)):
                env.plan_gate(base + offset, (n * 5 + 3) & 0xF)

        cocotb.start_soon(hold_ring())
        cocotb.start_soon(toggle_gates())
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=16e6), rng, lead_cycles=900,
                                      frame_cycles=6000)
        check, prediction, stage, links = await full_check(bench, frame, exact=False)
        records = frame_records(bench, frame)
        expected_events = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
        seen_events = [r for r in records if lmode.record_type(r) == lmode.EVENT]
        it = iter(expected_events)
        check.true("written events are not an ordered subset of the model's",
                   all(any(r == e for e in it) for r in seen_events))
        lost_p = stage[IDX["LOST_PROMPT"]]
        lost_d = stage[IDX["LOST_DELAYED"]]
        check.eq("events written + lost vs model", len(seen_events) + lost_p + lost_d, len(expected_events))
        check.true("no record was lost: the test did not fill the ring", lost_p > 0)
        check.eq("LOST_PROMPT register", await env.read(regs.LOST_PROMPT), lost_p)
        check.eq("LOST_DELAYED register", await env.read(regs.LOST_DELAYED), lost_d)
        check.eq("LOST_OTHER register", await env.read(regs.LOST_OTHER), stage[IDX["LOST_OTHER"]])
        losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
        check.true("no loss record after the loss", len(losses) >= 1)
        check.eq("loss records prompt total", sum(d["prompt"] for d in losses), lost_p)
        check.eq("loss records delayed total", sum(d["delayed"] for d in losses), lost_d)
        check.eq("loss records other total", sum(d["other"] for d in losses), stage[IDX["LOST_OTHER"]])
        for d in losses:
            check.eq("loss record frame number", d["frame"], frame.number)
        close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
        check.eq("frame close records", len(close), 1)
        if close:
            check.eq("frame close lost prompt", close[0]["lost_prompt"], lost_p)
            check.eq("frame close lost delayed", close[0]["lost_delayed"], lost_d)
        if tb_env.GATES_BUILT:
            edges = lmode.gate_edges(env.gate_samples)
            check.true("gate edges were not presented", len(edges) >= 5)
            gate_tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
            expected_tags = [lmode.decode(r) for r in prediction.records if lmode.record_type(r) == lmode.GATE_TAG]
            it = iter(expected_tags)
            check.true(f"written gate tags {gate_tags} are not an ordered subset of the model's {expected_tags}",
                       all(any(t == e for e in it) for t in gate_tags))
            for i, r in enumerate(records):
                if lmode.record_type(r) == lmode.LOSS:
                    ok = check.true("loss record not followed by a gate state record",
                                    i + 1 < len(records) and lmode.record_type(records[i + 1]) == lmode.GATE_STATE)
                    if not ok:
                        continue
                    state = lmode.decode(records[i + 1])
                    check.true("gate state record is the last record", i + 2 < len(records))
                    if i + 2 < len(records):
                        following = records[i + 2]
                        time = following & TIME_MASK
                        check.eq("gate state time vs the next record's time", state["time"], time)
                        when = sc.unbounded(env, time)
                        check.eq(f"gate state levels at 0x{time:x}", state["levels"],
                                 lmode.gate_levels_at(edges, when))
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_PROMPT), prediction.hist_prompt.counts,
                             "prompt histogram")
        if tb_env.DELAYED_BUILT:
            sc.compare_histogram(check, bench.histogram(sc.HIST_BASE_DELAYED), prediction.hist_delayed.counts,
                                 "delayed histogram")
        for name in ("MERGED", "PROMPT_PAIRS", "SATURATED_PROMPT"):
            check.eq(f"stage counter {name}", stage[IDX[name]], prediction.stage[IDX[name]])
        env.log.info("%d events written, %d prompt and %d delayed lost, %d loss records", len(seen_events), lost_p,
                     lost_d, len(losses))
        check.finish()

    await watchdog(body(), 45000, "test_ring_fills_mid_frame")


@cocotb.test()
async def test_gate_tags(dut):
    """Gate edges before, during and after a frame; the in-frame edges appear as gate tags in time order."""
    env = Env(dut, seed=28)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(10)
        rng = np.random.default_rng(28)
        base = env.cycle + 300
        # before the frame, several inside (one changing two gates, two close together), after the stop
        plan = [(0, 0x1), (1400, 0x3), (1900, 0x2), (2600, 0xA), (2603, 0xB), (3300, 0x4), (4100, 0x5),
                (4800, 0x0), (5300, 0x8), (8200, 0x9)]
        for offset, levels in plan:
            env.plan_gate(base + offset, levels)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=6000)
        check, prediction, stage, _ = await full_check(bench, frame)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        check.true(f"too few gate edges inside the frame ({len(inside)})", len(inside) >= 6)
        check.true("no gate edge before the frame", any(e.stamp < frame.start for e in edges))
        check.true("no gate edge after the stop", any(e.stamp >= frame.stop for e in edges))
        check.eq("gate tags written", len(tags), len(inside))
        for tag, edge in zip(tags, inside):
            check.eq("gate tag levels", tag["levels"], edge.levels)
            check.eq("gate tag changed gates", tag["changed"], edge.changed)
            check.eq("gate tag time", tag["time"], edge.stamp & TIME_MASK)
        # records in time order around every gate tag
        last = None
        for r in records:
            time = lmode.record_time(r)
            if lmode.record_type(r) in (lmode.FRAME_OPEN, lmode.FRAME_CLOSE, lmode.LOSS):
                continue
            if last is not None:
                check.true(f"record time order broken at {lmode.decode(r)}", ((time - last) & TIME_MASK) < 1 << 47)
            last = time
        check.eq("LOST_OTHER", stage[IDX["LOST_OTHER"]], 0)
        env.log.info("%d gate edges, %d inside the frame, %d gate tags written", len(edges), len(inside), len(tags))
        check.finish()

    await watchdog(body(), 45000, "test_gate_tags")


@cocotb.test()
async def test_time_tags(dut):
    """A frame longer than 1 ms gets its time tag at S + 125,000,000; the time base jumps across the quiet
    middle of the frame."""
    env = Env(dut, seed=46)

    async def body():
        bench, check, rng = await bench_up(env, 46)
        tag_period = lmode.TAG_PERIOD

        # Arm a frame that holds one tag, with traffic near its start
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + tag_period + 1_600_000
        number = await arm_next(bench, start, stop)
        events, _ = bench.phantom(rng, env.timebase.now + 20000, start + 500_000, 6e6, 2e6)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 3000)
        await env.wait_until(env.links_idle, 6000, "end of the first traffic")

        # Jump the time base to shortly before the tag instead of running the 384,000 cycles of 1 ms. The links are
        # quiet first, so that no packet is checked against the time base across the jump.
        for link in range(4):
            env.auto_heartbeat[link] = False
        await env.wait_until(lambda: all(lane.ptr >= len(lane.words) and not lane.valid for lane in env.lanes),
                             2000, "links quiet")
        await env.wait_cycles(100)
        jump = start + tag_period - 400_000 - env.timebase.now
        env.jump_timebase(jump)
        env.log.info("time base jumped by %d LSB at cycle %d", jump, env.cycle)
        for link in range(4):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_cycles(300)

        # Send traffic across the tag and the stop
        more, _ = bench.phantom(rng, env.timebase.now + 20000, stop + 150_000, 6e6, 2e6)
        bench.plan(more, rng, env.cycle + 2, env.cycle + 7000)
        bench.last_events = events + more
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        env.log.info("frame %d done at cycle %d", number, env.cycle)
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(400)
        await bench.ring.poll()
        frame = sc.stream.Frame(start, stop, number)

        sub, prediction, stage, links = await full_check(bench, frame)
        check.errors += sub.errors
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.TIME_TAG]
        check.eq("time tags written", len(tags), 1)
        for tag in tags:
            check.eq("time tag time", tag["time"], (start + tag_period) & sc.TIME_MASK)
            check.eq("time tag index", tag["index"], 1)
            check.eq("time tag frame number", tag["frame"], number)
        before = sum(1 for s in prediction.inside if s.time < start + tag_period)
        after = len(prediction.inside) - before
        check.true(f"model singles around the tag: {before} before, {after} after", before > 20 and after > 20)
        env.log.info("%d singles before and %d after the tag, %d records", before, after, len(records))
        check.finish()

    await watchdog(body(), 40000, "test_time_tags")


@cocotb.test()
async def test_idle_completion(dut):
    """Sparse events in long buffers: buffers are completed by IDLE_TIMEOUT with the idle bit, each raising
    BUFFER_DONE, and the last by the frame close with the frame end bit. Each status write follows its data
    responses, and each producer write follows its status response."""
    env = Env(dut, seed=47)
    timeout = 200
    # Record times lag their buffer writes by the module disorder, the packet cut and the reorder horizon
    slack = 150

    async def body():
        bench, _, rng = await bench_up(env, 47, sc.Config(idle_timeout=timeout, ring_size=4, buffer_length=8192))
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        produced = await env.read(regs.RING_PRODUCER)
        order = WriteOrder(env)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=1.5e6, single_rate=0.2e6), rng,
                                      lead_cycles=900, frame_cycles=6000)
        order.running = False
        check, prediction, stage, _ = await full_check(bench, frame)
        problems, statuses, producers = order.problems(bench.ring)
        for problem in problems:
            check.true(problem, False)
        status = await env.read(regs.INT_STATUS)
        check.true(f"BUFFER_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_BUFFER_DONE)

        # Split the frame's buffers by how they were completed
        buffers = [b for b in bench.ring.buffers if b.index >= produced]
        idle = [b for b in buffers if b.status & lmode.STATUS_IDLE]
        check.true(f"too few buffers completed by the idle timeout ({len(idle)})", len(idle) >= 2)
        last = buffers[-1] if buffers else None
        check.true("last buffer of the frame lacks the frame end bit",
                   last is not None and last.status & lmode.STATUS_FRAME_END)
        for b in buffers:
            check.true(f"buffer {b.index} of {b.bytes_written} bytes filled up", b.bytes_written < b.length)
            check.true(f"buffer {b.index} has both the idle and the frame end bit",
                       not (b.status & lmode.STATUS_IDLE and b.status & lmode.STATUS_FRAME_END))

        # Compare the gaps between record times with the timeout
        lsb = 325.5
        for b, following in zip(buffers, buffers[1:]):
            times = [lmode.record_time(r) for r in b.records if r and lmode.record_time(r) is not None]
            after = [lmode.record_time(r) for r in following.records if r and lmode.record_time(r) is not None]
            for x, y in zip(times, times[1:]):
                check.true(f"buffer {b.index}: a gap of {(y - x) / lsb:.0f} cycles inside one buffer",
                           (y - x) & sc.TIME_MASK <= (timeout + slack) * lsb)
            if b.status & lmode.STATUS_IDLE and times and after:
                gap = (after[0] - times[-1]) & sc.TIME_MASK
                check.true(f"buffer {b.index}: completed idle before a gap of only {gap / lsb:.0f} cycles",
                           gap >= (timeout - slack) * lsb)
        check.eq("status writes seen at the port", statuses, len(buffers))
        check.eq("producer index writes seen at the port", producers, len(buffers))
        env.log.info("%d buffers in the frame, %d completed idle, %d events, %d status and %d producer writes in "
                     "order", len(buffers), len(idle), stage[IDX["RECORDS_PROMPT"]] + stage[IDX["RECORDS_DELAYED"]],
                     statuses, producers)
        check.finish()

    await watchdog(body(), 35000, "test_idle_completion")


@cocotb.test()
async def test_zero_length_descriptor(dut):
    """Descriptors of zero length are filled as 32-byte buffers of two records, and the frame stays exact."""
    env = Env(dut, seed=52)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=4, buffer_length=256))
        bench.ring = MixedRing(env, [256, 0, 256, 0])
        await bench.bring_up()
        rng = np.random.default_rng(52)
        produced = await env.read(regs.RING_PRODUCER)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        check, _, _, _ = await full_check(bench, frame)
        buffers = [b for b in bench.ring.buffers if b.index >= produced]
        short = [b for b in buffers if b.length == 0]
        check.true(f"only {len(short)} zero-length descriptors used in the frame", len(short) >= 2)
        for b in short:
            check.true(f"buffer {b.index} of zero length holds {b.bytes_written} bytes",
                       0 < b.bytes_written <= 32)
        env.log.info("%d buffers in the frame, %d of zero length holding %s bytes", len(buffers), len(short),
                     [b.bytes_written for b in short])
        check.finish()

    await watchdog(body(), 35000, "test_zero_length_descriptor")


@cocotb.test()
async def test_close_held_for_free_buffer(dut):
    """The host returns no buffer during a frame, so the ring is full at frame close. The records past the ring
    are lost and counted, the frame close record waits for the one buffer then returned, and FRAME_DONE follows
    it."""
    env = Env(dut, seed=55)
    ring_size, length = 4, 128

    async def body():
        bench, check, rng = await bench_up(env, 55, sc.Config(ring_size=ring_size, buffer_length=length))
        capacity = ring_size * length // lmode.RECORD_BYTES

        # Take every buffer back, then stop returning them
        await bench.ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        check.eq("RING_CONSUMER before the frame", await env.read(regs.RING_CONSUMER), first)
        check.eq("buffers taken by the host before the frame", bench.ring.consumed, first)
        bench.ring.returning = False
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        env.log.info("host holds every buffer from index %d at cycle %d", first, env.cycle)

        # Arm a frame with more records than the ring holds
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + int(3000 * 325.5)
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        await bench.arm(start, stop, number)
        arm_cycle = env.cycle
        bench.marks = env.marks()
        events = point_and_line(bench, rng, pair_rate=16e6)(start, stop, env.timebase_of_cycle(env.cycle + 52))
        bench.last_events = events
        bench.plan(events, rng, env.cycle + 2, env.cycle + 4500)
        frame = sc.stream.Frame(start, stop, number)

        # Wait well past the close with the ring full
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(4000)
        await bench.ring.poll()
        status = await env.read(regs.INT_STATUS)
        block = await env.read(regs.STATUS)
        env.log.info("ring full at cycle %d: STATUS 0x%x, INT_STATUS 0x%x", env.cycle, block, status)
        check.eq("FRAME_DONE while the frame close record waits", status & regs.IRQ_FRAME_DONE, 0)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        check.eq("irq while the frame close record waits", int(dut.irq.value), 0)
        check.true(f"STATUS.ARMED fell before frame done (STATUS 0x{block:x})", block & regs.ST_ARMED)
        check.eq("RING_PRODUCER with the ring full", await env.read(regs.RING_PRODUCER), first + ring_size)
        check.eq("buffers completed with the ring full", bench.ring.consumed - first, ring_size)
        held_lost = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]
        region = (sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        early = [cycle for cycle, _, line, _ in env.lmode.write_log
                 if cycle > arm_cycle and region[0] <= line < region[1]]
        check.eq("statistics dump beats before the buffer return", len(early), 0)

        # Return one buffer and time FRAME_DONE against it
        returned_at = env.cycle
        await env.write(regs.RING_CONSUMER, first + 1)
        env.log.info("buffer %d returned at cycle %d", first, returned_at)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        done_at = env.cycle
        env.log.info("frame %d done at cycle %d, %d cycles after the return", number, done_at, done_at - returned_at)
        producer_writes = [cycle for cycle, address, _, _ in env.lmode.write_log
                           if cycle > returned_at and address == sc.PRODUCER_ADDRESS & ~31]
        check.eq("producer writes after the return", len(producer_writes), 1)
        check.true(f"FRAME_DONE seen at cycle {done_at} before the producer write at {producer_writes}",
                   all(cycle < done_at for cycle in producer_writes))
        dump = [cycle for cycle, _, line, _ in env.lmode.write_log if region[0] <= line < region[1]]
        check.true("statistics dump not written after the return",
                   dump and all(returned_at < cycle < done_at for cycle in dump[-10:]))
        await env.wait_cycles(300)
        await bench.ring.poll()
        check.eq("RING_PRODUCER after frame done", await env.read(regs.RING_PRODUCER), first + ring_size + 1)

        # Compare with the model cut at the ring capacity
        frame_check, prediction, stage, links = await full_check(bench, frame, exact=False)
        check.errors += frame_check.errors
        expected, lost, other = lost_tail(prediction, frame, capacity, 0)
        events_total = sum(1 for r in prediction.records if lmode.record_type(r) == lmode.EVENT)
        check.true(f"model has {events_total} events, too few to fill {capacity} records", events_total > capacity + 8)
        adjusted = with_records(prediction, expected, LOST_PROMPT=lost[0], LOST_DELAYED=lost[1], LOST_OTHER=other,
                                RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                                RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
        sc.check_exact(check, bench, adjusted, stage, links, frame_records(bench, frame))
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER while the close was held", held_lost,
                 [lost[0], lost[1], other])
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER after frame done",
                 [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)],
                 [lost[0], lost[1], other])

        # Check the ring indices and the buffer status words
        buffers = [b for b in bench.ring.buffers if b.index >= first]
        check.eq("buffer indices of the frame", [b.index for b in buffers], list(range(first, first + ring_size + 1)))
        for b in buffers[:ring_size]:
            check.eq(f"buffer {b.index} bytes written", b.bytes_written, length)
            check.eq(f"buffer {b.index} frame end, idle and loss bits", b.status & 0x7 << 24, 0)
        if len(buffers) > ring_size:
            last = buffers[ring_size]
            check.eq("held buffer bytes written", last.bytes_written, 3 * lmode.RECORD_BYTES)
            check.eq("held buffer frame end, idle and loss bits", last.status & 0x7 << 24,
                     lmode.STATUS_FRAME_END | lmode.STATUS_LOSS)
        env.log.info("%d records written of %d, lost %d prompt, %d delayed and %d other", capacity + 3,
                     len(prediction.records), lost[0], lost[1], other)

        # Return the rest of the ring
        bench.ring.returning = True
        await bench.ring.give_back()
        check.finish()

    await watchdog(body(), 40000, "test_close_held_for_free_buffer")


@cocotb.test()
async def test_gate_edge_fifo_full(dut):
    """A burst of 40 gate edges on consecutive cycles inside a frame: the 16-entry gate-edge FIFO keeps the first
    16, the other 24 are dropped and counted in LOST_OTHER and reported at the last of them by a loss record and a
    gate state record, and the edges after the burst are written again."""
    env = Env(dut, seed=56)
    burst = 40
    depth = 16

    async def body():
        # Hold the stream floor about 90 cycles behind the time base, so no edge leaves the FIFO during the burst
        bench, _, rng = await bench_up(env, 56, sc.Config(horizon=30000))
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Plan the burst and four spaced edges inside the frame
        base = env.cycle + 2400
        levels = [(n * 7 + 1) & 0xF for n in range(burst)]
        for n, value in enumerate(levels):
            env.plan_gate(base + n, value)
        for n, value in enumerate((0x0, 0x6, 0xE, 0x3)):
            env.plan_gate(base + 500 + 400 * n, value)
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=4e6), rng, lead_cycles=900,
                                      frame_cycles=4000)
        check, prediction, stage, links = await full_check(bench, frame, exact=False)

        # Report the burst edges past the FIFO depth at the last of them
        edges = lmode.gate_edges(env.gate_samples)
        check.eq("gate edges presented", len(edges), burst + 4)
        check.true("a gate edge falls outside the frame",
                   all(frame.contains(e.stamp & sc.TIME_MASK) for e in edges))
        dropped = burst - depth
        reported = edges[:depth] + [lmode.dropped_edges(edges[depth:burst])] + edges[burst:]
        expected = lmode.frame_records(frame, prediction.binned, edges=reported)
        adjusted = with_records(prediction, expected, LOST_OTHER=dropped)
        records = frame_records(bench, frame)

        # Require one loss record and its gate state record with the levels after the last dropped edge
        losses = [i for i, r in enumerate(records) if lmode.record_type(r) == lmode.LOSS]
        if check.eq("loss records after one burst", len(losses), 1):
            i = losses[0]
            check.eq("loss record after the burst", lmode.decode(records[i]),
                     dict(type="loss", prompt=0, delayed=0, other=dropped, frame=frame.number))
            if check.true("loss record is the last record", i + 1 < len(records)):
                check.eq("gate state record after the loss", lmode.decode(records[i + 1]),
                         dict(type="gate_state", time=edges[burst - 1].stamp & sc.TIME_MASK,
                              levels=edges[burst - 1].levels))
            env.log.info("loss record written at frame record %d of %d", i, len(records))
        sc.check_exact(check, bench, adjusted, stage, links, records)
        check.eq("LOST_OTHER register", await env.read(regs.LOST_OTHER), dropped)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        env.log.info("%d gate edges, %d gate tags written, LOST_OTHER %d", len(edges), len(tags),
                     stage[IDX["LOST_OTHER"]])
        check.finish()

    await watchdog(body(), 35000, "test_gate_edge_fifo_full")


@cocotb.test()
async def test_gate_edges_between_frames(dut):
    """Twenty-four gate edges in the dead time before a frame, then the arm and a gate edge 20 cycles after the frame
    start. The edges before the frame write nothing and hold no room in the gate-edge FIFO, so the edge inside the
    frame is written as a gate tag, nothing is lost, and the first record with gate levels carries the levels after
    the dead time."""
    env = Env(dut, seed=57)
    between = 24
    lead_cycles = 900

    async def body():
        bench, _, rng = await bench_up(env, 57)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Toggle the gates every 60 cycles with no frame armed
        base = env.cycle + 20
        for n in range(between):
            env.plan_gate(base + 60 * n, (n * 5 + 3) & 0xF)
        await env.wait_cycles(60 * between + 100)
        levels_between = env.gate_level
        env.log.info("%d gate edges between frames, levels 0x%x", between, levels_between)

        # Arm and change the gates 20 cycles after the start
        env.plan_gate(env.cycle + lead_cycles + 20, levels_between ^ 0xA)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=lead_cycles, frame_cycles=3000)
        check, prediction, stage, links = await full_check(bench, frame)

        # Expect one gate tag for the edge inside the frame and no loss
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & sc.TIME_MASK)]
        check.eq("gate edges presented before the frame", len(edges) - len(inside), between)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        check.eq("gate tag stamps", [t["time"] for t in tags], [e.stamp & sc.TIME_MASK for e in inside])
        check.eq("loss records", sum(1 for r in records if lmode.record_type(r) == lmode.LOSS), 0)
        check.eq("LOST_OTHER register", await env.read(regs.LOST_OTHER), 0)
        status = await env.read(regs.INT_STATUS)
        check.eq(f"LMODE_LOSS raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS, 0)

        # Check the levels of the first record that carries them against the dead-time edges
        carriers = [lmode.decode(r) for r in records if lmode.record_type(r) in (lmode.GATE_TAG, lmode.GATE_STATE)]
        if check.true("no record carries gate levels", len(carriers) > 0):
            check.eq("levels of the first gate record", carriers[0]["levels"], levels_between ^ 0xA)
            if carriers[0]["type"] == "gate_tag":
                check.eq("gates changed by the first gate tag", carriers[0]["changed"], 0xA)
        env.log.info("%d records, %d gate tags, LOST_OTHER %d", len(records), len(tags), stage[IDX["LOST_OTHER"]])
        check.finish()

    await watchdog(body(), 35000, "test_gate_edges_between_frames")


@cocotb.test()
async def test_descriptor_read_errors(dut):
    """The first three descriptor reads after an arm get SLVERR: their data are used, so the frame's records land
    as the model predicts, and each response is counted in LMODE_ERRORS and raises LMODE_ERROR."""
    env = Env(dut, seed=64)

    async def body():
        bench, _, rng = await bench_up(env, 64)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        armed = []
        given = []

        def error_filter(kind, address):
            if kind == "R" and armed and len(given) < 3:
                given.append(address)
                return True
            return False

        # Start the errors once the arm is accepted, so each one falls inside the frame
        traffic = point_and_line(bench, rng)

        def make(start, stop, first_time):
            armed.append(env.cycle)
            return traffic(start, stop, first_time)

        env.lmode.error_filter = error_filter
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3000)
        env.lmode.error_filter = None
        check, prediction, stage, _ = await full_check(bench, frame)
        ring_end = sc.RING_BASE + 16 * bench.cfg.ring_size
        check.eq("descriptor reads given SLVERR", len(given), 3)
        check.true(f"SLVERR given outside the ring: {[hex(a) for a in given]}",
                   all(sc.RING_BASE <= a < ring_end for a in given))
        check.eq("LMODE_ERRORS of three descriptor read errors", stage[IDX["LMODE_ERRORS"]], 3)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_ERROR not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_ERROR)
        env.log.info("descriptor reads at %s given SLVERR, %d records written", [hex(a) for a in given],
                     len(frame_records(bench, frame)))
        check.finish()

    await watchdog(body(), 30000, "test_descriptor_read_errors")


@cocotb.test()
async def test_ring_moved_between_frames(dut):
    """A new ring base, size and set of buffers written between two frames: the descriptors read ahead from the
    old ring are dropped, and the second frame's records land in the new buffers only, equal to the model."""
    env = Env(dut, seed=65)

    async def body():
        bench, check, rng = await bench_up(env, 65)
        reads = []
        check_ax = env.lmode._check_ax

        def logged(kind, ident, address, *rest):
            if kind == "AR":
                reads.append((env.cycle, address))
            check_ax(kind, ident, address, *rest)

        env.lmode._check_ax = logged

        # Run a frame on the first ring
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=2000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Take the last buffers, and wait for the block to read ahead in the old ring
        env.ring_task.cancel()
        await bench.ring.poll()
        old = bench.ring
        old_end = sc.RING_BASE + 16 * old.size
        await env.wait_cycles(600)
        ahead = [a for _, a in reads if sc.RING_BASE <= a < old_end]
        env.log.info("%d descriptor reads of the old ring, up to index %d returned", len(ahead), old.consumed)

        # Move the ring
        ring_base, buffer_base, size, length = 0x4000, 0x20000, 4, 256
        new = MovedRing(env, size, length, ring_base, buffer_base, old.consumed)
        new.install()
        await env.write(regs.RING_BASE_LO, ring_base)
        await env.write(regs.RING_SIZE, size)
        moved_at = env.cycle
        bench.ring = new
        env.ring_task = cocotb.start_soon(new.service())
        env.log.info("ring moved to 0x%x with %d buffers of %d bytes at cycle %d", ring_base, size, length, moved_at)

        # Run the second frame on the new ring
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, prediction, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        old_buffers = (sc.BUFFER_BASE, sc.BUFFER_BASE + old.size * old.length)
        stale = [(cycle, hex(address)) for cycle, address, _, _ in env.lmode.write_log
                 if cycle > moved_at and (old_buffers[0] <= address < old_buffers[1]
                                          or sc.RING_BASE <= address < old_end)]
        check.eq("writes to the old ring or its buffers after the move", stale, [])
        late_reads = [(cycle, hex(address)) for cycle, address in reads
                      if cycle > moved_at and sc.RING_BASE <= address < old_end]
        check.eq("reads of the old ring after the move", late_reads, [])
        check.true(f"only {len(new.buffers)} buffers of the new ring used", len(new.buffers) > size)
        env.log.info("second frame: %d records in %d buffers of the new ring", len(prediction.records),
                     len(new.buffers))
        check.finish()

    await watchdog(body(), 40000, "test_ring_moved_between_frames")


@cocotb.test()
async def test_idle_timeout_meets_record(dut):
    """Events reach list mode alone or in twos and threes, IDLE_TIMEOUT - 2 to IDLE_TIMEOUT + 2 cycles apart. A
    record that arrives in the cycle the idle count runs out goes into the buffer and starts the count again, and one
    a cycle later starts a new buffer, as the model groups them. Each idle buffer's status, and a padded last beat,
    are written only after the earliest cycle its idle count can run out."""
    env = Env(dut, seed=71)
    timeout = 64
    groups = [(timeout - 2,), (timeout - 1,), (timeout,), (timeout + 1,), (timeout + 2,), (timeout, timeout),
              (timeout, timeout + 1)]
    period = 600
    delay = 2500
    links = (0, 2)

    async def body():
        cfg = sc.Config(identity_time=True, idle_timeout=timeout, link_enable=0x5, watchdog_limit=500000, ring_size=16)
        bench, _, _ = await bench_up(env, 71, cfg)
        await env.write(regs.DELAY, delay)
        bench.settings.delay = delay
        watch = PortWatch(env)
        cpl = bench.scanner.crystals_per_link
        local = bench.scanner.columns + 5
        horizon = bench.cfg.horizon
        for link in links:
            env.auto_heartbeat[link] = False
        await env.wait_until(lambda: all(env.lanes[l].ptr >= len(env.lanes[l].words) and not env.lanes[l].valid
                                         for l in links), 400, "links quiet", step=1)

        # Place every trigger, each a heartbeat on both links that passes the floor over one pair
        base = env.cycle + 150
        triggers = []
        for index, gaps in enumerate(groups):
            cycle = base + 500 + period * index
            triggers.append([cycle])
            for gap in gaps:
                cycle += gap
                triggers[-1].append(cycle)
        end = triggers[-1][-1] + 300
        start = env.timebase_of_cycle(base + 150)
        stop = env.timebase_of_cycle(end)

        # Arm the frame
        number = await arm_next(bench, start, stop)
        assert env.cycle < base, f"arm took until cycle {env.cycle}, past the planned traffic at {base}"
        frame = sc.stream.Frame(start, stop, number)

        # Send each pair 30 cycles ahead of its trigger, and fillers every 150 cycles away from the groups
        packets = {link: [] for link in links}
        times = []
        for group in triggers:
            times.append([])
            for cycle in group:
                newest = env.timebase_of_cycle(cycle)
                time = newest - horizon - delay - 1600
                times[-1].append(time)
                for n, link in enumerate(links):
                    packets[link].append((cycle - 30, [(link * cpl + local, 420, time + 30 * n)]))
                    packets[link].append((cycle, newest))
        busy = [(group[0] - 120, group[-1] + 3) for group in triggers]
        for cycle in range(base, end + 150, 150):
            if not any(first <= cycle <= last for first, last in busy):
                for link in links:
                    packets[link].append((cycle, env.timebase_of_cycle(cycle)))
        for link in links:
            for cycle, payload in sorted(packets[link], key=lambda p: p[0]):
                if isinstance(payload, list):
                    words = lk.singles_packet(env.next_sequence(link), payload)
                else:
                    words = lk.heartbeat_packet(env.next_sequence(link), payload)
                env.queue_packet(link, words, cycle)
        env.log.info("%d groups of pairs planned from cycle %d, frame from cycle %d to %d", len(groups),
                     triggers[0][0], base + 150, end)

        # Let the frame close
        await env.wait_until(lambda: all(env.lanes[l].ptr >= len(env.lanes[l].words) for l in links), end - base +
                             2000, "end of the planned packets", step=16)
        for link in links:
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000)
        await env.wait_cycles(300)
        await bench.ring.poll()
        check, prediction, stage, _ = await full_check(bench, frame, exact_links=list(links))

        # Group the records by their buffers, against the model's grouping by trigger trailers
        found = {}
        for buffer in bench.ring.buffers:
            for record in buffer.records:
                if record and lmode.record_type(record) == lmode.EVENT:
                    found[lmode.decode(record)["time"]] = buffer
        outcomes = []
        lags = set()
        for group, group_times in zip(triggers, times):
            arrivals = [cycle + 2 for cycle in group]
            for link in links:
                missing = [c for c in arrivals if c not in watch.trailers[link]]
                check.eq(f"link {link}: triggers not taken in their planned cycles", missing, [])
            expected = lmode.idle_buffers(arrivals, timeout)
            buffers = [found.get(time & sc.TIME_MASK) for time in group_times]
            if not check.true(f"group {arrivals}: event missing from list mode", None not in buffers):
                continue
            seen = group_by_buffer([b.index for b in buffers])
            gaps = [b - a for a, b in zip(arrivals, arrivals[1:])]
            outcomes.append((gaps, seen))
            env.log.info("triggers %s cycles apart: buffers %s, the model %s", gaps, seen, expected)
            check.eq(f"buffers of records {gaps} cycles apart", seen, expected)

            # Time each idle buffer's writes against the trigger of its last record
            for members in seen:
                buffer = buffers[members[-1]]
                if not buffer.status & lmode.STATUS_IDLE:
                    continue
                trigger = arrivals[members[-1]]
                lines = range(buffer.address >> 5, (buffer.address + buffer.length) >> 5)
                writes = [cycle for cycle, _, line, _ in env.lmode.write_log if line in lines and cycle > base]
                if not check.true(f"buffer {buffer.index}: no data write seen", writes):
                    continue
                lags.add(max(writes) - (len(writes) - 1) - trigger)
                descriptor = sc.RING_BASE + 16 * (buffer.index % bench.ring.size)
                status_strobe = 0xF << (descriptor % 32 + 12)
                status = [cycle for cycle, _, line, strobe in env.lmode.write_log
                          if line == descriptor >> 5 and strobe == status_strobe and cycle >= max(writes)]
                if not check.true(f"buffer {buffer.index}: no status write seen", status):
                    continue
                expiry = trigger + IDLE_EXPIRY_LAG + timeout
                env.log.info("buffer %d: idle expiry from cycle %d, last data beat in %d, status in %d",
                             buffer.index, expiry, max(writes), status[0])
                check.true(f"buffer {buffer.index}: status written in cycle {status[0]}, not after the earliest "
                           f"idle expiry {expiry}", status[0] > expiry)
                if len(buffer.records) % 2:
                    check.true(f"buffer {buffer.index}: padded last beat written in cycle {max(writes)}, before the "
                               f"earliest idle expiry {expiry}", max(writes) >= expiry)
        env.log.info("data burst of each idle buffer after the trigger of its last record: %s cycles", sorted(lags))
        check.eq(f"cycles from the last record's trigger to its idle buffer's data burst {sorted(lags)}", len(lags), 1)
        check.true(f"no group placed a record exactly IDLE_TIMEOUT after another: {outcomes}",
                   any(timeout in gaps for gaps, _ in outcomes))
        check.finish()

    await watchdog(body(), 30000, "test_idle_timeout_meets_record")


@cocotb.test()
async def test_descriptor_ownership(dut):
    """The host holds each buffer a while with a trap descriptor in its slot, and writes the real descriptor just
    before it advances RING_CONSUMER, which trails the buffers taken by five and starts below zero, so the block
    owns three of eight descriptors. One buffer is held until the ring has run full and events are lost. No
    descriptor is read before the first arm, no record reaches the trap, and once the lost events are known every
    counter, record and histogram counter equals the model."""
    env = Env(dut, seed=74)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=8, buffer_length=256))
        bench.ring = TrapRing(env, 8, 256, hold=100, long_hold=2000, lag=5)
        watch = ReadWatch(env)
        check = sc.Checker(env.log)
        rng = np.random.default_rng(74)

        # Bring the block up by hand, to know the cycle before the first arm
        bench.ring.install()
        await env.reset()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()

        # Set RING_CONSUMER below zero, so the block owns its first three buffers and the writes cross 2^32
        await bench.ring.give_back()
        check.eq("RING_CONSUMER below zero", await env.read(regs.RING_CONSUMER), (-bench.ring.lag) & 0xFFFFFFFF)
        await env.wait_init_done()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        before_arm = env.cycle
        early = [cycle for cycle, _ in watch.lmode if cycle <= before_arm]
        check.eq("descriptor reads before the first arm", early, [])
        await bench.swap_frame()
        check.true("no descriptor read seen after the first arm", any(cycle > before_arm for cycle, _ in watch.lmode))

        # Hold the fourth buffer of the frame until the ring has run full
        bench.ring.long_index = bench.ring.consumed + 3
        frame = await bench.run_frame(lambda start, stop, first: bench.phantom(rng, max(first, start - 200_000),
                                                                               stop + 200_000, 10e6, 2e6)[0],
                                      rng, lead_cycles=900, frame_cycles=6000)
        sub, prediction, stage, links = await full_check(bench, frame, exact=False)
        check.errors += sub.errors
        watch.stop()
        lost = await check_with_loss(check, bench, frame, prediction, stage, links)
        check.true("no event lost with the ring full", sum(lost) > 0)
        trapped = [(cycle, line) for cycle, _, line, _ in env.lmode.write_log if in_region(line << 5, TRAP, 4096)]
        check.eq("list-mode writes to the trap", trapped, [])
        check.eq("buffers completed from the one held on, at the fullest", bench.ring.fullest,
                 bench.ring.size - bench.ring.lag)
        env.log.info("%d descriptor reads, %d buffers, at most %d held by the host, %d records in the frame, %d "
                     "prompt and %d delayed events lost", len(watch.lmode), len(bench.ring.buffers),
                     bench.ring.fullest, len(frame_records(bench, frame)), *lost)
        check.finish()

    await watchdog(body(), 60000, "test_descriptor_ownership")


@cocotb.test()
async def test_gate_edges_dropped_outside_frame(dut):
    """Bursts of 24 gate edges on consecutive cycles with no frame armed, and then between an arm and the frame
    start, overflow the gate-edge FIFO. Neither burst counts in LOST_OTHER or raises LMODE_LOSS. The host then holds
    the ring inside the frame, so events are lost, and the gate state record behind each loss record carries the
    levels of the last edge of the second burst, which was dropped but still updated the gate levels."""
    env = Env(dut, seed=86)

    async def body():
        bench, check, rng = await bench_up(env, 86, sc.Config(ring_size=2, buffer_length=128))
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        check.eq("LMODE_LOSS, LOST_OTHER and stage counter 24 after bring-up", await loss_state(env), (False, 0, 0))

        # Overflow the FIFO with no frame armed
        await gate_burst(env, env.cycle + 20, IDLE_LEVELS)
        check.eq("LMODE_LOSS, LOST_OTHER and stage counter 24 after the burst with no frame armed",
                 await loss_state(env), (False, 0, 0))
        seen = {}

        async def armed_burst_and_hold():
            # Overflow it again after the arm, then hold every buffer for a while inside the frame
            await gate_burst(env, first, ARMED_LEVELS)
            seen["status"] = await env.read(regs.STATUS)
            seen["loss"] = await loss_state(env)
            await env.wait_until(lambda: "start" in seen and env.timebase.now >= seen["start"] + 300_000, 4000,
                                 "a third of the frame", step=8)
            bench.ring.returning = False
            await env.wait_cycles(1000)
            bench.ring.returning = True
            await bench.ring.give_back()
            env.log.info("ring held from cycle %d to %d", env.cycle - 1000, env.cycle)

        def make(start, stop, first_time):
            seen["start"] = start
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 14e6, 2e6)[0]

        first = env.cycle + 300
        task = cocotb.start_soon(armed_burst_and_hold())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3500)
        await task
        check.eq("STATUS.ARMED and OPEN after the second burst", seen["status"] & (regs.ST_ARMED | regs.ST_OPEN),
                 regs.ST_ARMED)
        check.eq("LMODE_LOSS, LOST_OTHER and stage counter 24 after the burst before the start", seen["loss"],
                 (False, 0, 0))

        # Require both bursts outside the frame, then check the frame with its lost events
        edges = lmode.gate_edges(env.gate_samples)
        bursts = [e for e in edges if not frame.contains(e.stamp & TIME_MASK)]
        check.eq("gate edges outside the frame", [e.levels for e in bursts[-2 * GATE_BURST:]],
                 IDLE_LEVELS + ARMED_LEVELS)
        check.true("a gate edge inside the frame", all(not frame.contains(e.stamp & TIME_MASK) for e in edges))
        sub, prediction, stage, links = await full_check(bench, frame, exact=False)
        check.errors += sub.errors
        lost = await check_with_loss(check, bench, frame, prediction, stage, links)
        check.true("no event lost while the ring was held", sum(lost) > 0)
        states = [lmode.decode(r) for r in frame_records(bench, frame) if lmode.record_type(r) == lmode.GATE_STATE]
        check.true(f"gate state records {states} without the levels of the last dropped edge",
                   states and all(s["levels"] == ARMED_LEVELS[-1] for s in states))
        env.log.info("%d prompt and %d delayed events lost, %d gate state records with levels 0x%x", *lost,
                     len(states), ARMED_LEVELS[-1])
        check.finish()

    await watchdog(body(), 40000, "test_gate_edges_dropped_outside_frame")


@cocotb.test()
async def test_loss_counts_wrap(dut):
    """The host holds the ring inside a frame, and at the first dropped record the run's counts, LOST_PROMPT,
    LOST_DELAYED and the frame totals are preset as if 2^32 - 5 prompt and 2^32 - 1 delayed events had been lost
    before. The first loss record's counts and the LOST_* registers wrap modulo 2^32 and read the same as per-stage
    counters 22 and 23, while the frame close totals stay at 2^24 - 1. Everything else equals the model."""
    env = Env(dut, seed=87)

    async def body():
        bench, check, rng = await bench_up(env, 87, sc.Config(ring_size=2, buffer_length=128))
        seen = {}

        async def hold_ring():
            await env.wait_until(lambda: "start" in seen and env.timebase.now >= seen["start"] + 300_000, 4000,
                                 "a third of the frame", step=8)
            bench.ring.returning = False
            held = env.cycle
            seen["preset"] = await preset_loss_run(env)
            await wait_for_cycle(env, held + 1000)
            bench.ring.returning = True
            await bench.ring.give_back()
            env.log.info("ring held from cycle %d to %d", held, env.cycle)

        def make(start, stop, first_time):
            seen["start"] = start
            return bench.phantom(rng, max(first_time, start - 200_000), stop + 200_000, 14e6, 3e6)[0]

        task = cocotb.start_soon(hold_ring())
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=3500)
        await task

        # Predict the frame from the records written, with the preset added to the first run
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
                   not prediction.at_risk)
        records = frame_records(bench, frame)
        expected, lost = with_losses(prediction, records, frame, lmode.gate_edges(env.gate_samples))
        first = next(i for i, r in enumerate(expected) if lmode.record_type(r) == lmode.LOSS)
        run = lmode.decode(expected[first])
        expected[first] = lmode.loss_record((run["prompt"] + WRAP_PRESET[0]) & COUNTER_FIELD,
                                            (run["delayed"] + WRAP_PRESET[1]) & COUNTER_FIELD, run["other"],
                                            frame.number)
        close = next(i for i, r in enumerate(expected) if lmode.record_type(r) == lmode.FRAME_CLOSE)
        expected[close] = lmode.frame_close_record(frame.stop, frame.number, lmode.SAT24, lmode.SAT24)
        totals = [(preset + count) & COUNTER_FIELD for preset, count in zip(WRAP_PRESET, lost)]
        check.true(f"lost events {lost} do not take both counts past 2^32",
                   all(preset + count > COUNTER_FIELD for preset, count in zip(WRAP_PRESET, lost)))
        adjusted = with_records(prediction, expected, LOST_PROMPT=totals[0], LOST_DELAYED=totals[1], LOST_OTHER=0,
                                   RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                                   RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
        sc.check_exact(check, bench, adjusted, stage, links, records)

        # Read the loss registers beside the per-stage counters
        registers = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]
        counters = [await env.read(regs.stage_counter(IDX[name]))
                    for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER")]
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER", registers, totals + [0])
        check.eq("per-stage counters 22 to 24", counters, totals + [0])

        # Check the invariants with the frame's own losses
        own = list(stage)
        for name, preset in zip(("LOST_PROMPT", "LOST_DELAYED"), WRAP_PRESET):
            own[IDX[name]] = (own[IDX[name]] - preset) & COUNTER_FIELD
        sc.check_invariants(check, bench, own, links, records, bench.settings)
        sc.check_stats(check, bench, prediction, stage, links)
        sc.memory_violations(check, env)
        for problem in bench.ring.check_buffers():
            check.true(problem, False)
        env.log.info("lost %d prompt and %d delayed events after the preset at cycle %d; first loss record %s; "
                     "LOST registers %s", *lost, seen["preset"], lmode.decode(expected[first]), registers)
        check.finish()

    await watchdog(body(), 40000, "test_loss_counts_wrap")


@cocotb.test()
async def test_descriptor_ignored_bits(dut):
    """Descriptors with address bits 63:40 and 4:0 set, length bits 31:24 set and lengths that are not multiples of
    32, some below 32. Every buffer is filled to its rounded size or ends the frame, no beat lands past that size,
    and the frame equals the model."""
    env = Env(dut, seed=301)

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=len(JUNK_LENGTHS), buffer_length=SLOT_STRIDE))
        ring = JunkRing(env, list(JUNK_LENGTHS))
        bench.ring = ring
        await bench.bring_up()
        rng = np.random.default_rng(301)
        produced = await env.read(regs.RING_PRODUCER)
        env.log.info("descriptor sizes taken as %s bytes", [buffer_size(n) for n in JUNK_LENGTHS])

        # Run one frame of point and line sources
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        check, prediction, _, _ = await full_check(bench, frame)

        # Check the fill of every buffer of the frame
        buffers = [b for b in ring.buffers if b.index >= produced]
        check.true(f"only {len(buffers)} buffers used, fewer than two rounds of the ring", len(buffers) >= 16)
        for b in buffers:
            size = ring.size_of(b.index)
            if not b.status & lmode.STATUS_FRAME_END:
                check.eq(f"buffer {b.index} of size {size}: bytes written", b.bytes_written, size)
            check.eq(f"buffer {b.index} address", b.address, ring.buffer_address(b.index))

        # Check no data beat lands past the rounded size of its slot
        region = sc.BUFFER_BASE + SLOT_STRIDE * ring.size
        for cycle, address, line, _ in env.lmode.write_log:
            byte = line << 5
            if sc.BUFFER_BASE <= byte < region:
                slot, offset = divmod(byte - sc.BUFFER_BASE, SLOT_STRIDE)
                check.true(f"beat at 0x{byte:x} in cycle {cycle} lies {offset} bytes into slot {slot} of "
                           f"{buffer_size(JUNK_LENGTHS[slot])} bytes", offset < buffer_size(JUNK_LENGTHS[slot]))
        env.log.info("%d buffers in the frame holding %d records", len(buffers), len(prediction.records))
        check.finish()

    await watchdog(body(), 40000, "test_descriptor_ignored_bits")


@cocotb.test()
async def test_list_mode_read_ids_and_stray_data(dut):
    """Descriptor read data come back with ID 0x1B, which the block does not check, and the frame equals the model.
    Between frames an R beat with no read outstanding is dropped, counted in LMODE_ERRORS and raises LMODE_ERROR,
    and the next frame still equals the model. No list-mode write burst, of records or of the dump, is longer than
    16 beats."""
    env = Env(dut, seed=304)
    slave = env.lmode
    show_read = slave._show_read

    # Answer every descriptor read with a nonzero ID
    def show_with_id(cycle):
        show_read(cycle)
        if slave.r_on:
            slave.rid.value = DESCRIPTOR_RID

    slave._show_read = show_with_id

    # Log the length of every list-mode write burst
    lengths = []
    check_ax = slave._check_ax

    def check_with_length(kind, ident, address, length, *rest):
        if kind == "AW":
            lengths.append(length + 1)
        check_ax(kind, ident, address, length, *rest)

    slave._check_ax = check_with_length

    async def body():
        bench, check, rng = await bench_up(env, 304)
        reads = slave.reads
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.true(f"only {slave.reads - reads} descriptor reads in the frame", slave.reads - reads >= 4)
        check.eq("LMODE_ERRORS after reads with ID 0x1B", stage[sc.pipeline.STAGE["LMODE_ERRORS"]], 0)

        # Present a stray R beat between frames
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        before = await env.read(regs.stage_counter(sc.pipeline.STAGE["LMODE_ERRORS"]))
        await stray_list_mode_beat(env)
        await env.wait_cycles(20)
        after = await env.read(regs.stage_counter(sc.pipeline.STAGE["LMODE_ERRORS"]))
        check.eq("LMODE_ERRORS after one stray R beat", (after - before) & 0xFFFFFFFF, 1)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_ERROR not raised by the stray beat (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_LMODE_ERROR)

        # Zero the histograms and run the next frame on the same ring
        bench.zero_histograms()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors

        # Check the burst lengths of records, status, producer and dump writes
        check.true(f"list-mode write bursts of {max(lengths)} beats, more than 16", max(lengths) <= 16)
        check.true("no list-mode write burst of 16 beats, so the limit was not reached", 16 in lengths)
        env.log.info("%d list-mode write bursts of 1 to %d beats", len(lengths), max(lengths))
        check.finish()

    await watchdog(body(), 60000, "test_list_mode_read_ids_and_stray_data")


@cocotb.test()
async def test_time_tag_lost_on_full_ring(dut):
    """A frame of two tag periods with no link enabled meets a ring with room for two records. The frame open record
    and the first time tag fill it, the second tag is lost and counted as an other record, and the frame close
    record waits. Once the host returns the buffers, a loss record and a gate state record with the levels of an
    edge before the frame come ahead of the frame close record, and FRAME_DONE follows."""
    env = Env(dut, seed=309)
    levels = 0x5

    async def body():
        bench, check, _ = await bench_up(env, 309, sc.Config(ring_size=2, buffer_length=32))
        ring = bench.ring
        dump_limit = 20000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link)

        # Disable every link and change the gate levels between frames
        await env.write(regs.LINK_ENABLE, 0)
        bench.settings.link_enable = 0
        env.plan_gate(env.cycle + 5, levels)
        await env.wait_cycles(200)

        # Fill one buffer with a short frame and keep it, so the block owns one free buffer
        ring.returning = False
        start = env.timebase_of_cycle(env.cycle + 400)
        await no_link_arm(bench, start, start + 100_000)
        await env.wait_irq(regs.IRQ_FRAME_DONE, dump_limit)
        await env.wait_cycles(300)
        await ring.poll()
        env.log.info("short frame done, RING_PRODUCER %d, RING_CONSUMER %d", await env.read(regs.RING_PRODUCER),
                     await env.read(regs.RING_CONSUMER))

        # Arm the frame of two tag periods and wait while its close record is held
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase_of_cycle(env.cycle + 400)
        frame = await no_link_arm(bench, start, start + 2 * lmode.TAG_PERIOD + 1)
        await env.wait_cycles(3000)
        status = await env.read(regs.INT_STATUS)
        check.eq(f"FRAME_DONE and LMODE_LOSS while the close record waits (INT_STATUS 0x{status:x})",
                 status & (regs.IRQ_FRAME_DONE | regs.IRQ_LMODE_LOSS), regs.IRQ_LMODE_LOSS)
        held = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]
        env.log.info("frame %d waits for a buffer, LOST_* %s", frame.number, held)

        # Return the buffers and let the frame finish
        await ring.poll()
        ring.returning = True
        await ring.give_back()
        await env.wait_irq(regs.IRQ_FRAME_DONE, dump_limit)
        await env.wait_cycles(300)
        await ring.poll()

        # Compare with the model's records, cut where the ring ran out
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        expected, lost, other = lmode.held_close(prediction.records, 2, frame, levels)
        check.eq("model records of the frame", [lmode.record_type(r) for r in prediction.records],
                 [lmode.FRAME_OPEN, lmode.TIME_TAG, lmode.TIME_TAG, lmode.FRAME_CLOSE])
        check.eq("LOST_* while the close record waits", held, lost + [other])
        adjusted = with_records(prediction, expected, LOST_OTHER=other)
        records = frame_records(bench, frame)
        sc.check_exact(check, bench, adjusted, stage, links, records, exact_links=())
        sc.memory_violations(check, env)
        for problem in ring.check_buffers():
            check.true(problem, False)
        env.log.info("frame %d records %s", frame.number, [lmode.decode(r)["type"] for r in records])
        check.finish()

    await watchdog(body(), 60000, "test_time_tag_lost_on_full_ring")


@cocotb.test()
async def test_full_ring_idle_timeout(dut):
    """A ring of two 4-record buffers with a 60-cycle idle timeout, returned late twice in the frame, so buffers
    complete idle next to a full ring and records are lost. Events are an ordered subset of the model's, every
    buffer ends for exactly one reason, and the loss records, close totals and LOST_* agree."""
    env = Env(dut, seed=408)
    timeout = 60

    async def body():
        bench, check, rng = await bench_up(env, 408, sc.Config(ring_size=2, buffer_length=64,
                                                                idle_timeout=timeout))
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        produced = await env.read(regs.RING_PRODUCER)

        # Hold the ring twice in the frame
        async def hold_ring(begin, length):
            await env.wait_cycles(begin)
            bench.ring.returning = False
            env.log.info("host holds the ring at cycle %d", env.cycle)
            await env.wait_cycles(length)
            bench.ring.returning = True
            await bench.ring.give_back()
            env.log.info("host returns buffers at cycle %d", env.cycle)

        cocotb.start_soon(hold_ring(1600, 700))
        cocotb.start_soon(hold_ring(3000, 900))
        frame = await bench.run_frame(point_and_line(bench, rng, pair_rate=6e6), rng, lead_cycles=900,
                                      frame_cycles=3500)
        check_full, prediction, stage, _ = await full_check(bench, frame, exact=False)
        check.errors += check_full.errors
        records = frame_records(bench, frame)

        # Compare the events and the loss figures
        expected_events = [r for r in prediction.records if sc.lmode.record_type(r) == sc.lmode.EVENT]
        seen_events = [r for r in records if sc.lmode.record_type(r) == sc.lmode.EVENT]
        check_subset(check, "events", seen_events, expected_events)
        lost = [stage[IDX[name]] for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER")]
        check.eq("events written plus lost against the model", len(seen_events) + lost[0] + lost[1],
                 len(expected_events))
        check.true("no event lost, so the ring never filled", lost[0] + lost[1] > 0)
        losses = [sc.lmode.decode(r) for r in records if sc.lmode.record_type(r) == sc.lmode.LOSS]
        check.eq("loss record totals", [sum(d[k] for d in losses) for k in ("prompt", "delayed", "other")], lost)
        for address, value in zip((regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER), lost):
            check.eq(f"0x{address:04x} against the stage counter", await env.read(address), value)
        close = [sc.lmode.decode(r) for r in records if sc.lmode.record_type(r) == sc.lmode.FRAME_CLOSE]
        check.eq("frame close records", len(close), 1)
        if close:
            check.eq("frame close totals", (close[0]["lost_prompt"], close[0]["lost_delayed"]), tuple(lost[:2]))
        for i, r in enumerate(records):
            if sc.lmode.record_type(r) == sc.lmode.LOSS:
                check.true(f"loss record {i} not followed by a gate state record and one more record",
                           i + 2 < len(records) and sc.lmode.record_type(records[i + 1]) == sc.lmode.GATE_STATE)
                if i + 2 < len(records):
                    check.eq(f"gate state time after loss record {i}", sc.lmode.decode(records[i + 1])["time"],
                             records[i + 2] & TIME_MASK)

        # Check that each buffer ends for one reason
        buffers = [b for b in bench.ring.buffers if b.index >= produced]
        idle = 0
        for b in buffers:
            end = bool(b.status & sc.lmode.STATUS_FRAME_END)
            went_idle = bool(b.status & sc.lmode.STATUS_IDLE)
            full = b.bytes_written == b.length
            idle += went_idle
            check.true(f"buffer {b.index}: frame end {end}, idle {went_idle}, {b.bytes_written} of {b.length} "
                       "bytes", (end or went_idle or full) and not (went_idle and (end or full)))
            check.true(f"buffer {b.index} completed empty", b.bytes_written >= 16)
        check.true(f"only {idle} buffers completed idle", idle >= 2)
        status = await env.read(regs.INT_STATUS)
        check.true(f"LMODE_LOSS and BUFFER_DONE not both set (INT_STATUS 0x{status:x})",
                   status & regs.IRQ_LMODE_LOSS and status & regs.IRQ_BUFFER_DONE)
        env.log.info("%d buffers, %d idle, %d events written, lost %s, %d loss records", len(buffers), idle,
                     len(seen_events), lost, len(losses))
        check.finish()

    await watchdog(body(), 40000, "test_full_ring_idle_timeout")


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


@cocotb.test()
async def test_stress_small_ring_seed_19(dut):
    """Back-to-back frames as above on a ring of four 256-byte buffers that the host holds now and then, so records
    are lost and frame close records wait for a buffer, seed 19."""
    await stress(dut, 19, ring_size=4, buffer_length=256, holds=True)


@cocotb.test()
async def test_loss_totals_saturate(dut):
    """The frame loss totals of the frame close record stop at 2^24 - 1, while LOST_PROMPT and LOST_DELAYED count
    on past it.

    The totals are preset through the simulator, because 2^24 lost events take far too long to simulate. The
    preset is made after the frame open record has left in its own buffer and before the first single of the
    frame is stamped, when no record can be lost or written. It sets the two frame totals behind the frame close
    record (bx_lmode_place frame_lost_prompt_q, frame_lost_delayed_q) and the LOST_PROMPT and LOST_DELAYED
    counters (bx_lmode counters_q 2 and 3), and the model starts from the same values. The host then holds every
    buffer, the ring runs full and the rest of the frame is lost, and the frame close record waits for one
    returned buffer."""
    env = Env(dut, seed=82)
    ring_size, length, idle = 4, 128, 600
    per_buffer = length // lmode.RECORD_BYTES

    async def body():
        bench, check, rng = await bench_up(env, 82, sc.Config(ring_size=ring_size, buffer_length=length,
                                                               idle_timeout=idle))

        # Take every buffer back, then stop returning them
        await bench.ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        check.eq("RING_CONSUMER before the frame", await env.read(regs.RING_CONSUMER), first)
        bench.ring.returning = False
        taken = len(bench.ring.buffers)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Arm a frame whose singles start 2,500 cycles after its start
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + int(5000 * CLOCK_LSB)
        quiet_end = start + int(2500 * CLOCK_LSB)
        number = await arm_next(bench, start, stop)
        events = bench.phantom(rng, quiet_end, stop + 200_000, 16e6, 2e6)[0]
        bench.last_events = events
        bench.plan(events, rng, env.cycle + 2, env.cycle + 900 + 5000 + 600)
        frame = sc.stream.Frame(start, stop, number)

        # Wait for the idle timeout to complete the buffer of the frame open record
        await env.wait_until(lambda: bench.ring.consumed != first, 4000, "frame open buffer", step=16)
        opened = bench.ring.buffers[taken]
        check.eq("records of the first buffer", [lmode.record_type(r) for r in opened.records], [lmode.FRAME_OPEN])
        first_stamp = min(e.time for e in events)
        check.true(f"preset at time base 0x{env.timebase.now:x}, not before the first stamp 0x{first_stamp:x}",
                   env.timebase.now < first_stamp)

        # Preset the loss totals of the frame
        place = lmode_flop(dut, "u_place")
        counters = lmode_flop(dut, "counters_q")
        totals = (place.frame_lost_prompt_q, place.frame_lost_delayed_q)
        raw = int(counters.value)
        check.eq("frame loss totals before the preset", [int(t.value) for t in totals], [0, 0])
        check.eq("LOST_PROMPT and LOST_DELAYED flops before the preset", [counter_field(raw, 2),
                                                                          counter_field(raw, 3)], [0, 0])
        for total, value in zip(totals, LOSS_PRESET):
            total.value = value
        for index, value in ((2, LOSS_PRESET[0]), (3, LOSS_PRESET[1])):
            raw = raw & ~(INDEX_MASK << 32 * index) | value << 32 * index
        counters.value = raw
        preset_at = env.cycle
        await env.wait_cycles(2)
        check.eq("frame loss totals after the preset", [int(t.value) for t in totals], list(LOSS_PRESET))
        check.eq("LOST_PROMPT and LOST_DELAYED after the preset",
                 [await env.read(regs.LOST_PROMPT), await env.read(regs.LOST_DELAYED)], list(LOSS_PRESET))
        env.log.info("loss totals preset to %s at cycle %d, time base 0x%x, first stamp 0x%x",
                     [hex(v) for v in LOSS_PRESET], preset_at, env.timebase.now, first_stamp)

        # Let the ring run full and the frame close record wait for a buffer
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(4000)
        await bench.ring.poll()
        status = await env.read(regs.INT_STATUS)
        check.eq("FRAME_DONE while the frame close record waits", status & regs.IRQ_FRAME_DONE, 0)
        check.true(f"LMODE_LOSS not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_LMODE_LOSS)
        check.eq("RING_PRODUCER with the ring full", await env.read(regs.RING_PRODUCER),
                 (first + ring_size) & INDEX_MASK)
        held_lost = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)]

        # Return one buffer for the frame close record
        await env.write(regs.RING_CONSUMER, (first + 1) & INDEX_MASK)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        await env.wait_cycles(300)
        await bench.ring.poll()

        # Predict the frame from the preset totals
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
                   not prediction.at_risk)
        written = 1 + (ring_size - 1) * per_buffer
        expected, lost, other = lmode.held_close(prediction.records, written, frame, 0, LOSS_PRESET)
        totals_lost = [preset + count for preset, count in zip(LOSS_PRESET, lost)]
        for name, total in zip(("prompt", "delayed"), totals_lost):
            check.true(f"{name} loss total {total} does not pass 2^24 - 1", total > lmode.SAT24)
        adjusted = with_records(prediction, expected, LOST_PROMPT=totals_lost[0], LOST_DELAYED=totals_lost[1],
                                LOST_OTHER=other,
                                RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                                RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
        records = frame_records(bench, frame)
        sc.check_exact(check, bench, adjusted, stage, links, records)

        # Check the invariants with the frame's own losses
        own = list(stage)
        own[IDX["LOST_PROMPT"]] -= LOSS_PRESET[0]
        own[IDX["LOST_DELAYED"]] -= LOSS_PRESET[1]
        sc.check_invariants(check, bench, own, links, records, bench.settings)
        sc.check_stats(check, bench, prediction, stage, links)
        sc.memory_violations(check, env)
        for problem in bench.ring.check_buffers():
            check.true(problem, False)

        # Check the loss registers while the close waited and after frame done
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER while the close waited", held_lost, totals_lost + [other])
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER after frame done",
                 [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED, regs.LOST_OTHER)],
                 totals_lost + [other])

        # Check the buffers of the frame against the ring model
        ring = lmode.DescriptorRing(ring_size, first)
        ring.complete(expected[:1], idle=True)
        ring.fill(expected[1:written], per_buffer, frame_end=False)
        ring.complete(expected[written:], frame_end=True)
        check.eq("buffer indices and status words of the frame",
                 [(b.index, b.status) for b in bench.ring.buffers[taken:]],
                 [(index, status) for index, status, _ in ring.completed])
        check.eq("RING_PRODUCER after frame done", await env.read(regs.RING_PRODUCER), ring.producer)
        close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
        env.log.info("lost %d prompt, %d delayed and %d other records; frame close totals %s; LOST registers %s",
                     lost[0], lost[1], other, [(d["lost_prompt"], d["lost_delayed"]) for d in close],
                     totals_lost)

        # Return the rest of the ring
        bench.ring.returning = True
        await bench.ring.give_back()
        check.finish()

    await watchdog(body(), 45000, "test_loss_totals_saturate")


@cocotb.test()
async def test_descriptor_index_wrap(dut):
    """The block's descriptor index counts modulo 2^32 across the wrap: buffers 2^32 - 2 to 3 land in their slots
    with their status words, the producer index and RING_PRODUCER wrap to zero and on, and with RING_CONSUMER at
    2^32 - 1 the block fills the four buffers it owns, reads no fifth descriptor and writes no held buffer until
    RING_CONSUMER passes zero.

    The index is preset through the simulator, because 2^32 buffers take far too long to simulate. The preset is
    made after reset and before the first frame arm, when the block has read no descriptor and written no buffer,
    into every flop that holds the index (INDEX_FLOPS, below bx_lmode), and the model starts from the same index."""
    env = Env(dut, seed=83)
    ring_size, length = 4, 128
    per_buffer = length // lmode.RECORD_BYTES

    async def body():
        bench = sc.Bench(env, sc.Config(ring_size=ring_size, buffer_length=length))
        watch = ReadWatch(env)
        check = sc.Checker(env.log)
        rng = np.random.default_rng(83)
        ring_lines = set(range(sc.RING_BASE >> 5, (sc.RING_BASE + 16 * ring_size + 31) >> 5))

        # Bring the block up by hand, to preset the index before the first arm
        bench.ring.install()
        await env.reset()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()
        await env.wait_init_done()
        check.eq("descriptor reads before the first arm", watch.lmode, [])
        check.eq("RING_PRODUCER after reset", await env.read(regs.RING_PRODUCER), 0)
        flops = [lmode_flop(dut, path) for path in INDEX_FLOPS]
        check.eq("descriptor index flops after reset", [int(f.value) for f in flops], [0] * len(flops))

        # Preset the index, and start the host's ring from it
        for flop in flops:
            flop.value = FIRST_INDEX
        bench.ring.consumed = FIRST_INDEX
        env.memory.write(sc.PRODUCER_ADDRESS, FIRST_INDEX.to_bytes(4, "little"))
        await env.write(regs.RING_CONSUMER, FIRST_INDEX)
        check.eq("descriptor index flops after the preset", [int(f.value) for f in flops],
                 [FIRST_INDEX] * len(flops))
        check.eq("RING_PRODUCER after the preset", await env.read(regs.RING_PRODUCER), FIRST_INDEX)
        env.log.info("descriptor index preset to 0x%08x at cycle %d", FIRST_INDEX, env.cycle)
        ring = lmode.DescriptorRing(ring_size, FIRST_INDEX)
        env.ring_task = cocotb.start_soon(bench.ring.service())

        # Run the swap frame, whose open and close records take the first buffer
        await bench.swap_frame()
        await env.wait_cycles(300)
        await bench.ring.poll()
        swap_records = bench.ring.records()
        check.eq("records of the swap frame", [lmode.record_type(r) for r in swap_records],
                 [lmode.FRAME_OPEN, lmode.FRAME_CLOSE])
        ring.complete(swap_records, frame_end=True)

        # Hold every buffer from here, so the block owns 2^32 - 1 to 2
        first = await env.read(regs.RING_PRODUCER)
        check.eq("RING_PRODUCER after the swap frame", first, ring.producer)
        check.eq("RING_CONSUMER after the swap frame", await env.read(regs.RING_CONSUMER), first)
        bench.ring.returning = False
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Arm a frame with more records than the ring holds
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + int(3000 * CLOCK_LSB)
        number = bench.frame_number
        bench.frame_number += 1
        bench.released_at_arm = await bench.released()
        bench.errors_at_arm = (env.hist.errors(), env.lmode.errors())
        for address, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                               (regs.FRAME_STOP_LO, stop & 0xFFFFFFFF), (regs.FRAME_STOP_HI, stop >> 32 & 0xFFFF),
                               (regs.FRAME_NUMBER, number)):
            await env.write(address, value)
        arm_cycle = env.cycle
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        check.eq("ARM_ERROR of the frame", await env.read(regs.ARM_ERROR), 0)
        bench.marks = env.marks()
        events = bench.phantom(rng, max(env.timebase_of_cycle(env.cycle + 52), start - 200_000), stop + 200_000,
                               16e6, 2e6)[0]
        bench.last_events = events
        bench.plan(events, rng, env.cycle + 2, env.cycle + 4500)
        frame = sc.stream.Frame(start, stop, number)
        env.log.info("frame %d armed at cycle %d with %d descriptors owned from 0x%08x", number, arm_cycle,
                     ring_size, first)

        # Wait well past the close with the ring full
        await env.wait_until(env.links_idle, 20000, "end of link traffic")
        await env.wait_cycles(4000)
        await bench.ring.poll()
        status = await env.read(regs.INT_STATUS)
        check.eq("FRAME_DONE while the frame close record waits", status & regs.IRQ_FRAME_DONE, 0)
        check.eq("RING_PRODUCER with the ring full", await env.read(regs.RING_PRODUCER),
                 (first + ring_size) & INDEX_MASK)
        check.eq("producer index in memory with the ring full", bench.ring.produced(),
                 (first + ring_size) & INDEX_MASK)
        held = [b for b in bench.ring.buffers if b.index in {(first + i) & INDEX_MASK for i in range(ring_size)}]
        check.eq("buffers held by the host", [b.index for b in held],
                 [(first + i) & INDEX_MASK for i in range(ring_size)])

        # Check the block read no fifth descriptor and wrote no held buffer
        returned_at = env.cycle
        reads = [address for cycle, address in watch.lmode if cycle > arm_cycle]
        check.true(f"{len(reads)} descriptor reads after the arm with {ring_size} descriptors owned",
                   len(reads) <= ring_size)
        for b in held:
            data = env.memory.read(b.address, b.length)
            check.eq(f"records of held buffer 0x{b.index:08x} before its return",
                     [int.from_bytes(data[i:i + 16], "little") for i in range(0, b.length, 16)], b.records)
            slot = sc.RING_BASE + 16 * ring.slot(b.index)
            check.eq(f"descriptor of held buffer 0x{b.index:08x} as the host rewrote it",
                     env.memory.read(slot, 16), lmode.descriptor(bench.ring.buffer_address(b.index), length))

        # Return one buffer, which moves RING_CONSUMER to zero
        await env.write(regs.RING_CONSUMER, (first + 1) & INDEX_MASK)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(4, bench.scanner.crystals_per_link))
        await env.wait_cycles(300)
        await bench.ring.poll()
        later = [address for cycle, address in watch.lmode if cycle > returned_at]
        check.true("no descriptor read after the return", len(later) > 0)
        for cycle, address in watch.lmode:
            check.true(f"descriptor read of 0x{address:x} at cycle {cycle} outside the ring", address >> 5 in ring_lines)

        # Compare the frame with the model cut at the ring capacity
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        check.true(f"stimulus left {len(prediction.at_risk)} singles whose outcome depends on timing",
                   not prediction.at_risk)
        capacity = ring_size * per_buffer
        expected, lost, other = lmode.held_close(prediction.records, capacity, frame, 0)
        check.true(f"model has {len(prediction.records)} records, too few to fill {capacity}",
                   len(prediction.records) > capacity + 8)
        adjusted = with_records(prediction, expected, LOST_PROMPT=lost[0], LOST_DELAYED=lost[1], LOST_OTHER=other,
                                RECORDS_PROMPT=prediction.stage[IDX["RECORDS_PROMPT"]] - lost[0],
                                RECORDS_DELAYED=prediction.stage[IDX["RECORDS_DELAYED"]] - lost[1])
        records = frame_records(bench, frame)
        sc.check_exact(check, bench, adjusted, stage, links, records)
        sc.check_invariants(check, bench, stage, links, records, bench.settings)
        sc.check_stats(check, bench, prediction, stage, links)
        sc.memory_violations(check, env)
        for problem in bench.ring.check_buffers():
            check.true(problem, False)

        # Check the indices, slots and status words of every buffer against the ring model
        ring.fill(expected[:capacity], per_buffer, frame_end=False)
        ring.complete(expected[capacity:], frame_end=True)
        check.eq("buffer indices and status words", [(b.index, b.status) for b in bench.ring.buffers],
                 [(index, status) for index, status, _ in ring.completed])
        check.eq("buffer records", [[r for r in b.records if r] for b in bench.ring.buffers[1:]],
                 [chunk for _, _, chunk in ring.completed[1:]])
        check.eq("RING_PRODUCER after frame done", await env.read(regs.RING_PRODUCER), ring.producer)
        check.eq("producer index in memory after frame done", bench.ring.produced(), ring.producer)
        indices = [index for index, _, _ in ring.completed]
        check.true(f"buffer indices {[hex(i) for i in indices]} do not pass 2^32", 0 in indices)
        env.log.info("buffers 0x%08x to 0x%08x completed, %d descriptor reads with %d owned, %d records lost",
                     indices[0], indices[-1], len(reads), ring_size, sum(lost) + other)

        # Return the rest of the ring
        bench.ring.returning = True
        await bench.ring.give_back()
        check.finish()

    await watchdog(body(), 45000, "test_descriptor_index_wrap")


@cocotb.test()
async def test_gate_edge_before_far_start(dut):
    """A frame armed without CONTROL.SWAP with its start 2^47 + 2^30 LSB ahead of the time base, which the arm
    check allows, and a gate edge just after the arm. The edge is stamped before the start and outside the frame,
    so it only updates the gate levels, and the three edges stamped inside the frame are written as gate tags, as
    the model gives them."""
    env = Env(dut, seed=84)

    async def body():
        bench, check, _ = await bench_up(env, 84, swap_frame=False)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)

        # Arm the frame far ahead, then change the gates before its start
        lead = (1 << 47) + (1 << 30)
        start = (env.timebase.now + lead) & TIME_MASK
        stop = (start + int(3000 * CLOCK_LSB)) & TIME_MASK
        number = bench.frame_number
        bench.frame_number += 1
        await bench.arm(start, stop, number)
        env.plan_gate(env.cycle + 30, 0x1)
        await env.wait_cycles(100)
        check.eq("STATUS after the edge before the start", await env.read(regs.STATUS) & regs.ST_ARMED,
                 regs.ST_ARMED)

        # Bring the time base to about 2,500 cycles before the start, in two steps below 2^47
        await jump_quiet(env, 1 << 46)
        remaining = (start - env.timebase.now) & TIME_MASK
        await jump_quiet(env, remaining - (3000 * 326))
        remaining = (start - env.timebase.now) & TIME_MASK
        check.true(f"time base 0x{remaining:x} LSB before the start after the jumps", remaining < 4000 * 326)
        first = env.cycle + int(remaining / CLOCK_LSB)
        env.log.info("frame %d starts near cycle %d", number, first)

        # Change the gates three times inside the frame
        for offset, levels in ((600, 0x3), (1300, 0x2), (2100, 0x6)):
            env.plan_gate(first + offset, levels)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 40000)
        await env.wait_cycles(300)
        await bench.ring.poll()

        # Compare the frame's records with the model
        frame = sc.stream.Frame(start, stop, number)
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        check.eq("gate edges in all", len(edges), 4)
        check.eq("gate edges inside the frame", len(inside), 3)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        env.log.info("%d records, %d gate tags", len(records), len(tags))
        check.eq("gate tags written", len(tags), len(inside))
        check.eq("frame records", records, lmode.frame_records(frame, [], edges=edges))
        stage, _ = await bench.read_counters()
        check.eq("LOST_OTHER", stage[IDX["LOST_OTHER"]], 0)
        check.finish()

    await watchdog(body(), 60000, "test_gate_edge_before_far_start")


@cocotb.test()
async def test_gate_edge_after_early_open(dut):
    """The time base is held 500 LSB before the start of an armed frame, and singles calibrated up to 1023 LSB ahead
    of it open the frame. A gate edge in that held time is stamped before the start, so it only updates the gate
    levels, and the three edges stamped inside the frame once the time base runs again are written as gate tags."""
    env = Env(dut, seed=86)

    async def body():
        bench, check = await stepped_bench_up(env, sc.Config(horizon=1, identity_time=True))
        cpl = bench.scanner.crystals_per_link

        # Arm a frame the shortest lead ahead of the held time base
        await quiet_links(env)
        env.timebase.held = True
        held = env.timebase.now
        start = held + regs.ARM_LEAD_MIN
        stop = start + FRAME_LENGTH
        number = bench.frame_number
        bench.frame_number += 1
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        await bench.arm(start, stop, number)
        frame = sc.stream.Frame(start, stop, number)

        # Step the held time base to 500 LSB before the start and open the frame with singles calibrated past it
        early = start - 500
        env.timebase.steps[env.cycle + 1] = (early, True)
        await env.wait_cycles(4)
        first = env.cycle + 2
        for link in range(env.links):
            for words in ramp_packets(env, cpl, link, early):
                env.queue_packet(link, words, first)
        await env.wait_cycles(400)
        check.eq("time base while the frame opens", env.timebase.now, early)
        check.eq("STATUS.OPEN with the time base before the start", await env.read(regs.STATUS) & regs.ST_OPEN,
                 regs.ST_OPEN)

        # Change the gates before the start, then three times inside the frame once the time base runs
        env.plan_gate(env.cycle + 10, 0x1)
        await env.wait_cycles(100)
        env.timebase.held = False
        for link in range(env.links):
            env.auto_heartbeat[link] = True
        env.wake_lanes()
        for offset, levels in ((40_000, 0x3), (120_000, 0x2), (200_000, 0x6)):
            env.plan_gate(env.cycle + int((start + offset - env.timebase.now) / CLOCK_LSB), levels)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(env.links, cpl))
        await env.wait_cycles(300)
        await bench.ring.poll()

        # Require a gate tag for each edge inside the frame, as the model writes them
        edges = lmode.gate_edges(env.gate_samples)
        inside = [e for e in edges if frame.contains(e.stamp & TIME_MASK)]
        check.eq("gate edges in all", len(edges), 4)
        check.eq("gate edges inside the frame", len(inside), 3)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        expected = [lmode.decode(r) for r in lmode.frame_records(frame, [], edges=edges)
                    if lmode.record_type(r) == lmode.GATE_TAG]
        env.log.info("%d records, %d gate tags", len(records), len(tags))
        check.eq("gate tags", tags, expected)
        stage, _ = await bench.read_counters()
        check.eq("LOST_OTHER", stage[IDX["LOST_OTHER"]], 0)
        check.finish()

    await watchdog(body(), 60000, "test_gate_edge_after_early_open")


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


FILL = 0xA5


class FilledRing(sc.RingHost):
    """Host that fills every buffer it hands to the block with a byte pattern, and checks the zero record that
    pads a buffer ending on half a beat."""

    def __init__(self, env, size, length):
        super().__init__(env, size, length)
        self.problems = []
        self.padded = 0

    def fill(self, index):
        self.env.memory.write(self.buffer_address(index), bytes([FILL]) * self.length)

    def install(self):
        super().install()
        for index in range(self.size):
            self.fill(index)

    async def poll(self):
        memory = self.env.memory
        produced = self.produced()
        if produced == self.consumed:
            return
        while self.consumed != produced:
            buffer = lmode.read_buffer(memory.read, self.ring_base, self.size, self.consumed)
            count = buffer.bytes_written // lmode.RECORD_BYTES
            if count % 2 and count * lmode.RECORD_BYTES < self.length:
                self.padded += 1
                pad = memory.read(buffer.address + count * lmode.RECORD_BYTES, lmode.RECORD_BYTES)
                if pad != bytes(lmode.RECORD_BYTES):
                    self.problems.append(f"buffer {buffer.index}: pad record after {count} records is {pad.hex()}")
            self.buffers.append(buffer)
            self.fill(self.consumed)
            memory.write(self.ring_base + 16 * (self.consumed % self.size), self.descriptor(self.consumed))
            self.consumed = (self.consumed + 1) & 0xFFFFFFFF
        if self.returning:
            await self.give_back()


@cocotb.test()
async def test_descriptor_wait_after_arm(dut):
    """Descriptor ring: at every arm the descriptors read ahead are read again, and while an owned descriptor is
    being read the input waits for that read. The list-mode read latency is raised to 1,200 cycles before an arm
    whose frame opens about 100 cycles later, so the frame open record and the first events reach list mode
    before the block knows a buffer. Nothing is lost, and the frame equals the model. Each descriptor read is a
    single beat of a slot of the ring. Buffers are filled with a pattern, and every buffer that ends on half a beat
    has its zero pad record in memory (Descriptor ring)."""
    env = Env(dut, seed=811)
    latency = 1200

    async def body():
        cfg = sc.Config(ring_size=64, buffer_length=256, idle_timeout=40)
        bench = sc.Bench(env, cfg)
        bench.ring = FilledRing(env, cfg.ring_size, cfg.buffer_length)
        await bench.bring_up()
        check = sc.Checker(env.log)
        rng = np.random.default_rng(811)
        await env.wait_cycles(400)
        await bench.ring.poll()
        log = PortLog(env)

        # Slow the descriptor reads and arm a frame that opens at once
        env.lmode.latency = latency
        frame, before = await arm_and_plan(bench, rng, point_and_line(bench, rng, pair_rate=6e6), 100, 5000)
        await env.wait_until(lambda: any(cycle > before for cycle, _, _ in log.lmode_ar), 400,
                             "descriptor read after the arm", step=1)
        first_read = next(cycle for cycle, _, _ in log.lmode_ar if cycle > before)
        await env.wait_until(lambda: any(cycle >= first_read for cycle in log.lmode_r), latency + 400,
                             "descriptor data after the arm", step=1)
        returned_at = env.cycle
        returned_time = env.timebase.now
        env.log.info("first descriptor read after the arm at cycle %d, data back by cycle %d", first_read,
                     returned_at)
        await finish_frame(bench, frame, latency + 60000)
        log.stop()

        # Check the reads after the arm
        buffer_lines = range(sc.BUFFER_BASE >> 5, (sc.BUFFER_BASE + cfg.ring_size * cfg.buffer_length) >> 5)
        first_data = next((cycle for cycle, line in log.write_beats() if cycle > before and line in buffer_lines),
                          None)
        check.true("no buffer written after the arm", first_data is not None)
        check.true(f"buffer data written at cycle {first_data}, before the descriptor read of cycle {first_read}",
                   first_data is None or first_data > first_read)
        ring_end = sc.RING_BASE + 16 * cfg.ring_size
        for cycle, address, length in log.lmode_ar:
            check.true(f"descriptor read at cycle {cycle}: address 0x{address:x} length {length + 1} is not one beat "
                       f"of the ring", length == 0 and address % 32 == 0 and sc.RING_BASE <= address < ring_end)

        # Check that records were waiting for the read
        prediction = bench.predict(frame)
        events = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
        ready = returned_time - bench.cfg.horizon - 100_000
        waiting = sum(1 for r in events if sc.unbounded(env, r & TIME_MASK) < ready)
        env.log.info("%d of %d events were due at list mode before the descriptor came back", waiting, len(events))
        check.true(f"only {waiting} events reached list mode while the descriptor was read", waiting >= 5)

        # Compare the frame and the pad records
        sub, prediction, stage, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.eq("LOST_PROMPT, LOST_DELAYED and LOST_OTHER",
                 [stage[IDX[name]] for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER")], [0, 0, 0])
        for problem in bench.ring.problems:
            check.true(problem, False)
        check.true("no buffer ended on half a beat", bench.ring.padded > 0)
        env.log.info("%d buffers, %d of them padded", len(bench.ring.buffers), bench.ring.padded)
        check.finish()

    await watchdog(body(), 80000, "test_descriptor_wait_after_arm")


@cocotb.test()
async def test_descriptor_wait_after_return(dut):
    """Descriptor ring: while an owned descriptor is being read after a buffer is returned to a full ring, the
    input waits for that read. A ring of eight 256-byte buffers runs full in a frame and events are lost. The
    list-mode read latency is raised to 1,500 cycles and six buffers are returned, room for every record that
    waits. Once the block has seen the
    RING_CONSUMER write, which is no later than the cycle after its response, no further event is lost, so LOST_*
    read after that response stay at their value to the end of the frame, and the loss record holds that count.
    The events written are an ordered subset of the model's, and written and lost events add up to it."""
    env = Env(dut, seed=815)
    latency = 1500

    async def body():
        bench, check, rng = await bench_up(env, 815, sc.Config(ring_size=8, buffer_length=256))
        ring = bench.ring
        await env.wait_cycles(400)
        await ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        ring.returning = False
        log = PortLog(env)

        # Run the ring full and lose events
        frame, _ = await arm_and_plan(bench, rng, point_and_line(bench, rng), 400, 12000)
        await env.wait_until(lambda: ring.produced() == first + 8, 8000, "ring full", step=8)
        await env.wait_cycles(600)
        await ring.poll()
        lost_full = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED)]
        check.true(f"no event lost with the ring full (LOST_* {lost_full})", sum(lost_full) > 0)

        # Return six buffers while descriptor reads take 1,500 cycles
        env.lmode.latency = latency
        await env.write(regs.RING_CONSUMER, first + 6)
        returned_at = env.cycle
        returned_time = env.timebase.now
        lost_seen = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED)]
        await env.wait_until(lambda: any(cycle >= returned_at for cycle, _, _ in log.lmode_ar), 400,
                             "descriptor read after the return", step=1)
        env.lmode.latency = 120
        read_at = next(cycle for cycle, _, _ in log.lmode_ar if cycle >= returned_at)
        await env.wait_until(lambda: any(cycle >= read_at for cycle in log.lmode_r), latency + 400,
                             "descriptor data after the return", step=1)
        data_time = env.timebase.now
        env.log.info("six buffers returned at cycle %d, descriptor read at %d, data back by %d, LOST_* %s", returned_at,
                     read_at, env.cycle, lost_seen)

        # Return every buffer from now on, and finish the frame
        await env.wait_cycles(200)
        await ring.poll()
        ring.returning = True
        await ring.give_back()
        await finish_frame(bench, frame, 60000)
        log.stop()

        # Check that events reached list mode during the read and none was lost
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        events = [r for r in prediction.records if lmode.record_type(r) == lmode.EVENT]
        waiting = sum(1 for r in events
                      if returned_time < sc.unbounded(env, r & TIME_MASK) < data_time - bench.cfg.horizon - 100_000)
        env.log.info("%d events reached list mode while the descriptor was read", waiting)
        check.true(f"only {waiting} events reached list mode while the descriptor was read", waiting >= 5)
        lost = [stage[IDX[name]] for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER")]
        check.eq("LOST_PROMPT and LOST_DELAYED at frame end vs after the return", lost[:2], lost_seen)
        records = frame_records(bench, frame)
        losses = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.LOSS]
        check.eq("loss records of the frame", [(r["prompt"], r["delayed"]) for r in losses], [tuple(lost_seen)])
        sc.check_invariants(check, bench, stage, links, records, bench.settings)
        check_loss_accounts(check, frame, records, prediction.records, lost)
        sc.memory_violations(check, env)
        for problem in ring.check_buffers():
            check.true(problem, False)
        check.finish()

    await watchdog(body(), 80000, "test_descriptor_wait_after_return")


@cocotb.test()
async def test_loss_record_waits_for_room(dut):
    """Loss: a loss record is written only when it, the gate state record and the next record all have room. On a
    ring of 32-byte buffers (two records) that has run full in a frame, one returned buffer gives room for two
    records only, so for 1,500 cycles of events nothing is written and RING_PRODUCER stands while LOST_* grow. A
    second returned buffer lets the loss record and the gate state record fill the first, with the gate state
    taking the time of the next record, which opens the second. The list-mode master never waits on the host, so
    tready never falls, and the loss counts add up to LOST_* and the frame close totals."""
    env = Env(dut, seed=812)

    async def body():
        bench, check, rng = await bench_up(env, 812, sc.Config(ring_size=4, buffer_length=32))
        ring = bench.ring
        await env.wait_cycles(400)
        await ring.poll()
        first = await env.read(regs.RING_PRODUCER)
        check.eq("buffers held by the host before the frame", ring.consumed, first)
        ring.returning = False
        tready_low = [await env.read(regs.link_counter(l, lk.TREADY_LOW)) for l in range(4)]
        log = PortLog(env)

        # Run the ring full
        frame, _ = await arm_and_plan(bench, rng, point_and_line(bench, rng), 400, 10000)
        await env.wait_until(lambda: ring.produced() == first + 4, 6000, "ring full", step=8)
        await env.wait_until(lambda: env.lmode.idle(), 2000, "list-mode writes", step=4)
        await env.wait_cycles(200)
        lost_full = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED)]
        check.true(f"no event lost with the ring full (LOST_* {lost_full})", sum(lost_full) > 0)

        # Return one buffer, which has no room for the loss record, the gate state and the next record
        await env.write(regs.RING_CONSUMER, first + 1)
        returned_at = env.cycle
        env.log.info("one buffer returned at cycle %d", returned_at)
        await env.wait_cycles(1500)
        producer = await env.read(regs.RING_PRODUCER)
        lost_one = [await env.read(address) for address in (regs.LOST_PROMPT, regs.LOST_DELAYED)]
        buffer_lines = range(sc.BUFFER_BASE >> 5, (sc.BUFFER_BASE + 4 * 32) >> 5)
        written = [line for cycle, line in log.write_beats() if cycle > returned_at and line in buffer_lines]
        check.eq("RING_PRODUCER with one buffer returned", producer, first + 4)
        check.eq("buffer beats written with one buffer returned", written, [])
        check.true(f"no event lost with one buffer returned (LOST_* {lost_full} then {lost_one})",
                   sum(lost_one) > sum(lost_full))
        check.eq("status open while the frame runs", await env.read(regs.STATUS) & regs.ST_OPEN, regs.ST_OPEN)

        # Return a second buffer, and then every buffer as they come
        await env.write(regs.RING_CONSUMER, first + 2)
        await env.wait_until(lambda: ring.produced() != first + 4, 2000, "loss buffer", step=8)
        await ring.poll()
        ring.returning = True
        await ring.give_back()
        await finish_frame(bench, frame, 60000)
        log.stop()

        # Check the buffer that ends the loss
        by_index = {buffer.index: buffer for buffer in ring.buffers}
        loss_buffer, next_buffer = by_index.get(first + 4), by_index.get(first + 5)
        check.true("loss buffer or the one after it not completed", loss_buffer and next_buffer)
        if loss_buffer and next_buffer:
            kinds = [lmode.decode(r)["type"] for r in loss_buffer.records]
            env.log.info("buffer %d: %s, then buffer %d: %s", loss_buffer.index,
                         [lmode.decode(r) for r in loss_buffer.records], next_buffer.index,
                         [lmode.decode(r)["type"] for r in next_buffer.records])
            check.eq("records of the buffer that ends the loss", kinds, ["loss", "gate_state"])
            check.true(f"loss bit clear in status 0x{loss_buffer.status:08x}", loss_buffer.status & lmode.STATUS_LOSS)
            if kinds == ["loss", "gate_state"] and next_buffer.records:
                state = lmode.decode(loss_buffer.records[1])
                check.eq("gate state levels", state["levels"], 0)
                check.eq("gate state time vs the next record", state["time"],
                         lmode.record_time(next_buffer.records[0]))
                loss = lmode.decode(loss_buffer.records[0])
                check.true(f"loss record {loss} counts fewer events than lost with one buffer returned {lost_one}",
                           loss["prompt"] + loss["delayed"] >= sum(lost_one))

        # Check the frame against the model, cut by its losses
        stage, links = await bench.read_counters()
        prediction = bench.predict(frame)
        records = frame_records(bench, frame)
        lost = [stage[IDX[name]] for name in ("LOST_PROMPT", "LOST_DELAYED", "LOST_OTHER")]
        sc.check_invariants(check, bench, stage, links, records, bench.settings)
        check_loss_accounts(check, frame, records, prediction.records, lost)
        sc.memory_violations(check, env)
        for problem in ring.check_buffers():
            check.true(problem, False)
        now_low = [await env.read(regs.link_counter(l, lk.TREADY_LOW)) for l in range(4)]
        check.eq("TREADY_LOW across the frame", now_low, tready_low)
        check.finish()

    await watchdog(body(), 80000, "test_loss_record_waits_for_room")


def check_loss_accounts(check, frame, records, expected, lost):
    """Events written are an ordered subset of the model's, and the loss records, the frame close totals and
    LOST_* account for the rest."""
    written = [r for r in records if lmode.record_type(r) == lmode.EVENT]
    model = [r for r in expected if lmode.record_type(r) == lmode.EVENT]
    position = 0
    for record in written:
        while position < len(model) and model[position] != record:
            position += 1
        if position == len(model):
            check.true(f"written event {lmode.decode(record)} not in the model's order", False)
            break
        position += 1
    for cls in (0, 1):
        seen = sum(1 for r in written if lmode.decode(r)["pair_class"] == cls)
        total = sum(1 for r in model if lmode.decode(r)["pair_class"] == cls)
        check.eq(f"class {cls} events written + lost vs the model", seen + lost[cls], total)
    sums = [0, 0, 0]
    for r in records:
        if lmode.record_type(r) == lmode.LOSS:
            fields = lmode.decode(r)
            check.eq("loss record frame number", fields["frame"], frame.number)
            for i, name in enumerate(("prompt", "delayed", "other")):
                sums[i] = (sums[i] + fields[name]) & 0xFFFFFFFF
    check.eq("loss records summed vs LOST_*", sums, lost)
    close = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.FRAME_CLOSE]
    check.eq("frame close records", len(close), 1)
    if close:
        check.eq("frame close totals vs LOST_*", [close[0]["lost_prompt"], close[0]["lost_delayed"]],
                 [min(value, lmode.SAT24) for value in lost[:2]])
    check.true("no event lost", sum(lost[:2]) > 0)


# Gate edges left in the gate-edge FIFO at an arm behind a near-wrap step of the time base
EARLY_EDGES = 16
NEAR_WRAP_BACK = 100_000


@cocotb.test()
async def test_gate_edges_before_arm_across_near_wrap(dut):
    """With every link disabled, the gates change on 16 cycles in a row, the time base then steps forward by
    2^48 - 100,000 LSB, and a frame is armed right behind the step, 40,000 LSB ahead of it. The edges still in the
    gate-edge FIFO at the arm were stamped almost 2^48 LSB before the start, although their elapsed time modulo
    2^48 reads as inside the frame. The frame opens and closes at once, and on long times its records hold no gate
    tag."""
    env = Env(dut, seed=235)

    async def body():
        bench, check, _ = await bench_up(env, 235)
        await env.write(regs.LINK_ENABLE, 0)
        bench.settings.link_enable = 0
        bench.released_at_arm = await bench.released()

        # Change the gates on the cycles before the step, and arm right behind it
        first = []

        def gate_changes(step_cycle):
            first.append(step_cycle - EARLY_EDGES)
            for n, levels in enumerate(edge_levels(env.gate_level, EARLY_EDGES, 7)):
                env.plan_gate(first[0] + n, levels)

        frame = await arm_after_step(bench, lambda base: base + (1 << 48) - NEAR_WRAP_BACK + STEPPED_LEAD,
                                     STEPPED_LEAD, FRAME_LENGTH, gate_changes)
        env.log.info("gate edges from cycle %d", first[0])

        # Wait for the frame, which no link holds open
        cpl = bench.scanner.crystals_per_link
        await env.wait_irq(regs.IRQ_FRAME_DONE, 20000 + 2 * sc.stats.dump_beats(env.links, cpl))
        await env.wait_cycles(300)
        await bench.ring.poll()

        # Compare with the model on long times, where every edge precedes the start
        bench.long_times = True
        edges = lmode.gate_edges(env.gate_samples)
        records = frame_records(bench, frame)
        tags = [lmode.decode(r) for r in records if lmode.record_type(r) == lmode.GATE_TAG]
        env.log.info("%d records, %d gate tags, elapsed times modulo 2^48 of the tags %s", len(records), len(tags),
                     [(t["time"] - frame.start) & TIME_MASK for t in tags])
        check.true("an edge stamped at or after the start", all(e.stamp < frame.start for e in edges))
        sub, _, _, _ = await full_check(bench, frame, exact_links=())
        check.errors += sub.errors
        check.finish()

    await watchdog(body(), 60000, "test_gate_edges_before_arm_across_near_wrap")

