"""Tests of the common cells."""

import math
import re
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

from runner import BUILD, read_filelist, run  # noqa: E402

COMMON = read_filelist("bx_common.f")
MODELS = sorted((ROOT / "syn" / "models").glob("fakeram7_*.sv"))
REGFILE_MODELS = sorted((ROOT / "syn" / "models").glob("fakeregfile_*.sv"))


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


# Register file macros (depth, width, footprint in um from the platform LEF) and the placement halo on each side
REGFILES = {"32x46": (32, 46, 6.08, 16.8), "64x64": (64, 64, 8.36, 28.0), "128x64": (128, 64, 8.36, 33.6)}
HALO_UM = 2.0
FLOP_MAX_BITS = 4096


def expected_tiles(width, depth, prefer):
    """Return the least-area tiling as a set of (row, column, macro), or an empty set for flops."""
    if width * depth <= FLOP_MAX_BITS and not prefer:
        return set()
    best = None
    for name, (macro_depth, macro_width, x, y) in REGFILES.items():
        rows = math.ceil(depth / macro_depth)
        columns = math.ceil(width / macro_width)
        area = rows * columns * round((x + 2 * HALO_UM) * (y + 2 * HALO_UM))
        if best is None or area < best[0]:
            best = (area, name, rows, columns)
    _, name, rows, columns = best
    return {(row, column, name) for row in range(rows) for column in range(columns)}


def built_tiles(build_name):
    """Return the macro instances Verilator built, as a set of (row, column, macro)."""
    symbols = (BUILD / build_name / "Vtop__Syms.h").read_text()
    pattern = r"g_macro__g_row__BRA__(\d+)__KET____g_column__BRA__(\d+)__KET____g_(\d+x\d+)__u_macro"
    return {(int(row), int(column), name) for row, column, name in re.findall(pattern, symbols)}


def check_tiles(build_name, width, depth, prefer, fakeram):
    expected = expected_tiles(width, depth, prefer) if fakeram else set()
    built = built_tiles(build_name)
    assert built == expected, f"{width}x{depth}: built tiles {sorted(built)}, expected {sorted(expected)}"
    print(f"{build_name}: {len(built)} tiles {sorted({name for _, _, name in built})}")


# Each shape on the behavioural array and under BX_FAKERAM. The second build tiles 128x64 once for 64x100, 64x64 in
# two columns for 66x64, 128x64 in three rows (the last partial) for 40x300, and 32x46 in two columns for 83x32, which
# asks for macros. 20x16 stays flops.
RAM_SHAPES = [(16, 40, False), (64, 100, False), (66, 64, False), (40, 300, False), (83, 32, True), (20, 16, False)]


@pytest.mark.parametrize("fakeram", [False, True])
@pytest.mark.parametrize("width,depth,prefer", RAM_SHAPES)
def test_ram_1r1w(width, depth, prefer, fakeram):
    assert REGFILE_MODELS, "no fakeregfile simulation models in syn/models"
    build_name = f"common/ram_1r1w_w{width}_d{depth}_{'fakeram' if fakeram else 'array'}"
    run(build_name, "bx_ram_1r1w", COMMON + (REGFILE_MODELS if fakeram else []),
        "bench_ram", HERE, parameters={"WIDTH": width, "DEPTH": depth, "PREFER_MACRO": int(prefer)},
        build_args=["+define+BX_FAKERAM"] if fakeram else [], testcase=["tp_random", "tp_hazards"],
        extra_env={"BX_WIDTH": str(width), "BX_DEPTH": str(depth)})
    check_tiles(build_name, width, depth, prefer, fakeram)


# Bare macro builds, as the RAM-backed FIFO uses them
@pytest.mark.parametrize("fakeram", [False, True])
@pytest.mark.parametrize("width,depth,prefer", [(83, 32, True), (40, 300, False)])
def test_ram_1r1w_bare(width, depth, prefer, fakeram):
    build_name = f"common/ram_1r1w_bare_w{width}_d{depth}_{'fakeram' if fakeram else 'array'}"
    run(build_name, "bx_ram_1r1w", COMMON + (REGFILE_MODELS if fakeram else []),
        "bench_ram", HERE, parameters={"WIDTH": width, "DEPTH": depth, "PREFER_MACRO": int(prefer), "BARE_MACRO": 1},
        build_args=["+define+BX_FAKERAM"] if fakeram else [], testcase=["tp_random", "tp_hazards"],
        extra_env={"BX_WIDTH": str(width), "BX_DEPTH": str(depth), "BX_BARE": "1"})
    check_tiles(build_name, width, depth, prefer, fakeram)


# The lane FIFO shape on 32x46 tiles, a small FIFO of odd depth on flops, and 64 x 70 bits on 64x64 tiles
FIFO_RAM_SHAPES = [(83, 32, True), (12, 5, False), (70, 64, False)]


@pytest.mark.parametrize("fakeram", [False, True])
@pytest.mark.parametrize("width,depth,prefer", FIFO_RAM_SHAPES)
def test_fifo_ram(width, depth, prefer, fakeram):
    build_name = f"common/fifo_ram_w{width}_d{depth}_{'fakeram' if fakeram else 'array'}"
    run(build_name, "tb_fifo_ram",
        COMMON + (REGFILE_MODELS if fakeram else []) + [HERE / "tb_fifo_ram.sv"], "bench_fifo_ram", HERE,
        parameters={"WIDTH": width, "DEPTH": depth, "PREFER_MACRO": int(prefer)},
        build_args=["+define+BX_FAKERAM"] if fakeram else [],
        extra_env={"BX_WIDTH": str(width), "BX_CAPACITY": str(depth)})
    check_tiles(build_name, width, depth, prefer, fakeram)


def test_reset_sync():
    run("common/reset_sync", "bx_reset_sync", COMMON, "bench_reset_sync", HERE)
