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


TESTS = [
    "test_random_two_frames",
    "test_first_cycle_after_reset",
    "test_back_to_back_forwarding",
    "test_set_thrash_short_latency",
    "test_mshr_exhaustion",
    "test_write_backpressure",
    "test_saturation",
    "test_error_responses",
    "test_unexpected_read_data",
    "test_reset_mid_traffic",
    "test_stray_beside_reads",
    "test_read_data_before_address",
    "test_duplicate_read_data",
    "test_stray_write_response",
    "test_duplicate_write_response",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def selections():
    """Each build runs its passing tests in one simulation, and each known issue in a simulation of its own."""
    for config in sorted(CONFIGS):
        yield pytest.param(config, None, id=config)
        for name in sorted(KNOWN_ISSUES):
            yield pytest.param(config, name, id=f"{config}-{name}",
                               marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))


@pytest.mark.parametrize("config, known_issue", list(selections()))
def test_hist(config, known_issue):
    parameters = CONFIGS[config]
    run(
        build_name=f"hist/{config}",
        toplevel="tb_hist",
        sources=SOURCES,
        test_module="cocotb_hist",
        module_dir=HERE,
        parameters=parameters,
        testcase=known_issue or [name for name in TESTS if name not in KNOWN_ISSUES],
        extra_env={"HIST_SETS": str(parameters["SETS"]), "HIST_MSHRS": str(parameters["MSHRS"])},
    )
