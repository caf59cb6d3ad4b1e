"""Gate-level runs of the 4-link netlist"""

import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest
import cocotb_tools.config
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
BUILD = Path(os.environ.get("BX_BUILD", ROOT / "build"))
NETLIST = Path(os.environ.get("BX_GATES_NETLIST",
                              BUILD / "syn" / "results" / "asap7" / "bx_top_small" / "base" / "1_2_yosys.v"))
JOBS = os.environ.get("BX_GATES_JOBS", "2")

# The cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv", ROOT / "dv" / "tests" / "top", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cell_models  # noqa: E402

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Icarus starts the flops unknown but runs the netlist at a few cycles per second, so the frame test runs in Verilator
ICARUS_TESTS = [
    "test_reset_from_unknown",
    "test_register_smoke",
]
VERILATOR_TESTS = [
    "test_e2e_pairs",
]


def flow_home():
    flow = os.environ.get("FLOW_HOME")
    assert flow, "FLOW_HOME must point at the OpenROAD flow for the ASAP7 cell models"
    return Path(flow)


def cell_models_of_pdk():
    """Return the ASAP7 RVT cell models and the empty physical cells of the flow."""
    cells = flow_home() / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v"))
    assert models, f"no RVT cell models in {cells}"
    return models + [cells / "empty.v"]


def macro_models():
    """Return the model in syn/models of every module the netlist instantiates but neither defines nor takes
    from the cell library."""
    text = NETLIST.read_text()
    defined = set(re.findall(r"^module\s+(\\\S+|\w+)", text, re.M))
    used = set(re.findall(r"^\s+(\w+)\s+(?:\\\S+|\w+)\s*\($", text, re.M))
    macros = sorted(name for name in used - defined if not name.endswith("_ASAP7_75t_R"))
    models = [ROOT / "syn" / "models" / f"{name}.sv" for name in macros]
    missing = [model.name for model in models if not model.exists()]
    assert not missing, f"no model in syn/models for the macros {missing}"
    print(f"gates: {len(macros)} macro types in the netlist: {', '.join(macros)}", flush=True)
    return models


def outcome_of(xml_path):
    outcome = {}
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        outcome[case.get("name")] = None if failure is None else (failure.get("message") or "failed")
    return outcome


@pytest.fixture(scope="module")
def netlist():
    assert NETLIST.exists(), f"no netlist at {NETLIST}: run syn/synth.sh bx_top SMALL first"
    print(f"gates: netlist {NETLIST}", flush=True)
    return NETLIST


@pytest.fixture(scope="module")
def icarus_results(netlist):
    """Build the netlist once in Icarus and run the reset and register tests in one simulation."""
    build_dir = BUILD / "gates"
    sources = [netlist, *cell_models_of_pdk(), *macro_models(), HERE / "tb_gates.sv"]
    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(sources=[str(s) for s in sources], hdl_toplevel="tb_gates", build_dir=build_dir,
                 build_args=["-gno-specify"], timescale=("1ns", "1ps"), always=True)
    print(f"gates: netlist compiled in Icarus in {time.monotonic() - start:.0f} s, simulating", flush=True)
    xml_path = runner.test(test_module="gates_tests", hdl_toplevel="tb_gates", build_dir=build_dir,
                           test_dir=build_dir, testcase=ICARUS_TESTS, seed=1)
    return outcome_of(xml_path)


def verilator_build(netlist, build_dir):
    """Build the netlist with the two-state cell models in Verilator, unless the same inputs were built before."""
    build_dir.mkdir(parents=True, exist_ok=True)
    flow = flow_home()
    models = macro_models()
    fixed = [HERE / "tb_gates.sv", HERE / "cell_models.py", *models]
    arguments = [
        "--timing", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-Wno-MULTIDRIVEN", "--output-split-cfuncs", "1000", "-CFLAGS", "-O1", "--timescale", "1ns/1ps",
    ]
    digest = hashlib.sha1(" ".join(arguments + [str(flow)]).encode())
    for source in [netlist, *fixed]:
        digest.update(source.read_bytes())
    key = digest.hexdigest()
    stamp = build_dir / "build.stamp"
    binary = build_dir / "tb_gates"
    if stamp.exists() and stamp.read_text() == key and binary.exists():
        print(f"gates: Verilator build in {build_dir} is up to date", flush=True)
        return

    # Write the cell models and put each combinational cell in line
    stamp.unlink(missing_ok=True)
    start = time.monotonic()
    cells_file = build_dir / "asap7_cells.sv"
    cell_models.write_models(flow, cells_file)
    cells = cell_models.read_library(flow)
    inlined = build_dir / "netlist_inlined.v"
    count = cell_models.inline_combinational(netlist, cells, inlined)
    print(f"gates: {count} combinational cells put in line in {time.monotonic() - start:.0f} s", flush=True)

    # Keep only the harness ports public, because a public netlist would not compile in reasonable time
    control = build_dir / "public.vlt"
    control.write_text('`verilator_config\npublic_flat_rw -module "tb_gates" -var "*"\n')
    libs = cocotb_tools.config.libs_dir
    command = [
        "verilator", "-cc", "--exe", "--build", "--build-jobs", JOBS, "--verilate-jobs", JOBS,
        "-Mdir", str(build_dir), "--top-module", "tb_gates", "--vpi", "--prefix", "Vtop", "-o", "tb_gates",
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator", *arguments,
        str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"), str(control),
        str(inlined), str(cells_file), *map(str, models), str(HERE / "tb_gates.sv"),
    ]
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
        environment.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    log = build_dir / "build.log"
    print(f"gates: building in Verilator, log in {log}", flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=environment)
    assert result.returncode == 0, f"Verilator build failed, see {log}"
    print(f"gates: Verilator build took {time.monotonic() - start:.0f} s", flush=True)
    stamp.write_text(key)


@pytest.fixture(scope="module")
def verilator_results(netlist):
    """Build the netlist in Verilator and run the end-to-end test on it."""
    build_dir = BUILD / "gates_verilator"
    verilator_build(netlist, build_dir)
    for stale in build_dir.glob("*.result.xml"):
        stale.unlink()
    runner = get_runner("verilator")
    start = time.monotonic()
    xml_path = runner.test(test_module="gates_tests", hdl_toplevel="tb_gates", hdl_toplevel_lang="verilog",
                           build_dir=build_dir, test_dir=build_dir, testcase=VERILATOR_TESTS, seed=1,
                           plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"])
    print(f"gates: Verilator run took {time.monotonic() - start:.0f} s", flush=True)
    return outcome_of(xml_path)


def marked(names):
    return [pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n]))
            if n in KNOWN_ISSUES else n for n in names]


def test_cell_models():
    """The two-state cell models agree with the PDK's own models on every cell."""
    count, vectors = cell_models.check_models(flow_home(), BUILD / "gates_cells")
    print(f"gates: {count} cell models agree with the PDK models on {vectors} vectors", flush=True)


@pytest.mark.parametrize("name", marked(ICARUS_TESTS))
def test_gates_icarus(icarus_results, name):
    assert name in icarus_results, f"{name} did not run"
    assert icarus_results[name] is None, f"{name} failed: {icarus_results[name]}"


@pytest.mark.parametrize("name", marked(VERILATOR_TESTS))
def test_gates_verilator(verilator_results, name):
    assert name in verilator_results, f"{name} did not run"
    assert verilator_results[name] is None, f"{name} failed: {verilator_results[name]}"
