"""Driver and stimulus shared by the prompt and delayed coincidence engine testbenches."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TIME_MASK = (1 << 48) - 1
SINGLE_MASK = (1 << 81) - 1
IDLE_CYCLES = 80

ITEM_SINGLE = 0
ITEM_MARKER = 1
ITEM_OPEN = 2
ITEM_CLOSE = 3


def pack_single(single):
    return (single.time << 33) | (single.link << 28) | (single.crystal << 10) | single.energy


def pack_item(item):
    return (item.kind << 81) | pack_single(item.single)


class Stimulus:
    """Builds input items and decodes output items in the types of one reference model."""

    def __init__(self, model):
        self.model = model

    def unpack_single(self, value):
        return self.model.Single(time=(value >> 33) & TIME_MASK, link=(value >> 28) & 0x1F,
                                 crystal=(value >> 10) & 0x3FFFF, energy=value & 0x3FF)

    def unpack_pair_item(self, value):
        return {
            "kind": (value >> 211) & 0x3,
            "class": (value >> 210) & 0x1,
            "event_time": (value >> 162) & TIME_MASK,
            "first": self.unpack_single((value >> 81) & SINGLE_MASK),
            "second": self.unpack_single(value & SINGLE_MASK),
        }

    def make_single(self, rng, time, link=None, energy=None):
        link = rng.randrange(24) if link is None else link
        energy = rng.randrange(1024) if energy is None else energy
        return self.model.Single(time=time & TIME_MASK, link=link,
                                 crystal=(link << 13) | rng.randrange(8192), energy=energy)

    def single_item(self, single):
        return self.model.Item(ITEM_SINGLE, single)

    def marker_item(self, time):
        return self.model.Item(ITEM_MARKER, self.model.Single(time & TIME_MASK, 0, 0, 0))

    def frame_item(self, kind, time):
        return self.model.Item(kind, self.model.Single(time & TIME_MASK, 0, 0, 0))

    def poisson_frame(self, rng, start, count, mean_gap, marker_prob=0.1, same_prob=0.05,
                      energies=None, links=None):
        """One frame of time-ordered singles with exponential gaps and floor markers.

        links is an optional list of link weights.
        """
        items = [self.frame_item(ITEM_OPEN, start)]
        time = start + rng.randrange(50)
        for _ in range(count):
            if rng.random() >= same_prob:
                gap = int(rng.expovariate(1.0 / mean_gap))
                if rng.random() < marker_prob:
                    items.append(self.marker_item(time + rng.randrange(gap + 1)))
                time += gap
            energy = rng.choice(energies) if energies else None
            link = rng.choices(range(len(links)), weights=links)[0] if links else None
            items.append(self.single_item(self.make_single(rng, time, link=link, energy=energy)))
        items.append(self.marker_item(time + 1))
        items.append(self.frame_item(ITEM_CLOSE, time + 2000))
        return items, time + 4000

    def stepped_segment(self, rng, time, count, mean_gap):
        """Singles with exponential gaps after time and a marker before one in ten; return the items and last time."""
        items = []
        for _ in range(count):
            time += int(rng.expovariate(1.0 / mean_gap))
            if rng.random() < 0.1:
                items.append(self.marker_item(time))
            items.append(self.single_item(self.make_single(rng, time)))
        return items, time


class EngineBench:
    """Drives the input stream, randomizes output ready and records every output item."""

    def __init__(self, dut, seed, stimulus):
        self.dut = dut
        self.log = dut._log
        self.stimulus = stimulus
        self.pause_type = getattr(stimulus.model, "Pause", ())
        self.rng = random.Random(seed)
        self.depth = int(dut.WINDOW_DEPTH.value)
        self.window = 500
        self.policy = 1
        self.table = stimulus.model.default_acceptance()
        self.outputs = []
        self.marker_in_stall = 0
        self.stall_cycles = 0
        self.in_transfers = 0
        self.cycle = 0
        self.taken_cycles = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False))
        self.dut.in_valid_i.value = 0
        self.dut.in_item_i.value = 0
        self.dut.out_ready_i.value = 0
        self.dut.counter_clear_i.value = 0
        self.configure()
        await self.reset()

    async def reset(self, cycles=3):
        """Hold reset for some cycles and release it just after a clock edge."""
        self.dut.rst_ni.value = 0
        self.dut.in_valid_i.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def configure(self, window=None, policy=None, table=None):
        if window is not None:
            self.window = window
        if policy is not None:
            self.policy = policy
        if table is not None:
            self.table = list(table)
        self.dut.window_i.value = self.window
        self.dut.policy_i.value = self.policy
        flat = 0
        for row, bits in enumerate(self.table):
            flat |= (bits & ((1 << 24) - 1)) << (24 * row)
        self.dut.sector_accept_i.value = flat

    def counters(self):
        value = int(self.dut.counters_o.value.to_unsigned())
        return {name: (value >> (32 * index)) & 0xFFFFFFFF
                for index, name in enumerate(self.stimulus.model.COUNTER_NAMES)}

    async def clear_counters(self):
        self.dut.counter_clear_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.counter_clear_i.value = 0

    async def run(self, items, ready_prob=1.0, idle_prob=0.0, max_cycles=None,
                  stop_after=None, first_cycle=False, ready_pattern=None):
        """Send items and collect outputs until the engine has been idle for a while.

        With first_cycle the first item is presented in the current cycle, which the caller
        has just entered after a clock edge. stop_after ends the run after that many cycles.
        A Pause item of the delayed model keeps the input idle for its cycle count.
        """
        dut = self.dut
        rng = self.rng
        limit = max_cycles if max_cycles is not None else 40 * len(items) + 4000
        index = 0
        presenting = False
        pause = 0
        quiet = 0
        cycles = 0
        if first_cycle and items and not isinstance(items[0], self.pause_type):
            dut.in_item_i.value = pack_item(items[0])
            dut.in_valid_i.value = 1
            presenting = True
        while True:
            if not (first_cycle and cycles == 0):
                await RisingEdge(dut.clk_i)
            cycles += 1
            self.cycle += 1
            if cycles > limit:
                raise AssertionError(
                    f"watchdog: {cycles} cycles, {index} of {len(items)} items sent, "
                    f"{len(self.outputs)} outputs")
            if stop_after is not None and cycles > stop_after:
                return index
            if pause:
                pause -= 1
            while not presenting and not pause and index < len(items) and isinstance(
                    items[index], self.pause_type):
                pause = items[index].cycles
                index += 1
            if (not presenting and not pause and index < len(items)
                    and rng.random() >= idle_prob):
                dut.in_item_i.value = pack_item(items[index])
                presenting = True
            dut.in_valid_i.value = int(presenting)
            if ready_pattern is not None:
                ready = ready_pattern(cycles)
            else:
                ready = rng.random() < ready_prob
            dut.out_ready_i.value = int(ready)

            await ReadOnly()
            in_ready = bool(dut.in_ready_o.value)
            out_valid = bool(dut.out_valid_o.value)
            stalled = presenting and not in_ready
            if stalled:
                self.stall_cycles += 1
            if out_valid and ready:
                output = self.stimulus.unpack_pair_item(int(dut.out_item_o.value.to_unsigned()))
                output["cycle"] = self.cycle
                output["input_stalled"] = stalled
                self.outputs.append(output)
                if stalled and output["kind"] == ITEM_MARKER:
                    self.marker_in_stall += 1
            if presenting and in_ready:
                presenting = False
                index += 1
                self.in_transfers += 1
                self.taken_cycles.append(self.cycle)
            done = index == len(items) and not presenting and not pause
            quiet = quiet + 1 if (done and not out_valid) else 0
            if quiet >= IDLE_CYCLES:
                await RisingEdge(dut.clk_i)
                return index

    def compare(self, observed, wanted):
        """Fail at the first output that differs from the reference model."""
        if observed != wanted:
            for position, (got, want) in enumerate(zip(observed, wanted)):
                if got != want:
                    raise AssertionError(f"output {position}: got {got}, expected {want}")
            raise AssertionError(f"{len(observed)} outputs, expected {len(wanted)}")

    def check_counters(self, outputs, observed, pairs, counts, expect_counts):
        """Log the outputs checked and compare the counters with the model's."""
        self.log.info("checked %d outputs (%d pairs, %d markers)", len(observed), pairs,
                      sum(1 for o in outputs if o["kind"] == ITEM_MARKER))
        if expect_counts:
            got = self.counters()
            assert got == counts, f"counters {got}, expected {counts}"
            self.log.info("counters match: %s", got)
