"""Borax-CP gate-level tests"""

import cocotb
from cocotb.triggers import RisingEdge

import scenario as sc
from env import Env, watchdog
from model import regs

CONTROL_OUTPUTS = [
    "s_link_tready",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq",
    *(f"m_axi_{master}_{name}" for master in ("hist", "lmode")
      for name in ("awvalid", "wvalid", "bready", "arvalid", "rready")),
]

# Registers whose reset value does not move while heartbeats arrive
FIXED_REGISTERS = [
    regs.ID, regs.BUILD, regs.INT_ENABLE, regs.ARM_ERROR, regs.LINK_ENABLE, regs.HORIZON, regs.WATCHDOG_LIMIT,
    regs.PROMPT_WINDOW, regs.DELAY, regs.POLICY, regs.TRANSAXIAL_COUNT, regs.RADIAL_BINS, regs.TOF_WIDTH,
    regs.TOF_BINS, regs.RING_SIZE, regs.RING_PRODUCER, regs.sector_accept(0), regs.sector_accept(2),
    regs.stage_counter(0),
]


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


def active_outputs(dut):
    return [name for name in CONTROL_OUTPUTS
            if getattr(dut, name).value.is_resolvable and int(getattr(dut, name).value) != 0]


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Every control output is low in reset and known after it, from flops that start unknown."""
    env = Env(dut, seed=31)
    check = sc.Checker(env.log)

    async def body():
        # Check the outputs while the block is held in reset
        for cycle in range(4):
            await RisingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        check.eq("control outputs unknown in reset", unknown, [])
        check.eq("control outputs active in reset", active_outputs(dut), [])
        env.log.info("in reset: %d control outputs low and known", len(CONTROL_OUTPUTS))

        # Release reset and watch the outputs settle
        await env.reset()
        check.eq("control output active or unknown while rst_n was low", env.quiet_error(), 0)
        for cycle in range(16):
            unknown = unknown_outputs(dut)
            check.eq(f"control outputs unknown {cycle} cycles after reset", unknown, [])
            await RisingEdge(dut.clk)
        env.log.info("after reset: every control output known for 16 cycles, tready 0x%x",
                     int(dut.s_link_tready.value))
        check.eq("tready after reset", int(dut.s_link_tready.value), (1 << env.links) - 1)
        check.finish()

    await watchdog(body(), 200, "test_reset_from_unknown")


@cocotb.test()
async def test_register_smoke(dut):
    """Reset values, a write and read back, and refused accesses through the host port."""
    env = Env(dut, seed=32)
    check = sc.Checker(env.log)

    async def body():
        await env.reset()
        table = regs.register_table(links=env.links)

        # Read reset values
        for address in FIXED_REGISTERS:
            reg = table[address]
            value, resp = await env.read_resp(address)
            check.eq(f"{reg.name} read response", resp, regs.OKAY)
            check.eq(f"{reg.name} reset value", value, reg.reset & reg.read_mask)
        env.log.info("read %d reset values", len(FIXED_REGISTERS))

        # Write and read back
        for address, value in ((regs.HORIZON, 20000), (regs.TOF_BINS, 41), (regs.sector_accept(1), 0xC)):
            check.eq(f"write 0x{address:x} response", await env.write_resp(address, value), regs.OKAY)
            check.eq(f"0x{address:x} read back", await env.read(address), value)
        env.log.info("wrote and read back three registers")

        # Refuse bad accesses
        check.eq("out-of-range HORIZON", await env.write_resp(regs.HORIZON, 0), regs.SLVERR)
        check.eq("HORIZON after a refused write", await env.read(regs.HORIZON), 20000)
        check.eq("write to ID", await env.write_resp(regs.ID, 1), regs.SLVERR)
        for address in regs.unmapped_offsets()[:3]:
            value, resp = await env.read_resp(address)
            check.eq(f"read of unmapped 0x{address:x}", (value, resp), (0, regs.SLVERR))
        env.log.info("refused accesses answered with SLVERR")
        check.eq("irq with every source disabled", int(dut.irq.value), 0)
        check.finish()

    await watchdog(body(), 3000, "test_register_smoke")
