"""Tests of the common cells."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

from runner import read_filelist, run  # noqa: E402

COMMON = read_filelist("bx_common.f")
MODELS = sorted((ROOT / "syn" / "models").glob("fakeram7_*.sv"))


@pytest.mark.parametrize("width,depth", [(8, 2), (12, 3), (83, 8), (8, 32)])
def test_fifo(width, depth):
    run(f"common/fifo_w{width}_d{depth}", "tb_fifo", COMMON + [HERE / "tb_fifo.sv"], "bench_stream", HERE,
        parameters={"WIDTH": width, "DEPTH": depth},
        extra_env={"BX_WIDTH": str(width), "BX_CAPACITY": str(depth)})


@pytest.mark.parametrize("width", [83])
def test_reg_slice(width):
    run(f"common/reg_slice_w{width}", "tb_reg_slice", COMMON + [HERE / "tb_reg_slice.sv"], "bench_stream", HERE,
        parameters={"WIDTH": width},
        extra_env={"BX_WIDTH": str(width), "BX_CAPACITY": "2"})


# Behavioural array, then macro tiles: 256x32 in 2 rows and 3 columns, 2048x39 with a partial second row
@pytest.mark.parametrize("width,depth,fakeram", [(32, 100, False), (76, 512, True), (20, 3000, True)])
def test_ram_sp(width, depth, fakeram):
    run(f"common/ram_sp_w{width}_d{depth}", "bx_ram_sp", COMMON + (MODELS if fakeram else []), "bench_ram", HERE,
        parameters={"WIDTH": width, "DEPTH": depth}, build_args=["+define+BX_FAKERAM"] if fakeram else [],
        testcase="sp_random", extra_env={"BX_WIDTH": str(width), "BX_DEPTH": str(depth)})


# Behavioural array, then the flop array used under the layout flow
@pytest.mark.parametrize("width,depth,fakeram", [(16, 40, False), (64, 100, True)])
def test_ram_1r1w(width, depth, fakeram):
    run(f"common/ram_1r1w_w{width}_d{depth}", "bx_ram_1r1w", COMMON, "bench_ram", HERE,
        parameters={"WIDTH": width, "DEPTH": depth}, build_args=["+define+BX_FAKERAM"] if fakeram else [],
        testcase="tp_random", extra_env={"BX_WIDTH": str(width), "BX_DEPTH": str(depth)})


def test_reset_sync():
    run("common/reset_sync", "bx_reset_sync", COMMON, "bench_reset_sync", HERE)
