"""Pytest entry for the prompt coincidence engine testbench."""

import ast
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import BUILD, ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_reg_slice.sv",
    ROOT / "rtl" / "bx_window.sv",
    ROOT / "rtl" / "bx_row_compare.sv",
    ROOT / "rtl" / "bx_expander.sv",
    ROOT / "rtl" / "bx_engine_tail.sv",
    ROOT / "rtl" / "bx_coinc.sv",
    HERE / "tb_coinc.sv",
]

SMALL_DEPTH_TESTS = [
    "test_random_take_all",
    "test_random_highest",
    "test_group_sizes",
    "test_backpressure_stall",
    "test_window_edge",
    "test_marker_on_window_edge",
    "test_floor_step_just_under_half_range",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def cocotb_tests(module="coinc_tests"):
    """The names of the cocotb tests in a test module, in file order."""
    tree = ast.parse((HERE / f"{module}.py").read_text())
    return [node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
            and any("cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list)]


def test_coinc():
    """Every test at the default window depth of 32, the known issues left to their own runs."""
    unknown = set(KNOWN_ISSUES) - set(cocotb_tests()) - set(cocotb_tests("steps_tests"))
    assert not unknown, f"known issues of no test {sorted(unknown)}"
    run("coinc/depth32", "tb_coinc", SOURCES, "coinc_tests", HERE,
        parameters={"WINDOW_DEPTH": 32}, testcase=[name for name in cocotb_tests() if name not in KNOWN_ISSUES])


# Run each known issue in its own results folder, while there is one
if KNOWN_ISSUES:
    @pytest.mark.parametrize("testcase", [
        pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
        for name in sorted(set(KNOWN_ISSUES) & set(cocotb_tests()))])
    def test_coinc_known_issue(testcase):
        """A known issue at the default window depth, in its own results folder."""
        folder = BUILD / "coinc" / f"depth32-{testcase}"
        folder.mkdir(parents=True, exist_ok=True)
        run("coinc/depth32", "tb_coinc", SOURCES, "coinc_tests", HERE,
            parameters={"WINDOW_DEPTH": 32}, testcase=[testcase], test_dir=folder)


@pytest.mark.parametrize("depth", [5])
def test_coinc_small_depth(depth):
    """A window depth that is not a power of two."""
    run(f"coinc/depth{depth}", "tb_coinc", SOURCES, "coinc_tests", HERE,
        parameters={"WINDOW_DEPTH": depth}, testcase=SMALL_DEPTH_TESTS)


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name])) if name in KNOWN_ISSUES
    else name for name in cocotb_tests("steps_tests")])
@pytest.mark.parametrize("depth", [32, 4])
def test_coinc_steps(depth, testcase):
    """Floor steps with the output held, at the default and the smallest window depth, each in its own folder."""
    folder = BUILD / "coinc" / f"depth{depth}-{testcase}"
    folder.mkdir(parents=True, exist_ok=True)
    run(f"coinc/depth{depth}", "tb_coinc", SOURCES, "steps_tests", HERE,
        parameters={"WINDOW_DEPTH": depth}, testcase=[testcase], test_dir=folder)
