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

The specification is `doc/interface.rst`, the histogram protocol is `doc/hist_protocol.rst`, and the design review
table is `doc/design_review.rst`.

## Build and test

You need Verilator 5.052, Yosys with slang, slang, Verible, SymbiYosys with yices, Python 3 with cocotb 2.1,
cocotbext-axi, NumPy and pytest. `.ci/run` installs the Python packages and the compiler cache on a fresh machine and
then runs the same command:

```
make ci
```

This runs these targets in turn:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit and on the 24-link and 4-link builds, waivers in `syn/lint_waivers.vlt` |
| `make test` | the cocotb unit and top-level tests under `dv/tests`, with assertions and coverage on |
| `make elab` | Yosys elaboration of the 24-link build, failing on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the drawn mutants of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make formal` | every SymbiYosys task under `formal/` |
| `make coverage` | merges the coverage of `make test` and reports lines, branches and cover points against 90% |

`make model` runs the Murphi models of the histogram protocol in `model/` outside CI. It needs the Debian package rumur.
`syn/synth.sh UNIT [DEFAULT|SMALL]` synthesizes one unit with the stock OpenROAD flow on ASAP7 (`syn/config.mk`,
`syn/constraint.sdc`) and reports its setup timing at the slow corner. It needs `FLOW_HOME`.

## Results

| Figure | Result | Measured by |
|---|---|---|
| Top-level tests, 4 links | 20 of 20 pass, with histograms, list mode, statistics and counters equal to the reference model | `make test` (`dv/tests/top/test_top.py`) |
| Rated load, 24 links | 12.09 M singles/s per link offered (Poisson, 9.44 to 14.56 per link), 253.6 M/s inside the energy window reach the window engines, zero loss | `make test` (`dv/tests/top/test_top24.py`) |
| Coincidences, 24 links | 287 M/s prompt and 246 M/s delayed over a 6.25 us frame, list mode and both histograms equal to the model | `make test` (`dv/tests/top/test_top24.py`) |
| Delayed rate on uncorrelated singles | each of 6 sector pairs within 3 sigma of 2W S_a S_b T (delayed engine alone) | `make test` (`dv/tests/delay`, test_statistics) |
| Mutants | 29 killed, 1 waived with its reason | `make mutants` |
| Coverage | lines 98.8%, branches 98.6%, 129 of 129 cover points hit | `make test coverage` |
| Unit and top-level tests | 122 pass in about 15 minutes with coverage on | `make test` |
| Post-synthesis setup slack at the slow corner, 2.604 ns clock, no placement | every unit positive, worst +243 ps (bx_lmode), +422 ps (bx_coinc), +479 ps (bx_link_rx) | `syn/synth.sh` per unit |
| Merge order and conservation, 4 links | bounded check passes to 10 cycles | `make formal` |
| MSHR merging keeps every increment | bounded check passes to 16 cycles | `make formal` |
| Histogram protocol, messages | 203,716 states, no error, no deadlock | `make model` |
| Histogram protocol, pipeline | 1,044,468 states, no error, no deadlock | `make model` |

## Known issues

| Issue | Reason |
|---|---|
| Both formal checks are bounded (10 and 16 cycles), not unbounded proofs | each further cycle costs about four times the run time |
| `make synth` and `make pnr` do not exist yet | units were synthesized and timed one by one without placement, and the whole block (about 2.4 million cells at 24 links) has not been; a layout trial of bx_calib had not finished routing |
| The 40 M/s coincidence rate is measured only over a 6.25 us frame, and the randoms target only on the delayed engine alone | no long top-level run at 24 links fits the test budget yet |
| Each window engine emits at most one pair per cycle | settings that give more coincidences than that (an 8 ns window with every sector pair accepted at 288 M singles/s) stall the links |
| The link receive buffers and lane FIFOs are flops | about 720,000 cells for the 24 receive buffers alone; moving them onto RAM macros is open |
