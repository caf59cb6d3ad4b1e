"""Runs of the 4-link top-level tests"""

import ast
import os
import sys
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

# One build of the 4-link bench serves every area, the random seeds included
BUILD_NAME = "top"

# Keep the C++ compile to two jobs, because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def run_one(name, module, label, folder=None):
    """Build once, run one test in its own simulator invocation and folder, and return its outcome."""
    # Every run must hand the runner the same build options, or the shared build is made again
    return runner.run_top(BUILD_NAME, module, HERE, name, folder or runner.BUILD / BUILD_NAME / name, label,
                          build_jobs=os.environ.get("BX_BUILD_JOBS", "0"))


def check(name, outcome, error):
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"


def marked(names, known_issues):
    """The test names as parameters, with the known issues marked."""
    return [pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=known_issues[n])) if n in known_issues else n
            for n in names]


def cocotb_tests(module):
    """The names of the cocotb tests in a test module, in file order."""
    tree = ast.parse((HERE / f"{module}.py").read_text())
    return [node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
            and any("cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list)]


def parts_of(module, parts, known_issues):
    """Check that the parts list every cocotb test of module once, and return them as marked parameters."""
    listed = [name for part in parts for name in part]
    found = cocotb_tests(module)
    assert sorted(listed) == sorted(found), \
        f"{module}: parts miss {sorted(set(found) - set(listed))} or list {sorted(set(listed) - set(found))} too"
    assert len(set(listed)) == len(listed), f"{module}: a test is listed twice"
    unknown = set(known_issues) - set(found)
    assert not unknown, f"{module}: known issues of no test {sorted(unknown)}"
    return [marked(part, known_issues) for part in parts]
