"""Time base step tests of bx_top at 4 links"""

import dataclasses
import os

import cocotb

import scenario as sc
from env import Env, watchdog
from model import build as bx_build
from model import stimulus
from top_support import held_bench_config, held_frame_across_steps

# Build under test, the shared 4-link build unless the wrapper names another
BUILD = bx_build.TOP_BUILDS[os.environ.get("BX_TOP_BUILD", "small")]


def held_bench(env):
    """Bench of the held frame whose model takes its sizes from BUILD."""
    bench = sc.Bench(env, held_bench_config(stimulus.Scanner(links=env.links)))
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
