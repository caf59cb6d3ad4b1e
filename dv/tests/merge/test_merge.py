"""pytest entry for the bx_merge testbenches."""

import ast
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import BUILD, ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

MERGE_SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_ram_1r1w.sv",
    ROOT / "rtl" / "common" / "bx_fifo_ram.sv",
    ROOT / "rtl" / "common" / "bx_time_era.sv",
    ROOT / "rtl" / "bx_merge_lane.sv",
    ROOT / "rtl" / "bx_merge_node.sv",
    ROOT / "rtl" / "bx_merge_tree.sv",
    ROOT / "rtl" / "bx_frame_gate.sv",
    ROOT / "rtl" / "bx_merge.sv",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def cocotb_tests():
    """The names of the cocotb tests in merge_tests.py, in file order."""
    tree = ast.parse((HERE / "merge_tests.py").read_text())
    return [node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
            and any("cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list)]


def run_merge(links, testcase, test_dir=None):
    run(
        build_name=f"merge/links{links}",
        toplevel="tb_merge",
        sources=MERGE_SOURCES + [HERE / "tb_merge.sv"],
        test_module="merge_tests",
        module_dir=HERE,
        parameters={"LINKS": links},
        extra_env={"MERGE_LINKS": str(links)},
        testcase=testcase,
        test_dir=test_dir,
    )


@pytest.mark.parametrize("links", [4, 24])
def test_merge(links):
    """Every test but the known issues, which stop the simulation on an assertion."""
    unknown = set(KNOWN_ISSUES) - set(cocotb_tests())
    assert not unknown, f"known issues of no test {sorted(unknown)}"
    run_merge(links, [name for name in cocotb_tests() if name not in KNOWN_ISSUES])


# Run each known issue in its own results folder, while there is one
if KNOWN_ISSUES:
    @pytest.mark.parametrize("links", [4, 24])
    @pytest.mark.parametrize("testcase", [
        pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
        for name in sorted(KNOWN_ISSUES)])
    def test_merge_known_issue(links, testcase):
        """A known issue in its own results folder."""
        folder = BUILD / "merge" / f"links{links}-{testcase}"
        folder.mkdir(parents=True, exist_ok=True)
        run_merge(links, [testcase], folder)


def test_reorder_merge():
    run(
        build_name="merge/r1",
        toplevel="tb_r1",
        sources=MERGE_SOURCES + [ROOT / "rtl" / "bx_reorder.sv", HERE / "tb_r1.sv"],
        test_module="r1_tests",
        module_dir=HERE,
    )
