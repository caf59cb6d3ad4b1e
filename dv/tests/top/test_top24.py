"""Top-level rated-load test of bx_top at 24 links"""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import runner  # noqa: E402


def test_rated_load_24():
    """Build bx_top with the default configuration (24 links) and run the rated-load test."""
    runner.run("top24", "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"], "top24_tests", HERE,
               parameters={"FULL_BUILD": 1}, build_args=("--build-jobs", "0", "--timing"),
               no_coverage="the instrumented 24-link model takes longer to compile than the CI budget allows, "
                           "and the same RTL is covered by the 4-link build")
