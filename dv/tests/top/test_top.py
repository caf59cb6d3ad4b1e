"""Top-level tests of bx_top at 4 links"""

import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import runner  # noqa: E402

BUILD_NAME = "top"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

TESTS = [
    "test_register_access_rules",
    "test_r4_arm_after_reset",
    "test_e2e_point_and_line",
    "test_link_silent_frame",
    "test_epoch_rollover_in_window",
    "test_identical_stamps",
    "test_window_edge",
    "test_back_to_back_bin",
    "test_ring_fills_mid_frame",
    "test_link_errors_under_traffic",
    "test_reset_mid_traffic",
    "test_r2_two_frames_same_base",
    "test_r10_memory_stall_no_deadlock",
    "test_rated_load",
    "test_r4_per_crystal_dump",
    "test_r7_bank_swap_in_flight",
    "test_r8_dead_link_rated_load",
    "test_gate_tags",
    "test_table_swap_refused_while_pending",
    "test_axi_error_responses",
]


@pytest.fixture(scope="module")
def results():
    """Build bx_top once and run every top-level test in one simulator invocation."""
    xml_path = None
    error = None
    try:
        xml_path = runner.run(BUILD_NAME, "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"],
                              "top_tests", HERE, testcase=os.environ.get("BX_TOP_TESTS") or None,
                              build_args=("--build-jobs", "0", "--timing"), check=False)
    except (AssertionError, RuntimeError) as exc:
        error = exc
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
def test_top(results, name):
    outcome, error = results
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
