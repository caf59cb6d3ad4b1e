"""pytest entry for the bx_reorder testbench."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent


def test_reorder():
    run(
        build_name="reorder",
        toplevel="tb_reorder",
        sources=[ROOT / "rtl" / "bx_pkg.sv", ROOT / "rtl" / "bx_reorder.sv", HERE / "tb_reorder.sv"],
        test_module="reorder_tests",
        module_dir=HERE,
    )
