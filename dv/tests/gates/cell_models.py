"""Two-state ASAP7 cell models for Verilator, written from the liberty functions"""

import argparse
import gzip
import os
import random
import re
import subprocess
from pathlib import Path

# RVT libraries at the typical corner
LIBRARIES = ("SIMPLE", "INVBUF", "AO", "OA", "SEQ")

ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
EXPRESSION = re.compile(r"^[A-Za-z0-9_!*+^() ]+$")
SEQUENTIAL_STEPS = 400


def library_files(flow_home):
    """Return the RVT TT liberty file of every cell family."""
    folder = Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"
    files = []
    for family in LIBRARIES:
        found = sorted(folder.glob(f"asap7sc7p5t_{family}_RVT_TT_nldm_*.lib*"))
        assert found, f"no {family} RVT TT liberty file in {folder}"
        files.append(found[0])
    return files


def read_cells(path):
    """Return {cell: {pins, ff, latch, statetable}} with the attributes that define each cell's function."""
    opener = gzip.open if path.suffix == ".gz" else open
    cells = {}
    stack = []
    with opener(path, "rt") as handle:
        for line in handle:
            line = line.split("/*")[0]
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append((kind, name))
                if kind == "cell" and len(stack) == 2:
                    cell = cells[name] = {"pins": {}, "ff": None, "latch": None, "statetable": False}
                elif kind == "pin" and len(stack) == 3 and stack[1][0] == "cell":
                    cell["pins"][name] = {}
                elif kind in ("ff", "latch") and len(stack) == 3:
                    cell[kind] = {"names": [n.strip() for n in name.split(",")]}
                elif kind == "statetable" and len(stack) == 3:
                    cell["statetable"] = True
                line = line[group.end():]
            else:
                attribute = ATTRIBUTE.match(line)
                if attribute and len(stack) == 3:
                    kind, name = stack[2]
                    key, value = attribute.group(1), attribute.group(2).strip()
                    if kind == "pin" and key in ("direction", "function"):
                        cell["pins"][name][key] = value
                    elif kind in ("ff", "latch"):
                        cell[kind][key] = value
            for _ in range(line.count("}") - line.count("{")):
                stack.pop()
    return cells


def verilog_expression(function):
    """Translate a liberty function into a SystemVerilog expression."""
    assert EXPRESSION.match(function), f"unsupported liberty function {function!r}"
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    # Two operands side by side mean AND in liberty
    text = re.sub(r"(\w|\))\s+(?=[\w(~])", r"\1 & ", text)
    return re.sub(r"\b([01])\b", r"1'b\1", text)


def signal_of(condition):
    """Return the pin of an asynchronous control given as a liberty condition."""
    match = re.fullmatch(r"\s*!?\s*(\w+)\s*", condition)
    assert match, f"unsupported asynchronous condition {condition!r}"
    return match.group(1)


def clock_edge(condition):
    """Return the event control of a clocked_on condition."""
    edge = "negedge " if condition.strip().startswith("!") else "posedge "
    return edge + signal_of(condition)


def state_value(letter, var1):
    """Return the value of a state variable while clear and preset are both active."""
    return {"L": "1'b0", "H": "1'b1", "X": "1'bx", "N": var1, "T": f"~{var1}"}[letter]


def sequential_body(cell):
    """Return the declarations and processes of a flop or latch."""
    lines = []
    if cell["ff"]:
        ff = cell["ff"]
        var1, var2 = ff["names"]
        clear, preset = ff.get("clear"), ff.get("preset")
        controls = [condition for condition in (clear, preset) if condition]
        next_state = verilog_expression(ff["next_state"])
        lines.append(f"  logic {var1};")
        if not controls:
            lines.append(f"  always_ff @({clock_edge(ff['clocked_on'])}) begin")
            lines.append(f"    {var1} <= {next_state};")
            lines.append("  end")
        else:
            # Clock only when no control was asserted before this event, because the release of the last control
            # must not load the data, while the release of one of two asserted controls must apply the other.
            events = [clock_edge(ff["clocked_on"])]
            for condition in controls:
                events += [f"posedge {signal_of(condition)}", f"negedge {signal_of(condition)}"]
            asserted = " || ".join(f"({verilog_expression(condition)})" for condition in controls)
            lines.append("  logic control_q;")
            lines.append(f"  always @({' or '.join(events)}) begin")
            lines.append(f"    control_q <= {asserted};")
            keyword = "if"
            if clear and preset:
                lines.append(f"    if (({verilog_expression(clear)}) && ({verilog_expression(preset)})) begin")
                lines.append(f"      {var1} <= {state_value(ff.get('clear_preset_var1', 'X'), var1)};")
                lines.append("    end")
                keyword = "else if"
            for condition, value in ((clear, "1'b0"), (preset, "1'b1")):
                if condition:
                    lines.append(f"    {keyword} ({verilog_expression(condition)}) begin")
                    lines.append(f"      {var1} <= {value};")
                    lines.append("    end")
                    keyword = "else if"
            lines.append("    else if (control_q !== 1'b1) begin")
            lines.append(f"      {var1} <= {next_state};")
            lines.append("    end")
            lines.append("  end")
    else:
        latch = cell["latch"]
        var1, var2 = latch["names"]
        assert "clear" not in latch and "preset" not in latch, "latches with clear or preset are not handled"
        lines.append(f"  logic {var1};")
        lines.append("  always_latch begin")
        lines.append(f"    if ({verilog_expression(latch['enable'])}) begin")
        lines.append(f"      {var1} = {verilog_expression(latch['data_in'])};")
        lines.append("    end")
        lines.append("  end")
    group = cell["ff"] or cell["latch"]
    clear, preset = group.get("clear"), group.get("preset")
    if clear and preset:
        both = f"({verilog_expression(clear)}) && ({verilog_expression(preset)})"
        var2_value = state_value(group.get("clear_preset_var2", "X"), var1)
        lines.append(f"  wire {var2} = ({both}) ? {var2_value} : ~{var1};")
    else:
        lines.append(f"  wire {var2} = ~{var1};")
    return lines


def cell_module(name, cell, suffix=""):
    """Return the model of one cell, or None for a cell without a function (a filler, tap or gating cell)."""
    outputs = {pin: attrs for pin, attrs in cell["pins"].items() if attrs.get("direction") == "output"}
    inputs = [pin for pin, attrs in cell["pins"].items() if attrs.get("direction") == "input"]
    if cell["statetable"] or not outputs or not all("function" in attrs for attrs in outputs.values()):
        return None
    ports = [f"    output logic {pin}" for pin in outputs] + [f"    input logic {pin}" for pin in inputs]
    lines = [f"module {name}{suffix} (", ",\n".join(ports), ");"]
    if cell["ff"] or cell["latch"]:
        lines += sequential_body(cell)
    for pin, attrs in outputs.items():
        lines.append(f"  assign {pin} = {verilog_expression(attrs['function'])};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def write_models(flow_home, output):
    """Write the model of every RVT cell with a function and return the names of the cells modelled."""
    modules = {}
    sources = library_files(flow_home)
    for path in sources:
        for name, cell in read_cells(path).items():
            text = cell_module(name, cell)
            if text:
                modules[name] = text
    assert modules, "no cell read from the liberty files"
    header = ["// ASAP7 RVT cell models for two-state simulation",
              "// Generated by dv/tests/gates/cell_models.py from the liberty functions of:"]
    header += [f"//   {path.name}" for path in sources]
    output = Path(output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(header) + "\n\n" + "\n".join(modules[name] for name in sorted(modules)))
    return sorted(modules)


def check_bench(cells, names, suffix, seed=1):
    """Return a testbench that drives each model and the PDK's own model of the cell with the same inputs."""
    rng = random.Random(seed)
    declarations, body = [], []
    for index, name in enumerate(names):
        cell = cells[name]
        inputs = [pin for pin, attrs in cell["pins"].items() if attrs.get("direction") == "input"]
        outputs = [pin for pin, attrs in cell["pins"].items() if attrs.get("direction") == "output"]
        stimulus, reference, model = f"in_{index}", f"reference_{index}", f"model_{index}"
        declarations.append(f"  logic [{max(len(inputs), 1) - 1}:0] {stimulus};")
        declarations.append(f"  wire [{len(outputs) - 1}:0] {reference}, {model};")
        for instance, target, module in (("u_reference", reference, name), ("u_model", model, name + suffix)):
            pins = [f".{pin}({stimulus}[{i}])" for i, pin in enumerate(inputs)]
            pins += [f".{pin}({target}[{i}])" for i, pin in enumerate(outputs)]
            declarations.append(f"  {module} {instance}_{index} ({', '.join(pins)});")
        compare = (f"compared[{index}]++; if ({reference} !== {model}) begin errors++; "
                   f"$display(\"cells: {name} inputs %b reference %b model %b\", {stimulus}, {reference}, {model}); "
                   f"end")
        if cell["ff"] or cell["latch"]:
            # Change one input per step, so that a clock edge never meets a data change
            value = 0
            for step in range(SEQUENTIAL_STEPS):
                value ^= 1 << rng.randrange(len(inputs))
                body.append(f"    {stimulus} = {len(inputs)}'d{value}; #1;")
                body.append(f"    if (^{reference} !== 1'bx) begin vectors++; {compare} end")
        else:
            body.append(f"    for (int v = 0; v < {1 << len(inputs)}; v++) begin")
            body.append(f"      {stimulus} = v; #1; vectors++; {compare}")
            body.append("    end")
    lines = ["`timescale 1ns / 1ps", "module tb_cells;", "  int errors = 0;", "  int vectors = 0;", *declarations,
             f"  int compared[{len(names)}];", "  initial begin", *body,
             f"    for (int i = 0; i < {len(names)}; i++) if (compared[i] == 0) begin errors++; "
             "$display(\"cells: cell %0d compared on no vector\", i); end",
             f"    $display(\"cells: %0d vectors over {len(names)} cells, %0d mismatches\", vectors, errors);",
             "    $finish;", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def check_models(flow_home, work):
    """Compare every model with the PDK's own Verilog model of the cell in Icarus; return (cells, vectors)."""
    work = Path(work)
    work.mkdir(parents=True, exist_ok=True)
    suffix = "_two_state"
    cells = read_library(flow_home)
    names = sorted(name for name, cell in cells.items() if cell_module(name, cell))
    models = work / "cell_models_check.sv"
    models.write_text("\n".join(cell_module(name, cells[name], suffix) for name in names))
    bench = work / "tb_cells.sv"
    bench.write_text(check_bench(cells, names, suffix))
    stock = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    sources = sorted(stock.glob("*RVT*.v"))
    assert sources, f"no RVT cell models in {stock}"
    image = work / "tb_cells.vvp"
    subprocess.run(["iverilog", "-g2012", "-gno-specify", "-o", str(image), "-s", "tb_cells", str(bench),
                    str(models), *map(str, sources)], check=True, capture_output=True, text=True)
    run = subprocess.run(["vvp", "-n", str(image)], check=True, capture_output=True, text=True)
    summary = None
    for line in run.stdout.splitlines():
        if line.startswith("cells:"):
            print(line, flush=True)
            summary = re.match(r"cells: (\d+) vectors over (\d+) cells, (\d+) mismatches", line) or summary
    assert summary, f"no summary in the cell check output:\n{run.stdout[-2000:]}"
    vectors, count, errors = (int(group) for group in summary.groups())
    assert errors == 0, f"{errors} mismatches between the cell models and the PDK models"
    return count, vectors


def read_library(flow_home):
    """Return the cells of every RVT library."""
    cells = {}
    for path in library_files(flow_home):
        cells.update(read_cells(path))
    return cells


def substitute(function, connections):
    """Return a liberty function with every pin replaced by the net connected to it."""
    expression = verilog_expression(function)
    return re.sub(r"\b[A-Za-z_]\w*\b", lambda pin: f"({connections[pin.group(0)]} )"
                  if pin.group(0) in connections else pin.group(0), expression)


def inline_combinational(netlist, cells, output):
    """Write the netlist with every combinational cell replaced by an assignment of its function.

    Verilator then has no cell instance to inline, which keeps its memory and run time in bounds on a netlist of a
    million cells. Flops and macros stay instances of their models.
    """
    combinational = {name for name, cell in cells.items()
                     if cell_module(name, cell) and not (cell["ff"] or cell["latch"])}
    header = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
    pin = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
    count = 0
    with open(netlist) as source, open(output, "w") as target:
        lines = iter(source)
        for line in lines:
            match = header.match(line)
            if not match or match.group(1) not in combinational:
                target.write(line)
                continue
            cell = cells[match.group(1)]
            connections = {}
            for body in lines:
                if body.strip() == ");":
                    break
                connection = pin.match(body)
                assert connection, f"unparsed pin of {match.group(2)}: {body!r}"
                connections[connection.group(1)] = connection.group(2).strip()
            for name, attrs in cell["pins"].items():
                if attrs.get("direction") == "output" and connections.get(name):
                    target.write(f"  assign {connections[name]} = {substitute(attrs['function'], connections)};\n")
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", help="SystemVerilog file to write")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME"))
    parser.add_argument("--check", metavar="FOLDER", help="also compare the models with the PDK models in FOLDER")
    args = parser.parse_args()
    assert args.flow_home, "FLOW_HOME must point at the OpenROAD flow"
    names = write_models(args.flow_home, args.output)
    print(f"cell_models: {len(names)} cells written to {args.output}", flush=True)
    if args.check:
        count, vectors = check_models(args.flow_home, args.check)
        print(f"cell_models: {count} cells agree with the PDK models on {vectors} vectors", flush=True)


if __name__ == "__main__":
    main()
