"""Stream checks shared by bx_fifo and bx_reg_slice."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CAPACITY = int(os.environ["BX_CAPACITY"])
WIDTH = int(os.environ["BX_WIDTH"])
PERIOD_NS = 4


class StreamBench:
    """Drive random traffic and compare every output against a Python queue."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.queue = deque()
        self.offered = None
        self.pushed = 0
        self.popped = 0
        self.has_count = hasattr(dut, "count_o")
        # Hold reset and the clock low before the first evaluation, so that no assertion sees the random initial state
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False)

    def drive(self, valid_rate, ready_rate):
        """Offer an item (held until taken) and set the sink ready, just after an edge."""
        if self.offered is None and self.rng.random() < valid_rate:
            self.offered = self.rng.getrandbits(WIDTH)
        self.dut.in_valid_i.value = self.offered is not None
        self.dut.in_item_i.value = self.offered if self.offered is not None else self.rng.getrandbits(WIDTH)
        self.dut.out_ready_i.value = self.rng.random() < ready_rate

    def check_valid(self, occupancy, out_valid):
        """Check out_valid_o against the items held."""
        assert out_valid == (occupancy > 0), f"out_valid_o {out_valid} with {occupancy} items"

    def check(self):
        """Check the settled outputs of this cycle and apply its transfers to the model; return True on a pop."""
        dut = self.dut
        occupancy = len(self.queue)
        in_ready = int(dut.in_ready_o.value)
        out_valid = int(dut.out_valid_o.value)
        self.check_valid(occupancy, out_valid)
        assert in_ready == (occupancy < CAPACITY), f"in_ready_o {in_ready} with {occupancy} items"
        if self.has_count:
            assert int(dut.count_o.value) == occupancy, f"count_o {int(dut.count_o.value)}, expected {occupancy}"
        popped = False
        if out_valid and int(dut.out_ready_i.value):
            expected = self.queue.popleft()
            actual = int(dut.out_item_o.value)
            assert actual == expected, f"item {actual:#x}, expected {expected:#x}"
            self.popped += 1
            popped = True
        if in_ready and int(dut.in_valid_i.value):
            self.queue.append(self.offered)
            self.offered = None
            self.pushed += 1
        return popped

    async def cycle(self, valid_rate, ready_rate):
        self.drive(valid_rate, ready_rate)
        await ReadOnly()
        popped = self.check()
        await RisingEdge(self.dut.clk_i)
        return popped

    async def run(self, cycles, valid_rate, ready_rate):
        for _ in range(cycles):
            await self.cycle(valid_rate, ready_rate)

    async def reset(self, cycles=3, mid_cycle=False):
        """Assert reset (optionally between edges), check the outputs stay low, release after an edge."""
        dut = self.dut
        if mid_cycle:
            self.drive(0.8, 0.5)
            await Timer(PERIOD_NS // 2, unit="ns")
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await ReadOnly()
            assert int(dut.in_ready_o.value) == 0, "in_ready_o high in reset"
            assert int(dut.out_valid_o.value) == 0, "out_valid_o high in reset"
            if self.has_count:
                assert int(dut.count_o.value) == 0, "count_o not zero in reset"
            await RisingEdge(dut.clk_i)
            self.drive(0.8, 0.5)
        dut.rst_ni.value = 1
        self.queue.clear()
        self.offered = None


async def start(dut, seed):
    bench = StreamBench(dut, seed)
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    await bench.reset()
    return bench


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_traffic(dut):
    """Random valid and ready rates, stalls to full, drains and resets under traffic."""
    bench = await start(dut, 11)
    phases = [
        ("balanced", 0.7, 0.7),
        ("fill", 0.9, 0.2),
        ("drain", 0.2, 0.9),
        ("stall", 1.0, 0.0),
        ("bursts", 1.0, 1.0),
        ("slow sink", 0.6, 0.4),
    ]
    for round_index in range(3):
        for name, valid_rate, ready_rate in phases:
            await bench.run(150, valid_rate, ready_rate)
            dut._log.info("round %d %s: %d pushed, %d popped, %d held", round_index, name, bench.pushed,
                          bench.popped, len(bench.queue))
        await bench.reset(cycles=1 + round_index, mid_cycle=True)
        dut._log.info("round %d: reset under traffic", round_index)
    assert bench.pushed > 1000 and bench.popped > 1000, "too little traffic"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def full_throughput(dut):
    """One transfer per cycle when both sides are always ready, and a full drain at one item per cycle."""
    bench = await start(dut, 12)
    cycles = 200
    await bench.run(cycles, 1.0, 1.0)
    assert bench.popped >= cycles - 1, f"{bench.popped} items in {cycles} cycles"

    await bench.run(CAPACITY + 4, 1.0, 0.0)
    assert len(bench.queue) == CAPACITY, "did not fill"
    before = bench.popped
    await bench.run(CAPACITY, 0.0, 1.0)
    assert bench.popped - before == CAPACITY, "drain slower than one item per cycle"
    dut._log.info("throughput: %d items in %d cycles, full drain of %d items at one per cycle", cycles - 1, cycles,
                  CAPACITY)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def first_cycle_after_reset(dut):
    """An item offered in the first cycle after reset is taken at once and appears in the next cycle."""
    bench = await start(dut, 13)
    for attempt in range(4):
        bench.offered = bench.rng.getrandbits(WIDTH)
        await bench.cycle(1.0, 1.0)
        assert bench.pushed == attempt + 1, "item not taken in the first cycle after reset"
        await bench.cycle(0.0, 1.0)
        assert bench.popped == attempt + 1, "item did not appear in the second cycle after reset"
        await bench.reset(cycles=1 + attempt)
    dut._log.info("first cycle after reset: %d items taken at once", bench.pushed)
