"""Borax-CP top-level rated-load test at 24 links"""

import time

import numpy as np

import cocotb

import env as tb_env
import scenario as sc
from env import Env, watchdog
from model import pipeline, stimulus
from model import link as lk
from model.timebase import TIME_MASK
from top_tests import full_check

IDX = pipeline.STAGE
LINKS = 24


@cocotb.test()
async def test_rated_load_24(dut):
    """24 links at 12 M singles/s each for a few microseconds: no loss from the links to the window engines."""
    env = Env(dut, links=LINKS, seed=31)
    wall = time.monotonic()

    async def body():
        scanner = stimulus.Scanner(links=LINKS)
        bench = sc.Bench(env, sc.Config(scanner=scanner, link_enable=(1 << LINKS) - 1))
        await bench.bring_up()
        env.log.info("bring-up done at cycle %d after %.0f s", env.cycle, time.monotonic() - wall)
        env.set_busy(10)
        rng = np.random.default_rng(31)
        frame_cycles = 2400
        target = 12.3e6

        def make(start, stop, first_time):
            begin, end = max(first_time, start - 60000), stop + 60000
            events, _ = bench.phantom(rng, begin, end, 40e6, 0.0)
            span = (end - begin) * 8e-12
            cpl = scanner.crystals_per_link
            for l in range(LINKS):
                have = sum(1 for e in events if e.crystal // cpl == l) / span
                events += stimulus.singles(rng, scanner, max(target - have, 0.0), begin, end, [l])
            return events

        env.tready_low = [0] * LINKS

        async def watch():
            await env.wait_cycles(950)
            env.tready_low_watch = True
            await env.wait_cycles(frame_cycles)
            env.tready_low_watch = False

        cocotb.start_soon(watch())
        frame_wall = time.monotonic()
        frame = await bench.run_frame(make, rng, lead_cycles=900, frame_cycles=frame_cycles, done_limit=60000)
        env.log.info("frame done after %.0f s of wall time", time.monotonic() - frame_wall)
        check, prediction, stage, links = await full_check(bench, frame)
        seconds = frame_cycles * tb_env.CLOCK_PS * 1e-12
        for l in range(LINKS):
            for name in ("TREADY_LOW", "CRC_ERRORS", "TIME_ERRORS", "LATE_SINGLES", "OVERFLOWS", "WATCHDOG"):
                check.eq(f"link {l} {name}", links[l][lk.LINK_COUNTER_NAMES.index(name)], 0)
        check.eq("tready low cycles seen at the links during the frame", env.tready_low, [0] * LINKS)
        cpl = scanner.crystals_per_link
        offered = [sum(1 for e in bench.last_events if e.crystal // cpl == l and frame.contains(e.time & TIME_MASK))
                   / seconds / 1e6 for l in range(LINKS)]
        merged = stage[IDX["MERGED"]] / seconds / 1e6
        env.log.info("offered singles rate per link: min %.2f, mean %.2f, max %.2f M/s", min(offered),
                     sum(offered) / LINKS, max(offered))
        env.log.info("sustained singles rate into the window engines: %.1f M/s (%d singles in %.2f us), "
                     "prompt pairs %d, delayed pairs %d", merged, stage[IDX["MERGED"]], seconds * 1e6,
                     stage[IDX["PROMPT_PAIRS"]], stage[IDX["DELAYED_PAIRS"]])
        check.eq("singles into the window engines vs the model's in-frame singles", stage[IDX["MERGED"]],
                 len(prediction.inside))
        # each link is a Poisson source of 12 M/s, so only the mean over the links is held to the rate
        check.true(f"mean offered load {sum(offered) / LINKS:.2f} M singles/s per link, below 11.5",
                   sum(offered) / LINKS > 11.5)
        env.log.info("test wall time %.0f s", time.monotonic() - wall)
        check.finish()

    await watchdog(body(), 400000, "test_rated_load_24")
