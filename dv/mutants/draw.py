#!/usr/bin/env python3
"""Draw the mutant lines into the mutation table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
SEED = "borax-cp mutants 1"
PER_KIND = 15

HEADER = """\
# Mutation table. Every row is a deliberate test bug: run.py applies it to a copy under build/mutants/<id>/,
# never to rtl/. draw.py drew the lines once with shuf from a fixed random source, 15 control and 15 datapath.
# A row is found by its old text, and the line number is only a hint. A row leaves the table only when it does
# not build or its line is gone, and later draws only add rows.
# status: drawn, killed, survived, build-error, gone, equivalent: <proof>, waived: <reason> (two at most)
"""
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]

# Unit of each RTL file, first match wins
UNITS = [
    ("common", r"rtl/common/.*"),
    ("link_rx", r"rtl/bx_(link_rx.*|crc32)\.sv"),
    ("calib", r"rtl/bx_calib.*\.sv"),
    ("reorder", r"rtl/bx_reorder.*\.sv"),
    ("merge", r"rtl/bx_(merge.*|frame_gate)\.sv"),
    ("coinc", r"rtl/bx_(coinc.*|window|row_compare|expander|engine_tail)\.sv"),
    ("delay", r"rtl/bx_delay.*\.sv"),
    ("lor", r"rtl/bx_lor.*\.sv"),
    ("hist", r"rtl/bx_hist.*\.sv"),
    ("lmode", r"rtl/bx_lmode.*\.sv"),
    ("stats", r"rtl/bx_stats.*\.sv"),
    ("ctrl", r"rtl/bx_ctrl.*\.sv"),
]
EXCLUDED = {"rtl/bx_pkg.sv", "rtl/bx_top.sv"}

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "count", "counter", "pointer", "ptr", "full", "empty", "busy",
    "stall", "done", "pending", "grant", "req", "request", "ack", "push", "pop", "fire", "advance", "flush",
    "drop", "hold", "bypass", "write", "read", "accept", "start", "stop", "last", "first", "wrap", "credit",
    "select", "sel", "open", "close", "armed", "error", "overflow", "hit", "miss", "dirty", "match",
}

SKIP_START = re.compile(
    r"^((module|endmodule|import|export|package|endpackage|parameter|localparam|input|output|inout|typedef|"
    r"function|endfunction|task|endtask|for|genvar|always|always_ff|always_comb|initial|logic|bit|int|integer|"
    r"wire|reg|byte|struct|enum|end|begin|\w+_t)\b|\$|`)"
)
CASE_LABEL = r"\s*(?:[\w, ]+:(?!:)\s*)?"
SKIP_ANY = re.compile(r"rst_ni\s*\)|disable iff|\bassert\b|\bassume\b|\bcover\b|:\s*g_\w+|\$(error|fatal|display)")


def outside_brackets(code):
    """Mask of the characters of code that lie outside [...] selects."""
    mask, depth = [], 0
    for char in code:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]":
            depth = max(depth - 1, 0)
    return mask


def assignment_end(code):
    """Index just past the nonblocking assignment of a statement, or 0."""
    match = re.match(rf"{CASE_LABEL}[\w.]+(\s*\[[^\]]*\])*(\.\w+)*\s*<=", code)
    return match.end() if match else 0


def regex_operator(pattern, replacement, binary=False):
    """An operator that rewrites the leftmost match of pattern outside [...] and outside the assignment."""

    def apply(code):
        mask = outside_brackets(code)
        skip = assignment_end(code)
        for match in re.finditer(pattern, code):
            if match.start() < skip or not mask[match.start()]:
                continue
            if binary and not re.search(r"[\w)\]']\s*$", code[: match.start()]):
                continue
            new = replacement(match) if callable(replacement) else replacement
            return code[: match.start()] + new + code[match.end():]
        return None

    return apply


def invert_condition(code):
    """Invert the whole condition of an if or else-if whose parentheses close on the line."""
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            condition = code[match.end(): index]
            return f"{match.group(1)}(!({condition}){code[index:]}"
    return None


def off_by_one(match):
    """Add one to a constant, or subtract one where a sized constant would overflow."""
    value = int(match.group(2)) + 1
    width = re.match(r"\d+", match.group(1))
    if width and value >> int(width.group()):
        value -= 2
    return f"{match.group(1)}{value}"


# Fixed operator list: a line takes the first one that applies, at its leftmost match
OPERATORS = [
    ("eq-to-ne", regex_operator(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", regex_operator(r"!=(?!=)", "==")),
    ("lt-to-le", regex_operator(r"(?<![<\-|])<(?![<=])", "<=", binary=True)),
    ("le-to-lt", regex_operator(r"(?<![<>=!])<=", "<", binary=True)),
    ("gt-to-ge", regex_operator(r"(?<![\->=|])>(?![>=])", ">=", binary=True)),
    ("ge-to-gt", regex_operator(r"(?<![>])>=", ">", binary=True)),
    ("and-to-or", regex_operator(r"&&", "||")),
    ("or-to-and", regex_operator(r"\|\|", "&&")),
    ("add-to-sub", regex_operator(r"(?<![+])\+(?![+:=])", "-", binary=True)),
    ("sub-to-add", regex_operator(r"(?<![\-])-(?![\-:=>])", "+", binary=True)),
    ("invert-if", invert_condition),
    ("one-to-zero", regex_operator(r"(?<![\w'])1'b1(?!\w)", "1'b0")),
    ("zero-to-one", regex_operator(r"(?<![\w'])1'b0(?!\w)", "1'b1")),
    ("drop-or-term", regex_operator(r"(?<![|])\s\|\s+(~?[\w.]+(\[[^\]]*\])*|\([^()]*\))(?![|>=])", "")),
    ("off-by-one", regex_operator(r"(?<![\w'.])((?:\d+'[sS]?[dD])?)(\d+)(?![\w'.])", off_by_one)),
]


def mutate(code):
    """Return (operator name, new code) of the first operator that applies, or None."""
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            return name, new
    return None


def unit_of(path):
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, path):
            return unit
    sys.exit(f"draw: {path} belongs to no unit, add it to UNITS")


def rtl_files():
    files = sorted(ROOT.glob("rtl/bx_*.sv")) + sorted(ROOT.glob("rtl/common/*.sv"))
    paths = [f.relative_to(ROOT).as_posix() for f in files]
    return [p for p in paths if p not in EXCLUDED and not Path(p).name.startswith("tb_")]


def statement_head(codes, index):
    """The first line of the statement that line index belongs to."""
    while index > 0 and not codes[index].lstrip().startswith("."):
        previous = codes[index - 1].rstrip()
        joined = re.search(r"(&&|\|\||[&|^+\-*?=({,]|[^:]:)$", previous) and not previous.endswith("begin :")
        if not joined and not re.match(r"\s*(&&|\|\||[&|^+\-*?:])", codes[index]):
            break
        index -= 1
    return codes[index]


def classify(codes, index, text):
    """control or datapath.

    A line is control when its statement is an if, else-if or case header, or when the signal it assigns is one bit
    wide or has a word of CONTROL_WORDS in its name (valid, ready, enable, state, count, pointer and the like). Every
    other line is datapath.
    """
    head = statement_head(codes, index).strip()
    if re.match(r"((end\s+)?else\s+)?if\b|(unique\s+|priority\s+)?case\b", head):
        return "control"
    match = re.match(rf"{CASE_LABEL}(?:assign\s+)?\.?(\w+)", head)
    if not match:
        return "datapath"
    name = match.group(1)
    words = set(name.lower().split("_"))
    if words & CONTROL_WORDS:
        return "control"
    if re.search(rf"\blogic\s+(signed\s+)?{name}\s*[;,=)]", text) or re.search(
        rf"\blogic\s+(signed\s+)?(\w+\s*,\s*)*{name}\s*;", text
    ):
        return "control"
    return "datapath"


def candidates():
    """Every line of the units' RTL to which an operator applies, in unit and file order.

    Assertion blocks, declarations, loop headers, generate conditions, clock and reset headers, enumeration items,
    parameter overrides, comments and lines whose text is not unique in their file are left out.
    """
    rows = []
    for path in rtl_files():
        text = (ROOT / path).read_text()
        lines = text.splitlines()
        codes = []
        depth = 0
        in_block = False
        for line in lines:
            code = line.split("//")[0]
            if in_block or "/*" in code:
                in_block = "*/" not in code
                code = ""
            # Skip assertion blocks
            stripped = code.strip()
            if stripped.startswith("`ifndef SYNTHESIS") or (depth and stripped.startswith(("`ifdef", "`ifndef"))):
                depth += 1
            elif depth and stripped.startswith("`endif"):
                depth -= 1
                code = ""
            if depth:
                code = ""
            codes.append(code)
        counts = {}
        for line in lines:
            counts[line.strip()] = counts.get(line.strip(), 0) + 1
        for index, line in enumerate(lines):
            code = codes[index]
            stripped = code.strip()
            if not stripped or "\t" in line or counts[line.strip()] > 1:
                continue
            if SKIP_START.match(stripped) and not re.match(r"end\s+else\s+if\b", stripped):
                continue
            if SKIP_ANY.search(stripped) or re.match(r"\w+\s*:\s*(begin)?$|[A-Z][A-Z0-9_]*\s*=[^=]|\w+\s*=\s*[\w']+\s*,?$|\.[A-Z][A-Z0-9_]*\s*\(", stripped):
                continue
            result = mutate(code)
            if result is None:
                continue
            operator, new_code = result
            old = line.strip()
            new = (new_code + line[len(code):]).strip()
            rows.append({
                "unit": unit_of(path), "file": path, "line": index + 1, "kind": classify(codes, index, text),
                "old": old, "new": new, "operator": operator,
            })
    return rows


def test_of(unit, path):
    """Pytest node that should catch a mutant of path."""
    if unit == "common":
        return f"dv/tests/common/test_common.py::test_{Path(path).stem.removeprefix('bx_')}"
    # Control has no bench of its own, and the top-level tests drive its registers
    if unit == "ctrl":
        return "dv/tests/top/test_top_control.py"
    return f"dv/tests/{unit}/test_{unit}.py"


def random_source():
    """A fixed byte stream for shuf, expanded from SEED."""
    BUILD.mkdir(parents=True, exist_ok=True)
    path = BUILD / "random-source"
    blocks = (hashlib.sha256(f"{SEED}:{i}".encode()).digest() for i in range(1 << 15))
    path.write_bytes(b"".join(blocks))
    return path


def shuffle(keys, count, source):
    """Draw count keys with shuf from the random source."""
    if count <= 0 or not keys:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}", "-n", str(count)],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def deal(pool, total):
    """Lines per unit for one kind.

    The slots are dealt round-robin over the units that have candidates of that kind, the unit with the most
    candidates first, so every unit gets one line of each kind before any unit gets a second.
    """
    order = sorted(pool, key=lambda unit: (-len(pool[unit]), unit))
    slots = {unit: 0 for unit in order}
    while total > 0 and any(slots[u] < len(pool[u]) for u in order):
        for unit in order:
            if total > 0 and slots[unit] < len(pool[unit]):
                slots[unit] += 1
                total -= 1
    return slots


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def write_table(path, rows, append):
    body = "".join("\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in rows)
    if append:
        with path.open("a") as table:
            table.write(body)
    else:
        path.write_text(HEADER + "\t".join(COLUMNS) + "\n" + body)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--add", type=int, metavar="N", help="append N lines to an existing table")
    parser.add_argument("--unit", help="with --add, the unit to draw from")
    parser.add_argument("--kind", choices=["control", "datapath"], help="with --add, the kind to draw")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    # Collect candidates
    print("draw: collecting candidate lines", flush=True)
    pool_rows = candidates()
    if args.list:
        for row in pool_rows:
            print(f"{row['unit']}\t{row['kind']}\t{row['file']}:{row['line']}\t{row['operator']}\t{row['new']}")
        return 0
    by_key = {f"{r['file']}:{r['line']}": r for r in pool_rows}
    for kind in ("control", "datapath"):
        counts = {}
        for row in pool_rows:
            if row["kind"] == kind:
                counts[row["unit"]] = counts.get(row["unit"], 0) + 1
        print(f"draw: {kind} candidates " + ", ".join(f"{u} {n}" for u, n in counts.items()), flush=True)
    source = random_source()

    # Draw into a new table, or append to an existing one
    if args.add is None:
        if args.table.exists():
            sys.exit(f"draw: {args.table} exists, and later draws only add rows (use --add N)")
        existing, wanted = [], []
        for kind in ("control", "datapath"):
            pool = {}
            for key, row in by_key.items():
                if row["kind"] == kind:
                    pool.setdefault(row["unit"], []).append(key)
            for unit, count in deal(pool, PER_KIND).items():
                wanted += shuffle(pool[unit], count, source)
    else:
        if not args.table.exists() or not (args.unit and args.kind):
            sys.exit("draw: --add needs an existing table, --unit and --kind")
        existing = read_table(args.table)
        taken = {(r["file"], r["old"]) for r in existing}
        keys = [k for k, r in by_key.items() if r["unit"] == args.unit and r["kind"] == args.kind]
        order = shuffle(keys, len(keys), source)
        wanted = [k for k in order if (by_key[k]["file"], by_key[k]["old"]) not in taken][: args.add]
        if len(wanted) < args.add:
            sys.exit(f"draw: only {len(wanted)} new {args.kind} lines left in {args.unit}")

    # Number the rows after the existing ones
    rows = sorted((by_key[k] for k in wanted), key=lambda r: ([u for u, _ in UNITS].index(r["unit"]), r["file"], r["line"]))
    first = 1 + max((int(r["id"][1:]) for r in existing), default=0)
    for number, row in enumerate(rows, first):
        row.update(id=f"M{number:02d}", test=test_of(row["unit"], row["file"]), status="drawn")
        print(f"draw: {row['id']} {row['unit']} {row['kind']} {row['file']}:{row['line']} {row['operator']}")
    write_table(args.table, rows, append=args.add is not None)
    print(f"draw: wrote {len(rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
