"""cocotb tests of bx_ctrl frame arm against the frame control model."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from ctrl_model import TIME_MOD, FrameControl, regs

PULSES = ("frame_close_event_i", "hist_done_i", "lmode_done_i", "stats_done_i")
TIMEBASE_START = 0x1234_0000
FRAME_START = TIMEBASE_START + 1_000_000
FRAME_STOP = FRAME_START + 3_000_000
WAIT_LIMIT = 200


class Bench:
    """Drives the host port and the close-out inputs once per cycle, on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.pulses = {}
        self.arm_pulses = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        cocotb.start_soon(self._count_arms())

    def timebase(self, cycle):
        return (TIMEBASE_START + cycle) % TIME_MOD

    async def _count_arms(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.arm_pulses += int(self.dut.arm_o.value)

    async def tick(self):
        """Move to the next cycle and drive its time base and pulses."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.timebase_i.value = self.timebase(self.cycle)
        for name in PULSES:
            getattr(dut, name).value = int(self.cycle in self.pulses.get(name, ()))

    async def reset(self):
        dut = self.dut
        for name in ("aw_addr_i", "aw_valid_i", "w_data_i", "w_strb_i", "w_valid_i", "b_ready_i", "ar_addr_i",
                     "ar_valid_i", "r_ready_i", "frame_open_i", "init_done_i", *PULSES):
            getattr(dut, name).value = 0
        self.pulses = {}
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        for _ in range(3):
            await self.tick()
        dut.rst_ni.value = 1
        dut.init_done_i.value = 1
        for _ in range(3):
            await self.tick()
        self.arm_pulses = 0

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
        await self.tick()
        dut.ar_valid_i.value = 0
        await self.wait_for("r_valid_o", f"read data at 0x{address:x}")
        response, data = int(dut.r_resp_o.value), dut.r_data_o.value.to_unsigned()
        await self.tick()
        dut.r_ready_i.value = 0
        assert response == regs.OKAY, f"read of 0x{address:x} answered {response}"
        return data

    async def set_frame(self):
        writes = ((regs.FRAME_START_LO, FRAME_START & 0xFFFF_FFFF), (regs.FRAME_START_HI, FRAME_START >> 32),
                  (regs.FRAME_STOP_LO, FRAME_STOP & 0xFFFF_FFFF), (regs.FRAME_STOP_HI, FRAME_STOP >> 32))
        for address, value in writes:
            response, _ = await self.write(address, value)
            assert response == regs.OKAY, f"frame register 0x{address:x} answered {response}"

    async def arm(self, model, at_cycle=None, events=None):
        """Write CONTROL.ARM, and give the model the arm at its handshake cycle."""
        response, handshake = await self.write(regs.CONTROL, regs.CTRL_ARM, at_cycle)
        assert response == regs.OKAY, f"CONTROL.ARM answered {response}"
        arm = (handshake, "arm", {"frame_start": FRAME_START, "frame_stop": FRAME_STOP,
                                  "timebase": self.timebase(handshake)})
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

    async def compare(self, model, label):
        """Compare the host view of the frame state with the model, and return the mismatch or None."""
        for _ in range(4):
            await self.tick()
        arm_error = await self.read(regs.ARM_ERROR)
        status = await self.read(regs.STATUS)
        int_status = await self.read(regs.INT_STATUS)
        checked = regs.IRQ_FRAME_DONE | regs.IRQ_ARM_REFUSED
        seen = (arm_error, status & (regs.ST_INIT_DONE | regs.ST_ARMED), int_status & checked, self.arm_pulses,
                int(self.dut.frame_armed_o.value))
        expected = (model.arm_error, model.status(), model.int_status & checked, model.arms, int(model.armed))
        if seen == expected:
            return None
        return (f"{label}: ARM_ERROR, STATUS, INT_STATUS, arm pulses and frame_armed {[hex(v) for v in seen]}, "
                f"expected {[hex(v) for v in expected]}")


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
        for _ in range(max(0, done + 2 - bench.cycle)):
            await bench.tick()
        results = model.run(events)
        mismatch = await bench.compare(model, f"offset {offset}")
        refused = results[0][1] & regs.ARM_ERR_BUSY
        bench.log.info("arm handshake %+d cycles from frame done (cycle %d): %s expected, %s", handshake - done,
                       handshake, "refusal as busy" if refused else "acceptance", mismatch or "matched")
        if mismatch:
            mismatches.append(mismatch)
    assert not mismatches, "; ".join(mismatches)
