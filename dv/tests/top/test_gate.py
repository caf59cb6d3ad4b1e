"""Frame gate tests of bx_top at 4 links"""

import time
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

# Take the paths, the shared build and the two-job build limit from the feature tests
from test_features import BUILD_NAME, HERE, runner

TESTS = (
    "test_swap_with_disabled_link",
    "test_frame_with_no_link",
)

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def run_gate(name):
    """Run one test on the feature build in its own folder and return the outcome of each test case."""
    folder = runner.BUILD / BUILD_NAME / name
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*.result.xml"):
        stale.unlink()
    xml_path = None
    error = None
    started = time.monotonic()
    print(f"gate: running {name}", flush=True)
    try:
        xml_path = runner.run(BUILD_NAME, "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"],
                              "gate_tests", HERE, testcase=name, build_args=("--build-jobs", "2", "--timing"),
                              check=False, test_dir=folder)
    except (AssertionError, RuntimeError, SystemExit) as exc:
        # Keep the results file, which still names the failed test after cocotb exits
        error = exc
        xml_path = next(folder.glob("*.result.xml"), None)
    print(f"gate: {name} build and run took {time.monotonic() - started:.0f} s", flush=True)
    outcome = {}
    if xml_path is not None and Path(xml_path).exists():
        for case in ET.parse(xml_path).getroot().iter("testcase"):
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")
            outcome[case.get("name")] = None if failure is None else (failure.get("message") or "failed")
    return outcome, error


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_gate(name):
    outcome, error = run_gate(name)
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
