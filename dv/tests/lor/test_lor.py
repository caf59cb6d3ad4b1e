"""pytest entry for the bx_lor unit tests."""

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
    ROOT / "rtl" / "common" / "bx_ram_sp.sv",
    ROOT / "rtl" / "bx_lor_merge.sv",
    ROOT / "rtl" / "bx_lor_recip.sv",
    ROOT / "rtl" / "bx_lor_tables.sv",
    ROOT / "rtl" / "bx_lor_geometry.sv",
    ROOT / "rtl" / "bx_lor_index.sv",
    ROOT / "rtl" / "bx_lor.sv",
    HERE / "tb_lor.sv",
]

TESTS = ["test_tables", "test_random_geometry", "test_tof_edges", "test_interleave", "test_backpressure",
         "test_reset_mid_traffic", "test_throughput", "test_clear_cut", "test_plane_wrap",
         "test_floor_through_record_stall", "test_head_through_record_stall",
         "test_steps_with_record_stalls"]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Builds: 24 links of 256 crystals, and the smallest link count with the largest crystal map
BUILDS = {"l24_c256": (24, 256), "l4_c8192": (4, 8192)}
LARGE_TESTS = ["test_random_geometry", "test_tof_edges", "test_backpressure", "test_plane_wrap"]


def run_case(build, testcase):
    links, crystals = BUILDS[build]
    run(build_name=f"lor/{build}", toplevel="tb_lor", sources=SOURCES, test_module="lor_tests", module_dir=HERE,
        parameters={"LINKS": links, "CRYSTALS": crystals}, testcase=testcase,
        extra_env={"LOR_LINKS": str(links), "LOR_CRYSTALS": str(crystals)})


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_lor(testcase):
    run_case("l24_c256", testcase)


@pytest.mark.parametrize("testcase", LARGE_TESTS)
def test_lor_large_map(testcase):
    run_case("l4_c8192", testcase)


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in ["test_steps_seed_1", "test_steps_seed_2", "test_steps_seed_3", "test_far_prompt_steps"]])
def test_lor_steps(testcase):
    """Floor steps with the record output held and far prompt steps, each in its own results folder."""
    links, crystals = BUILDS["l24_c256"]
    folder = BUILD / "lor" / f"l24_c256-{testcase}"
    folder.mkdir(parents=True, exist_ok=True)
    run(build_name="lor/l24_c256", toplevel="tb_lor", sources=SOURCES, test_module="steps_tests", module_dir=HERE,
        parameters={"LINKS": links, "CRYSTALS": crystals}, testcase=[testcase], test_dir=folder,
        extra_env={"LOR_LINKS": str(links), "LOR_CRYSTALS": str(crystals)})
