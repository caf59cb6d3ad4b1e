"""Gate-level run of the 4-link netlist in Icarus"""

import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
BUILD = Path(os.environ.get("BX_BUILD", ROOT / "build"))
NETLIST = Path(os.environ.get("BX_GATES_NETLIST",
                              BUILD / "syn" / "results" / "asap7" / "bx_top_small" / "base" / "1_2_yosys.v"))

# The cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv", ROOT / "dv" / "tests" / "top", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

TESTS = [
    "test_reset_from_unknown",
    "test_register_smoke",
]


def cell_models():
    """Return the ASAP7 RVT cell models and the empty physical cells of the flow."""
    flow = os.environ.get("FLOW_HOME")
    assert flow, "FLOW_HOME must point at the OpenROAD flow for the ASAP7 cell models"
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v"))
    assert models, f"no RVT cell models in {cells}"
    return models + [cells / "empty.v"]


@pytest.fixture(scope="module")
def results():
    """Build the netlist once in Icarus and run every gate-level test in one simulation."""
    assert NETLIST.exists(), f"no netlist at {NETLIST}: run syn/synth.sh bx_top SMALL first"
    print(f"gates: netlist {NETLIST}", flush=True)
    build_dir = BUILD / "gates"
    sources = [NETLIST, *cell_models(), *sorted((ROOT / "syn" / "models").glob("fakeram*.sv")), HERE / "tb_gates.sv"]
    runner = get_runner("icarus")
    runner.build(sources=[str(s) for s in sources], hdl_toplevel="tb_gates", build_dir=build_dir,
                 build_args=["-gno-specify"], timescale=("1ns", "1ps"), always=True)
    print("gates: netlist compiled, simulating", flush=True)
    xml_path = runner.test(test_module="gates_tests", hdl_toplevel="tb_gates", build_dir=build_dir,
                           test_dir=build_dir, testcase=os.environ.get("BX_GATES_TESTS") or None, seed=1)
    outcome = {}
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        outcome[case.get("name")] = None if failure is None else (failure.get("message") or "failed")
    return outcome


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_gates(results, name):
    assert name in results, f"{name} did not run"
    assert results[name] is None, f"{name} failed: {results[name]}"
