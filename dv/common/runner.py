"""Build and run one cocotb testbench on Verilator."""

import fcntl
import hashlib
import json
import os
import shutil
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BX_BUILD", ROOT / "build"))
COVERAGE = os.environ.get("BX_COVERAGE") == "1"
COVERAGE_ARGS = ("--coverage-line", "--coverage-user")


def read_filelist(name):
    """Return the sources named by rtl/<name>.f, resolved against the repository."""
    sources = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(Path(line[3:].strip()).name)
        else:
            sources.append(ROOT / line)
    return sources


def coverage_name(testcase, seed):
    """Name the coverage file of one run after its test selection and seed."""
    if testcase is None:
        selection = "all"
    elif isinstance(testcase, str):
        selection = testcase
    else:
        selection = "-".join(testcase)
        if len(selection) > 60:
            selection = "set" + hashlib.sha1(selection.encode()).hexdigest()[:10]
    return f"coverage.{selection}.s{seed}.dat"


def build_key(toplevel, sources, parameters, arguments):
    """Hash everything a build depends on, so a changed source or option forces a rebuild."""
    digest = hashlib.sha1()
    digest.update(json.dumps([toplevel, parameters or {}, list(arguments)], sort_keys=True, default=str).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def run(build_name, toplevel, sources, test_module, module_dir, parameters=None,
        build_args=(), testcase=None, seed=1, extra_env=None, check=True, no_coverage=None, test_dir=None,
        plusargs=()):
    """Compile sources with toplevel and run test_module from module_dir; fail on any failed test.

    no_coverage, when given, is the reason this build is made without coverage even under BX_COVERAGE=1.
    test_dir, when given, is where this run writes its results, so runs of one build can go side by side.
    plusargs are handed to the simulator after the runner's own.
    """
    build_dir = BUILD / build_name
    covered = COVERAGE and not no_coverage
    build_dir.mkdir(parents=True, exist_ok=True)
    skipped = build_dir / "coverage.skipped"
    skipped.unlink(missing_ok=True)
    if COVERAGE and no_coverage:
        skipped.write_text(no_coverage + "\n")

    # Give each run of a shared build its own coverage file, and drop stale ones
    coverage_file = build_dir / coverage_name(testcase, seed)
    if covered:
        coverage_file.unlink(missing_ok=True)
    else:
        for stale in build_dir.glob("coverage*.dat"):
            stale.unlink()

    # Cache the Verilator runtime objects, which take most of every build
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    # The simulator gets sys.path as its PYTHONPATH, so put this test's own modules first
    front = [str(module_dir), str(ROOT / "dv" / "common")]
    sys.path[:] = front + [p for p in sys.path if p not in front]
    runner = get_runner("verilator")
    arguments = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-WIDTHTRUNC", "-Wno-WIDTHEXPAND", "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM", "-Wno-PINCONNECTEMPTY", "-Wno-GENUNNAMED",
        "-CFLAGS", "-O1",
        *(COVERAGE_ARGS if covered else ()),
        *build_args,
    ]

    # Build once per set of inputs, under a lock, because parallel workers share the build folder
    key = build_key(toplevel, sources, parameters, arguments)
    stamp = build_dir / "build.stamp"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = stamp.exists() and stamp.read_text() == key and (build_dir / toplevel).exists()
        if built:
            print(f"runner: {build_name} is up to date, not rebuilt", flush=True)
        else:
            stamp.unlink(missing_ok=True)
            runner.build(
                sources=[str(s) for s in sources],
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                build_dir=build_dir,
                build_args=arguments,
                timescale=("1ns", "1ps"),
            )
            stamp.write_text(key)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir or build_dir,
        testcase=testcase,
        seed=seed,
        extra_env=extra_env or {},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                  *([f"+verilator+coverage+file+{coverage_file}"] if covered else []), *plusargs],
    )
    if not check:
        return results
    tests, failures = get_results(results)
    assert tests > 0, f"{toplevel}: no test ran"
    assert failures == 0, f"{toplevel}: {failures} of {tests} tests failed"
    if covered:
        assert coverage_file.exists(), f"{toplevel}: simulation wrote no {coverage_file.name}"


def read_outcomes(results_files):
    """Return each test's name with None when it passed, or its failure message."""
    outcome = {}
    for results_file in results_files:
        for case in ET.parse(results_file).getroot().iter("testcase"):
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")
            if failure is None:
                failure = case.find("skipped")
            outcome[case.get("name")] = None if failure is None else (failure.get("message") or "failed or skipped")
    return outcome


def run_top(build_name, test_module, module_dir, testcase, folder, label, build_jobs="2", parameters=None,
            no_coverage=None, extra_env=None):
    """Run tests of the bx_top bench in their own folder of a shared build, and return (outcomes, error)."""
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*result*.xml"):
        stale.unlink()
    error = None
    started = time.monotonic()
    print(f"{label}: running {testcase or 'every test'} in {folder}", flush=True)
    try:
        run(build_name, "tb_top", read_filelist("bx_top.f") + [module_dir / "tb_top.sv"], test_module, module_dir,
            parameters=parameters, testcase=testcase, build_args=("--build-jobs", build_jobs, "--timing"),
            check=False, no_coverage=no_coverage, test_dir=folder, extra_env=extra_env)
    except (AssertionError, RuntimeError, SystemExit) as exc:
        # cocotb leaves by sys.exit on a failed test, and the results file still tells which one
        error = exc
    print(f"{label}: build and run took {time.monotonic() - started:.0f} s", flush=True)
    return read_outcomes(folder.glob("*result*.xml")), error


def run_top24(test_module, module_dir, testcase, folder, label):
    """Run tests of the 24-link bx_top bench in folder, on the one build that every 24-link run shares."""
    # BX_BUILD_JOBS limits the C++ compile on a shared machine, and 0 takes every core
    return run_top("top24", test_module, module_dir, testcase, folder, label,
                   build_jobs=os.environ.get("BX_BUILD_JOBS", "0"), parameters={"FULL_BUILD": 1},
                   no_coverage="the instrumented 24-link model takes longer to compile than the CI budget allows, "
                               "and the same RTL is covered by the 4-link build")
