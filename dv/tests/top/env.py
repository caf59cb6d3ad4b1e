"""Top-level test environment"""

import heapq
import logging
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import First, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import link as lk, lmode, regs  # noqa: E402
from model.timebase import TIME_MASK, TimeBase  # noqa: E402

CLOCK_PS = 2604
LINE = 32
FULL_STRB = (1 << 32) - 1
# Strobes of a list-mode status or producer write, one 32-bit word of the beat
WORD_STRBS = frozenset(0xF << (4 * i) for i in range(8))

# Units that are built: their checks switch on with these flags
DELAYED_BUILT = True
STATS_BUILT = True
GATES_BUILT = True


# Protocol rules of tb_top, in the bit order of protocol_faults
MASTER_RULES = ("AWVALID fell before AWREADY", "AW payload changed while AWVALID waited", "WVALID fell before WREADY",
                "W payload changed while WVALID waited", "ARVALID fell before ARREADY",
                "AR payload changed while ARVALID waited", "AWLEN above the limit", "ARLEN above the limit",
                "valid or ready unknown", "payload unknown while its valid is high", "AW burst crosses 4 KiB",
                "AR burst crosses 4 KiB", "WLAST wrong", "W beats differ from AWLEN + 1",
                "write address and data too far apart")
LITE_RULES = ("BVALID fell before BREADY", "BRESP changed while BVALID waited", "RVALID fell before RREADY",
              "RDATA or RRESP changed while RVALID waited", "BVALID with no write owed a response",
              "RVALID with no read owed a response", "more than one access in service", "valid or ready unknown",
              "response unknown while its valid is high", "response neither OKAY nor SLVERR")
PROTOCOL_RULES = (("tready unknown after reset", "irq unknown after reset")
                  + tuple(f"hist {rule}" for rule in MASTER_RULES) + tuple(f"lmode {rule}" for rule in MASTER_RULES)
                  + tuple(f"lite {rule}" for rule in LITE_RULES))


def broken_rules(faults, rules=PROTOCOL_RULES):
    return [rule for i, rule in enumerate(rules) if faults >> i & 1]


async def watch_protocol(dut, rules=PROTOCOL_RULES):
    """Raise at the first protocol fault of the bench, or at an output active while the block is held in reset.

    Started with cocotb.start_soon, the raise fails the running test."""
    # Watch the reset outputs alone on a bench without the checkers, such as the netlist bench
    if not hasattr(dut, "protocol_error"):
        logging.getLogger("cocotb.tb").warning("%s has no protocol checkers", dut._name)
        await RisingEdge(dut.quiet_error)
        raise AssertionError("an output was active while rst_n was low")

    dut.protocol_clear.value = 1
    await RisingEdge(dut.clk)
    dut.protocol_clear.value = 0
    await First(RisingEdge(dut.protocol_error), RisingEdge(dut.quiet_error))
    faults = int(dut.protocol_faults.value)
    if faults:
        raise AssertionError("protocol check failed: " + ", ".join(broken_rules(faults, rules)))
    raise AssertionError("an output was active while rst_n was low")


def strb_mask(strb):
    if strb == FULL_STRB:
        return (1 << 256) - 1
    mask = 0
    for i in range(32):
        if strb >> i & 1:
            mask |= 0xFF << (8 * i)
    return mask


class Memory:
    """Sparse byte memory kept as 32-byte lines."""

    def __init__(self):
        self.lines = {}

    def read_line(self, line):
        return self.lines.get(line, 0)

    def write_line(self, line, data, strb=FULL_STRB):
        if strb == FULL_STRB:
            self.lines[line] = data
        else:
            mask = strb_mask(strb)
            self.lines[line] = (self.lines.get(line, 0) & ~mask) | (data & mask)

    def read(self, address, length):
        out = bytearray()
        addr = address
        end = address + length
        while addr < end:
            line, offset = addr >> 5, addr & 31
            take = min(32 - offset, end - addr)
            out += self.read_line(line).to_bytes(32, "little")[offset:offset + take]
            addr += take
        return bytes(out)

    def write(self, address, data):
        addr = address
        pos = 0
        while pos < len(data):
            line, offset = addr >> 5, addr & 31
            take = min(32 - offset, len(data) - pos)
            raw = bytearray(self.read_line(line).to_bytes(32, "little"))
            raw[offset:offset + take] = data[pos:pos + take]
            self.lines[line] = int.from_bytes(raw, "little")
            addr += take
            pos += take


class AxiSlave:
    """AXI4 memory slave with a fixed read latency, optional reordering across IDs and gaps on R and B."""

    def __init__(self, env, prefix, memory, latency=120, reorder=False, write_latency=20):
        self.env = env
        self.prefix = prefix
        self.memory = memory
        self.latency = latency
        self.reorder = reorder
        self.write_latency = write_latency
        self.rng = random.Random(len(prefix) * 7919)
        dut = env.dut

        def sig(name):
            return getattr(dut, f"{prefix}_{name}")

        self.aw = [sig(n) for n in ("awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot")]
        self.ar = [sig(n) for n in ("arid", "araddr", "arlen", "arsize", "arburst", "arcache", "arprot")]
        self.w = [sig(n) for n in ("wdata", "wstrb", "wlast")]
        self.bvalid, self.bid, self.bresp = sig("bvalid"), sig("bid"), sig("bresp")
        self.rvalid, self.rid, self.rdata, self.rresp, self.rlast = (sig("rvalid"), sig("rid"), sig("rdata"),
                                                                    sig("rresp"), sig("rlast"))
        self.violations = []
        self.error_filter = None
        self.errors_given = {"R": 0, "B": 0}
        self.reset()
        for s in (self.bvalid, self.bid, self.bresp, self.rvalid, self.rid, self.rdata, self.rresp, self.rlast):
            s.value = 0
        self.reads = self.writes = self.beats_written = 0
        self.max_reads_in_flight = 0
        self.write_log = []
        self.in_flight_log = []
        self.hold_responses = False
        self.strays_given = 0
        self.response_log = []

    def reset(self):
        self.aw_queue = deque()
        self.w_beats = deque()
        self.reads_pending = []
        self.last_ready = {}
        self.read_current = None
        self.b_pending = deque()
        self.b_current = None
        self.write_lines_open = {}
        self.r_shown = self.b_shown = False
        self.r_on = self.b_on = False
        self.busy = getattr(self, "busy", 0)
        self.error_resp = 0

    def idle(self):
        return not (self.aw_queue or self.w_beats or self.reads_pending or self.read_current or self.b_pending
                    or self.b_current)

    def _check_ax(self, kind, ident, addr, length, size, burst, cache, prot):
        # Stop the test at once on a burst past 16 beats, because a frame check may never come
        if length > 15:
            raise AssertionError(f"{self.prefix} {kind} 0x{addr:x}: burst of {length + 1} beats, more than 16")
        problems = []
        if size != 5:
            problems.append(f"size {size}")
        if burst != 1:
            problems.append(f"burst {burst}")
        if cache != 0 or prot != 0:
            problems.append(f"cache {cache} prot {prot}")
        if (addr & 0xFFF) + (length + 1) * LINE > 4096 + (addr & 31):
            problems.append("crosses 4 KiB")
        if self.prefix.endswith("hist"):
            if kind == "AR" and length != 0:
                problems.append(f"arlen {length}")
            if kind == "AW" and (ident != 0 or length != 0):
                problems.append(f"awid {ident} awlen {length}")
        elif ident != 0:
            problems.append(f"id {ident}")
        if problems:
            self.violations.append(f"{self.prefix} {kind} 0x{addr:x}: " + ", ".join(problems))

    def step(self, cycle, fire):
        if not fire and not self.reads_pending and not self.b_pending and not self.b_current \
                and not self.r_on and not self.b_on and not self.aw_queue:
            return
        # accept write address
        if fire & 1:
            ident, addr, length, size, burst, cache, prot = (int(s.value) for s in self.aw)
            self._check_ax("AW", ident, addr, length, size, burst, cache, prot)
            self.aw_queue.append((ident, addr, length))
            self.writes += 1
            if self.prefix.endswith("hist"):
                line = addr >> 5
                self.write_lines_open[line] = self.write_lines_open.get(line, 0) + 1
        # accept write data
        if fire & 2:
            self.w_beats.append((int(self.w[0].value), int(self.w[1].value), int(self.w[2].value)))
        while self.aw_queue and len(self.w_beats) >= self.aw_queue[0][2] + 1:
            ident, addr, length = self.aw_queue.popleft()
            for beat in range(length + 1):
                data, strb, last = self.w_beats.popleft()
                if last != (beat == length):
                    self.violations.append(f"{self.prefix} wlast wrong on beat {beat} of {length + 1}")
                if self.prefix.endswith("hist") and strb != FULL_STRB:
                    self.violations.append(f"{self.prefix} partial strobes 0x{strb:x}")
                elif strb != FULL_STRB and (length != 0 or strb not in WORD_STRBS):
                    self.violations.append(f"{self.prefix} strobes 0x{strb:x} on beat {beat} of {length + 1}")
                line = (addr >> 5) + beat
                self.memory.write_line(line, data, strb)
                self.write_log.append((cycle, addr, line, strb))
                self.beats_written += 1
            self.b_pending.append((cycle + self.write_latency + self.rng.randrange(8), ident, addr >> 5,
                                   self._error("B", addr)))
        # accept read address
        if fire & 4:
            ident, addr, length, size, burst, cache, prot = (int(s.value) for s in self.ar)
            self._check_ax("AR", ident, addr, length, size, burst, cache, prot)
            line = addr >> 5
            if self.write_lines_open.get(line):
                self.violations.append(f"{self.prefix} read of line 0x{addr:x} while its write waits for B")
            beats = [self.memory.read_line(line + i) for i in range(length + 1)]
            ready = cycle + self.latency + (self.rng.randrange(24) if self.reorder else 0)
            ready = max(ready, self.last_ready.get(ident, 0) + 1)
            self.last_ready[ident] = ready
            self.reads_pending.append([ready, ident, beats, 0, self._error("R", addr)])
            self.reads += 1
            self.max_reads_in_flight = max(self.max_reads_in_flight, len(self.reads_pending))
            self.in_flight_log.append((cycle, len(self.reads_pending)))
        # retire read data
        if fire & 16 and self.r_on:
            self.r_shown = False
            entry = self.read_current
            entry[3] += 1
            if entry[3] == len(entry[2]):
                self.errors_given["R"] += entry[4] != 0
                self.reads_pending.remove(entry)
                self.read_current = None
                self.in_flight_log.append((cycle, len(self.reads_pending)))
        if not self.r_shown:
            self._show_read(cycle)
        # retire write response
        if fire & 8 and self.b_on:
            self.b_shown = False
            _, _, line, error = self.b_current
            self.response_log.append((cycle, line is None))
            if line is None:
                self.strays_given += 1
            else:
                self.errors_given["B"] += error != 0
                if self.prefix.endswith("hist"):
                    self.write_lines_open[line] -= 1
            self.b_current = None
        if not self.b_shown:
            self._show_write(cycle)

    def stray_response(self):
        """Queue an OKAY write response with ID 0 that answers no write, behind the responses already queued."""
        self.b_pending.append((0, 0, None, 0))

    def _error(self, kind, addr):
        """Response code of a new read or write: error_resp, or SLVERR where error_filter says so."""
        if self.error_filter is not None and self.error_filter(kind, addr):
            return 2
        return self.error_resp

    def errors(self):
        return self.errors_given["R"] + self.errors_given["B"]

    def read_log_gaps(self, first, last, stretches=1):
        """Return a message when the in-flight log cannot stand for cycles first to last: it is empty, or one of
        that many equal stretches of the window saw no read accepted. Otherwise return None."""
        if last < first:
            return f"{self.prefix}: window of cycles {first} to {last} is empty"
        if not self.in_flight_log:
            return f"{self.prefix}: the in-flight log is empty, so the reads over cycles {first} to {last} are unknown"
        accepts, previous = [], 0
        for cycle, count in self.in_flight_log:
            if count > previous:
                accepts.append(cycle)
            previous = count
        bounds = [first + (last + 1 - first) * k // stretches for k in range(stretches + 1)]
        for low, high in zip(bounds, bounds[1:]):
            if not any(low <= cycle < high for cycle in accepts):
                return (f"{self.prefix}: no read accepted in cycles {low} to {high - 1} of the window {first} to "
                        f"{last}, so the in-flight log of {len(self.in_flight_log)} entries does not cover it")
        return None

    def reads_in_flight(self, first, last):
        """Return the mean and peak of the reads in flight over cycles first to last. A log with no read accepted in
        the window raises, because its mean and peak of zero would pass any bound."""
        problem = self.read_log_gaps(first, last)
        if problem:
            raise AssertionError(problem)
        level = peak = area = 0
        since = first
        for cycle, count in self.in_flight_log:
            if cycle > last:
                break
            if cycle > first:
                area += level * (cycle - since)
                peak = max(peak, level)
                since = cycle
            level = count
        area += level * (last + 1 - since)
        return area / (last + 1 - first), max(peak, level)

    def _gap(self):
        return self.busy and self.rng.randrange(100) < self.busy

    def _show_read(self, cycle):
        if self.read_current is None and self.reads_pending:
            ready = [e for e in self.reads_pending if e[0] <= cycle]
            if ready:
                entry = self.rng.choice(ready) if self.reorder else ready[0]
                # keep each ID in order
                self.read_current = min((e for e in ready if e[1] == entry[1]), key=lambda e: e[0])
        entry = self.read_current
        if entry is not None and not self.env.mem_stalled and not self._gap():
            self.rid.value = entry[1]
            self.rdata.value = entry[2][entry[3]]
            self.rlast.value = int(entry[3] == len(entry[2]) - 1)
            self.rresp.value = entry[4]
            self.rvalid.value = 1
            self.r_on = self.r_shown = True
        elif self.r_on:
            self.rvalid.value = 0
            self.r_on = False

    def _show_write(self, cycle):
        if self.b_current is None and self.b_pending and self.b_pending[0][0] <= cycle and not self.hold_responses:
            self.b_current = self.b_pending.popleft()
        if self.b_current is not None and not self.env.mem_stalled and not self._gap():
            self.bid.value = self.b_current[1]
            self.bresp.value = self.b_current[3]
            self.bvalid.value = 1
            self.b_on = self.b_shown = True
        elif self.b_on:
            self.bvalid.value = 0
            self.b_on = False


def raise_violations(slaves, cycle):
    """Fail the test at the first AXI field violation that a memory slave has logged."""
    for slave in slaves:
        if slave.violations:
            raise AssertionError(f"cycle {cycle}: {slave.violations[0]}")


class LinkLane:
    def __init__(self):
        self.words = []
        self.lasts = []
        self.earliest = []
        self.ptr = 0
        self.valid = False
        self.quiet_until = 0
        self.next_heartbeat = 0
        self.plan_end = 0
        self.wake_at = None
        # (words taken, cycle) when the word now presented first met tready low, or None
        self.waiting = None


class Env:
    """Clock, time base, links, memory and host of one test."""

    def __init__(self, dut, links=4, seed=1, timebase=0x0000_0123_4000_0000):
        self.dut = dut
        self.links = links
        self.log = logging.getLogger("cocotb.tb")
        self.rng = random.Random(seed)
        self.timebase = TimeBase(timebase)
        self.cycle = 0
        self.memory = Memory()
        self.mem_stalled = False
        self.lanes = [LinkLane() for _ in range(links)]
        self.sent = [[] for _ in range(links)]
        # per link, (words taken before, time base of the next handshake) of every stretch of tready low
        self.tready_waits = [[] for _ in range(links)]
        self.sequence = [self.rng.randrange(1 << 16) for _ in range(links)]
        self.auto_heartbeat = [True] * links
        self.heartbeat_cycles = 48
        self.link_gap = 0
        self.tready_low = [0] * links
        self.tready_low_watch = False
        self.data_shadow = 0
        self.valid_shadow = 0
        self.last_shadow = 0
        self.reset_timebase = timebase
        self.in_reset = True
        self.gate_plan = deque()
        self.gate_samples = []
        self.gate_level = 0
        self.wake = []
        dut.timebase.value = timebase & TIME_MASK
        dut.gate.value = 0
        dut.s_link_tdata.value = 0
        dut.s_link_tvalid.value = 0
        dut.s_link_tlast.value = 0
        dut.mem_busy_percent.value = 0
        dut.mem_stall.value = 0
        dut.quiet_clear.value = 1
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        self.hist = AxiSlave(self, "m_axi_hist", self.memory, reorder=True)
        self.lmode = AxiSlave(self, "m_axi_lmode", self.memory)
        self.host = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.host.write_if.log.setLevel(logging.WARNING)
        self.host.read_if.log.setLevel(logging.WARNING)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        self._loop = cocotb.start_soon(self._cycle_loop())
        self._protocol = cocotb.start_soon(watch_protocol(dut))
        self.ring = None

    # Per-cycle work
    async def _cycle_loop(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        tready_sig = dut.s_link_tready
        fire_sig = dut.mem_fire
        tb_sig = dut.timebase
        lanes = self.lanes
        wake = self.wake
        all_ready = (1 << self.links) - 1
        while True:
            await edge
            cycle = self.cycle = self.cycle + 1
            tb_presented = self.timebase.now
            tb_sig.value = self.timebase.tick() & TIME_MASK
            if self.gate_plan and self.gate_plan[0][0] <= cycle:
                _, levels = self.gate_plan.popleft()
                dut.gate.value = levels
                self.gate_level = levels
                # the block samples these levels with the time base presented in the same cycle
                self.gate_samples.append((self.timebase.now, levels))

            # Pick the lanes that present a word or are due
            due = []
            bits = self.valid_shadow
            while bits:
                low = bits & -bits
                due.append(low.bit_length() - 1)
                bits ^= low
            while wake and wake[0][0] <= cycle:
                when, l = heapq.heappop(wake)
                if lanes[l].wake_at == when:
                    lanes[l].wake_at = None
                    due.append(l)
            if len(due) > 1:
                due = sorted(set(due))

            # Sample tready once for every lane
            watch = self.tready_low_watch and not self.in_reset
            ready = int(tready_sig.value) if due or watch else all_ready
            if watch and ready != all_ready:
                for l in range(self.links):
                    if not ready >> l & 1:
                        self.tready_low[l] += 1

            # Step the due lanes
            valid_bits, data, lasts = self.valid_shadow, self.data_shadow, self.last_shadow
            for l in due:
                lane = lanes[l]
                if lane.valid and ready >> l & 1:
                    if lane.waiting is not None:
                        self.tready_waits[l].append((lane.waiting[0], tb_presented))
                        lane.waiting = None
                    self.sent[l].append((lane.words[lane.ptr], lane.lasts[lane.ptr], tb_presented))
                    lane.ptr += 1
                    lane.valid = False
                if lane.valid:
                    if lane.waiting is None:
                        lane.waiting = (len(self.sent[l]), cycle)
                    continue
                if lane.ptr >= len(lane.words) and self.auto_heartbeat[l] and not self.in_reset \
                        and cycle >= lane.next_heartbeat and cycle >= lane.quiet_until:
                    self.queue_packet(l, lk.heartbeat_packet(self.next_sequence(l), self.timebase.now), cycle)
                    lane.next_heartbeat = cycle + self.heartbeat_cycles
                if lane.ptr < len(lane.words) and lane.earliest[lane.ptr] <= cycle and not (
                        self.link_gap and self.rng.randrange(100) < self.link_gap):
                    lane.valid = True
                    lane.wake_at = None
                    shift = 64 * l
                    data = (data & ~((2**64 - 1) << shift)) | (lane.words[lane.ptr] << shift)
                    lasts = (lasts & ~(1 << l)) | (lane.lasts[lane.ptr] << l)
                    valid_bits |= 1 << l
                else:
                    valid_bits &= ~(1 << l)
                    self._schedule(l, cycle + 1)
            if data != self.data_shadow:
                self.data_shadow = data
                dut.s_link_tdata.value = data
            if lasts != self.last_shadow:
                self.last_shadow = lasts
                dut.s_link_tlast.value = lasts
            if valid_bits != self.valid_shadow:
                self.valid_shadow = valid_bits
                dut.s_link_tvalid.value = valid_bits

            # memory
            if not self.in_reset:
                fire = int(fire_sig.value)
                self.hist.step(cycle, fire & 31)
                self.lmode.step(cycle, fire >> 5)
                raise_violations((self.hist, self.lmode), cycle)

    def _schedule(self, link, earliest):
        """Wake an idle lane at the first cycle from earliest on in which it may present a word."""
        lane = self.lanes[link]
        if lane.valid:
            return
        if lane.ptr < len(lane.words):
            when = max(earliest, lane.earliest[lane.ptr])
        elif self.auto_heartbeat[link]:
            when = earliest if self.in_reset else max(earliest, lane.next_heartbeat, lane.quiet_until)
        else:
            return
        if lane.wake_at is None or when < lane.wake_at:
            lane.wake_at = when
            heapq.heappush(self.wake, (when, link))

    def wake_lanes(self):
        """Look at every lane in the next cycle, after a change made outside the queue methods."""
        for l in range(self.links):
            self._schedule(l, self.cycle + 1)

    def plan_gate(self, cycle, levels):
        """Present gate levels from cycle on (cycles in increasing order)."""
        self.gate_plan.append((cycle, levels & 0xF))

    def next_sequence(self, link):
        value = self.sequence[link]
        self.sequence[link] = (value + 1) & 0xFFFF
        return value

    def queue_packet(self, link, words, cycle):
        lane = self.lanes[link]
        for word, last in words:
            lane.words.append(word)
            lane.lasts.append(last)
            lane.earliest.append(cycle)
        self._schedule(link, self.cycle + 1)

    def queue_plan(self, plans):
        """Queue ModuleModel plans; auto heartbeats pause until each plan ends."""
        for link, plan in plans.items():
            for cycle, words in zip(plan.cycles, plan.packets):
                self.queue_packet(link, words, cycle)
            lane = self.lanes[link]
            lane.plan_end = len(lane.words)
            if plan.cycles:
                lane.next_heartbeat = max(lane.next_heartbeat, plan.cycles[-1] + self.heartbeat_cycles)
            self._schedule(link, self.cycle + 1)

    def links_idle(self):
        """True once every planned packet has been sent."""
        return all(l.ptr >= l.plan_end for l in self.lanes)

    def marks(self):
        return [len(s) for s in self.sent]

    def timebase_of_cycle(self, cycle):
        """Time base presented during cycle (valid for cycles ahead while no jump happens)."""
        return (self.timebase.doubled + 651 * (cycle - self.cycle)) >> 1

    def jump_timebase(self, lsb):
        self.timebase.jump(lsb)

    def set_busy(self, percent):
        self.dut.mem_busy_percent.value = percent
        self.hist.busy = self.lmode.busy = percent

    def stall_memory(self, on):
        self.mem_stalled = on
        self.dut.mem_stall.value = int(on)

    # Reset
    async def reset(self, cycles=8, host_first=None):
        """Reset the block, links and memory ports together.

        host_first, when given, is a coroutine function started so that its first access is presented in the
        first cycle after the block leaves reset.
        """
        dut = self.dut
        await Timer(CLOCK_PS // 3, unit="ps")
        dut.rst_n.value = 0
        self.in_reset = True
        self._drop_traffic()
        dut.quiet_clear.value = 1
        await RisingEdge(dut.clk)
        dut.quiet_clear.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.sent = [[] for _ in range(self.links)]
        self.tready_waits = [[] for _ in range(self.links)]
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

        # Keep the time base of the last cycle of reset, which every lane loads as R, N and T
        self.reset_timebase = self.timebase.now
        self.in_reset = False
        for lane in self.lanes:
            lane.next_heartbeat = self.cycle + 1
        self.wake_lanes()
        if host_first is not None:
            await host_first()
        await RisingEdge(dut.clk)
        self.reset_cycle = self.cycle
        self.log.info("reset released at cycle %d, time base 0x%012x", self.cycle, self.reset_timebase)

    def _drop_traffic(self):
        for lane in self.lanes:
            lane.words, lane.lasts, lane.earliest, lane.ptr, lane.valid = [], [], [], 0, False
            lane.plan_end = 0
            lane.wake_at = None
            lane.waiting = None
        self.wake.clear()
        self.valid_shadow = 0
        self.dut.s_link_tvalid.value = 0
        self.hist.reset()
        self.lmode.reset()
        for slave in (self.hist, self.lmode):
            slave.rvalid.value = 0
            slave.bvalid.value = 0

    def quiet_error(self):
        return int(self.dut.quiet_error.value)

    # Host access
    async def write(self, address, value, expect=regs.OKAY):
        resp = await self.host.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        if expect is not None and int(resp.resp) != expect:
            raise AssertionError(f"write 0x{address:06x} = 0x{value:x}: resp {int(resp.resp)}, expected {expect}")
        return int(resp.resp)

    async def read(self, address, expect=regs.OKAY):
        resp = await self.host.read(address, 4)
        if expect is not None and int(resp.resp) != expect:
            raise AssertionError(f"read 0x{address:06x}: resp {int(resp.resp)}, expected {expect}")
        return int.from_bytes(resp.data, "little")

    async def read_resp(self, address):
        resp = await self.host.read(address, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def write_resp(self, address, value, length=4):
        data = int(value & 0xFFFFFFFF).to_bytes(4, "little")[:length]
        resp = await self.host.write(address, data)
        return int(resp.resp)

    async def link_counters(self, link):
        return [await self.read(regs.link_counter(link, j)) for j in range(16)]

    async def stage_counters(self):
        return [await self.read(regs.stage_counter(i)) for i in range(32)]

    async def wait_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_init_done(self, limit=20000):
        start = self.cycle
        while True:
            if await self.read(regs.STATUS) & regs.ST_INIT_DONE:
                self.log.info("INIT_DONE after %d cycles", self.cycle - start)
                return
            if self.cycle - start > limit:
                raise AssertionError(f"INIT_DONE not set after {limit} cycles")
            await self.wait_cycles(200)

    async def wait_irq(self, source, limit_cycles):
        """Wait until irq is high with source set in INT_STATUS; clear it."""
        start = self.cycle
        while True:
            if not int(self.dut.irq.value):
                await First(RisingEdge(self.dut.irq), Timer(200 * CLOCK_PS, unit="ps"))
            if int(self.dut.irq.value):
                status = await self.read(regs.INT_STATUS)
                if status & source:
                    await self.write(regs.INT_STATUS, source)
                    return status
            if self.cycle - start > limit_cycles:
                status = await self.read(regs.INT_STATUS)
                block = await self.read(regs.STATUS)
                raise AssertionError(f"interrupt 0x{source:x} not raised within {limit_cycles} cycles "
                                     f"(INT_STATUS 0x{status:x}, STATUS 0x{block:x}, list-mode writes "
                                     f"{self.lmode.writes}, reads {self.lmode.reads}, histogram writes "
                                     f"{self.hist.writes}, reads {self.hist.reads})")
            await self.wait_cycles(20)

    async def wait_until(self, predicate, limit_cycles, what, step=64):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"{what} not reached within {limit_cycles} cycles")
            await self.wait_cycles(step)


async def watchdog(coro, cycles, name):
    """Run coro, failing with a clear message after cycles clock periods."""
    try:
        return await with_timeout(coro, cycles * CLOCK_PS, "ps")
    except cocotb.triggers.SimTimeoutError as exc:
        raise AssertionError(f"{name}: cycle watchdog expired after {cycles} cycles") from exc
