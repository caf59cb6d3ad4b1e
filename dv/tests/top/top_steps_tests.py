"""Time base step tests of bx_top at 4 links"""

import dataclasses
import os

import cocotb

from env import Env, watchdog
from model import build as bx_build
from model import stimulus
from top_support import (NEXT_PAIRS, TIME_STEPS, WRAP_STEPS, HeldBench, HeldCase, busy_held_case, held_bench_config,
                         held_frame_across_steps)

# Build under test, the shared 4-link build unless the wrapper names another
BUILD = bx_build.TOP_BUILDS[os.environ.get("BX_TOP_BUILD", "small")]


def held_bench(env):
    """Bench of the held frame whose model takes its sizes from BUILD."""
    bench = HeldBench(env, held_bench_config(stimulus.Scanner(links=env.links)))
    bench.settings = dataclasses.replace(bench.settings, **BUILD.sizes())
    env.log.info("build %s", BUILD)
    return bench


@cocotb.test()
async def test_held_frame_across_time_steps(dut):
    """The histogram memory answers no request from the arm on, so the engines fill and singles of a frame of 60 to
    110 pairs wait in the lanes. The time base then steps forward by 2^47 + 2^44 LSB in nine steps of 2^44 with
    heartbeats on every link, and the memory answers again. The frame and the next one equal the model."""
    env = Env(dut, seed=211)
    await watchdog(held_frame_across_steps(env, held_bench(env), 211), 120000, "test_held_frame_across_time_steps")


@cocotb.test()
async def test_held_frame_across_time_steps_sparse(dut):
    """As test_held_frame_across_time_steps, with 30 to 50 pairs, so fewer singles wait in the lanes."""
    env = Env(dut, seed=223)
    await watchdog(held_frame_across_steps(env, held_bench(env), 223, pairs=(30, 50)), 120000,
                   "test_held_frame_across_time_steps_sparse")


@cocotb.test()
async def test_held_frame_across_wrap(dut):
    """As test_held_frame_across_time_steps, with seventeen steps, 2^48 + 2^44 LSB in all, a bank swap armed with
    the held frame and 20 pairs with singles on every link in the frame after the steps."""
    env = Env(dut, seed=227)
    case = HeldCase(steps=WRAP_STEPS, swap=True, next_pairs=NEXT_PAIRS)
    await watchdog(held_frame_across_steps(env, held_bench(env), 227, case=case), 150000,
                   "test_held_frame_across_wrap")


@cocotb.test()
async def test_held_frame_across_wrap_sparse(dut):
    """As test_held_frame_across_wrap, with 30 to 50 pairs."""
    env = Env(dut, seed=229)
    case = HeldCase(pairs=(30, 50), steps=WRAP_STEPS, swap=True, next_pairs=NEXT_PAIRS)
    await watchdog(held_frame_across_steps(env, held_bench(env), 229, case=case), 150000,
                   "test_held_frame_across_wrap_sparse")


@cocotb.test()
async def test_held_busy_lane_across_time_steps(dut):
    """A frame of 30 to 50 pairs armed with a bank swap, with about 400 more singles on one link, is held behind the
    histogram memory. The busy lane holds its input, so words wait in its receive buffer while the time base steps
    nine times by 2^44 LSB. Those words are time errors once the memory answers, and every other single of the
    frame is merged. The held frame and a frame of 20 pairs with singles on every link after it equal the model."""
    env = Env(dut, seed=233)
    await watchdog(held_frame_across_steps(env, held_bench(env), 233, case=busy_held_case(TIME_STEPS)), 150000,
                   "test_held_busy_lane_across_time_steps")


@cocotb.test()
async def test_held_busy_lane_across_wrap(dut):
    """As test_held_busy_lane_across_time_steps, with seventeen steps, 2^48 + 2^44 LSB in all."""
    env = Env(dut, seed=239)
    await watchdog(held_frame_across_steps(env, held_bench(env), 239, case=busy_held_case(WRAP_STEPS)), 150000,
                   "test_held_busy_lane_across_wrap")
