"""Reset synchronizer checks with asynchronous assertion and release between edges."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

PERIOD_NS = 4


async def expect(dut, value, what):
    # Expect every copy at the same level
    await ReadOnly()
    copies = len(dut.rst_no.value)
    expected = (1 << copies) - 1 if value else 0
    assert int(dut.rst_no.value) == expected, f"rst_no {int(dut.rst_no.value):#x} of {copies} copies {what}"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def assert_and_release(dut):
    """rst_no falls with rst_ni at once and rises on the second edge after rst_ni rises."""
    rng = random.Random(31)
    # Start rst_ni high and pull it low before the first edge
    # The flops start random, and only a falling edge resets them before the assertions sample them.
    dut.rst_ni.value = Immediate(1)
    dut.clk_i.value = Immediate(0)
    Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False)
    await Timer(1, unit="ns")
    dut.rst_ni.value = 0
    await expect(dut, 0, "after the first fall of rst_ni")
    dut._log.info("first fall of rst_ni at 1 ns, before the first edge")
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        await expect(dut, 0, "in reset")

    for trial in range(40):
        # Release between edges
        await RisingEdge(dut.clk_i)
        await Timer(rng.choice([1, 2, 3]), unit="ns")
        dut.rst_ni.value = 1
        await expect(dut, 0, "right after release")
        await RisingEdge(dut.clk_i)
        await expect(dut, 0, "one edge after release")
        await RisingEdge(dut.clk_i)
        await expect(dut, 1, "two edges after release")
        for _ in range(rng.randrange(4)):
            await RisingEdge(dut.clk_i)
            await expect(dut, 1, "out of reset")

        # Assert between edges, for less than a cycle or for several edges
        await RisingEdge(dut.clk_i)
        await Timer(rng.choice([1, 2]), unit="ns")
        dut.rst_ni.value = 0
        await expect(dut, 0, "right after assertion")
        for _ in range(rng.randrange(3)):
            await RisingEdge(dut.clk_i)
            await expect(dut, 0, "while rst_ni is low")
        if trial % 10 == 9:
            dut._log.info("%d assert and release trials passed", trial + 1)
