"""Borax-CP gate-level tests"""

import time

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import scenario as sc
from env import Env, watchdog
from model import regs, stimulus
from top_support import full_check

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


def keep_tables(bench, pairs):
    """Drop every calibration, crystal map and ring-difference entry that the crystal pairs do not need."""
    geometry = bench.settings.geometry
    crystals = {end for pair in pairs for end in pair[:2]}
    for link, entries in enumerate(bench.calib):
        for local in [k for k in entries if (link, k) not in crystals]:
            del entries[local]
    locals_used = {local for _, local in crystals}
    for local in [k for k in geometry.crystal_map if k not in locals_used]:
        del geometry.crystal_map[local]
    deltas = set()
    for (_, local_a), (_, local_b), _ in pairs:
        ring_a, ring_b = geometry.crystal_map[local_a][0], geometry.crystal_map[local_b][0]
        deltas |= {ring_a - ring_b, ring_b - ring_a}
    for index in [i for i in geometry.ring_diff if i - 256 not in deltas]:
        del geometry.ring_diff[index]


@cocotb.test()
async def test_e2e_pairs(dut):
    """Back-to-back pairs between six crystals through one frame, checked exactly against the reference model."""
    env = Env(dut, seed=41)
    # (link, local crystal) of each end and the second end's offset in time LSBs
    pairs = [((0, 5), (2, 37), 10), ((1, 9), (3, 25), 90), ((0, 50), (2, 18), -70)]
    rounds = 4

    async def body():
        started = time.monotonic()

        # Load only the table entries of the six crystals
        bench = sc.Bench(env)
        keep_tables(bench, pairs)
        env.log.info("loading %d calibration, %d crystal map and %d ring-difference entries",
                     sum(len(entries) for entries in bench.calib), len(bench.settings.geometry.crystal_map),
                     len(bench.settings.geometry.ring_diff))
        await bench.bring_up()
        env.log.info("brought up at cycle %d", env.cycle)
        rng = np.random.default_rng(41)
        cpl = bench.scanner.crystals_per_link
        window = bench.cfg.window

        # Send each pair four times
        def make(start, stop, first_time):
            events = []
            moment = start + 10000
            for _ in range(rounds):
                for (link_a, local_a), (link_b, local_b), offset in pairs:
                    events.append(stimulus.Event(bench.raw_for(link_a, local_a, moment), link_a * cpl + local_a, 420))
                    events.append(stimulus.Event(bench.raw_for(link_b, local_b, moment + offset),
                                                 link_b * cpl + local_b, 420))
                    # Keep every pair out of the windows of its neighbours
                    moment += 2 * window
            return events

        # Run one frame and compare it with the model
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=1500)
        check, prediction, stage, _ = await full_check(bench, frame)
        check.eq("prompt pairs binned by the model", len(prediction.binned), rounds * len(pairs))
        elapsed = time.monotonic() - started
        env.log.info("%d cycles in %.0f s, %.0f cycles per second", env.cycle, elapsed, env.cycle / elapsed)
        check.finish()

    await watchdog(body(), 45000, "test_e2e_pairs")
