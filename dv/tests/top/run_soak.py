"""Soak run of bx_top at 24 links"""

import os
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

import runner  # noqa: E402

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

TESTS = [
    "test_soak_coincidences_24",
]


@pytest.fixture(scope="module")
def results():
    """Run the soak tests on the 24-link build of test_top24.py, with results in a folder of their own."""
    folder = runner.BUILD / "soak"
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*result*.xml"):
        stale.unlink()
    error = None
    started = time.monotonic()
    print(f"soak: running {', '.join(TESTS)} in {folder}", flush=True)
    try:
        # Keep the sources, parameters, build arguments and coverage note of test_top24.py, so both share one build
        runner.run("top24", "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"], "soak_tests", HERE,
                   parameters={"FULL_BUILD": 1}, testcase=TESTS,
                   build_args=("--build-jobs", os.environ.get("BX_BUILD_JOBS", "0"), "--timing"), check=False,
                   no_coverage="the instrumented 24-link model takes longer to compile than the CI budget allows, "
                               "and the same RTL is covered by the 4-link build", test_dir=folder)
    except (AssertionError, RuntimeError, SystemExit) as exc:
        # cocotb leaves by sys.exit on a failed test, and the results file still tells which one
        error = exc
    print(f"soak: build and run took {time.monotonic() - started:.0f} s", flush=True)
    return runner.read_outcomes(folder.glob("*result*.xml")), error


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_soak(results, name):
    outcome, error = results
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
