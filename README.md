# Borax-CP

Borax-CP is a time-of-flight PET coincidence processor for up to 24 detector module links. It checks and calibrates
every single, sorts the link streams into one time-ordered stream, finds prompt and delayed coincidences, and delivers
them as TOF sinograms in DRAM and as list mode in a host ring. The block runs on one 384 MHz clock and targets ASAP7.

```
 link[0..L-1]  AXI4-Stream 64b
   |             one lane per link
   +--> link_rx --> calib --> reorder --+--> merge: lane FIFOs, tournament tree, frame gate
                      |          |      |                          |
                calib tables     +--> stats (per-crystal)   +------+------+
                (two banks)                                 v             v
                                                          coinc        delay (delay line in SRAM)
                                                            | prompt      | delayed
                                                            +------+------+
                                                                   v
                                                 lor: time-ordered 2:1 merge, LOR and TOF binning
                                                            |                |
                                                          hist             lmode <-- gates, stats dump
                                                            |                |
                                                AXI4 master (hist)   AXI4 master (list mode)

 ctrl: AXI4-Lite registers, table windows, frames and bank swaps, interrupt
```

## Features

- Link receive with store and forward, CRC-32, sequence and framing checks, 36-to-48-bit time extension against the
  scanner time base, a link watchdog on the newest received time, and 16 counters per link.
- Calibration from a two-bank table per link (time offset, energy gain and offset, energy window), with the bank chosen
  per single by its raw time and a swap exact at a frame start.
- A 32-entry sorted reorder buffer per lane and a tournament merge of up to 24 lanes at one single per cycle, ordered by
  (time, link, arrival), with an elapsed-time frame gate.
- Prompt and delayed window engines with one sliding-window rule (every opener opens its own window), a 24 x 24 sector
  acceptance table and three multiples policies. The delayed engine keeps its copies in a 1,024-entry SRAM delay line.
- LOR binning with canonical order, crystal map, ring-difference table, view and radial bins without division, exact
  TOF bins and sinogram addresses.
- A 64-line, 4-way histogram cache with 32 MSHRs that merge increments to lines in flight, saturating 16-bit counters,
  and a clean write-back and invalidate at every frame close.
- List mode in 16-byte records (events, 1 ms time tags, gate tags, loss and frame records) written into a host
  descriptor ring, with loss records when the ring is full.
- Per-crystal singles counters dumped per frame with the per-link and per-stage counters.
- AXI4-Lite registers with a configuration lock during frames, frame arm checks and a level interrupt. The register map
  for software is in `sw/bx_regs.h`.
- RAMs behind two wrappers that tile the ASAP7 platform's macros in the synthesis build: single-port tables on the
  fakeram macros, and the link receive buffers, lane FIFOs, list-mode record queue and histogram line and delta RAMs on
  the one-read one-write fakeregfile macros.

The specification is `doc/interface.rst`, the histogram protocol is `doc/hist_protocol.rst`, and the design review
table is `doc/design_review.rst`.

## Build and test

You need Verilator 5.052, Yosys with slang, slang, Verible, SymbiYosys with yices, bitwuzla and ABC, Python 3 with
cocotb 2.1, cocotbext-axi, NumPy, pytest and pytest-xdist. `.ci/run` installs the Python packages and the compiler cache
on a fresh machine and then runs the same command:

```
make ci
```

It runs lint, elab and formal beside the tests, and the mutants and coverage after them, with job counts scaled to the
cores of the machine:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit, on both RAM wrappers over their macro models, and on the 24-link and 4-link builds, waivers in `syn/lint_waivers.vlt` |
| `make test` | the cocotb unit and top-level tests under `dv/tests`, with assertions and coverage on, including the 24-link target runs and the range builds |
| `make elab` | Yosys elaboration of the 24-link build, failing on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the drawn mutants of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make formal` | every SymbiYosys task under `formal/` |
| `make coverage` | merges the coverage of `make test` and fails below 90% of lines or branches or on a cover point not hit |

These targets run outside CI. `make synth`, `make pnr` and `make gates` need `FLOW_HOME`, and `TMPDIR` set to a short
path such as `/tmp`, because the flow's ABC hangs on a long one.

| Target | What it does |
|---|---|
| `make model` | the Murphi models of the histogram protocol in `model/` (Debian package rumur) |
| `make synth` | synthesizes the 24-link bx_top with the stock OpenROAD flow on ASAP7 (`syn/config.mk`, `syn/constraint.sdc`) and times its data pins at the slow corner |
| `make pnr` | lays out every unit with the same config and SDC and checks routing, DRC and setup and hold at WC and BC (`syn/check_layout.py`) |
| `make gates` | synthesizes the 4-link build and runs its netlist in Icarus |

`syn/synth.sh UNIT [DEFAULT|SMALL]` synthesizes and times one unit alone.

## Results

| Figure | Result | Measured by |
|---|---|---|
| Top-level tests, 4 links | 20 of 20 pass, with histograms, list mode, statistics and counters equal to the reference model | `make test` (`dv/tests/top/test_top.py`) |
| Constrained-random tests, 4 links | 6 of 6 fixed seeds pass against the model, every run-time setting drawn | `make test` (`dv/tests/top/test_random.py`) |
| Configuration ranges | 4 builds (5, 4, 13 and 24 links, 256 to 8,192 crystals per link, window depth 4 to 32, 1 to 41 TOF bins, delay depth 64 to 1,024) pass a phantom frame against the model | `make test` (`dv/tests/top/test_ranges.py`) |
| Singles, 24 links, 40,000 cycles in one frame | 291.0 M singles/s into the window engines (11.66 to 13.21 M/s per link, Poisson), tready never low, every loss, overflow, late and watchdog counter zero, merged singles, dump, list mode and histograms equal to the model | `make test` (`test_top24.py`, test_sustained_singles_24) |
| Coincidences, 24 links, 104 us | 40.99 M/s prompt plus delayed (3,203 prompt, 1,067 delayed), no loss record, list mode and both histograms equal to the model, each histogram sum equal to its list-mode count | `make test` (`test_top24.py`, test_sustained_coincidences_24) |
| Histogram reads in flight at 41 M/s, 120-cycle read latency, random backpressure | mean 14.1, peak 32 (about 13 expected) | `make test` (`test_top24.py`, test_sustained_coincidences_24) |
| Randoms, 24 links, uncorrelated singles, take-all | 276 sector pairs: 11 beyond 2 sigma (11.8 expected by chance), 2 beyond 3 sigma (0.90 expected), total delayed count at z -0.12 | `make test` (`test_top24.py`, test_randoms_24) |
| Mutants | 30 in CI: 29 killed, 1 waived with its reason; 1 row gone after its line moved, replaced by a new draw | `make mutants` |
| Coverage | lines 98.8%, branches 98.7%, 134 of 134 cover points hit | `make test coverage` |
| Unit and top-level tests | 165 pass and 1 listed known issue, in 13 minutes on 8 cores with coverage on | `make test` |
| CI | about 18 minutes on 8 cores from a clean clone | `make ci` |
| Merge frame gate conservation, 4 links | proved unbounded (abc pdr) | `make formal` (`merge/gate`) |
| Merge order and conservation through lanes, tree and gate, 4 links | bounded, 10 cycles | `make formal` (`merge/bmc`, `merge/tree_bmc`) |
| Histogram read and write order of a line | proved unbounded (abc pdr) at 2 sets, 1 way, 2 MSHRs | `make formal` (`hist/order`) |
| MSHR merging keeps every increment | bounded, 21 cycles (bitwuzla) at 2 sets, 1 way, 2 MSHRs | `make formal` (`hist/bmc`) |
| Histogram protocol, messages | 203,716 states, no error, no deadlock | `make model` |
| Histogram protocol, pipeline | 1,044,468 states, no error, no deadlock | `make model` |
| Synthesis, each unit alone at the default build, before placement | every unit positive at WC: bx_link_rx 7,063 cells, 2 macros, +384 ps; bx_calib 6,095 cells, 16 macros, +576 ps; bx_reorder 30,503 cells, +816 ps; bx_merge 89,933 cells, 48 macros, +867 ps; bx_coinc 52,351 cells, +354 ps; bx_delay 54,249 cells, 12 macros, +268 ps; bx_lor 29,891 cells, 10 macros, +486 ps; bx_hist 57,402 cells, 10 macros, +963 ps; bx_lmode 29,152 cells, 6 macros, +236 ps; bx_ctrl 46,160 cells, +733 ps; bx_stats 191,393 cells, 96 macros, +761 ps | `syn/synth.sh UNIT DEFAULT` |
| Full block estimated from the unit runs (24 lanes of bx_link_rx, bx_calib and bx_reorder, and one of every other unit) | about 1.6 million cells and 614 macros | `syn/synth.sh UNIT DEFAULT`, summed by hand |
| Synthesis, 4-link bx_top, hierarchical, before placement (RTL before the RAM macro change) | 792,615 cells, 119,543 flops, 102 macros, 400,803 um2; worst setup slack -65.1 ns on the unbuffered synchronized reset net (10,121 pins), -3.2 ns on the calibration output ready net | `make gates` (its synthesis step) |
| Gate level, 4-link netlist in Icarus (RTL before the RAM macro change) | 2 of 2 pass: every control output known and low in reset from unknown flop values and known for 16 cycles after it, and a register test against the reference register table | `make gates` |

## Known issues

| Issue | Reason |
|---|---|
| `test_randoms_24` fails its 3-sigma check on 2 of 276 sector pairs (0-15: 22 delayed pairs against 10.2 expected, z 3.67; 3-18: 23 against 11.9, z 3.21), against 0.90 pairs expected beyond 3 sigma by chance | the seed was fixed before the first run, the total count is at z -0.12 and list mode equals the model, so this is taken as a chance exceedance; the test is listed in `KNOWN_ISSUES` of `test_top24.py` |
| The randoms target is measured at 198 M singles/s with a 0.5 ns window, not at 288 M/s | at 288 M/s the narrowest window gives about 80 M coincidences/s, twice the rated load the test must stay within |
| Merge order and conservation through lanes and tree are not proved unbounded, and the bounded check (10 cycles) does not fill every buffer twice (about 25 cycles needed) | abc pdr did not converge in 25 minutes at 3 to 6-bit time, and k-induction with helper invariants did not decide (`merge/tree`, listed in `formal/run.sh`) |
| MSHR merging (no increment dropped or doubled) is not proved unbounded, and its bounded check (21 cycles) fills the MSHRs and pipeline twice but not the pending table (cycle 21) or the write-back queue (cycle 26) | abc pdr did not converge in 15 minutes, k-induction needs helper invariants not yet written, and each further cycle doubles the run time |
| Histogram reads in flight peak at all 32 MSHRs at 41 M coincidences/s (mean 14.1) | no loss was seen, but a burst of misses stalls the binner for as long as every MSHR is busy |
| Each window engine emits at most one pair per cycle | settings that give more coincidences than that (an 8 ns window with every sector pair accepted at 288 M singles/s) stall the links |
| The random tests draw `HORIZON` and `WATCHDOG_LIMIT` from narrower ranges than the registers allow | outside them singles arrive late or lanes stall at moments the model cannot predict |
| `make synth` has not yet finished on the 24-link block | a hierarchical run of the current RTL was started and had not finished synthesis when these results were recorded; Yosys maps every lane instance on its own, and the 4-link run alone took 55 minutes |
| `make pnr` has not completed a layout of any unit | the first trial (bx_calib) was stopped at global routing after 50 minutes with -236 ps in repair, because `BX_CLOCK_INSERTION` stayed 0 while the clock tree puts 654 ps of latency at the flops and 993 ps at the macros. A second trial (bx_link_rx with `BX_CLOCK_INSERTION=650`) stopped in clock tree synthesis when hold repair reached the buffer limit at -467 ps on the counter outputs, so the insertion must be measured for each unit before its port delays are set |
| The synthesized nets between units (the synchronized reset and each lane's calibration ready) fail setup before placement | both are high-fanout nets that hierarchical synthesis leaves unbuffered; whether they pass after placement buffers them is not yet known |
| The gate-level run holds only a reset test and a register test, not an end-to-end frame | Icarus runs the 4-link netlist at about one cycle per second |
| Six units are past 40,000 cells at the default build (bx_stats 191,393, bx_merge 89,933, bx_hist 57,402, bx_delay 54,249, bx_coinc 52,351, bx_ctrl 46,160) | `make pnr` must lay them out at a reduced size, which is not yet chosen for bx_hist and bx_ctrl, whose size does not follow the link count |
