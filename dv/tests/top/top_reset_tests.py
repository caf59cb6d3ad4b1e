"""Reset tests of bx_top at 4 links"""

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.triggers import ReadOnly, Timer

import env as tb_env
import scenario as sc
from env import Env, watchdog
from env import CLOCK_PS
from model import regs
from model import link as lk
from model.timebase import TIME_MASK, precedes
from top_support import ResetWatch, bench_up, full_check, point_and_line, settle, stress
from top_support import PortLog, arm_and_plan, finish_frame


def first_cycle_access(env, write_address, write_value, read_address, seen):
    """Return a host_first coroutine that presents a write and a read in the first cycle out of reset."""

    async def access():
        env.host.init_write(write_address, write_value.to_bytes(4, "little"))
        seen["read"] = env.host.init_read(read_address, 4)
        await RisingEdge(env.dut.clk)
        await RisingEdge(env.dut.clk)
        dut = env.dut
        for channel in ("aw", "w", "ar"):
            valid = int(getattr(dut, f"s_axil_{channel}valid").value)
            ready = int(getattr(dut, f"s_axil_{channel}ready").value)
            seen[channel] = (valid, ready)
        seen["tready"] = int(dut.s_link_tready.value)

    return access


def check_first_cycle(check, seen):
    check.eq("first cycle after reset: write address valid and ready", seen["aw"], (1, 1))
    check.eq("first cycle after reset: write data valid and ready", seen["w"], (1, 1))
    check.eq("first cycle after reset: read address valid", seen["ar"][0], 1)
    check.eq("first cycle after reset: link tready", seen["tready"], 0xF)


async def restart(bench, check):
    """Set up the ring again, program the block, wait for the sweep and run the swap frame; check its dump."""
    env = bench.env
    bench.ring = sc.RingHost(env, bench.cfg.ring_size, bench.cfg.buffer_length)
    bench.ring.install()
    bench.zero_histograms()
    await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
    await bench.program()
    await env.wait_init_done()
    env.ring_task = cocotb.start_soon(bench.ring.service())
    await bench.swap_frame()
    dump = bench.stats_dump()
    check.eq("per-crystal counters dumped by the swap frame after reset", dump.crystals, {})


# Time base steps into and out of the last cycle of reset. The first is past half the stamp range, so R from the cycle
# before would extend every fresh stamp 2^36 LSB too low, and the second stays inside WATCHDOG_LIMIT.
JUMP_INTO_LAST = (1 << 35) + (1 << 22)
JUMP_OUT_OF_RESET = 20000
# LSB by which the two singles of a link lie either side of the lane floor T - HORIZON
FLOOR_MARGIN = 2000


async def jump_around_last_reset_cycle(env):
    """Wait for rst_n to rise, then jump the time base at the edges that start and end the last cycle of reset."""
    while int(env.dut.rst_n.value):
        await settle(env)
    while not int(env.dut.rst_n.value):
        await settle(env)
    env.jump_timebase(JUMP_INTO_LAST)
    last = await settle(env)
    env.jump_timebase(JUMP_OUT_OF_RESET)
    return last


def links_quiet(env):
    return lambda: all(not lane.valid and lane.ptr >= len(lane.words) for lane in env.lanes)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during a loaded frame, access every port in the first cycle after reset, then run a clean frame."""
    env = Env(dut, seed=19)

    async def body():
        bench = sc.Bench(env)
        await bench.bring_up()
        env.set_busy(20)
        rng = np.random.default_rng(19)
        start = env.timebase_of_cycle(env.cycle + 600)
        await bench.arm(start, start + 3_000_000, 0x10)
        events, _ = bench.phantom(rng, env.timebase.now + 1000, start + 3_000_000, 16e6, 4e6)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 9000)
        await env.wait_cycles(4000)
        env.log.info("reset in mid-traffic at cycle %d", env.cycle)
        first = {}

        async def first_cycle_access():
            # queue a write and a read so both are presented in the first cycle out of reset
            env.host.init_write(regs.INT_ENABLE, (0x3FF).to_bytes(4, "little"))
            read_event = env.host.init_read(regs.ID, 4)
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            for ch in ("aw", "w", "ar"):
                first[ch + "valid"] = int(getattr(dut, f"s_axil_{ch}valid").value)
                first[ch + "ready"] = int(getattr(dut, f"s_axil_{ch}ready").value)
                first[ch] = first[ch + "valid"] and first[ch + "ready"]
            first["tvalid"] = int(dut.s_link_tvalid.value)
            first["tready"] = int(dut.s_link_tready.value)
            first["read"] = read_event

        bench.ring = sc.RingHost(env, bench.cfg.ring_size, bench.cfg.buffer_length)
        env.ring_task.cancel()
        bench.ring.install()
        await env.reset(host_first=first_cycle_access)
        check = sc.Checker(env.log)
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check.true(f"first cycle after reset: host presented nothing ({first})", first["awvalid"] and first["arvalid"])
        check.true(f"first cycle after reset: host accepted nothing ({first})", first["aw"] or first["ar"])
        check.eq("first cycle after reset: links presenting", first["tvalid"], 0xF)
        check.eq("first cycle after reset: link tready", first["tready"], 0xF)
        await first["read"].wait()
        check.eq("ID read in the first cycle", int.from_bytes(first["read"].data.data, "little"), regs.ID_VALUE)
        check.eq("INT_ENABLE written in the first cycle", await env.read(regs.INT_ENABLE), 0x3FF)
        check.eq("STATUS after reset", await env.read(regs.STATUS) & ~regs.ST_INIT_DONE, 0)
        stage = await env.stage_counters()
        check.eq("stage counters after reset", stage, [0] * 32)
        check.eq("RING_PRODUCER after reset", await env.read(regs.RING_PRODUCER), 0)
        for address, name in ((regs.HORIZON, 10240), (regs.PROMPT_WINDOW, 500), (regs.RING_SIZE, 2)):
            check.eq(f"register 0x{address:x} after reset", await env.read(address), name)
        # clear what the aborted frame left in memory
        for line in [l for l in env.memory.lines if sc.HIST_BASE_PROMPT <= l << 5 < sc.HIST_BASE_DELAYED + sc.HIST_SPAN]:
            del env.memory.lines[line]
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()
        await env.wait_init_done()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        await bench.swap_frame()
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=4000)
        check2, _, _, links = await full_check(bench, frame)
        check.errors += check2.errors
        check.finish()

    await watchdog(body(), 65000, "test_reset_mid_traffic")


@cocotb.test()
async def test_arm_after_reset(dut):
    """An arm in the first cycle after reset is refused until INIT_DONE; then the arm rules."""
    env = Env(dut, seed=22)

    async def body():
        check = sc.Checker(env.log)

        async def arm_first():
            env.host.init_write(regs.CONTROL, regs.CTRL_ARM.to_bytes(4, "little"))

        ring = sc.RingHost(env)
        ring.install()
        await env.reset(host_first=arm_first)
        env.ring_task = cocotb.start_soon(ring.service())
        await env.write(regs.INT_ENABLE, 0)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"first-cycle arm: ARM_ERROR 0x{error:x} lacks the init bit", error & regs.ARM_ERR_INIT)
        status = await env.read(regs.STATUS)
        check.eq("STATUS.ARMED after a refused arm", status & regs.ST_ARMED, 0)
        check.true("ARM_REFUSED not raised", await env.read(regs.INT_STATUS) & regs.IRQ_ARM_REFUSED)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL & ~regs.IRQ_INIT_DONE)
        bench = sc.Bench(env)
        bench.ring = ring
        if not await env.read(regs.STATUS) & regs.ST_INIT_DONE:
            start = env.timebase.now + 2_000_000
            error = await bench.arm(start, start + 100_000, 1, expect_error=None)
            done = await env.read(regs.STATUS) & regs.ST_INIT_DONE
            check.true(f"arm before INIT_DONE: ARM_ERROR 0x{error:x}",
                       error == regs.ARM_ERR_INIT or (done and error == 0))
            if error == 0:
                await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
                await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
                await env.write(regs.INT_ENABLE, 0)
        await env.wait_init_done()
        init_cycles = env.cycle - env.reset_cycle
        env.log.info("INIT_DONE seen %d cycles after reset", init_cycles)

        # Clear INIT_DONE, which is raised once per sweep
        check.true("INIT_DONE interrupt source not raised", await env.read(regs.INT_STATUS) & regs.IRQ_INIT_DONE)
        await env.write(regs.INT_STATUS, regs.IRQ_INIT_DONE)
        await env.wait_cycles(64)
        check.eq("INIT_DONE interrupt source after clearing it", await env.read(regs.INT_STATUS) & regs.IRQ_INIT_DONE,
                 0)
        if tb_env.STATS_BUILT:
            # the sweep clears C/8 words of eight counters
            check.true(f"INIT_DONE after {init_cycles} cycles, before the sweep of C/8 cycles", init_cycles >= 8192 // 8)
        start = env.timebase.now + 3_000_000
        await bench.arm(start, start, 2, expect_error=regs.ARM_ERR_TIMES)
        await bench.arm(start, start + 100_000, 3)
        check.eq("STATUS.ARMED", await env.read(regs.STATUS) & regs.ST_ARMED, regs.ST_ARMED)
        await env.write(regs.CONTROL, regs.CTRL_ARM)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"arm while armed: ARM_ERROR 0x{error:x} lacks the busy bit", error & regs.ARM_ERR_BUSY)
        await env.write(regs.INT_STATUS, regs.IRQ_ALL)
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 30000)
        check.eq("STATUS after frame done", await env.read(regs.STATUS) & (regs.ST_ARMED | regs.ST_CLOSING), 0)
        # a swap arm far ahead stays pending, and a second swap arm is refused
        start = env.timebase.now + 3_000_000
        await bench.arm(start, start + 100_000, 4, swap=True)
        check.true("SWAP_PENDING after a swap arm", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING)
        resp = await env.write_resp(regs.calib(0, 0), 0)
        check.eq("calibration write while a swap is pending", resp, regs.SLVERR)
        await env.write(regs.CONTROL, regs.CTRL_ARM | regs.CTRL_SWAP)
        error = await env.read(regs.ARM_ERROR)
        check.true(f"second swap arm: ARM_ERROR 0x{error:x} lacks the swap bit", error & regs.ARM_ERR_SWAP)
        await env.wait_irq(regs.IRQ_FRAME_DONE, 40000)
        check.eq("SWAP_PENDING after the swap frame", await env.read(regs.STATUS) & regs.ST_SWAP_PENDING, 0)
        check.finish()

    await watchdog(body(), 60000, "test_arm_after_reset")


@cocotb.test()
async def test_reset_alone_first_access(dut):
    """A reset with no traffic after a frame: a write and a read of one register in the first cycle, every
    register back at its reset value, then a frame exact against the model."""
    env = Env(dut, seed=49)

    async def body():
        bench, check, rng = await bench_up(env, 49, sc.Config(horizon=20000))
        check.eq("HORIZON before the reset", await env.read(regs.HORIZON), 20000)

        # Reset the idle block and write and read HORIZON in the first cycle
        env.ring_task.cancel()
        seen = {}
        await env.reset(host_first=first_cycle_access(env, regs.HORIZON, 12345, regs.HORIZON, seen))
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check_first_cycle(check, seen)
        await seen["read"].wait()
        check.eq("HORIZON read beside the first-cycle write", int.from_bytes(seen["read"].data.data, "little"), 12345)

        # Read every register back
        for address, reg in sorted(regs.register_table().items()):
            if reg.reset is None or address in (regs.STATUS, regs.HORIZON):
                continue
            if reg.name.startswith("LINK_COUNTER") and address & 0x3F in (4 * lk.PACKETS, 4 * lk.TREADY_LOW):
                continue
            value = await env.read(address)
            if address == regs.INT_STATUS:
                value &= ~regs.IRQ_INIT_DONE
            check.eq(f"{reg.name} after reset", value, 0 if reg.access == "WO" else reg.reset & reg.read_mask)
        check.eq("STATUS after reset", await env.read(regs.STATUS) & ~regs.ST_INIT_DONE, 0)
        check.eq("LINK_STALLED after reset", await env.read(regs.LINK_STALLED), 0)
        env.log.info("registers read back after the reset")

        # Run a frame on the restarted block
        await restart(bench, check)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.finish()

    await watchdog(body(), 40000, "test_reset_alone_first_access")


@cocotb.test()
async def test_reset_during_dump(dut):
    """A reset while the statistics dump runs: the sweep clears every counter, so the next dumps hold only their
    own frames."""
    env = Env(dut, seed=50)

    async def body():
        bench, check, rng = await bench_up(env, 50)
        cpl = bench.scanner.crystals_per_link
        total = sc.stats.dump_beats(4, cpl)
        region = (sc.STATS_BASE >> 5, (sc.STATS_BASE >> 5) + total)

        # Run traffic through a frame and wait for its dump to start
        start = env.timebase_of_cycle(env.cycle + 900)
        stop = start + 3000 * 325
        await bench.arm(start, stop, 0x60)
        arm_cycle = env.cycle
        events = point_and_line(bench, rng)(start, stop, env.timebase.now + 20000)
        bench.plan(events, rng, env.cycle + 2, env.cycle + 5000)

        def dump_beats():
            return sum(1 for cycle, _, line, _ in env.lmode.write_log
                       if cycle > arm_cycle and region[0] <= line < region[1])

        await env.wait_until(lambda: dump_beats() > 0, 20000, "start of the statistics dump", step=16)
        await env.wait_cycles(600)
        written = dump_beats()
        env.log.info("reset after %d of %d dump beats at cycle %d", written, total, env.cycle)
        check.true(f"dump not in progress at the reset ({written} of {total} beats)", 0 < written < total)
        check.eq("FRAME_DONE before the dump finished", await env.read(regs.INT_STATUS) & regs.IRQ_FRAME_DONE, 0)

        # Reset and write and read INT_ENABLE in the first cycle
        env.ring_task.cancel()
        seen = {}
        await env.reset(host_first=first_cycle_access(env, regs.INT_ENABLE, 0x3FF, regs.INT_ENABLE, seen))
        check.true("an output was active while rst_n was low", not env.quiet_error())
        check_first_cycle(check, seen)
        await seen["read"].wait()
        check.eq("INT_ENABLE read beside the first-cycle write", int.from_bytes(seen["read"].data.data, "little"),
                 0x3FF)
        check.eq("stage counters after reset", await env.stage_counters(), [0] * 32)

        # Restart, and check the next frame and its dump exactly
        await restart(bench, check)
        frame = await bench.run_frame(point_and_line(bench, rng), rng, lead_cycles=900, frame_cycles=3000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.finish()

    await watchdog(body(), 50000, "test_reset_during_dump")


@cocotb.test()
async def test_reset_load_cycle(dut):
    """The time base jumps by just over 2^35 LSB into the last cycle of a reset and by 20,000 LSB out of it. Each
    link then sends two singles, HORIZON before that cycle's time base and 2,000 LSB either side of it. R loaded from
    the last cycle of reset extends both correctly, N keeps the lane out of the stall, and T makes exactly the earlier
    single late. R or N from the cycle before would fail the time check or stall every lane at once, and T from it
    would take both singles, while T from the cycle after would drop both as late."""
    env = Env(dut, seed=86)
    horizon = 10240
    limit = 250000

    async def body():
        bench, check, _ = await bench_up(env, 86, sc.Config(identity_time=True))
        env.ring_task.cancel()

        # Load the entries of the singles into the second bank too, so the bank that reset leaves active holds them
        tables = [dict(sorted(entries.items())[:2]) for entries in bench.calib]
        await bench.load_shadow(tables)

        # Silence every link and reset with the jumps
        for link in range(env.links):
            env.auto_heartbeat[link] = False
        await env.wait_until(links_quiet(env), 400, "links quiet", step=1)
        resets = ResetWatch(env)
        start = env.cycle
        jump = cocotb.start_soon(jump_around_last_reset_cycle(env))
        await env.reset(cycles=6)
        last = resets.last_reset_cycle(start)
        check.eq("last cycle of reset", await jump, last)
        await env.wait_cycles(2)
        before, loaded, after = (resets.cycles[cycle][1] for cycle in (last - 1, last, last + 1))
        env.log.info("last cycle of reset %d at time base 0x%012x, 0x%x past the cycle before and %d before the next",
                     last, loaded, (loaded - before) & TIME_MASK, (after - loaded) & TIME_MASK)

        # Send two singles on every link either side of T - HORIZON
        floor = loaded - horizon
        times = [floor - FLOOR_MARGIN, floor + FLOOR_MARGIN]
        for link, entries in enumerate(tables):
            singles = [(link * bench.scanner.crystals_per_link + local, 500, time)
                       for local, time in zip(entries, times)]
            env.queue_packet(link, lk.singles_packet(env.next_sequence(link), singles), env.cycle)
        await env.wait_until(links_quiet(env), 200, "packets sent", step=1)
        await env.wait_cycles(40)
        resets.stop()

        # Check the stimulus tells the cycles apart
        check.true(f"time base step 0x{(loaded - before) & TIME_MASK:x} into the last cycle of reset",
                   (loaded - before) & TIME_MASK >= JUMP_INTO_LAST)
        check.true(f"time base step {(after - loaded) & TIME_MASK} out of reset",
                   (after - loaded) & TIME_MASK >= JUMP_OUT_OF_RESET)

        def late(newest, calibrated):
            return sum(precedes(time, (newest - horizon) & TIME_MASK) for time in calibrated)

        # Read LINK_STALLED first, because the lanes stall about 680 cycles after reset
        check.eq("LINK_STALLED", await env.read(regs.LINK_STALLED), 0)

        # Compare every link with the models, taking T from the last cycle of reset
        for link, entries in enumerate(tables):
            model = lk.LinkRx(link, bench.scanner.crystals_per_link, limit, loaded)

            # Take only R from the cycle before, because N from it would stall the lane and reload R
            early = lk.LinkRx(link, bench.scanner.crystals_per_link, limit, before)
            early.newest = loaded & TIME_MASK
            for word, tlast, timebase in env.sent[link]:
                model.feed(word, tlast, timebase)
                early.feed(word, tlast, timebase)
            check.eq(f"link {link} TIME_ERRORS with R from the cycle before", early.counters[lk.TIME_ERRORS], 2)
            calibrated = [entry.apply(time, 500) for entry, time in zip(entries.values(), times)]
            check.eq(f"link {link} energies kept by the calibration model", [kept for _, _, kept in calibrated],
                     [True, True])
            calibrated = [time for time, _, _ in calibrated]
            check.eq(f"link {link} late singles with T from the cycle before, the last cycle and the cycle after",
                     [late(newest, calibrated) for newest in (before, loaded, after)], [0, 1, 2])
            seen = await env.link_counters(link)
            for index in range(lk.WATCHDOG + 1):
                check.eq(f"link {link} {lk.LINK_COUNTER_NAMES[index]}", seen[index], model.counters[index])
            check.eq(f"link {link} SINGLES", seen[lk.SINGLES], 2)
            expected = ((lk.ENERGY_REJECTS, 0), (lk.CALIB_LATE, 0), (lk.LATE_SINGLES, late(loaded, calibrated)))
            for index, want in expected:
                check.eq(f"link {link} {lk.LINK_COUNTER_NAMES[index]}", seen[index], want)
        env.log.info("counters read by cycle %d, %d cycles after reset", env.cycle, env.cycle - last)
        check.finish()

    await watchdog(body(), 60000, "test_reset_load_cycle")


@cocotb.test()
async def test_reset_loads_reference(dut):
    """The time base jumps by 2^40 LSB while the block is in reset, and the first packet of link 1 after reset holds
    singles stamped near the new time base. The lane's R and N come from the time base of the reset, so the
    singles pass the time check and the lane does not stall, with the receive counters equal to the model."""
    env = Env(dut, seed=305)
    watched = 1

    async def body():
        check = sc.Checker(env.log)
        await env.reset()
        await env.wait_cycles(300)

        # Jump the time base three cycles into the next reset, with link 1 quiet
        env.auto_heartbeat[watched] = False
        await env.wait_until(lambda: not env.lanes[watched].valid
                             and env.lanes[watched].ptr >= len(env.lanes[watched].words), 400, "link 1 quiet", step=1)

        async def jump_in_reset():
            await env.wait_until(lambda: env.in_reset, 200, "reset asserted", step=1)
            await env.wait_cycles(3)
            env.jump_timebase(1 << 40)
            env.log.info("time base jumped by 2^40 LSB in reset at cycle %d", env.cycle)

        jump = cocotb.start_soon(jump_in_reset())
        await env.reset(cycles=10)
        check.true("time base not jumped during the reset", jump.done())
        check.true("an output was active while rst_n was low", not env.quiet_error())

        # Send singles near the new time base as the first packet of link 1
        now = env.timebase.now
        cpl = sc.stimulus.Scanner().crystals_per_link
        singles = [(watched * cpl + 3 + n, 420, now - 4000 + 100 * n) for n in range(6)]
        env.queue_packet(watched, lk.singles_packet(env.next_sequence(watched), singles), env.cycle)
        env.log.info("first packet of link %d queued at cycle %d, time base 0x%012x", watched, env.cycle,
                     now & TIME_MASK)
        await env.wait_cycles(60)
        env.auto_heartbeat[watched] = True
        env.wake_lanes()
        await env.wait_cycles(200)

        # Compare the receive counters with the model
        model = lk.LinkRx(watched, cpl, 250000, env.reset_timebase)
        for word, last, timebase in env.sent[watched]:
            model.feed(word, last, timebase)
        seen = await env.link_counters(watched)
        for index in range(lk.WATCHDOG):
            if index != lk.PACKETS:
                check.eq(f"link {watched} {lk.LINK_COUNTER_NAMES[index]}", seen[index], model.counters[index])
        check.true(f"link {watched} PACKETS {seen[lk.PACKETS]} below the model's first packet",
                   seen[lk.PACKETS] >= 1)
        check.eq(f"link {watched} SINGLES", seen[lk.SINGLES], len(singles))
        check.eq(f"link {watched} WATCHDOG", seen[lk.WATCHDOG], 0)
        check.eq("LINK_STALLED", await env.read(regs.LINK_STALLED), 0)
        env.log.info("link %d counters after the reset: %s", watched, seen[:lk.WATCHDOG + 1])
        check.finish()

    await watchdog(body(), 5000, "test_reset_loads_reference")


@cocotb.test()
async def test_stress_reset_in_close_seed_23(dut):
    """Back-to-back frames on the small ring held now and then, with the reset after one frame's stop, during its
    close-out or dump, seed 23."""
    await stress(dut, 23, ring_size=4, buffer_length=256, holds=True, reset_late=True)


# Outputs held low in reset
QUIET_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid", "irq",
                 "m_axi_hist_awvalid", "m_axi_hist_wvalid", "m_axi_hist_arvalid", "m_axi_hist_bready",
                 "m_axi_hist_rready", "m_axi_lmode_awvalid", "m_axi_lmode_wvalid", "m_axi_lmode_arvalid",
                 "m_axi_lmode_bready", "m_axi_lmode_rready")


def active_outputs(dut):
    names = [name for name in QUIET_OUTPUTS if int(getattr(dut, name).value)]
    if int(dut.s_link_tready.value):
        names.append(f"s_link_tready 0x{int(dut.s_link_tready.value):x}")
    return names


def lite_channels(dut):
    return {channel: (int(getattr(dut, f"s_axil_{channel}valid").value),
                      int(getattr(dut, f"s_axil_{channel}ready").value)) for channel in ("aw", "w", "ar")}


async def reset_with_window(env, check, what, low_ps, enable_value):
    """Pull rst_n low low_ps after the middle of a cycle, and present a host write and read and a packet on every
    link from the first edge after it rises. Check every output low in reset, including the two cycles up to the
    second edge after the rise, and the write taken in the cycle after that. Return the read."""
    dut = env.dut
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 3, unit="ps")

    # Drop the traffic of the sources and memory, which reset with the block
    env.in_reset = True
    env._drop_traffic()
    dut.rst_n.value = 0
    await Timer(low_ps, unit="ps")
    check.eq(f"{what}: outputs active before rst_n rises", active_outputs(dut), [])
    env.sent = [[] for _ in range(env.links)]
    dut.rst_n.value = 1
    await Timer(1, unit="ps")

    # Present a packet on every link and a host access from the first edge on
    for link in range(env.links):
        env.queue_packet(link, lk.heartbeat_packet(env.next_sequence(link), env.timebase.now), env.cycle)
    env.host.init_write(regs.INT_ENABLE, enable_value.to_bytes(4, "little"))
    read = env.host.init_read(regs.HORIZON, 4)

    # Check the last cycle of reset, between the first and the second edge after the rise
    await RisingEdge(dut.clk)
    await ReadOnly()
    last = dict(lite_channels(dut), tvalid=int(dut.s_link_tvalid.value), active=active_outputs(dut))
    env.reset_timebase = env.timebase.now
    check.eq(f"{what}: time base of the last reset cycle", int(dut.timebase.value), env.reset_timebase & TIME_MASK)
    await RisingEdge(dut.clk)
    env.in_reset = False
    for lane in env.lanes:
        lane.next_heartbeat = env.cycle + 1
    env.wake_lanes()
    await ReadOnly()
    first = dict(lite_channels(dut), tready=int(dut.s_link_tready.value))
    env.reset_cycle = env.cycle
    env.log.info("%s: last reset cycle %s, first cycle %s", what, last, first)
    check.eq(f"{what}: outputs active in the last cycle of reset", last["active"], [])
    check.eq(f"{what}: write and read presented in the last cycle of reset",
             (last["aw"][0], last["w"][0], last["ar"][0]), (1, 1, 1))
    check.eq(f"{what}: links presenting in the last cycle of reset", last["tvalid"], 0xF)
    check.eq(f"{what}: write address and data taken in the first cycle after reset", (first["aw"], first["w"]),
             ((1, 1), (1, 1)))
    check.eq(f"{what}: link tready in the first cycle after reset", first["tready"], 0xF)
    await RisingEdge(dut.clk)
    return read


async def check_after_reset(env, check, what, enable_value, read):
    await read.wait()
    check.eq(f"{what}: HORIZON read beside the first write", int.from_bytes(read.data.data, "little"), 10240)
    status = await env.read(regs.STATUS)
    check.eq(f"{what}: STATUS read {env.cycle - env.reset_cycle} cycles after reset", status, 0)
    check.eq(f"{what}: INT_ENABLE written in the first cycle", await env.read(regs.INT_ENABLE), enable_value)
    for address, name in ((regs.RING_PRODUCER, "RING_PRODUCER"), (regs.RING_CONSUMER, "RING_CONSUMER"),
                          (regs.FRAME_NUMBER, "FRAME_NUMBER"), (regs.FRAME_START_LO, "FRAME_START_LO"),
                          (regs.LOST_PROMPT, "LOST_PROMPT"), (regs.LOST_OTHER, "LOST_OTHER")):
        check.eq(f"{what}: {name} after reset", await env.read(address), 0)
    check.eq(f"{what}: LINK_ENABLE after reset", await env.read(regs.LINK_ENABLE), 0xF)
    check.eq(f"{what}: stage counters after reset", await env.stage_counters(), [0] * 32)
    for link in range(env.links):
        counts = await env.link_counters(link)
        check.eq(f"{what}: link {link} SINGLES and RELEASED after reset",
                 (counts[lk.SINGLES], counts[lk.RELEASED]), (0, 0))

    # Arm before the sweep has finished, with nothing armed
    start = env.timebase.now + 500_000
    for address, value in ((regs.FRAME_START_LO, start & 0xFFFFFFFF), (regs.FRAME_START_HI, start >> 32 & 0xFFFF),
                           (regs.FRAME_STOP_LO, (start + 100_000) & 0xFFFFFFFF),
                           (regs.FRAME_STOP_HI, (start + 100_000) >> 32 & 0xFFFF)):
        await env.write(address, value)
    await env.write(regs.CONTROL, regs.CTRL_ARM)
    check.eq(f"{what}: ARM_ERROR of an arm {env.cycle - env.reset_cycle} cycles after reset",
             await env.read(regs.ARM_ERROR), regs.ARM_ERR_INIT)
    status = await env.read(regs.INT_STATUS)
    check.eq(f"{what}: INT_STATUS after the refused arm", status & ~regs.IRQ_INIT_DONE, regs.IRQ_ARM_REFUSED)
    await env.write(regs.INT_STATUS, regs.IRQ_ALL)
    await env.wait_init_done()


@cocotb.test()
async def test_reset_pulse_and_release(dut):
    """Reset: rst_ni is asserted asynchronously, and no port accepts a transfer while the block is in reset, which
    lasts to the second clock edge after rst_ni rises. A reset pulse of a third of a cycle with no clock edge
    inside it, in the middle of a loaded frame, resets the block. Then a reset of four cycles on the idle block.
    Each time a host write and read and a packet on every link are presented from the first edge after the rise:
    every output stays low through the last cycle of reset, and the write is taken in the first cycle after it.
    Registers and counters are back at their reset values, the counter sweep starts again, so an arm is refused
    for it alone, and the block then runs a frame equal to the model with a ring set up from index zero."""
    env = Env(dut, seed=814)

    async def body():
        bench, check, rng = await bench_up(env, 814, sc.Config(horizon=20000))

        # Load a frame and pulse the reset in its middle
        frame, _ = await arm_and_plan(bench, rng, point_and_line(bench, rng, pair_rate=16e6, single_rate=4e6),
                                      600, 20000)
        await env.wait_cycles(3000)
        check.true("frame not open at the reset pulse", await env.read(regs.STATUS) & regs.ST_OPEN)
        env.ring_task.cancel()
        read = await reset_with_window(env, check, "reset pulse", CLOCK_PS // 3, 0x155)
        log = PortLog(env)
        await check_after_reset(env, check, "reset pulse", 0x155, read)

        # Reset the idle block for four cycles
        read = await reset_with_window(env, check, "reset of four cycles", 4 * CLOCK_PS, 0x2AA)
        check.true("an output was active while rst_n was low", not env.quiet_error())
        await check_after_reset(env, check, "reset of four cycles", 0x2AA, read)

        # Check that both masters stayed quiet from the reset pulse to here
        log.stop()
        check.eq("list-mode write bursts, descriptor reads, histogram reads and write-backs after the reset pulse",
                 [len(log.lmode_aw), len(log.lmode_ar), len(log.hist_ar), len(log.hist_aw)], [0, 0, 0, 0])

        # Set the ring up from index zero and run a frame
        bench.ring = sc.RingHost(env, bench.cfg.ring_size, bench.cfg.buffer_length)
        bench.ring.install()
        bench.zero_histograms()
        await env.write(regs.INT_ENABLE, regs.IRQ_FRAME_DONE)
        await bench.program()
        env.ring_task = cocotb.start_soon(bench.ring.service())
        await bench.swap_frame()
        frame, _ = await arm_and_plan(bench, rng, point_and_line(bench, rng), 900, 3000)
        await finish_frame(bench, frame, 40000)
        sub, _, _, _ = await full_check(bench, frame)
        check.errors += sub.errors
        check.eq("first buffer after the reset", bench.ring.buffers[0].index if bench.ring.buffers else None, 0)
        check.finish()

    await watchdog(body(), 90000, "test_reset_pulse_and_release")
