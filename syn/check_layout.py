#!/usr/bin/env python3
"""Check one layout run from the flow's reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main(reports):
    problems = []
    lines = {}
    signs = {}

    # Read the sign-off report and the router's DRC report
    layout = reports / "layout.txt"
    drc = reports / "5_route_drc.rpt"
    for path in (layout, drc):
        if not path.exists():
            problems.append(f"missing report {path}")
    if problems:
        return problems
    text = layout.read_text()
    print(text.rstrip(), flush=True)

    # Require every section of the sign-off report
    patterns = {"cells": r"^cells (\d+) macros (\d+)$", "area": r"^area (\d+) um2$",
                "unrouted": r"^unrouted nets (\d+)$"}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            patterns[f"{check} {corner}"] = rf"^{check} slack at {corner} (-?\d+) ps$"
    for key, pattern in patterns.items():
        match = re.search(pattern, text, re.MULTILINE)
        if match is None:
            problems.append(f"layout.txt has no {key} line")
        else:
            lines[key] = [int(group) for group in match.groups()]
            signs[key] = match.group(1).startswith("-")

    # Judge the figures
    if lines.get("unrouted", [0])[0] != 0:
        problems.append(f"{lines['unrouted'][0]} nets are not routed")
    # A slack rounded to -0 ps is still negative
    for key, values in lines.items():
        if key.startswith(("setup", "hold")) and signs[key]:
            problems.append(f"negative {key} slack {values[0]} ps")
    violations = len(re.findall(r"^\s*violation type", drc.read_text(), re.MULTILINE | re.IGNORECASE))
    print(f"router DRC violations {violations}", flush=True)
    if violations:
        problems.append(f"{violations} router DRC violations in {drc}")
    return problems


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: check_layout.py REPORTS_DIR")
    found = main(Path(sys.argv[1]))
    for problem in found:
        print(f"check_layout: FAIL {problem}")
    if found:
        sys.exit(1)
    print("check_layout: pass")
