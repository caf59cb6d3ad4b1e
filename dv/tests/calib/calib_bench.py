"""Drivers, monitors and checks for the calibration testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from calib_model import (COUNTER_NAMES, ITEM_MARKER, ITEM_SINGLE, MASK48, MASK64, CalibModel, Item, era_of,
                         long_near, long_precedes, pack_entry)

LINK_INDEX = 3
LOCAL_BITS = 13
DEFAULT_LIMIT = 250_000
TIMEBASE_STEP = 325
RESPONSE_LATENCY = 2
# Cycles from the CONTROL write handshake to the swap arm pulse in the block
ARM_LATENCY = 3


class CalibBench:
    """One coroutine drives inputs, the table port and the time base, and samples every output."""

    def __init__(self, dut, seed, timebase, limit=DEFAULT_LIMIT):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.timebase = timebase & MASK48
        self.timebase_step = TIMEBASE_STEP
        # The time base as a long time, era 0 at the sample of the last reset cycle
        self.timebase_driven = self.timebase
        self.timebase_long = self.timebase
        self.limit = limit
        self.floor = 0
        self.model = CalibModel(LOCAL_BITS)
        self.inputs = deque()
        self.requests = deque()
        self.outstanding = deque()
        self.in_probability = 1.0
        self.ready_probability = 1.0
        self.ready_burst = 0
        self.in_reset = False
        self.cycle = 0
        self.arm_request = None
        # With exact_floor set, a single is given to the model when it leaves stage 1, after the floor of that cycle
        self.exact_floor = False
        self.stage1 = None
        self.clear_observations()

    # The lane floor is a long time, and a 48-bit floor written here takes the era nearest to the time base
    @property
    def floor(self):
        return self.floor_long & MASK48

    @floor.setter
    def floor(self, value):
        self.floor_long = long_near(value, self.timebase_long)

    def clear_observations(self):
        self.outputs = []
        self.responses = 0
        self.read_checks = 0

    # Setup and reset

    async def start(self):
        dut = self.dut
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        dut.in_valid.value = 0
        dut.out_ready.value = 0
        dut.table_valid.value = 0
        dut.swap_arm.value = 0
        dut.swap_time.value = 0
        dut.swap_era.value = 0
        dut.lane_floor.value = self.floor
        dut.lane_floor_era.value = era_of(self.floor_long)
        dut.timebase.value = self.timebase
        dut.watchdog_limit.value = self.limit
        for name in ("in_kind", "in_timestamp", "in_link", "in_crystal", "in_energy", "in_era",
                     "table_write", "table_address", "table_data"):
            getattr(dut, name).value = 0
        # Hold reset before the first clock edge, so no assertion sees unreset state
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        self.in_reset = True
        for _ in range(4):
            await self.step()
        await self.release_reset()

    async def release_reset(self):
        """Leave reset at a falling edge and run the first cycle after it."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        self.in_reset = False
        self.model.reset(self.timebase)
        return await self.step(edge=False)

    async def reset(self, cycles=3):
        """Assert reset at a falling edge; requests and responses in flight are abandoned."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        self.in_reset = True
        self.stage1 = None
        self.inputs.clear()
        self.requests.clear()
        self.outstanding.clear()
        await self.step(edge=False)
        for _ in range(cycles - 1):
            await self.step()

    # Per-cycle work

    def choose(self, probability):
        return self.rng.random() < probability

    def choose_ready(self):
        if self.ready_burst > 0:
            self.ready_burst -= 1
            return 0
        if self.rng.random() >= self.ready_probability:
            self.ready_burst = self.rng.randrange(0, 10)
            return 0
        return 1

    async def step(self, edge=True):
        """Run one cycle; returns which of (input, table request) transferred."""
        dut = self.dut
        if edge:
            await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.timebase = (self.timebase + self.timebase_step) & MASK48
        self.timebase_long += (self.timebase - self.timebase_driven) & MASK48
        self.timebase_driven = self.timebase
        dut.timebase.value = self.timebase
        dut.lane_floor.value = self.floor
        dut.lane_floor_era.value = era_of(self.floor_long)
        dut.swap_arm.value = 0
        if self.in_reset:
            self.timebase_long = self.timebase
            dut.in_valid.value = 0
            dut.table_valid.value = 0
            dut.out_ready.value = 0
            assert int(dut.in_ready.value) == 0 and int(dut.table_ready.value) == 0, \
                "ready high in reset"
            return (False, False)
        self.model.timebase(self.timebase, self.limit)

        # Judge the single in stage 1 against this cycle's floor
        advance = int(dut.in_ready.value)
        if self.exact_floor and advance:
            self.model.floor(self.floor_long)
            if self.stage1 is not None:
                self.model.item(self.stage1)
                self.stage1 = None

        # Swap arm pulse
        if self.arm_request is not None:
            self.arm_request[0] -= 1
            if self.arm_request[0] == 0:
                swap_long = self.arm_request[1]
                dut.swap_arm.value = 1
                dut.swap_time.value = swap_long & MASK48
                dut.swap_era.value = era_of(swap_long)
                self.model.arm(swap_long)
                self.arm_request = None

        # Table responses
        if int(dut.table_rsp_valid.value):
            assert self.outstanding, f"cycle {self.cycle}: response without a request"
            issued, write, expected = self.outstanding.popleft()
            assert self.cycle - issued == RESPONSE_LATENCY, \
                f"cycle {self.cycle}: response of cycle {issued} request arrived late"
            if not write and expected is not None:
                data = int(dut.table_rsp_data.value)
                assert data == expected, f"cycle {self.cycle}: read {data:#x}, expected {expected:#x}"
                self.read_checks += 1
            self.responses += 1

        # Output side
        ready = self.choose_ready()
        dut.out_ready.value = ready
        self.out_valid = int(dut.out_valid.value)
        if ready and self.out_valid:
            self.outputs.append((self.cycle, Item(int(dut.out_kind.value),
                                                  int(dut.out_timestamp.value),
                                                  int(dut.out_link.value),
                                                  int(dut.out_crystal.value),
                                                  int(dut.out_energy.value),
                                                  int(dut.out_era.value))))

        # Input side
        in_taken = False
        if self.inputs and self.choose(self.in_probability):
            item = self.inputs[0]
            dut.in_valid.value = 1
            dut.in_kind.value = item.kind
            dut.in_timestamp.value = item.time
            dut.in_link.value = item.link
            dut.in_crystal.value = item.crystal
            dut.in_energy.value = item.energy
            dut.in_era.value = item.era
            if advance:
                self.inputs.popleft()
                if self.exact_floor:
                    self.stage1 = item
                else:
                    self.model.item(item)
                in_taken = True
        else:
            dut.in_valid.value = 0

        # Table requests
        table_taken = False
        if self.requests:
            write, index, data = self.requests[0]
            dut.table_valid.value = 1
            dut.table_write.value = int(write)
            dut.table_address.value = index
            dut.table_data.value = data
            if int(dut.table_ready.value):
                self.requests.popleft()
                if write:
                    self.model.write(index, data)
                    expected = None
                else:
                    expected = self.model.read(index)
                self.outstanding.append((self.cycle, write, expected))
                table_taken = True
        else:
            dut.table_valid.value = 0
        return (in_taken, table_taken)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, max_cycles=5_000):
        """Run until every input, request and expected output has gone through."""
        start = self.cycle
        while (self.inputs or self.requests or self.outstanding or self.stage1 is not None
               or len(self.outputs) < len(self.model.items)):
            await self.step()
            assert self.cycle - start < max_cycles, \
                f"cycle watchdog: not settled after {max_cycles} cycles"
        await self.run(6)

    # Stimulus

    def random_entry(self, wide=False):
        rng = self.rng
        low = rng.randrange(0, 400)
        high = rng.randrange(low, 1024)
        if wide or rng.random() < 0.5:
            low, high = 0, 1023
        return pack_entry(rng.randrange(-1024, 1024), rng.randrange(512, 2048),
                          rng.randrange(-200, 200), low, high)

    def write_entry(self, index, entry):
        self.requests.append((True, index, entry))

    def read_entry(self, index):
        self.requests.append((False, index, 0))

    def era_near(self, time):
        return era_of(long_near(time, self.timebase_long))

    def single(self, time, index, energy=None, link=LINK_INDEX, era=None):
        """A single with the era nearest to the time base, as its time check gives it, unless era is given."""
        energy = self.rng.randrange(1024) if energy is None else energy
        era = self.era_near(time) if era is None else era & 0xFFFF
        return Item(ITEM_SINGLE, time & MASK48, link, (link << LOCAL_BITS) | index, energy, era)

    def marker(self, time, era=None):
        era = self.era_near(time) if era is None else era & 0xFFFF
        return Item(ITEM_MARKER, time & MASK48, LINK_INDEX, era=era)

    def request_arm(self, swap_time, latency=1):
        """Take this cycle as the CONTROL write handshake and pulse the swap arm latency cycles later.

        S takes the era that places it less than 2^48 LSB at or after the time base of this cycle, as bx_ctrl gives
        the frame start its era.
        """
        swap_long = (self.timebase_long + ((swap_time - self.timebase_long) & MASK48)) & MASK64
        self.arm_request = [latency, swap_long]
        return swap_long

    async def arm(self, swap_time, latency=1):
        swap_long = self.request_arm(swap_time, latency)
        await self.run(latency)
        return swap_long

    async def set_floor(self, lane_floor):
        """Move the lane floor once the time base has reached it, with the era nearest to the time base."""
        await self.settle()
        target = long_near(lane_floor, self.timebase_long)
        # The floor never leads the time base, so wait for the time base to reach it
        start = self.cycle
        while long_precedes(self.timebase_long, target):
            await self.step()
            assert self.cycle - start < 20_000, "cycle watchdog: time base never reached the floor"
        await self.set_floor_long(target)

    async def set_floor_long(self, floor_long):
        """Move the lane floor to a long time once the unit is idle, and let the swap state follow."""
        await self.settle()
        self.floor_long = floor_long
        await self.run(4)
        self.model.floor(self.floor_long)
        assert int(self.dut.swap_pending.value) == int(self.model.pending), \
            f"swap pending {int(self.dut.swap_pending.value)}, model {self.model.pending}"

    async def load_banks(self, indices, lead=1000):
        """Give both banks defined entries: fill the shadow bank, swap, fill the new shadow.

        The swap is armed lead LSB ahead of the time base once the writes are done, because S behind the time base
        at the arm would lie almost 2^48 LSB ahead.
        """
        for index in indices:
            self.write_entry(index, self.random_entry())
        await self.settle()
        swap_time = self.timebase + lead
        await self.arm(swap_time)
        await self.set_floor(swap_time)
        for index in indices:
            self.write_entry(index, self.random_entry())
        await self.settle()

    # Checks

    def read_counters(self):
        value = int(self.dut.counters.value)
        return [(value >> (32 * index)) & 0xFFFF_FFFF for index in range(len(COUNTER_NAMES))]

    def check_counters(self):
        actual = self.read_counters()
        for name, want, got in zip(COUNTER_NAMES, self.model.counters, actual):
            self.log.info("counter %-15s model %8d  design %8d", name, want, got)
        assert actual == self.model.counters, "counter mismatch"

    def check_outputs(self):
        expected = self.model.items
        for position, (cycle, item) in enumerate(self.outputs):
            assert position < len(expected), f"cycle {cycle}: extra output {item}"
            assert item == expected[position], \
                f"cycle {cycle}: output {item}, model expects {expected[position]} (item {position})"
        assert len(self.outputs) == len(expected), \
            f"{len(expected) - len(self.outputs)} model items never came out"
        singles = sum(1 for _, item in self.outputs if item.kind == ITEM_SINGLE)
        self.log.info("%d items matched (%d singles), %d responses, %d reads checked",
                      len(expected), singles, self.responses, self.read_checks)
