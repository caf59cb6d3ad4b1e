#!/usr/bin/env python3
"""Coverage merge and report"""

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
SKIPPED_ROOTS = ("coverage", "formal", "mutants")


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def find_builds(build, out):
    """Return the test build folders under build, each with its coverage files."""
    builds = {}
    for makefile in sorted(build.rglob("Vtop_classes.mk")):
        folder = makefile.parent
        relative = folder.relative_to(build)
        if relative.parts[0].startswith(SKIPPED_ROOTS) or out in folder.parents:
            continue
        skipped = folder / "coverage.skipped"
        if skipped.exists():
            print(f"coverage: {relative} built without coverage: {skipped.read_text().strip()}")
            continue
        if not re.search(r"^VM_COVERAGE = 1", makefile.read_text(), re.M):
            fail(f"{relative} was built without coverage; run make test with BX_COVERAGE=1")
        files = sorted(folder.glob("coverage*.dat"))
        if not files:
            fail(f"{relative} has no coverage file")
        builds[relative] = files
    if not builds:
        fail(f"no test build under {build}")
    return builds


def read_points(path):
    """Parse a coverage file into (keys, count) pairs."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line[:80]!r}")
        fields = match.group(1).split("\x01")
        keys = dict(field.split("\x02", 1) for field in fields if field)
        for key in ("f", "l", "t"):
            if key not in keys:
                fail(f"{path}:{number}: point without '{key}'")
        points.append((keys, int(match.group(2))))
    return points


def read_exclusions(path):
    """Parse 'path | line pattern | reason' rules."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            fail(f"{path.name}:{number}: expected 'path | line pattern | reason'")
        try:
            rules.append([fields[0], re.compile(fields[1]), fields[2], 0])
        except re.error as error:
            fail(f"{path.name}:{number}: bad pattern: {error}")
    return rules


def run_tool(command):
    """Run verilator_coverage and fail on a non-zero exit."""
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"verilator_coverage {command[1]} exited {result.returncode}: {result.stderr.strip()}")
    return result


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build", help="root of the test builds")
    parser.add_argument("--out", type=Path, help="report folder (default <build>/coverage)")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    args = parser.parse_args()
    build = args.build.resolve()
    out = (args.out or build / "coverage").resolve()

    tool = shutil.which("verilator_coverage")
    if not tool:
        fail("verilator_coverage not on PATH")
    if not args.exclusions.is_file():
        fail(f"{args.exclusions} missing")

    # Collect one coverage file or more per test build
    builds = find_builds(build, out)
    inputs = [file for files in builds.values() for file in files]
    print(f"coverage: {len(inputs)} coverage files from {len(builds)} test builds")
    for folder, files in builds.items():
        print(f"  {folder}: {len(files)}")

    # Check every input, then merge them with verilator_coverage
    for file in inputs:
        if not read_points(file):
            fail(f"{file} holds no coverage point")
    out.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(out / "annotated", ignore_errors=True)
    for old in ("merged.dat", "merged.info", "rtl.dat", "rtl.info"):
        (out / old).unlink(missing_ok=True)
    merged = out / "merged.dat"
    run_tool([tool, "--write", str(merged), *map(str, inputs)])
    print(f"coverage: merged into {merged}")

    # Keep the points of RTL sources only
    rtl = ROOT / "rtl"
    sources = {}
    points = []
    for keys, count in read_points(merged):
        path = Path(keys["f"]).resolve()
        if rtl not in path.parents:
            continue
        if path not in sources:
            if not path.is_file():
                fail(f"source {path} named in the coverage data is missing")
            sources[path] = path.read_text().splitlines()
        points.append((path, keys, count))
    if not points:
        fail("no RTL file in the coverage data")

    # Apply the exclusions
    rules = read_exclusions(args.exclusions)
    kept = []
    for path, keys, count in points:
        relative = str(path.relative_to(ROOT))
        text = sources[path][int(keys["l"]) - 1] if int(keys["l"]) <= len(sources[path]) else ""
        rule = next((rule for rule in rules
                     if fnmatch.fnmatch(relative, rule[0]) and rule[1].search(text)), None)
        if rule:
            rule[3] += 1
        else:
            kept.append((path, keys, count))
    for pattern, regex, reason, used in rules:
        if not used:
            fail(f"exclusion '{pattern} | {regex.pattern}' matches no coverage point")
        print(f"coverage: excluded {used} records, {pattern} | {regex.pattern} ({reason})")

    # Fold instances and builds into one point per source location
    folded = defaultdict(int)
    for path, keys, count in kept:
        location = tuple((key, keys[key]) for key in ("f", "l", "n", "t", "o", "S") if key in keys)
        folded[location] += count
    with open(out / "rtl.dat", "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for location, count in sorted(folded.items()):
            keys = dict(location)
            keys["page"] = f"v_{keys['t']}/{Path(keys['f']).stem}"
            record = "".join(f"\x01{key}\x02{value}" for key, value in keys.items())
            data.write(f"C '{record}' {count}\n")

    # Summarize and annotate the RTL points with verilator_coverage
    result = run_tool([tool, "--annotate", str(out / "annotated"), "--annotate-all", "--annotate-points",
                       str(out / "rtl.dat")])
    summary = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", result.stdout, re.M)
        if not match:
            fail(f"no {kind} figure in the verilator_coverage summary")
        summary[kind] = (int(match.group(1)), int(match.group(2)))
    run_tool([tool, "--write-info", str(out / "rtl.info"), str(out / "rtl.dat")])

    # Tally per file, which must add up to the tool's summary
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    user = {}
    for location, count in folded.items():
        keys = dict(location)
        path = Path(keys["f"]).resolve()
        if keys["t"] == "line":
            per_file[path][0] += count > 0
            per_file[path][1] += 1
        elif keys["t"] == "branch":
            per_file[path][2] += count > 0
            per_file[path][3] += 1
        elif keys["t"] == "user":
            user[location] = count
    totals = [sum(column) for column in zip(*per_file.values())]
    if (tuple(totals[0:2]), tuple(totals[2:4])) != (summary["line"], summary["branch"]):
        fail(f"per-file tally {totals} disagrees with verilator_coverage {summary}")

    # Report per file and in total
    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    for path in sorted(per_file):
        lines_hit, lines, branches_hit, branch_count = per_file[path]
        print(f"{str(path.relative_to(ROOT)):40} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
              f"{branches_hit:5}/{branch_count:<5} {percent(branches_hit, branch_count):5.1f}%")
    silent = sorted(str(p.relative_to(ROOT)) for p in rtl.rglob("*.sv") if p.resolve() not in per_file)
    if silent:
        print(f"coverage: no coverage points (no statements or never built by a test): {', '.join(silent)}")

    # Count the cover properties of the RTL and the ones hit
    statements = 0
    for path in rtl.rglob("*.sv"):
        code = re.sub(r"//.*", "", path.read_text())
        statements += len(re.findall(r"\bcover\s+property\b", code))
    hit = sum(count > 0 for count in user.values())
    print(f"coverage: cover points: {hit} of {len(user)} hit ({statements} cover property statements in rtl/)")
    if statements and not user:
        fail("cover property statements in rtl/ but none in the coverage data")

    print(f"coverage: annotated RTL in {out / 'annotated'} (uncovered points marked %00)")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    met = line_figure >= TARGET and branch_figure >= TARGET
    print(f"coverage: lines {line_figure:.1f}% branches {branch_figure:.1f}% "
          f"(target {TARGET:.0f}%): {'met' if met else 'MISSED'}")

    # Fail on a missed figure or a cover point never hit
    missed = sorted(location for location, count in user.items() if count == 0)
    for location in missed:
        keys = dict(location)
        print(f"coverage: cover point not hit: {keys.get('page', '')} {keys.get('o', '')} "
              f"{Path(keys['f']).name}:{keys.get('l', '?')}")
    if not met:
        fail(f"lines {line_figure:.1f}% or branches {branch_figure:.1f}% below {TARGET:.0f}%")
    if missed:
        fail(f"{len(missed)} of {len(user)} cover points not hit")


if __name__ == "__main__":
    main()
