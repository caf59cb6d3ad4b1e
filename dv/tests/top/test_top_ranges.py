"""Top-level tests of bx_top at the ends and middles of the build ranges"""

import sys
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb_tools.runner  # noqa: E402

import runner  # noqa: E402
from model import build as bx_build  # noqa: E402
from model import coinc, stream  # noqa: E402

# Known issues: build or shallow case name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_held_busy_lane_across_time_steps": "on the shallow build the stimulus leaves 47 singles of the busy link that "
                                             "waited in its full receive buffer within a few cycles of the time check "
                                             "limit, so the model marks their outcome as timing dependent and the "
                                             "test cannot settle it",
    "test_held_busy_lane_across_wrap": "as test_held_busy_lane_across_time_steps, with 20 such singles",
}

# Keep the C++ compile of each build to two jobs, because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def range_params(names):
    return [pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
            for n in names]


def run_range_build(name):
    """Build bx_top with one range build and run its register and phantom tests."""
    build = bx_build.RANGE_BUILDS[name]
    print(f"building {name}: {build}", flush=True)
    start = time.monotonic()
    runner.run(f"ranges_{name}", "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"], "top_ranges_tests",
               HERE, parameters=build.parameters(), build_args=("--build-jobs", "2", "--timing"),
               extra_env={"BX_RANGE_BUILD": name},
               no_coverage="each range build repeats RTL that the 4-link build covers, and instrumenting all four "
                           "would not fit the test budget")
    print(f"{name}: compile and run took {time.monotonic() - start:.0f} s", flush=True)


# Split the range builds into two classes, because pytest-xdist with --dist loadscope keeps a class on one worker,
# and place them ahead of the quick model checks
RANGE_NAMES = list(bx_build.RANGE_BUILDS)
HALF = (len(RANGE_NAMES) + 1) // 2


class TestRangeBuildsFirst:
    @pytest.mark.parametrize("name", range_params(RANGE_NAMES[:HALF]))
    def test_range_build(self, name):
        run_range_build(name)


class TestRangeBuildsSecond:
    @pytest.mark.parametrize("name", range_params(RANGE_NAMES[HALF:]))
    def test_range_build(self, name):
        run_range_build(name)


# Cases of the merge area that also run on the 4-link build of bx_pkg::BX_CFG_SHALLOW
SHALLOW_CASES = ["test_quiet_lane_across_time_steps", "test_quiet_lanes_across_time_steps"]


@pytest.mark.parametrize("name", SHALLOW_CASES)
def test_shallow_build(name):
    outcome, error = runner.run_top("top_shallow", "top_merge_tests", HERE, name, runner.BUILD / "top_shallow" / name,
                                    "shallow", parameters={"SHALLOW_BUILD": 1},
                                    no_coverage="the shallow build repeats RTL that the 4-link build covers",
                                    extra_env={"BX_TOP_BUILD": "shallow"})
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"


# Cases of the time base steps that also run on the shallow build
SHALLOW_STEPS_CASES = ["test_held_frame_across_time_steps", "test_held_frame_across_time_steps_sparse",
                       "test_held_frame_across_wrap", "test_held_frame_across_wrap_sparse",
                       "test_held_busy_lane_across_time_steps", "test_held_busy_lane_across_wrap"]


@pytest.mark.parametrize("name", range_params(SHALLOW_STEPS_CASES))
def test_shallow_steps(name):
    outcome, error = runner.run_top("top_shallow", "top_steps_tests", HERE, name, runner.BUILD / "top_shallow" / name,
                                    "shallow", parameters={"SHALLOW_BUILD": 1},
                                    no_coverage="the shallow build repeats RTL that the 4-link build covers",
                                    extra_env={"BX_TOP_BUILD": "shallow"})
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"


def test_range_builds_cover_the_ranges():
    """The builds reach both ends and the middle of every range, with an odd link count among them."""
    builds = list(bx_build.RANGE_BUILDS.values())
    for name, (low, high, _) in bx_build.RANGES.items():
        values = {getattr(b, name) for b in builds}
        print(f"{name}: {sorted(values)}")
        assert low in values and high in values, f"{name} misses an end of {low} to {high}"
        assert any(low < v < high for v in values), f"{name} has no value inside {low} to {high}"
    assert any(b.links % 2 and b.links & (b.links - 1) for b in builds), "no odd link count"


@pytest.mark.parametrize("fields", [
    dict(links=3), dict(links=25), dict(crystals_per_link=128), dict(crystals_per_link=768),
    dict(crystals_per_link=16384), dict(window_depth=3), dict(window_depth=33), dict(tof_bins_max=0),
    dict(tof_bins_max=42), dict(delay_depth=32), dict(delay_depth=96), dict(delay_depth=2048)])
def test_build_outside_range_refused(fields):
    with pytest.raises(ValueError):
        bx_build.Build(**fields)


def lone_singles(times):
    return [stream.Single(t, i % 4, i, 400, i) for i, t in enumerate(times)]


def test_delay_line_model_drops_past_depth():
    """Ten copies held at once in a line of eight: the last two are dropped, none at risk."""
    singles = lone_singles([1000 * i for i in range(10)] + [400000])
    dropped, at_risk = coinc.delay_line(singles, 500, 20000, 8, 32)
    print(f"dropped {sorted(dropped)}, at risk {len(at_risk)}")
    assert dropped == {8, 9} and not at_risk


def test_delay_line_model_frees_decided_copies():
    """Copies decided well before the next single leave room, and one near its decision is at risk."""
    singles = lone_singles([0, 100, 200, 300, 200000, 200100])
    dropped, at_risk = coinc.delay_line(singles, 500, 2500, 4, 32)
    assert not dropped and not at_risk
    singles = lone_singles([0, 100, 200, 300, 3100])
    dropped, at_risk = coinc.delay_line(singles, 500, 2500, 4, 32)
    print(f"dropped {sorted(dropped)}, at risk {[s.time for s in at_risk]}")
    assert not dropped and [s.time for s in at_risk] == [3100]


def test_delay_line_model_early_decision():
    """Dropped singles still count as partners, and a copy with window-depth partners may already be decided."""
    singles = lone_singles([0, 10, 20, 30, 2600, 2610, 2620, 2630, 2640])
    dropped, at_risk = coinc.delay_line(singles, 500, 2600, 4, 4)
    print(f"dropped {sorted(dropped)}, at risk {[s.time for s in at_risk]}")
    assert dropped == {4, 5, 6, 7} and [s.time for s in at_risk] == [2640]
