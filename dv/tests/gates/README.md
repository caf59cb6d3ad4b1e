# Gate-level runs

The gate-level runs take the 4-link netlist that `syn/synth.sh bx_top SMALL` writes before placement and drive it
with the top-level test environment (`dv/tests/top/env.py` and `scenario.py`) through the harness `tb_gates.sv`. The
harness packs the link, host and memory ports into the struct vectors that the netlist keeps. The macros are simulated
with their models in `syn/models/`, and `run_gates.py` fails if the netlist instantiates a macro without one.

You start the synthesis and every run with:

```
make gates BUILD=build
```

`make gates` needs `FLOW_HOME` and a short `TMPDIR` such as `/tmp`. To run again on a netlist you already have, call
the runner directly, with `BX_GATES_NETLIST` if the netlist is not in the usual place under `BX_BUILD`:

```
BX_BUILD=build python3 -m pytest dv/tests/gates/run_gates.py -q -p no:cacheprovider -s
```

## Tests

| Test | Simulator | What it checks |
|---|---|---|
| `test_cell_models` | Icarus | every two-state cell model against the PDK's own model of the cell |
| `test_reset_from_unknown` | Icarus | every control output low and known in reset, with every flop starting unknown, and known for 16 cycles after reset |
| `test_register_smoke` | Icarus | reset values, write and read back, and refused accesses against the reference register table |
| `test_e2e_pairs` | Verilator | twelve pairs between six crystals through one frame, with list-mode records, both histograms, the per-crystal dump and every counter compared with the reference model |

The end-to-end test loads only the calibration, crystal map and ring-difference entries of its six crystals, because
the table RAMs keep undefined contents after reset.

## Simulators

Icarus runs the netlist with the ASAP7 RVT cell models of the PDK (`$FLOW_HOME/platforms/asap7/verilog/stdcell`),
which start every flop unknown. It runs a few cycles per second, so it holds only the reset and register tests.

Verilator runs the end-to-end test in two states. Verilator 5.052 does take the PDK cell models, but on the bx_ctrl
unit netlist they ran 20,000 cycles in 10.9 s against 1.9 s for plain models. So `cell_models.py` writes a model of
every RVT cell from the `function`, `ff` and `latch` groups of the liberty files in
`$FLOW_HOME/platforms/asap7/lib/NLDM`. Before the Verilator build, `run_gates.py` also replaces every combinational
cell of the netlist with an assignment of its liberty function. On the same unit netlist that halved Verilator's
time and memory and brought the 20,000 cycles down to 0.8 s. Flops and macros stay instances. `test_cell_models` compares every model with the PDK model on
every input combination of a combinational cell and on 400 single-input steps of a sequential one.

Note that an asynchronous flop model clocks only when no set or reset was asserted before the clock edge, because the
release of the last control must not load the data. The cell with both controls asserted follows its liberty
`clear_preset_var1`.

Only the harness ports are public in the Verilator build, so that every net of the netlist stays open to
optimization. The build is kept under `BX_BUILD/gates_verilator` and reused while the netlist, harness,
macro models and cell model writer are unchanged.

## Run time

The figures below come from three runs on 4-link netlists of 492,675 and 499,725 cells, on a shared machine with
two build jobs and under different loads.

| Step | Time | Peak memory |
|---|---|---|
| Icarus compile | 88 to 172 s | 5.4 GB |
| Icarus simulation | 3 to 5 cycles per second | |
| Verilator build | 34 to 38 minutes (about 25 to verilate and 12 to compile) | 4.6 to 4.7 GB |
| Verilator simulation of `test_e2e_pairs` | 13,240 cycles in 16 to 51 s (260 to 810 cycles per second) | |
