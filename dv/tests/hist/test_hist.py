"""pytest entry for the bx_hist testbench."""

from pathlib import Path

import pytest

import sys

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "bx_hist_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_reg_slice.sv",
    ROOT / "rtl" / "common" / "bx_ram_1r1w.sv",
    ROOT / "rtl" / "bx_hist_tags.sv",
    ROOT / "rtl" / "bx_hist_mshr.sv",
    ROOT / "rtl" / "bx_hist_pending.sv",
    ROOT / "rtl" / "bx_hist_update.sv",
    ROOT / "rtl" / "bx_hist_lookup.sv",
    ROOT / "rtl" / "bx_hist_access.sv",
    ROOT / "rtl" / "bx_hist_write.sv",
    ROOT / "rtl" / "bx_hist_watch.sv",
    ROOT / "rtl" / "bx_hist.sv",
    ROOT / "formal" / "hist" / "hist_structure.sv",
    HERE / "hist_check.sv",
    HERE / "tb_hist.sv",
]

# The default and shallow builds of bx_pkg, and the smallest one at which sets, MSHRs and write-backs collide
CONFIGS = {
    "default": {"SETS": 16, "WAYS": 4, "MSHRS": 32, "PENDING_DEPTH": 32, "WRITE_DEPTH": 4},
    "shallow": {"SETS": 4, "WAYS": 4, "MSHRS": 8, "PENDING_DEPTH": 8, "WRITE_DEPTH": 4},
    "small": {"SETS": 2, "WAYS": 1, "MSHRS": 2, "PENDING_DEPTH": 2, "WRITE_DEPTH": 2},
}


@pytest.mark.parametrize("config", sorted(CONFIGS))
def test_hist(config):
    parameters = CONFIGS[config]
    run(
        build_name=f"hist/{config}",
        toplevel="tb_hist",
        sources=SOURCES,
        test_module="cocotb_hist",
        module_dir=HERE,
        parameters=parameters,
        extra_env={"HIST_SETS": str(parameters["SETS"]), "HIST_MSHRS": str(parameters["MSHRS"])},
    )
