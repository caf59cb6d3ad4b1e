"""pytest entry for the bx_lmode tests too long for make test."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import run  # noqa: E402
from test_lmode import SOURCES  # noqa: E402

# Hold the input for about 2^25 cycles
TESTS = ["test_close_loss_saturation"]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_lmode_long(testcase):
    run("lmode", "tb_lmode", SOURCES, "lmode_tests", Path(__file__).parent, testcase=testcase)
