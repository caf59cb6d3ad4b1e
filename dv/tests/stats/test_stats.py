"""pytest entry for the bx_stats tests."""

import shutil
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

TESTS = [
    "test_counts_and_dump",
    "test_back_to_back",
    "test_live_link_counters",
    "test_reset_mid_dump",
    "test_dump_duration",
    "test_lane_hold",
    "test_frame_length_edges",
    "test_lanes_past_wrap",
    "test_start_far_ahead",
    "test_jump_over_frame",
    "test_eras_either_side",
]

STATS_SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_ram_sp.sv",
    ROOT / "rtl" / "bx_stats_bank.sv",
    ROOT / "rtl" / "bx_stats_burst.sv",
    ROOT / "rtl" / "bx_stats.sv",
]

SOURCES = STATS_SOURCES[:1] + [
    ROOT / "rtl" / "bx_lmode_pkg.sv",
    ROOT / "rtl" / "common" / "bx_reg_slice.sv",
    ROOT / "rtl" / "common" / "bx_ram_1r1w.sv",
    ROOT / "rtl" / "common" / "bx_fifo_ram.sv",
    ROOT / "rtl" / "common" / "bx_time_era.sv",
    ROOT / "rtl" / "bx_lmode_format.sv",
    ROOT / "rtl" / "bx_lmode_place.sv",
    ROOT / "rtl" / "bx_lmode_fetch.sv",
    ROOT / "rtl" / "bx_lmode_write.sv",
    ROOT / "rtl" / "bx_lmode.sv",
] + STATS_SOURCES[1:] + [Path(__file__).parent / "tb_stats.sv"]


@pytest.mark.parametrize("testcase", TESTS)
def test_stats(testcase):
    run("stats", "tb_stats", SOURCES, "stats_tests", Path(__file__).parent,
        parameters={"LINKS": 4, "CRYSTALS": 256}, testcase=testcase)


@pytest.mark.parametrize("testcase", ["test_counts_and_dump", "test_reset_mid_dump"])
def test_stats_fakeram(testcase):
    """The counter RAM on its macro simulation models instead of the behavioural array."""
    models = sorted((ROOT / "syn" / "models").glob("fake*.sv"))
    assert models, "no fakeram simulation models in syn/models"
    run("stats/fakeram", "tb_stats", models + SOURCES, "stats_tests", Path(__file__).parent,
        parameters={"LINKS": 4, "CRYSTALS": 256}, build_args=["+define+BX_FAKERAM"], testcase=testcase)


def test_default_elaboration():
    """bx_stats elaborates at the default build (24 links, 8192 crystals) without warnings."""
    verilator = shutil.which("verilator")
    assert verilator, "verilator not found"
    result = subprocess.run(
        [verilator, "--lint-only", "-Wall", "-Wno-fatal", "--top-module", "bx_stats",
         *[str(s) for s in STATS_SOURCES]],
        capture_output=True, text=True, check=False)
    print(result.stdout, result.stderr)
    assert result.returncode == 0, "default-size elaboration failed"
    # The shared package has unused parameters of its own, so judge only the statistics files
    own = [line for line in result.stderr.splitlines()
           if line.startswith("%Warning") and "bx_stats" in line]
    assert not own, "default-size elaboration warned:\n" + "\n".join(own)
