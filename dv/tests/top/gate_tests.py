"""Frame gate cases at the top level"""

import cocotb

import scenario as sc
from env import Env, watchdog
from model import lmode, pipeline, regs, stats
from model.calib import CalibEntry

IDX = pipeline.STAGE


@cocotb.test()
async def test_swap_with_disabled_link(dut):
    """A swap armed while one link is disabled completes, and the disabled link takes the new bank as well."""
    env = Env(dut, seed=61)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)

        # Load new shadow entries on every link
        old = bench.calib
        probe = [(link, crystal) for link in range(4) for crystal in (0, 17)]
        new = {(link, crystal): CalibEntry(time_offset=5 * link - crystal, energy_gain=1010 + crystal,
                                           energy_offset=link, window_low=90, window_high=910)
               for link, crystal in probe}
        for (link, crystal), entry in new.items():
            value = entry.pack()
            await env.write(regs.calib(link, crystal), value & 0xFFFFFFFF)
            await env.write(regs.calib(link, crystal, True), value >> 32)

        # Disable link 3 and arm a frame with the swap
        await env.write(regs.LINK_ENABLE, 0x7)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 1_500_000
        env.log.info("arm a swap frame with link 3 disabled")
        await bench.arm(start, start + 60_000, 0x61, swap=True)
        status = await env.wait_irq(regs.IRQ_FRAME_DONE,
                                    30000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link))
        check.true(f"SWAP_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_SWAP_DONE)
        check.eq("STATUS.SWAP_PENDING after the swap", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)

        # Check that the shadow bank now holds the previous active entries
        env.log.info("read back the shadow bank of the enabled links")
        for link, crystal in probe:
            low = await env.read(regs.calib(link, crystal))
            high = await env.read(regs.calib(link, crystal, True))
            check.eq(f"shadow of link {link} entry {crystal} after the swap (previous active)", high << 32 | low,
                     old[link][crystal].pack())

        # Enable link 3 again and read its shadow bank
        env.log.info("enable link 3 and read back its shadow bank")
        await env.write(regs.LINK_ENABLE, 0xF)
        await env.wait_cycles(40)
        for crystal in (0, 17):
            low = await env.read(regs.calib(3, crystal))
            high = await env.read(regs.calib(3, crystal, True))
            check.eq(f"shadow of re-enabled link 3 entry {crystal}", high << 32 | low, old[3][crystal].pack())
        check.finish()

    await watchdog(body(), 60000, "test_swap_with_disabled_link")


@cocotb.test()
async def test_frame_with_no_link(dut):
    """A frame armed with every link disabled opens and closes at once and raises FRAME_DONE."""
    env = Env(dut, seed=62)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        check = sc.Checker(env.log)

        # Disable every link and arm
        await env.write(regs.LINK_ENABLE, 0)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        start = env.timebase.now + 200_000
        stop = start + 60_000
        env.log.info("arm a frame with no link enabled")
        await bench.arm(start, stop, 0x62)
        status = await env.wait_irq(regs.IRQ_FRAME_DONE,
                                    20000 + 2 * stats.dump_beats(4, bench.scanner.crystals_per_link))
        check.true(f"FRAME_DONE not raised (INT_STATUS 0x{status:x})", status & regs.IRQ_FRAME_DONE)
        check.eq("STATUS.ARMED, OPEN and CLOSING after the frame",
                 await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_OPEN | regs.ST_CLOSING), 0)

        # Check the frame records and the gate counters
        await env.wait_cycles(200)
        records = sc.frames_of(bench.ring.records()).get(0x62, [])
        fields = [lmode.decode(r) for r in records]
        check.eq("records of the frame with no link", [f["type"] for f in fields], ["frame_open", "frame_close"])
        if len(fields) == 2:
            check.eq("frame open start and stop", (fields[0]["start"], fields[0]["stop"]),
                     (start & sc.TIME_MASK, stop & sc.TIME_MASK))
            check.eq("frame close stop", fields[1]["stop"], stop & sc.TIME_MASK)
        stage, _ = await bench.read_counters()
        for name in ("BEFORE_START", "AFTER_STOP", "BETWEEN_FRAMES", "MERGED"):
            check.eq(f"{name} of the frame with no link", stage[IDX[name]], 0)
        check.finish()

    await watchdog(body(), 60000, "test_frame_with_no_link")
