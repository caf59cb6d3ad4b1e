"""Random access checks of bx_ram_sp and bx_ram_1r1w against a Python dict."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

WIDTH = int(os.environ["BX_WIDTH"])
DEPTH = int(os.environ["BX_DEPTH"])
# A bare macro build defines neither a read of the word written in the same cycle nor rdata_o between reads
BARE = os.environ.get("BX_BARE") == "1"
PERIOD_NS = 4


class RamBench:
    """Keep the expected contents and the expected read data of the next cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = {}
        self.expected = None
        self.reads = 0
        self.checked = 0
        self.held = None
        self.read_last_cycle = False
        self.recent = []
        hot = {0, 1, DEPTH - 1, DEPTH // 2}
        for boundary in (64, 128, 256, 2048):
            if boundary < DEPTH:
                hot.update({boundary - 1, boundary})
        self.hot = sorted(hot)
        # Start idle with the clock low before the first evaluation
        for name in ("clk_i", "req_i", "write_i", "read_i"):
            if hasattr(dut, name):
                getattr(dut, name).value = Immediate(0)
        Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False)

    def address(self):
        if self.rng.random() < 0.4:
            return self.rng.choice(self.hot)
        return self.rng.randrange(DEPTH)

    def check(self, read_last_cycle):
        """Compare rdata_o with the word read last cycle, or with its held value."""
        rdata = int(self.dut.rdata_o.value)
        if read_last_cycle:
            self.reads += 1
            if self.expected is not None:
                assert rdata == self.expected, f"rdata_o {rdata:#x}, expected {self.expected:#x}"
                self.checked += 1
        elif self.held is not None and not BARE:
            assert rdata == self.held, f"rdata_o changed from {self.held:#x} to {rdata:#x} without a read"
        self.held = rdata

    async def sp_cycle(self, request_rate, write_rate, address=None):
        dut = self.dut
        request = self.rng.random() < request_rate
        write = self.rng.random() < write_rate
        address = self.address() if address is None else address
        data = self.rng.getrandbits(WIDTH)
        dut.req_i.value = request
        dut.write_i.value = write
        dut.address_i.value = address
        dut.wdata_i.value = data
        await ReadOnly()
        self.check(self.read_last_cycle)
        self.read_last_cycle = request
        if request:
            # Read-first: every request returns the old word
            self.expected = self.memory.get(address)
            if write:
                self.memory[address] = data
        await RisingEdge(dut.clk_i)

    async def tp_cycle(self, read_rate, write_rate, address=None, same_rate=0.25, follow_rate=0.0, pool=None):
        dut = self.dut
        write = self.rng.random() < write_rate
        read = self.rng.random() < read_rate
        if pool is not None:
            address = self.rng.choice(pool)
        write_address = self.address() if address is None else address
        if self.rng.random() < same_rate:
            read_address = write_address
        else:
            read_address = self.address() if pool is None else self.rng.choice(pool)
        # Read the word written one or two cycles ago
        if follow_rate and self.rng.random() < follow_rate and self.recent:
            read_address = self.rng.choice(self.recent)
        data = self.rng.getrandbits(WIDTH)
        if BARE and write and read_address == write_address:
            read = False
        dut.write_i.value = write
        dut.write_address_i.value = write_address
        dut.wdata_i.value = data
        dut.read_i.value = read
        dut.read_address_i.value = read_address
        await ReadOnly()
        self.check(self.read_last_cycle)
        self.read_last_cycle = read
        if read:
            # A read of the address written in the same cycle returns the old word
            self.expected = self.memory.get(read_address)
        if write:
            self.memory[write_address] = data
        self.recent = ([write_address] if write else []) + self.recent[:1]
        await RisingEdge(dut.clk_i)


async def settle(dut, bench):
    await RisingEdge(dut.clk_i)
    dut._log.info("%s: %d x %d bits", dut._name, DEPTH, WIDTH)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def sp_random(dut):
    """Fill every word, then random reads and writes with idle cycles."""
    bench = RamBench(dut, 21)
    await settle(dut, bench)
    for address in range(DEPTH):
        await bench.sp_cycle(1.0, 1.0, address)
    dut._log.info("filled %d words", DEPTH)
    for rate in (0.9, 0.5, 0.2):
        for _ in range(1500):
            await bench.sp_cycle(rate, 0.4)
        dut._log.info("request rate %.1f: %d reads, %d checked", rate, bench.reads, bench.checked)
    for address in range(DEPTH):
        await bench.sp_cycle(1.0, 0.0, address)
    assert bench.checked > DEPTH + 1000, "too few reads checked"
    dut._log.info("read back all %d words, %d reads checked", DEPTH, bench.checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def tp_random(dut):
    """Fill every word, then random reads and writes, some to the same address in the same cycle."""
    bench = RamBench(dut, 22)
    await settle(dut, bench)
    for address in range(DEPTH):
        await bench.tp_cycle(0.0, 1.0, address)
    dut._log.info("filled %d words", DEPTH)
    for rate in (0.9, 0.5, 0.2):
        for _ in range(1500):
            await bench.tp_cycle(rate, 0.6)
        dut._log.info("read rate %.1f: %d reads, %d checked", rate, bench.reads, bench.checked)
    for address in range(DEPTH):
        await bench.tp_cycle(1.0, 0.0, address, same_rate=1.0)
    assert bench.checked > DEPTH + 1000, "too few reads checked"
    dut._log.info("read back all %d words, %d reads checked", DEPTH, bench.checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def tp_hazards(dut):
    """Reads of the words written in the same and the two previous cycles, on a few addresses, with idle gaps."""
    bench = RamBench(dut, 23)
    await settle(dut, bench)
    pool = sorted({0, DEPTH - 1, DEPTH // 2, min(DEPTH - 1, 32), min(DEPTH - 1, 64)})
    for address in pool:
        await bench.tp_cycle(0.0, 1.0, address)
    dut._log.info("filled %d words: %s", len(pool), pool)
    for read_rate, write_rate in ((0.9, 0.9), (0.7, 0.5), (0.3, 0.8), (0.2, 0.2)):
        for _ in range(1500):
            await bench.tp_cycle(read_rate, write_rate, same_rate=0.3, follow_rate=0.6, pool=pool)
        dut._log.info("read rate %.1f, write rate %.1f: %d reads, %d checked", read_rate, write_rate, bench.reads,
                      bench.checked)
    # A bare build skips the reads that hit the word being written
    minimum = 1500 if BARE else 2500
    assert bench.checked > minimum, f"{bench.checked} reads checked, fewer than {minimum}"
