"""pytest entry for the bx_merge testbenches."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

MERGE_SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_ram_1r1w.sv",
    ROOT / "rtl" / "common" / "bx_fifo_ram.sv",
    ROOT / "rtl" / "bx_merge_lane.sv",
    ROOT / "rtl" / "bx_merge_node.sv",
    ROOT / "rtl" / "bx_merge_tree.sv",
    ROOT / "rtl" / "bx_frame_gate.sv",
    ROOT / "rtl" / "bx_merge.sv",
]


@pytest.mark.parametrize("links", [4, 24])
def test_merge(links):
    run(
        build_name=f"merge/links{links}",
        toplevel="tb_merge",
        sources=MERGE_SOURCES + [HERE / "tb_merge.sv"],
        test_module="merge_tests",
        module_dir=HERE,
        parameters={"LINKS": links},
        extra_env={"MERGE_LINKS": str(links)},
    )


def test_reorder_merge():
    run(
        build_name="merge/r1",
        toplevel="tb_r1",
        sources=MERGE_SOURCES + [ROOT / "rtl" / "bx_reorder.sv", HERE / "tb_r1.sv"],
        test_module="r1_tests",
        module_dir=HERE,
    )
