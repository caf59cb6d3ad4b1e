"""Reorder buffers feeding the merge: a heartbeat that releases held singles on the slowest lane."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "reorder"))
from lane_model import (ITEM_CLOSE, ITEM_MARKER, ITEM_OPEN, ITEM_SINGLE, ITEM_W, KIND_NAMES, TIME_MASK,  # noqa: E402
                        ReorderModel, pack, unpack, wrap)

LINKS = 4
HORIZON = 10240
CYCLE_LSB = 326
NS = 125


@cocotb.test()
async def test_r1_heartbeat_releases_held(dut):
    """Lane 3 holds singles at 1000 ns; its heartbeat at 1300 ns must release them before lane 1's 1100 ns."""
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2604, unit="ps").start())
    timebase = 0x9000_0000_0000
    dut.timebase_i.value = timebase
    dut.horizon_i.value = HORIZON
    dut.in_valid_i.value = 0
    dut.in_item_i.value = 0
    dut.lane_enable_i.value = (1 << LINKS) - 1
    dut.arm_i.value = 0
    dut.out_ready_i.value = 1
    dut.frame_start_i.value = 0
    dut.frame_stop_i.value = 0
    await Timer(100, unit="ps")
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        base = timebase
        timebase += CYCLE_LSB
        dut.timebase_i.value = timebase
    dut.rst_ni.value = 1

    def at(ns):
        return wrap(base + ns * NS)

    queues = [[] for _ in range(LINKS)]
    tags = {}
    for tag, (lane, ns) in enumerate([(3, 1000), (3, 1010), (3, 1020), (3, 1050), (1, 1100)], start=1):
        queues[lane].append((ITEM_SINGLE, at(ns), tag))
        tags[tag] = (lane, ns)
    for lane in (0, 1, 2):
        queues[lane].append((ITEM_MARKER, at(1400), 0))
    stage_two = [(3, (ITEM_MARKER, at(1300), 0))]
    flush = [(lane, (ITEM_MARKER, at(4000), 0)) for lane in range(LINKS)]

    outputs = []
    offers = [None] * LINKS
    cycle = 0
    stage = 0
    armed = False
    while True:
        cycle += 1
        assert cycle < 3000, "watchdog: merged stream did not finish"
        valid = 0
        items = 0
        for lane in range(LINKS):
            if offers[lane] is None and queues[lane]:
                offers[lane] = queues[lane].pop(0)
            if offers[lane] is not None:
                kind, time, tag = offers[lane]
                valid |= 1 << lane
                items |= pack(kind, time, link=lane, crystal=tag) << (ITEM_W * lane)
        dut.in_valid_i.value = valid
        dut.in_item_i.value = items
        dut.arm_i.value = int(cycle == 2)
        if cycle == 2:
            dut.frame_start_i.value = at(500)
            dut.frame_stop_i.value = at(3000)
            armed = True
        await ReadOnly()
        ready = int(dut.in_ready_o.value)
        for lane in range(LINKS):
            if (valid >> lane) & 1 and (ready >> lane) & 1:
                offers[lane] = None
        if int(dut.out_valid_o.value):
            kind, time, link, crystal, _ = unpack(int(dut.out_item_o.value))
            outputs.append((cycle, kind, time, link, crystal))
            if kind == ITEM_CLOSE:
                break
        idle = not any(queues) and all(o is None for o in offers)
        if idle and stage == 0 and cycle > 80:
            # Everything held: lane 3 still has its four singles, lane 1 its single at 1100 ns
            floors = int(dut.lane_floor_o.value)
            floor3 = (floors >> (48 * 3)) & TIME_MASK
            assert floor3 == at(1050) - HORIZON, f"lane 3 floor {floor3:#x} before its heartbeat"
            assert not [o for o in outputs if o[1] == ITEM_SINGLE], "a single left before lane 3's heartbeat"
            dut._log.info("lane 3 holds 4 singles; sending its heartbeat at 1300 ns")
            for lane, item in stage_two:
                queues[lane].append(item)
            stage = 1
        elif idle and stage == 1 and cycle > 160:
            for lane, item in flush:
                queues[lane].append(item)
            stage = 2
        await RisingEdge(dut.clk_i)
        timebase += CYCLE_LSB
        dut.timebase_i.value = wrap(timebase)

    assert armed
    kinds = [o[1] for o in outputs]
    assert kinds[0] == ITEM_OPEN and kinds[-1] == ITEM_CLOSE
    last = None
    for cycle_out, kind, time, link, tag in outputs[1:-1]:
        if last is not None:
            assert ((time - last) & TIME_MASK) < (1 << 47), (
                f"cycle {cycle_out}: {KIND_NAMES[kind]} at {time:#x} precedes {last:#x}")
        last = time
    singles = [tag for _, kind, _, _, tag in outputs if kind == ITEM_SINGLE]
    assert singles == [1, 2, 3, 4, 5], f"merged order {singles}, expected lane 3's four singles before lane 1's"
    dut._log.info("merged %s with %d markers", [tags[t] for t in singles], kinds.count(ITEM_MARKER))


@cocotb.test()
async def test_r1_reenable_drops_queued(dut):
    """Lane 0 is disabled for one cycle with released singles queued in its FIFO; after the enable only the singles
    sent after it are merged."""
    horizon = 64
    timebase = 0x9100_0000_0000
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2604, unit="ps").start())

    # Hold the time base, so the queued singles stay ahead of the floor that the enable reloads
    dut.timebase_i.value = timebase
    dut.horizon_i.value = horizon
    dut.in_valid_i.value = 0
    dut.in_item_i.value = 0
    dut.lane_enable_i.value = (1 << LINKS) - 1
    dut.arm_i.value = 0
    dut.out_ready_i.value = 1
    dut.frame_start_i.value = wrap(timebase - 1000)
    dut.frame_stop_i.value = wrap(timebase + 3000)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    queues = [[] for _ in range(LINKS)]
    offers = [None] * LINKS
    outputs = []
    state = {"cycle": 0, "enable": (1 << LINKS) - 1}

    async def step():
        state["cycle"] += 1
        valid = 0
        items = 0
        for lane in range(LINKS):
            if offers[lane] is None and queues[lane]:
                offers[lane] = queues[lane].pop(0)
            if offers[lane] is not None:
                kind, time, tag = offers[lane]
                valid |= 1 << lane
                items |= pack(kind, time, link=lane, crystal=tag) << (ITEM_W * lane)
        dut.in_valid_i.value = valid
        dut.in_item_i.value = items
        dut.lane_enable_i.value = state["enable"]
        dut.arm_i.value = int(state["cycle"] == 2)
        await ReadOnly()
        ready = int(dut.in_ready_o.value)
        for lane in range(LINKS):
            if (valid >> lane) & 1 and (ready >> lane) & 1:
                offers[lane] = None
        if int(dut.out_valid_o.value):
            kind, time, link, crystal, _ = unpack(int(dut.out_item_o.value))
            outputs.append((state["cycle"], kind, time, link, crystal))
        await RisingEdge(dut.clk_i)

    # Queue released singles of lane 0 behind the floor of the other lanes
    before = ReorderModel(timebase, horizon)
    for index in range(24):
        t = timebase + 200 + 20 * index
        queues[0].append((ITEM_SINGLE, t, 1000 + index))
        before.single(t, 1000 + index)
    for _ in range(40):
        await step()
    assert not queues[0] and offers[0] is None, "lane 0 did not take its singles"
    assert len(before.released) >= 10, f"only {len(before.released)} singles released before the disable"
    assert not [o for o in outputs if o[1] == ITEM_SINGLE], "a single left before the other lanes moved"
    dut._log.info("lane 0 has %d singles released and %d held; disabling it for one cycle", len(before.released),
                  len(before.held))
    state["enable"] = ((1 << LINKS) - 1) & ~1
    await step()
    state["enable"] = (1 << LINKS) - 1

    # New singles on every lane, lane 0's below its queued ones, then a heartbeat past the frame
    models = [ReorderModel(timebase, horizon) for _ in range(LINKS)]
    for lane in range(LINKS):
        for index in range(2):
            t = timebase + 100 + 10 * index + lane
            queues[lane].append((ITEM_SINGLE, t, 2000 + 10 * lane + index))
            models[lane].single(t, 2000 + 10 * lane + index)
        queues[lane].append((ITEM_MARKER, timebase + 4000, 0))
        models[lane].beat(timebase + 4000)
    while not outputs or outputs[-1][1] != ITEM_CLOSE:
        assert state["cycle"] < 1000, "watchdog: the frame did not close"
        await step()

    base = wrap(timebase - 10000)
    expected = sorted(((t - base) & TIME_MASK, lane, order, t, tag)
                      for lane in range(LINKS) for order, (t, tag) in enumerate(models[lane].released))
    kinds = [o[1] for o in outputs]
    assert kinds[0] == ITEM_OPEN and kinds.count(ITEM_CLOSE) == 1
    last = None
    for cycle_out, kind, time, link, tag in outputs[1:-1]:
        if last is not None:
            assert ((time - last) & TIME_MASK) < (1 << 47), (
                f"cycle {cycle_out}: {KIND_NAMES[kind]} of lane {link} at {time:#x} precedes {last:#x}")
        last = time
    got = [(time, link, tag) for _, kind, time, link, tag in outputs if kind == ITEM_SINGLE]
    assert got == [(t, lane, tag) for _, lane, _, t, tag in expected], (
        f"merged {[(hex(t), l, g) for t, l, g in got]}, model {[(hex(e[3]), e[1], e[4]) for e in expected]}")
    dut._log.info("%d singles merged, none of lane 0's %d from before the disable", len(got),
                  len(before.released) + len(before.held))
