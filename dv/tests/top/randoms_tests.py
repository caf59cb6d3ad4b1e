"""Long randoms frame at 24 links"""

import time

import cocotb

from env import Env, watchdog
from top24_tests import LINKS, normal_point, poisson_at_least, randoms_frame, score_randoms

# Seed fixed before the first run, never to be changed
SEED = 59
# About 136 delayed pairs expected in the median sector pair
FRAME_CYCLES = 800000
# Family-wise probability of a false failure of each statistical check
FALSE_ALARM = 0.001


@cocotb.test()
async def test_randoms_long(dut):
    """A long frame of uncorrelated singles: delayed counts per sector pair, by difference and in all agree with
    2 tau S_a S_b T."""
    env = Env(dut, links=LINKS, seed=SEED)
    wall = time.monotonic()

    async def body():
        check, bench, frame, events, window = await randoms_frame(env, SEED, FRAME_CYCLES, wall)
        result = score_randoms(env, bench, frame, events, window)

        # Check the total and the spread of the sector pairs
        check.true(f"total delayed count {result.total_seen:.0f} more than 3 sigma from {result.total_expected:.1f}",
                   abs(result.total_seen - result.total_expected) <= 3 * result.total_sigma)
        check.true(f"chi-square {result.chi_square:.1f} of {len(result.scores)} sector pairs outside "
                   f"{result.chi_low:.1f} to {result.chi_high:.1f}",
                   result.chi_low <= result.chi_square <= result.chi_high)
        tail = poisson_at_least(result.chance3, result.beyond3)
        env.log.info("%d sector pairs beyond 3 sigma against %.2f by chance, probability %.4f", result.beyond3,
                     result.chance3, tail)
        check.true(f"{result.beyond3} sector pairs beyond 3 sigma, {result.chance3:.2f} expected by chance "
                   f"(probability {tail:.5f})", tail >= FALSE_ALARM)

        # Hold the mean z of each sector difference to a bound shared by the differences
        bound = normal_point(FALSE_ALARM / len(result.by_difference))
        for difference, (pairs, mean) in result.by_difference.items():
            check.true(f"sector difference {difference}: mean z {mean:+.2f} over {pairs} pairs, "
                       f"{mean * pairs ** 0.5:+.2f} beyond {bound:.2f}", abs(mean) * pairs ** 0.5 <= bound)
        env.log.info("test wall time %.0f s, %d cycles", time.monotonic() - wall, env.cycle)
        check.finish()

    await watchdog(body(), FRAME_CYCLES + 215000, "test_randoms_long")
