"""Frame gate tests of bx_top at 4 links"""

import pytest

# Run on the feature tests' build, with their runner
from test_features import run_one

TESTS = (
    "test_swap_with_disabled_link",
    "test_frame_with_no_link",
)

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_gate(name):
    outcome, error = run_one(name, test_module="gate_tests", label="gate")
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
