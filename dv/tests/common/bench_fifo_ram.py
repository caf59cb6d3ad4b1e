"""Random traffic checks of bx_fifo_ram against a Python queue."""

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from bench_stream import CAPACITY, PERIOD_NS, WIDTH, StreamBench

# Cycles a held item may wait at an empty output: one RAM read and one prefetch register
LATENCY = 2


class RamFifoBench(StreamBench):
    """Drive random traffic, compare every output against a queue and bound the wait at the output."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.waiting = 0
        self.longest_wait = 0
        # Start with reset high and assert it before the first edge. Reset must fall once for the asynchronous reset
        # to clear the random initial state before any assertion samples it.
        dut.rst_ni.value = Immediate(1)

    def check_valid(self, occupancy, out_valid):
        """Allow the RAM's read latency before an item held shows at the output."""
        assert not out_valid or occupancy > 0, "out_valid_o high with no item held"
        if occupancy and not out_valid:
            self.waiting += 1
            self.longest_wait = max(self.longest_wait, self.waiting)
            assert self.waiting <= LATENCY, f"no item at the output for {self.waiting} cycles with {occupancy} held"
        else:
            self.waiting = 0

    async def reset(self, cycles=3, mid_cycle=False):
        await super().reset(cycles, mid_cycle)
        self.waiting = 0


async def start(dut, seed):
    bench = RamFifoBench(dut, seed)
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    await Timer(PERIOD_NS // 4, unit="ns")
    await bench.reset()
    dut._log.info("bx_fifo_ram: %d items of %d bits", CAPACITY, WIDTH)
    return bench


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_traffic(dut):
    """Random valid and ready rates, stalls to full, drains and resets under traffic."""
    bench = await start(dut, 31)
    phases = [
        ("balanced", 0.7, 0.7),
        ("fill", 0.9, 0.2),
        ("drain", 0.2, 0.9),
        ("stall", 1.0, 0.0),
        ("bursts", 1.0, 1.0),
        ("slow sink", 0.6, 0.4),
        ("fast sink", 0.5, 0.95),
        ("sparse", 0.1, 0.5),
    ]
    for round_index in range(4):
        for name, valid_rate, ready_rate in phases:
            await bench.run(200, valid_rate, ready_rate)
            dut._log.info("round %d %s: %d pushed, %d popped, %d held, longest wait %d", round_index, name,
                          bench.pushed, bench.popped, len(bench.queue), bench.longest_wait)
        await bench.reset(cycles=1 + round_index, mid_cycle=True)
        dut._log.info("round %d: reset under traffic", round_index)
    assert bench.pushed > 2000 and bench.popped > 2000, "too little traffic"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def full_throughput(dut):
    """One transfer per cycle on an empty FIFO, then a fill to capacity and a drain at one item per cycle."""
    bench = await start(dut, 32)
    cycles = 200
    await bench.run(cycles, 1.0, 1.0)
    assert bench.popped >= cycles - 1, f"{bench.popped} items in {cycles} cycles"
    dut._log.info("empty FIFO: %d items in %d cycles", bench.popped, cycles)

    await bench.run(CAPACITY + 4, 1.0, 0.0)
    assert len(bench.queue) == CAPACITY, "did not fill"
    before = bench.popped
    await bench.run(CAPACITY, 0.0, 1.0)
    assert bench.popped - before == CAPACITY, "drain slower than one item per cycle"
    dut._log.info("full drain of %d items at one per cycle", CAPACITY)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def ram_streaming(dut):
    """Items that pass through the RAM leave at one per cycle while the sink is ready."""
    bench = await start(dut, 33)
    for held in sorted({3, CAPACITY // 2, CAPACITY - 1}):
        await bench.run(held, 1.0, 0.0)
        assert len(bench.queue) == held, f"held {len(bench.queue)} items, expected {held}"
        for index in range(300):
            assert await bench.cycle(1.0, 1.0), f"no item left in streaming cycle {index} with {held} held"
        while bench.queue:
            assert await bench.cycle(0.0, 1.0), f"no item left in the drain with {len(bench.queue)} held"
        dut._log.info("streamed 300 items through %d held ones, then drained at one per cycle", held)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def first_cycle_after_reset(dut):
    """An item offered in the first cycle after reset is taken at once and appears in the next cycle."""
    bench = await start(dut, 34)
    for attempt in range(4):
        bench.offered = bench.rng.getrandbits(WIDTH)
        await bench.cycle(1.0, 1.0)
        assert bench.pushed == attempt + 1, "item not taken in the first cycle after reset"
        await bench.cycle(0.0, 1.0)
        assert bench.popped == attempt + 1, "item did not appear in the second cycle after reset"
        await bench.reset(cycles=1 + attempt)
    dut._log.info("first cycle after reset: %d items taken at once", bench.pushed)
