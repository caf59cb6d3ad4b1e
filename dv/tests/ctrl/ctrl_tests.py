"""cocotb tests of bx_ctrl host writes timed against block events, checked with the frame control model."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from ctrl_model import ARM_LEAD_MIN, ARM_MARGIN, CLEAR_DELAY, SWAP_LEAD_LIMIT, TIME_MOD, FrameControl, regs

PULSES = ("frame_close_event_i", "hist_done_i", "lmode_done_i", "stats_done_i", "link_error_i")
LEVELS = ("init_done_i", "swap_pending_i")
TIMEBASE_START = 0x1234_0000
FRAME_START = TIMEBASE_START + 1_000_000
FRAME_STOP = FRAME_START + 3_000_000
WAIT_LIMIT = 200
HORIZON_RESET = 10240


class Bench:
    """Drives the host port, the close-out pulses and the level inputs once per cycle, on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.pulses = {}
        self.levels = {}
        self.arm_pulses = 0
        self.swap_arm_pulses = 0
        self.arm_cycles = []
        self.read_handshake = None
        self.timebase_step = 1
        self.reset_cycle = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        cocotb.start_soon(self._count_arms())

    def timebase(self, cycle):
        return (TIMEBASE_START + self.timebase_step * cycle) % TIME_MOD

    async def _count_arms(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            if self.dut.arm_o.value == 1:
                self.arm_cycles.append(self.cycle)
            self.arm_pulses += int(self.dut.arm_o.value)
            self.swap_arm_pulses += int(self.dut.swap_arm_o.value)

    async def tick(self):
        """Move to the next cycle and drive its time base, pulses and level changes."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.timebase_i.value = self.timebase(self.cycle)
        for name in PULSES:
            getattr(dut, name).value = int(self.cycle in self.pulses.get(name, ()))
        for name in LEVELS:
            changes = self.levels.get(name, {})
            if self.cycle in changes:
                getattr(dut, name).value = changes[self.cycle]

    async def ticks(self, count):
        for _ in range(count):
            await self.tick()

    async def reset(self, init_done=True, swap_pending=0):
        dut = self.dut
        for name in ("aw_addr_i", "aw_valid_i", "w_data_i", "w_strb_i", "w_valid_i", "b_ready_i", "ar_addr_i",
                     "ar_valid_i", "r_ready_i", "frame_open_i", *LEVELS, *PULSES):
            getattr(dut, name).value = 0
        self.pulses = {}
        self.levels = {}
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        await self.ticks(2)
        self.reset_cycle = self.cycle
        await self.tick()
        dut.rst_ni.value = 1
        dut.init_done_i.value = int(init_done)
        dut.swap_pending_i.value = swap_pending
        await self.ticks(3)
        self.arm_pulses = 0
        self.swap_arm_pulses = 0
        self.arm_cycles = []

    async def wait_for(self, name, what):
        """Tick until the named output is high in the current cycle."""
        for _ in range(WAIT_LIMIT):
            await ReadOnly()
            if getattr(self.dut, name).value == 1:
                return
            await self.tick()
        raise AssertionError(f"watchdog: {what} not seen after {WAIT_LIMIT} cycles")

    async def write(self, address, data, at_cycle=None):
        """Write one register and return its response and the cycle of its address and data handshake."""
        dut = self.dut
        if at_cycle is None:
            await self.tick()
        else:
            assert self.cycle < at_cycle, f"write planned for cycle {at_cycle} but the bench is at {self.cycle}"
            while self.cycle < at_cycle:
                await self.tick()
        dut.aw_addr_i.value = address
        dut.w_data_i.value = data
        dut.w_strb_i.value = 0xF
        dut.aw_valid_i.value = 1
        dut.w_valid_i.value = 1
        dut.b_ready_i.value = 1
        await self.wait_for("aw_ready_o", f"write handshake at 0x{address:x}")
        handshake = self.cycle
        assert at_cycle is None or handshake == at_cycle, f"write handshake in cycle {handshake}, planned {at_cycle}"
        assert dut.w_ready_o.value == 1, "aw_ready without w_ready"
        await self.tick()
        dut.aw_valid_i.value = 0
        dut.w_valid_i.value = 0
        await self.wait_for("b_valid_o", f"write response at 0x{address:x}")
        response = int(dut.b_resp_o.value)
        await self.tick()
        dut.b_ready_i.value = 0
        return response, handshake

    async def read(self, address):
        dut = self.dut
        await self.tick()
        dut.ar_addr_i.value = address
        dut.ar_valid_i.value = 1
        dut.r_ready_i.value = 1
        await self.wait_for("ar_ready_o", f"read handshake at 0x{address:x}")
        self.read_handshake = self.cycle
        await self.tick()
        dut.ar_valid_i.value = 0
        await self.wait_for("r_valid_o", f"read data at 0x{address:x}")
        response, data = int(dut.r_resp_o.value), dut.r_data_o.value.to_unsigned()
        await self.tick()
        dut.r_ready_i.value = 0
        assert response == regs.OKAY, f"read of 0x{address:x} answered {response}"
        return data

    async def set_frame(self, start=FRAME_START, stop=FRAME_STOP):
        start %= TIME_MOD
        stop %= TIME_MOD
        writes = ((regs.FRAME_START_LO, start & 0xFFFF_FFFF), (regs.FRAME_START_HI, start >> 32),
                  (regs.FRAME_STOP_LO, stop & 0xFFFF_FFFF), (regs.FRAME_STOP_HI, stop >> 32))
        for address, value in writes:
            response, _ = await self.write(address, value)
            assert response == regs.OKAY, f"frame register 0x{address:x} answered {response}"

    async def arm(self, model, at_cycle=None, events=None, swap=False, start=FRAME_START, stop=FRAME_STOP):
        """Write CONTROL.ARM, and give the model the arm at its handshake cycle."""
        data = regs.CTRL_ARM | (regs.CTRL_SWAP if swap else 0)
        response, handshake = await self.write(regs.CONTROL, data, at_cycle)
        assert response == regs.OKAY, f"CONTROL.ARM answered {response}"
        arm = (handshake, "arm", {"frame_start": start % TIME_MOD, "frame_stop": stop % TIME_MOD,
                                  "timebase": self.timebase(handshake), "swap": swap})
        if events is None:
            model.run([arm])
        else:
            events.append(arm)
        return handshake

    async def close_out(self):
        """Send the frame close and both close-out reports, and wait until the statistics dump starts."""
        start = self.cycle + 2
        self.pulses = {"frame_close_event_i": {start}, "hist_done_i": {start + 1}, "lmode_done_i": {start + 2}}
        await self.tick()
        await self.wait_for("close_done_o", "close-out done")

    async def finish_frame(self, model):
        """Close the armed frame and end its statistics dump with frame done."""
        await self.close_out()
        done = self.cycle + 4
        self.pulses["stats_done_i"] = {done}
        await self.ticks(done + 2 - self.cycle)
        model.run([(done, "frame_done", {})])

    async def compare(self, model, label):
        """Compare the host view of the frame state with the model, and return the mismatch or None."""
        await self.ticks(4)
        arm_error = await self.read(regs.ARM_ERROR)
        status = await self.read(regs.STATUS)
        int_status = await self.read(regs.INT_STATUS)
        checked = regs.IRQ_FRAME_DONE | regs.IRQ_ARM_REFUSED
        shown = regs.ST_INIT_DONE | regs.ST_ARMED
        seen = (arm_error, status & shown, int_status & checked, self.arm_pulses, self.swap_arm_pulses,
                int(self.dut.frame_armed_o.value))
        expected = (model.arm_error, model.status() & shown, model.int_status & checked, model.arms,
                    model.swap_arms, int(model.armed))
        if seen == expected:
            return None
        return (f"{label}: ARM_ERROR, STATUS, INT_STATUS, arm and swap arm pulses and frame_armed "
                f"{[hex(v) for v in seen]}, expected {[hex(v) for v in expected]}")


async def armed_bench(bench, swap=False):
    """Reset, arm a first frame and check it, and return the model."""
    await bench.reset(swap_pending=int(swap))
    model = FrameControl()
    model.init_done = True
    await bench.set_frame()
    await bench.arm(model, swap=swap)
    mismatch = await bench.compare(model, "first arm")
    assert mismatch is None, mismatch
    return model


@cocotb.test()
async def test_arm_at_frame_done(dut):
    """An arm whose write handshake falls from three cycles before frame done to two cycles after it."""
    bench = Bench(dut)
    mismatches = []
    for offset in range(-3, 3):
        await bench.reset()
        model = FrameControl()
        model.init_done = True
        await bench.set_frame()
        await bench.arm(model)
        mismatch = await bench.compare(model, f"offset {offset}, first arm")
        assert mismatch is None, mismatch

        # Plan frame done and the second arm around it
        await bench.close_out()
        done = bench.cycle + 6
        events = [(done, "frame_done", {})]
        bench.pulses["stats_done_i"] = {done}
        handshake = await bench.arm(model, at_cycle=done + offset, events=events)
        await bench.ticks(max(0, done + 2 - bench.cycle))
        results = model.run(events)
        mismatch = await bench.compare(model, f"offset {offset}")
        refused = results[0][1] & regs.ARM_ERR_BUSY
        bench.log.info("arm handshake %+d cycles from frame done (cycle %d): %s expected, %s", handshake - done,
                       handshake, "refusal as busy" if refused else "acceptance", mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_clear_meets_event(dut):
    """A W1C write to LINK_ERROR whose handshake falls from two cycles before to two cycles after the event."""
    bench = Bench(dut)
    await bench.reset()
    model = FrameControl()
    response, _ = await bench.write(regs.INT_ENABLE, regs.IRQ_LINK_ERROR)
    assert response == regs.OKAY, f"INT_ENABLE answered {response}"
    mismatches = []
    for offset in range(-2, 3):
        # Raise the bit first
        bench.pulses = {"link_error_i": {bench.cycle + 2}}
        model.event(regs.IRQ_LINK_ERROR)
        await bench.ticks(4)
        assert await bench.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR, f"offset {offset}: LINK_ERROR not raised"

        # Clear it with the next event placed around the handshake
        handshake = bench.cycle + 10
        event = handshake - offset
        bench.pulses = {"link_error_i": {event}}
        response, handshake = await bench.write(regs.INT_STATUS, regs.IRQ_LINK_ERROR, at_cycle=handshake)
        assert response == regs.OKAY, f"INT_STATUS answered {response}"
        model.run([(handshake, "clear", {"mask": regs.IRQ_LINK_ERROR}),
                   (event, "event", {"bits": regs.IRQ_LINK_ERROR})])
        await bench.ticks(max(0, event + 2 - bench.cycle))
        expected = model.int_status & regs.IRQ_LINK_ERROR
        seen = await bench.read(regs.INT_STATUS) & regs.IRQ_LINK_ERROR
        irq = int(dut.irq_o.value)
        bench.log.info("clear handshake %+d cycles from the event: LINK_ERROR %s, expected %s, irq %d", offset,
                       "set" if seen else "clear", "set" if expected else "clear", irq)
        if seen != expected or irq != int(bool(expected)):
            mismatches.append(f"offset {offset}: LINK_ERROR {seen:#x} and irq {irq}, expected {expected:#x}")
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_arm_lead(dut):
    """Arms with a lead of 0, one below, at and one above the shortest lead, and a frame stop at and just before the
    time base, all taken at the write handshake."""
    bench = Bench(dut)
    mismatches = []
    leads = (0, ARM_LEAD_MIN - 1, ARM_LEAD_MIN, ARM_LEAD_MIN + 1)
    for lead, stop_ahead in [(lead, 3000) for lead in leads] + [(2000, 0), (2000, -1)]:
        await bench.reset()
        model = FrameControl()
        model.init_done = True
        handshake = bench.cycle + 40
        start = bench.timebase(handshake) + lead
        stop = bench.timebase(handshake) + stop_ahead
        await bench.set_frame(start, stop)
        await bench.arm(model, at_cycle=handshake, start=start, stop=stop)
        label = f"lead {lead}, stop {stop_ahead:+d} from the time base"
        mismatch = await bench.compare(model, label)

        # Check the cycle of the counter clear
        expected_cycles = [handshake + CLEAR_DELAY] if model.arms else []
        if mismatch is None and bench.arm_cycles != expected_cycles:
            mismatch = f"{label}: arm_o in cycles {bench.arm_cycles}, expected {expected_cycles}"
        bench.log.info("%s: ARM_ERROR 0x%x expected, %s", label, model.arm_error, mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_arm_margin(dut):
    """Arms whose lead plus length plus the arm margin is one below, at and one above 2^48, for a short lead and a
    lead past half the time range, and a frame longer than 2^47 LSB."""
    bench = Bench(dut)
    mismatches = []
    cases = []
    for lead in (2000, (1 << 47) + 5):
        for total in (TIME_MOD - 1, TIME_MOD, TIME_MOD + 1):
            cases.append((lead, total - ARM_MARGIN - lead))
    cases.append((2000, (1 << 47) + 12345))
    accepted = 0
    for lead, length in cases:
        await bench.reset()
        model = FrameControl()
        model.init_done = True
        handshake = bench.cycle + 40
        start = bench.timebase(handshake) + lead
        stop = start + length
        await bench.set_frame(start, stop)
        await bench.arm(model, at_cycle=handshake, start=start, stop=stop)
        label = f"lead {lead:#x}, length {length:#x}, lead + length + margin {lead + length + ARM_MARGIN:#x}"
        mismatch = await bench.compare(model, label)

        # Check the counter clear of an accepted arm
        expected_cycles = [handshake + CLEAR_DELAY] if model.arms else []
        if mismatch is None and bench.arm_cycles != expected_cycles:
            mismatch = f"{label}: arm_o in cycles {bench.arm_cycles}, expected {expected_cycles}"
        accepted += model.arms
        bench.log.info("%s: ARM_ERROR 0x%x expected, %s", label, model.arm_error, mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)
    assert 0 < accepted < len(cases), f"{accepted} of {len(cases)} arms accepted by the model"


@cocotb.test()
async def test_arm_lead_after_enable(dut):
    """Arms one below and at the shortest lead, long after any link enable and four cycles after a LINK_ENABLE
    write that enables a link, with and without CONTROL.SWAP."""
    bench = Bench(dut)
    mismatches = []
    accepted = 0
    for enable in (False, True):
        for lead in (ARM_LEAD_MIN - 1, ARM_LEAD_MIN):
            for swap in (False, True):
                await bench.reset(swap_pending=int(swap))
                model = FrameControl()
                model.init_done = True
                handshake = bench.cycle + 80
                start = bench.timebase(handshake) + lead
                stop = start + 3_000_000
                await bench.set_frame(start, stop)

                # Disable a link, then enable it again four cycles before the arm
                if enable:
                    response, _ = await bench.write(regs.LINK_ENABLE, 0b0111)
                    assert response == regs.OKAY, f"LINK_ENABLE disable answered {response}"
                    response, _ = await bench.write(regs.LINK_ENABLE, 0b1111, at_cycle=handshake - 4)
                    assert response == regs.OKAY, f"LINK_ENABLE enable answered {response}"
                label = (f"lead {lead}{' with SWAP' if swap else ''}, "
                         f"{'4 cycles after' if enable else 'without'} a link enable")
                await bench.arm(model, at_cycle=handshake, swap=swap, start=start, stop=stop)
                mismatch = await bench.compare(model, label)

                # Check that a refused arm left the configuration unlocked
                response, handshake = await bench.write(regs.HORIZON, 5000)
                locked = model.run([(handshake, "config", {})])[0][1]
                if mismatch is None and response != (regs.SLVERR if locked else regs.OKAY):
                    mismatch = f"{label}: HORIZON write after the arm answered {response}, locked {locked}"
                accepted += model.arms
                bench.log.info("%s: ARM_ERROR 0x%x expected, %s", label, model.arm_error, mismatch or "matched")
                if mismatch:
                    mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)
    assert accepted == 4, f"{accepted} of 8 arms accepted by the model"


@cocotb.test()
async def test_swap_arm_far_ahead(dut):
    """Arms with and without CONTROL.SWAP at leads one below, at and one above the swap lead limit and 2^47."""
    bench = Bench(dut)
    mismatches = []
    leads = (SWAP_LEAD_LIMIT - 1, SWAP_LEAD_LIMIT, SWAP_LEAD_LIMIT + 1, (1 << 47) - 1, 1 << 47, (1 << 47) + 1)
    accepted_swaps = 0
    for lead in leads:
        for swap in (False, True):
            await bench.reset(swap_pending=int(swap))
            model = FrameControl()
            model.init_done = True
            handshake = bench.cycle + 40
            start = bench.timebase(handshake) + lead
            stop = start + 3_000_000
            await bench.set_frame(start, stop)
            await bench.arm(model, at_cycle=handshake, swap=swap, start=start, stop=stop)
            label = f"lead {lead:#x}{' with SWAP' if swap else ''}"
            mismatch = await bench.compare(model, label)

            # Check the swap state the host sees
            if mismatch is None:
                status = await bench.read(regs.STATUS) & regs.ST_SWAP_PENDING
                swap_done = await bench.read(regs.INT_STATUS) & regs.IRQ_SWAP_DONE
                expected = (model.status() & regs.ST_SWAP_PENDING, model.int_status & regs.IRQ_SWAP_DONE)
                if (status, swap_done) != expected:
                    mismatch = (f"{label}: STATUS.SWAP_PENDING and SWAP_DONE {(status, swap_done)}, "
                                f"expected {expected}")
            accepted_swaps += model.swap_arms
            bench.log.info("%s: ARM_ERROR 0x%x expected, %s", label, model.arm_error, mismatch or "matched")
            if mismatch:
                mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)
    assert accepted_swaps == 1, f"{accepted_swaps} swap arms accepted by the model"


@cocotb.test()
async def test_start_era(dut):
    """Arms whose frame start lies just before, at and just past a wrap of the time base, several wraps after reset,
    give the frame the era of its start as a long time counted from the last reset cycle."""
    bench = Bench(dut)
    bench.timebase_step = (1 << 42) + 12345

    def long_timebase(cycle):
        return TIMEBASE_START + bench.timebase_step * cycle

    mismatches = []
    for index, past_wrap in enumerate((-5000, -1, 0, 1, 5000)):
        await bench.reset()
        model = FrameControl()
        model.init_done = True

        # Find a handshake whose time base lies 2^44 to 2^46 LSB below a wrap
        handshake = bench.cycle + 40 + 70 * index
        while not (1 << 44) <= TIME_MOD - bench.timebase(handshake) < (1 << 46):
            handshake += 1
        lead = TIME_MOD - bench.timebase(handshake) + past_wrap
        start = bench.timebase(handshake) + lead
        await bench.set_frame(start, start + 3_000_000)
        await bench.arm(model, at_cycle=handshake, start=start, stop=start + 3_000_000)
        label = f"start {past_wrap:+d} from the wrap, handshake in cycle {handshake}"
        mismatch = await bench.compare(model, label)
        assert model.arms == 1, f"stimulus error: {label} refused by the model"

        # Count the era of the start from the last reset cycle
        expected = (((long_timebase(handshake) + lead) >> 48) - (long_timebase(bench.reset_cycle) >> 48)) & 0xFFFF
        seen = int(dut.start_era_o.value)
        if mismatch is None and seen != expected:
            mismatch = f"{label}: start era {seen}, expected {expected}"
        bench.log.info("%s: start era %d expected, %s", label, expected, mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_timebase_latch(dut):
    """TIMEBASE_LO and TIMEBASE_HI reads while the time base carries into bit 32 every few cycles."""
    bench = Bench(dut)
    bench.timebase_step = 0x1000_0003
    await bench.reset()
    mismatches = []
    carried = 0
    for index in range(8):
        low = await bench.read(regs.TIMEBASE_LO)
        low_handshake = bench.read_handshake
        sampled = bench.timebase(low_handshake + 1)
        await bench.ticks(index)
        high = await bench.read(regs.TIMEBASE_HI)
        carried += (bench.timebase(bench.read_handshake) >> 32) != (sampled >> 32)
        seen = (high << 32) | low
        bench.log.info("TIMEBASE_LO read handshake in cycle %d: 0x%012x, expected 0x%012x", low_handshake, seen,
                       sampled)
        if seen != sampled:
            mismatches.append(f"read {index}: 0x{seen:012x}, expected 0x{sampled:012x}")
    assert not mismatches, "; ".join(mismatches)
    assert carried > 0, "the time base never carried into bit 32 between a TIMEBASE_LO and a TIMEBASE_HI read"


@cocotb.test()
async def test_arm_at_init_done(dut):
    """An arm whose write handshake falls from two cycles before to one cycle after the end of the
    initialization sweep."""
    bench = Bench(dut)
    mismatches = []
    for offset in range(-2, 2):
        await bench.reset(init_done=False)
        model = FrameControl()
        await bench.set_frame()

        # Take the sweep as done in the cycle before STATUS.INIT_DONE first reads set
        rise = bench.cycle + 10
        done = rise - 1
        bench.levels = {"init_done_i": {rise: 1}}
        events = [(done, "init_done", {})]
        await bench.arm(model, at_cycle=done + offset, events=events)
        model.run(events)
        mismatch = await bench.compare(model, f"offset {offset}")
        bench.log.info("arm handshake %+d cycles from the sweep end: ARM_ERROR 0x%x expected, %s", offset,
                       model.arm_error, mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_swap_arm_at_swap_done(dut):
    """A CONTROL.SWAP arm whose write handshake falls from two cycles before to one cycle after the end of the
    previous swap."""
    bench = Bench(dut)
    mismatches = []
    for offset in range(-2, 2):
        model = await armed_bench(bench, swap=True)
        await bench.finish_frame(model)

        # Let the links finish the swap around the second arm
        done = bench.cycle + 10
        bench.levels = {"swap_pending_i": {done: 0}}
        events = [(done, "swap_done", {})]
        await bench.arm(model, at_cycle=done + offset, events=events, swap=True)
        model.run(events)
        mismatch = await bench.compare(model, f"offset {offset}")
        bench.log.info("swap arm handshake %+d cycles from the swap end: ARM_ERROR 0x%x expected, %s", offset,
                       model.arm_error, mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_lock_at_arm_and_frame_done(dut):
    """A configuration write just after an accepted arm, then one whose handshake falls from two cycles before to
    one cycle after frame done."""
    bench = Bench(dut)
    mismatches = []
    for offset in range(-2, 2):
        model = await armed_bench(bench)
        horizon = HORIZON_RESET
        response, _ = await bench.write(regs.HORIZON, 5000)
        assert response == regs.SLVERR, f"HORIZON written after an accepted arm answered {response}"

        # Plan frame done and the write around it
        await bench.close_out()
        done = bench.cycle + 6
        bench.pulses["stats_done_i"] = {done}
        value = 6000 + offset
        response, handshake = await bench.write(regs.HORIZON, value, at_cycle=done + offset)
        results = model.run([(done, "frame_done", {}), (handshake, "config", {})])
        refused = results[0][1]
        if not refused:
            horizon = value
        expected = (regs.SLVERR if refused else regs.OKAY, horizon)
        seen = (response, await bench.read(regs.HORIZON))
        bench.log.info("HORIZON write %+d cycles from frame done: response %d and value %d, expected %d and %d",
                       offset, *seen, *expected)
        if seen != expected:
            mismatches.append(f"offset {offset}: response and HORIZON {seen}, expected {expected}")
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def test_calib_write_at_swap_done(dut):
    """A calibration low-word write whose handshake falls from two cycles before to one cycle after the end of a
    swap."""
    bench = Bench(dut)
    mismatches = []
    for offset in range(-2, 2):
        model = await armed_bench(bench, swap=True)
        await bench.finish_frame(model)

        # Let the links finish the swap around the write
        done = bench.cycle + 10
        bench.levels = {"swap_pending_i": {done: 0}}
        response, handshake = await bench.write(regs.calib(0, 5), 0x1234, at_cycle=done + offset)
        results = model.run([(done, "swap_done", {}), (handshake, "calib", {})])
        expected = regs.SLVERR if results[0][1] else regs.OKAY
        bench.log.info("calibration write %+d cycles from the swap end: response %d, expected %d", offset, response,
                       expected)
        if response != expected:
            mismatches.append(f"offset {offset}: response {response}, expected {expected}")
    assert not mismatches, "; ".join(mismatches)
