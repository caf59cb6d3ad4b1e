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
  scanner time base, a link watchdog on the newest received long time, and 16 counters per link.
- Calibration from a two-bank table per link (time offset, energy gain and offset, energy window), with the bank chosen
  per single by its raw long time and a swap exact at a frame start.
- A 32-entry sorted reorder buffer per lane and a tournament merge of up to 24 lanes at one single per cycle, ordered by
  (time, link, arrival), with a frame gate that decides on long times.
- Forward steps of the time base that add up past 2^48 LSB, also while items wait behind a held memory or a held lane.
  Every time kept from the time check to the reorder buffer, at the frame gate, in the statistics, on gate edges and
  as the swap time carries a 16-bit era (a long time), and every other compare is between two times less than 2^47 LSB
  apart.
- Prompt and delayed window engines with one sliding-window rule (every opener opens its own window), a 24 x 24 sector
  acceptance table and three multiples policies. The delayed engine keeps its copies in a 1,024-entry SRAM delay line.
- LOR binning with canonical order, crystal map, ring-difference table, view and radial bins without division, exact
  TOF bins and sinogram addresses.
- A 64-line, 4-way histogram cache with 32 MSHRs that merge increments to lines in flight, saturating 16-bit counters,
  a clean write-back and invalidate at every frame close, and stray read data and write responses dropped and counted.
- List mode in 16-byte records (events, 1 ms time tags, gate tags, loss and frame records) written into a host
  descriptor ring, with loss records when the ring is full, and stray read data and write responses dropped and
  counted.
- Per-crystal singles counters dumped per frame with the per-link and per-stage counters.
- AXI4-Lite registers with a configuration lock during frames, frame arm checks (a start at least 2^10 LSB ahead of
  the time base, so a frame can be armed right after a link enable) and a level interrupt. The register map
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

These targets run outside CI. `make synth`, `make pnr`, `make gates` and `make top-timing` need `FLOW_HOME`, and `TMPDIR` set to a short
path such as `/tmp`, because the flow's ABC hangs on a long one.

| Target | What it does |
|---|---|
| `make model` | the Murphi models of the histogram protocol in `model/` (Debian package rumur) |
| `make synth` | synthesizes the 24-link bx_top with the stock OpenROAD flow on ASAP7 (`syn/config.mk`, `syn/constraint.sdc`) and times its data pins at the slow corner |
| `make pnr` | lays out every unit with the same config and SDC, the larger units at a reduced build (`PNR_UNITS` in the Makefile), times the ports against the unit's own clock tree after clock tree synthesis (`syn/clock_latency.tcl`), and checks routing, DRC and setup and hold at WC and BC (`syn/check_layout.py`) |
| `make gates` | synthesizes the 4-link build and runs its netlist in Icarus and Verilator (`dv/tests/gates/README.md`) |
| `make top-timing` | takes the 4-link netlist of `make gates` through the floorplan, global placement and `repair_design` (`syn/top_place.sh`), with each lane's bx_calib table placed as the unit layout places it, the small macros beside the units that use them and `timebase_i` at the foot of the lane 1 logic strip (`syn/top_macros.tcl`, `syn/top_pins.tcl`). It then times the design with placement parasitics and an ideal clock: setup at WC, hold at WC and BC, the worst path of each pair of units with the delay spent in each unit, and the failing endpoints whose worst path stays inside one unit, grouped by the hierarchical instances at both ends. Every path listed also gives its cell and wire delay (`syn/top_timing.tcl`) |
| `make soak` | one 400,000-cycle frame (1.04 ms) of the 24-link coincidence load of test_sustained_coincidences_24 and one of the rated singles load of test_sustained_singles_24, each checked against the model, with the reads outstanding logged as they run (about 12 minutes with `BX_COVERAGE=0`; `make soak-coincidences` and `make soak-singles` run one each) |
| `make randoms` | one 800,000-cycle frame (2.08 ms) of uncorrelated singles at 24 links, its delayed pairs scored per sector pair, by sector difference and by chi-square (about 16 minutes) |
| `make random-long` | the 60 random seeds that change the block between frames and that `make test` leaves out, and the four long seeds, at 4 links, each compared with the model exactly (about 25 minutes of worker time, 13 minutes on 2 workers) |
| `make lmode-long` | holds the bx_lmode input with the ring full for about 2^25 records, so the frame close record's loss totals pass 2^24 - 1 (about 6 minutes) |
| `make formal-long` | the MSHR merging induction at the shallow build's cache sizes (`formal/hist/long`, about 4 minutes) |

`syn/synth.sh UNIT [BUILD] [timing]` synthesizes and times one unit alone at a build of `rtl/bx_pkg.sv` (`DEFAULT`,
`SMALL` or `SHALLOW`), and with `timing` only times a netlist already synthesized.

`syn/top_place.sh TOP [BUILD] [timing]` places and times any synthesized top the way `make top-timing` does, and with
`timing` only times a design already placed. A path counts as one between units when its start and end lie in different units
or when it passes through glue, which is any cell at the level of bx_top and the cells of `u_engine_fork` and
`u_reset_sync`. The run stops after `TOP_TIMING_SECONDS` (7,200 by default) and fails on a missing report section.

## Results

Simulation, proofs and CI:

| Figure | Result | Measured by |
|---|---|---|
| Top-level tests, link receive and time extension, 4 links | 34 of 34 pass: packet formats, the receive checks and their counters, energy rejects across a disable, time extension at its edges, epoch packets inside an epoch, beside its boundary and naming the epoch before `R`'s, the time check and the watchdog at their limits, rejected items that leave `R` and a stall alone, stalled lanes that take `R` from the time base after steps of more than 2^35 LSB, also behind an epoch packet and with the lag past 2^47, a lane that stalls when a step of 2^47 - 500 LSB makes `N` look ahead of the time base, full receive buffers, the 64 payload words of a full receive buffer held across 2^48 and 2^48 + 300 LSB of steps and judged when the hold ends, a quiet link across 2^48 LSB of steps, a dead link at rated load, and links disabled and enabled again, each checked against the model | `make test` (`dv/tests/top/test_top_link.py`) |
| Top-level tests, calibration and bank swap, 4 links | 21 of 21 pass: bank swaps with singles in flight, at `S` and completed lane by lane, the late check and its expiry (the time base only moving forward), the swap lead limit, energy window edges and clamps, staging and shadow bank reads, reserved bits, swaps racing frame done or with a link disabled, the bank of singles after steps of 2^47 + 2^43 and 2^48 + 2^44 LSB while a swap is pending, and a step of 2^21 LSB past `S` in the cycle after a swap arm, each checked against the model | `make test` (`dv/tests/top/test_top_calib.py`) |
| Top-level tests, reorder, 4 links | 3 of 3 pass: late singles, reorder overflow and its release order, and a single just behind a `T - HORIZON` that the item before it moved, each checked against the model | `make test` (`dv/tests/top/test_top_reorder.py`) |
| Top-level tests, merge and frame gate, 4 links | 12 of 12 pass: merge order at equal times and at the lane floor, frames that no single reaches or armed with no link, the shortest arm lead after an enable, links enabled again before an arm, a merge floor ahead of the time base, one link or every link left without singles while the time base steps 2^47 + 2^44 LSB forward, the same steps made while the merge output is held behind stalled memories, and a frame armed right after a step of almost 2^48 LSB with a single of the era before waiting in the merge, each checked against the model with assertions on; the two time base step tests without a held output also pass at 24 links and on the shallow 4-link build | `make test` (`dv/tests/top/test_top_merge.py`, `test_top24.py`, `test_top_ranges.py`) |
| Top-level tests, time base steps, 4 links | 16 of 16 pass: forward steps of the time base by 2^46, 2^47 - 2^21, 2^47 - 500 and 2^47 + 2^40 LSB in one cycle, between frames, in an open frame, with a bank swap pending and with the gate inputs toggling, each with one stall per lane, singles taken again after the step, and the stepped frame and the next one equal to the model | `make test` (`dv/tests/top/test_top_timebase.py`) |
| Top-level tests, a held frame across time base steps | 5 of 6 pass at 4 links, 4 of 6 on the shallow 4-link build and 4 of 4 at 24 links, and the busy-lane cases that fail are listed known issues (below). A frame of 60 to 110 pairs on random link pairs (30 to 50 in the sparse and busy-lane cases), armed while the histogram master's `ARREADY` and `AWREADY` are held low so the engines fill and singles wait in the lanes, then nine or seventeen steps of 2^44 LSB (2^47 + 2^44 or 2^48 + 2^44 LSB in all), each after a 40-cycle hold of the time base and followed by 400 cycles of heartbeats, then the memory answering again. In the seventeen-step cases the lanes hold their input at the lag of Reorder and the waiting heartbeats fail the time check as Time base sampling gives. In the busy-lane cases the frame is armed with a bank swap, one link sends about 400 more singles so its lane holds its input with words waiting in its receive buffer, and the next frame has 20 pairs and singles on every link. The frame, every pair sent and a next frame armed 40,000 LSB ahead equal the model, with assertions on | `make test` (`dv/tests/top/test_top_steps.py`, `test_top_ranges.py`, `test_top24.py`) |
| Constrained-random time base steps, 4 links | 6 of 8 seeds pass (3307, 3314, 3323, 3338, 3343 and 3371) and 2 are listed known issues of the testbench (3301 and 3356, below): four episodes a seed (time base steps past a frame's stop with the merge output held, small steps inside an open frame, a frame armed more than 2^47 LSB ahead, and steps with no frame armed, and in seeds 3343, 3356 and 3371 one link loaded with 1.8e-3 to 2.2e-3 singles per LSB under a histogram hold until its lane holds its input, then steps of 1 to 2^46 LSB past 2^48 with heartbeats between), steps of 1 to 2^47 - 1 LSB adding up past 2^47 (past 2^48 in seeds 3301 and 3323), memory holds of 1,800 to 6,000 cycles on both masters across the steps, the words that wait in a full receive buffer judged when the hold ends, each frame equal to the model with assertions on | `make test` (`dv/tests/top/test_top_stepsrandom.py`) |
| Top-level tests, window engines, 4 links | 12 of 12 pass: the three multiples policies on both engines around the window depth, the prompt and delayed window edges and the frame edges, a full delay line, `DELAY` and `PROMPT_WINDOW` settings, sector tables with their rows at or above the link count, and a frame longer than 2^47 LSB with forward steps of the time base inside it, each checked against the model | `make test` (`dv/tests/top/test_top_window.py`) |
| Delayed engine, one input floor step within `W` of 2^47 LSB | `steps_tests.py::test_half_step_narrow_window` (`W` 62) and `test_half_step_wide_window` (`W` 1,000) pass at window depths 32 and 4 with a 1,024-entry delay line: 24 cases each, `DELAY` 2,500 or 125,000, one step of 2^47 - `W` + 0, 1, `W`/4, `W`/2, 3`W`/4 or `W` - 1 LSB made by a marker or a single, the three policies, the output held across the step in half the cases, with 241 and 264 copies open at the step and every pair, counter and marker equal to the bench model on unbounded times. Other `W` and `DELAY` values and two such steps inside one window are not run | `make test` (`dv/tests/delay/steps_tests.py`) |
| Top-level tests, LOR and TOF binning, 4 links | 7 of 7 pass: canonical order, TOF signs and bin edges, the view wrap, ring and radial drops, module bases beyond N, plane sums below zero, span tables with every ring difference, and the widest geometry with indices past 2^36, each checked against the model | `make test` (`dv/tests/top/test_top_lor.py`) |
| Top-level tests, histogram cache and its master, 4 links | 14 of 14 pass: back-to-back increments, saturation while MSHRs merge, the limit of 32 MSHRs, two frames on one base, memory stalls, bases above 4 GiB, error responses, reads behind write-backs, frame done after the last write response, and stray read data and write responses, each checked against the model | `make test` (`dv/tests/top/test_top_hist.py`) |
| Top-level tests, list mode and the host ring, 4 links | 32 of 32 pass: time and gate tags, dropped gate edges, gate edges left in the queue at an arm that follows a step of almost 2^48 LSB, descriptor ownership and ignored bits, descriptor reads that hold the input, idle completion, full, held and moved rings, read errors and stray beats, loss records, their room and their totals, and the descriptor index across 2^32, each checked against the model | `make test` (`dv/tests/top/test_top_lmode.py`) |
| Top-level tests, statistics dump, 4 links | 6 of 6 pass: the per-crystal dump of singles inside the frame, a lane whose last item before the arm lies almost 2^48 LSB before the start, a dump with a link disabled, the dump's copies and timing, write errors on dump bursts, and counters wrapping at 2^32, each checked against the model | `make test` (`dv/tests/top/test_top_stats.py`) |
| Top-level tests, registers, frames and interrupt, 4 links | 16 of 16 pass: reset values, SLVERR cases, register ranges, table access, the configuration lock, W1C and `irq_o`, host writes timed to the cycle of a block event, and back-to-back frames with random host requests, each checked against the model | `make test` (`dv/tests/top/test_top_control.py`) |
| Top-level tests, resets, 4 links | 8 of 8 pass: the initialization sweep, the first access after reset, a reset pulse shorter than a cycle, resets in traffic, in the dump and in a frame close, and `R`, `N` and `T` loaded from the last cycle of reset, each checked against the model | `make test` (`dv/tests/top/test_top_reset.py`) |
| Port protocol checks, 4 links | the AXI4 rules of both masters (valid held until ready, payload stable while waiting, at most 16 beats for list mode and 1 for the histogram, no 4 KiB crossing, `WLAST` on the last beat so every burst carries `AWLEN` + 1 beats) and the AXI4-Lite rules of the host port are checked in every cycle of every top-level test, and 9 of 9 faults planted at the ports of a copy of the 4-link design are caught, each by its own rule | `make test` (`dv/tests/common/test_protocol_checks.py`) |
| Constrained-random tests, 4 links | 25 of 25 seeds pass: 19 fixed seeds, of which 6 compare with the model exactly, 4 more (1404, 1409, 1413 and 1425) add 162 epoch packets at random cuts that take all three branches of the epoch rule and compare with the model exactly, and 9 draw `HORIZON` and `WATCHDOG_LIMIT` over wide ranges and are checked by timing-free invariants (seeds 211, 223 and 227 reach list-mode loss of 24 events, histogram saturation of 59 and 29 increments and delay-line drops of 69, and seeds 17 and 58 lose 5 and 56 list-mode records), and 6 seeds that change settings, tables, rings, bases and link enables between frames (wide 311 and 322, dense 702, edge 934, host 1194, idle 1342), compared with the model exactly, seed 934 losing 109 list-mode records | `make test` (`dv/tests/top/test_top_random.py`) |
| Constrained-random changes between frames, 4 links | 64 of 64 pass: the other 60 seeds that change the block between frames (wide 22, dense 11, edge 11, host 11, idle 5) and the long seeds 601, 613, 627 and 638, each compared with the model exactly; list-mode loss in seeds 446 (1 record), 779 (29), 1122 (3), 1212 (1), 601 (5) and 627 (15), and no seed reaches histogram saturation or delay-line drops | `make random-long` |
| Configuration ranges | 4 builds (5, 4, 13 and 24 links, 256 to 8,192 crystals per link, window depth 4 to 32, 1 to 41 TOF bins, delay depth 64 to 1,024) pass a phantom frame against the model | `make test` (`dv/tests/top/test_top_ranges.py`) |
| Singles, 24 links, 40,000 cycles in one frame | 291.0 M singles/s into the window engines (11.66 to 13.21 M/s per link, Poisson), tready never low, every loss, overflow, late and watchdog counter zero, merged singles, dump, list mode and histograms equal to the model | `make test` (`test_top24.py`, test_sustained_singles_24) |
| Coincidences, 24 links, 104 us | 40.99 M/s prompt plus delayed (3,203 prompt, 1,067 delayed), no loss record, list mode and both histograms equal to the model, each histogram sum equal to its list-mode count | `make test` (`test_top24.py`, test_sustained_coincidences_24) |
| Coincidences, 24 links, one 1.04 ms frame | 39.93 M/s prompt plus delayed (31,107 prompt, 10,487 delayed), tready never low, every loss, overflow, late and watchdog counter zero, 20,932 true pairs all found with their TOF, no loss record, list mode and both histograms equal to the model, each histogram sum equal to its list-mode count, no histogram read outstanding after frame done | `make soak-coincidences` |
| Singles, 24 links, one 1.04 ms frame, seed 61 | 290.6 M singles/s into the window engines (302,670 singles in 400,000 cycles), random backpressure on both masters, tready never low, every loss, overflow, late and watchdog counter zero, merged singles, dump, list mode and histograms equal to the model; histogram reads outstanding mean 2.32 and peak 11 (never all 32 busy), list-mode descriptor reads outstanding mean 0.008 and peak 1 | `make soak-singles` (`run_soak.py`, test_soak_singles_24) |
| Histogram reads outstanding over 1.04 ms at 40 M/s, 120-cycle read latency, random backpressure | mean 13.7, peak 32; all 32 busy in 1,640 of 399,801 cycles (0.41%), in 135 runs of 12.1 cycles mean and 41 at most, each shorter than a third of the read latency, with no trend from one 40,000-cycle block to the next | `make soak-coincidences` |
| Histogram reads in flight at 41 M/s, 120-cycle read latency, random backpressure | mean 14.1, peak 32 (about 13 expected) | `make test` (`test_top24.py`, test_sustained_coincidences_24) |
| Randoms, 24 links, uncorrelated singles, take-all | 276 sector pairs: 11 beyond 2 sigma (11.8 expected by chance), 2 beyond 3 sigma (0.90 expected), total delayed count at z -0.12 | `make test` (`test_top24.py`, test_randoms_24) |
| Randoms chi-square, 24 links | 257.0 over the 276 sector pairs, between the 0.1% and 99.9% points (209.1 and 354.3); mean z by sector difference within +-0.95 | `make test` (`test_top24.py`, test_randoms_24_chi_square) |
| Randoms, 24 links, 800,000 cycles (2.08 ms), seed 59 | 38,989 delayed pairs of different sectors against 39,284 expected (142 per sector pair), total at z -1.27; 0 pairs beyond 3 sigma (0.71 by chance), 5 beyond 2 sigma (12.0 by chance); chi-square 243.9 (points 209.1 and 354.3); largest mean z by sector difference +2.60 times the root of its pairs (difference 18, bound 4.09), difference 15 at -0.25; list mode equal to the model | `make randoms` |
| Unit and top-level tests | 585 pass and 6 listed known issues, in 17.0 minutes with 6 test workers on 8 cores, coverage on, every 4-link top-level test on one shared build, beside a unit layout | `make test` |
| Mutants | 76 rows: 64 killed, 2 equivalent (M40 and M54, with their reasons), 1 waived with its reason, and 9 gone after their lines were rewritten, each replaced by a new row | `make mutants` |
| Coverage | lines 99.5%, branches 99.2%, 182 of 182 cover points hit | `make test coverage` |
| CI | 19.6 minutes on 8 cores from a clean clone with an empty HOME and the default 6 test and mutant workers, beside a unit layout (lint 0.9 minutes, elab 0.7, formal 4.2 and tests 17.0 side by side, then mutants 2.6 and coverage 0.2); not measured on an idle machine | `.ci/run` (`make ci`) |
| Merge frame gate conservation, 4 links | proved unbounded (abc pdr) | `make formal` (`merge/gate`) |
| Merge order and conservation through 2-entry lane FIFOs, tree and gate, 4 links, lane enables constant | proved unbounded (k-induction, depth 2, bitwuzla, 28 s, 36 s and 88 s) with every offered lane item inside a window shorter than half the range and the lane limit held at the window's end; bounded 10 cycles without the helper invariants | `make formal` (`merge/tree`, `merge/fifo_tree`, `merge/full`, `merge/bmc`, `merge/tree_bmc`) |
| Merge lane flush, lane enables changing, 4 links | conservation and lane order through the tree proved unbounded (k-induction, 7 s) with a free lane limit; `bx_merge` with its 32-entry lane FIFOs, key order and node order once settled and lane promises bounded 12 cycles (152 s), and 15 cycles in 18 minutes (not run since the node order checks were added) | `make formal` (`merge/flush_tree`, `merge/flush`), `make formal-long` |
| Histogram read and write order of a line | proved unbounded (k-induction, depth 4, with the table invariants, bitwuzla, 7 s) at 2 sets, 1 way, 2 MSHRs | `make formal` (`hist/order`) |
| MSHR merging keeps every increment, with stray read data and write responses in any cycle | proved unbounded (k-induction, depth 4) at 2 sets, 1 way, 2 MSHRs (yices, 6 s), at 2 sets, 2 ways, 4 MSHRs, a pending table of 4 and a write queue of 3 (bitwuzla, 9 s), and with 4-bit counters, eight a line (bitwuzla, 9 s); bounded, 21 cycles, without the helper invariants and the saturation checks (bitwuzla, 142 s) | `make formal` (`hist/merge`, `hist/merge_wide`, `hist/merge_counters`, `hist/bmc`) |
| Histogram error and saturation counts | `HIST_ERRORS` and the error event count every error response, stray beat and stray write response, `SATURATED_*` count exactly the increments lost by class, and the counter clear drops exactly the count of its cycle; proved unbounded in the same three tasks | `make formal` (`hist/merge`, `hist/merge_wide`, `hist/merge_counters`) |
| MSHR merging at the shallow build's cache sizes (4 sets, 4 ways, 8 MSHRs, a pending table of 8, a write queue of 4) | proved unbounded (k-induction, depth 4, bitwuzla), 225 s | `make formal-long` |
| Delay line order and count | every copy leaves once, in write order, with its payload, the head is held until taken and shown within 3 cycles, at most `delay_depth` copies are not passed, and a copy is dropped whenever `delay_depth` copies are not free to leave: proved unbounded (k-induction, depth 4, bitwuzla, 10 s) at `delay_depth` 8 and `window_depth` 5 with five helper invariants of the newest closing time; a drop only while `delay_depth` copies are not passed, which is stricter than the specification's count: bounded, 20 cycles (bitwuzla, 292 s) | `make formal` (`delay/prove`, `delay/lag`) |
| List-mode loss totals past 2^24 - 1 | 16,778,226 prompt and 16,777,214 delayed events lost in one frame, close record totals 16,777,215 and 16,777,214, loss record and `LOST_*` equal to the full counts | `make lmode-long` |
| Histogram protocol, messages | 203,716 states, no error, no deadlock | `make model` |
| Histogram protocol, pipeline | 1,044,468 states, no error, no deadlock | `make model` |

Synthesis, layout and gate level. The RTL of the release 1.0 candidate is that of commit 3709fbc. Since the earlier
candidate d83f9a4 every time that waits and is later compared with the time base is kept as a long time (bx_link_rx,
bx_calib, bx_reorder, bx_merge and its frame gate, bx_stats, bx_lmode, bx_ctrl and `bx_pkg`), and bx_link_rx keeps a
receive buffer slot until its word leaves the time stages. A layout counts for the candidate when its unit's source as
synthesized (preprocessed with `SYNTHESIS` defined), `bx_pkg` and the common cells it instantiates are unchanged since
the layout ran, or when `syn/same_netlist.sh UNIT BUILD COMMIT` finds the unit's synthesized netlist at the candidate
equal to that of the layout's commit, and the layout was timed against the budgets of `syn/port_delays.tcl`. Each
layout row names the commit it ran on. The 4-link and 24-link synthesis, whole-block and gate-level rows are of earlier
commits and say so. From the candidate on, `rtl/` changes only to fix a failing test, a data corruption or a hang, and
each such commit names the layouts and synthesis figures it voids. The synthesis timing report times the netlist as
synthesized, then again after it has buffered every net of more than 64 sinks and run `repair_design`, without
placement or wire parasitics:

| Figure | Result | Measured by |
|---|---|---|
| Full 24-link bx_top, hierarchical synthesis (commit 75dea04, not run again on the candidate) | 1,774,990 cells including 616 macros (392 fakeram7_2048x39, 96 fakeram7_256x256, 14 fakeram7_256x32, 60 fakeregfile_32x46, 54 fakeregfile_64x64), 196,878 flops, 1,848,442 um2 with the macros; 1 h 46 min and 5.3 GB in Yosys, then 28 minutes of timing | `make synth` |
| Full 24-link bx_top, setup at WC before placement (commit 75dea04, not run again on the candidate) | as synthesized -21,306 ps and 111,899 failing endpoints, set by the reset copies (the largest drives 3,938 sinks); after 4,108 buffers in 243 trees and `repair_design`, no failing endpoint: worst +445 ps from `timebase_i` to the `lane_floor_o` flops of bx_reorder (19 cells), +764 ps between flops (the delay line's prefetch pointer to the row compare), and the one combinational port-to-port path, `lite_req_i` to `lite_rsp_o` through bx_ctrl, at 253 ps | `make synth` |
| Layout, bx_delay at the shallow build (commit 5aa7ffc, whose bx_delay netlist equals the candidate's by `syn/same_netlist.sh bx_delay SHALLOW 5aa7ffc`), second attempt on this RTL, the first with `MACRO_HOLD_UNCERTAINTY` | every net routed, no router DRC violation; 23,634 cells, 4 macros; setup +344 ps at WC and +567 ps at BC, hold +45 ps at WC and +18 ps at BC; detailed routing took 12 minutes and peaked at 9.2 GB | `make pnr` (`syn/pnr.sh bx_delay SHALLOW`) |
| Layout, bx_link_rx at the default build (commit cdf2fc0, whose bx_link_rx is that of the candidate) | every net routed, no router DRC violation; 10,381 cells, 2 macros, 1,928 um2; setup +674 ps at WC (`timebase_i` to the era counter) and +1,032 ps at BC, hold +44 ps at WC and +10 ps at BC; clock latency at the flops 216 to 235 ps; 27 minutes on 3 cores beside CI, of which detailed routing took 15 minutes and peaked at 4.1 GB | `make pnr` (`syn/pnr.sh bx_link_rx DEFAULT`) |
| Layout, bx_calib at the default build (commit cdf2fc0, whose bx_calib is that of the candidate) | every net routed, no router DRC violation; 9,155 cells, 16 macros, 56,026 um2, on the floorplan with the table macros in two halves whose pins face a logic strip; setup +112 ps at WC (`rst_ni` to `table_ready_o`, port to port) and +365 ps at BC, hold +66 ps at WC and +16 ps at BC (`table_req_i` to a table macro); clock latency at the flops 477 to 755 ps and at the macros 517 to 548 ps; 34 minutes on 7 cores, of which detailed routing took 21 minutes and peaked at 16.4 GB | `make pnr` (`syn/pnr.sh bx_calib DEFAULT`) |
| Layout, bx_coinc at the shallow build (commit a1924e0, whose bx_coinc netlist equals the candidate's by `syn/same_netlist.sh bx_coinc SHALLOW a1924e0`) | every net routed, no router DRC violation; 15,248 cells, 2,036 um2; setup +526 ps at WC (`rst_ni` to `in_ready_o`, port to port) and +612 ps at BC, hold +44 ps at WC and +18 ps at BC; clock latency at the flops 196 to 221 ps; 21 minutes on 6 cores, of which detailed routing took 9 minutes and peaked at 6.3 GB | `make pnr` (`syn/pnr.sh bx_coinc SHALLOW`) |
| Layout, bx_hist at the shallow build (commit 1e2c0e7, whose bx_hist netlist equals the candidate's by `syn/same_netlist.sh bx_hist SHALLOW 1e2c0e7`) | every net routed, no router DRC violation; 35,821 cells, 12 macros, 6,271 um2; setup +805 ps at WC (the `lookup_line_q` flops to the MSHR line flops) and +1,058 ps at BC, hold +48 ps at WC and +17 ps at BC; clock latency at the flops 342 to 383 ps; 2 h 27 min in all, most of it queued behind other layouts' detailed routes, of which its own detailed routing took 24 minutes on 6 cores and peaked at 12.8 GB | `make pnr` (`syn/pnr.sh bx_hist SHALLOW`) |
| 4-link bx_top with one reset copy per unit (21 copies, 81 at 24 links), setup at WC before placement (commit 1e2c0e7, not run again on the candidate) | 524,134 cells, 64,413 flops, 136 macros; as synthesized -8,637 ps and 29,468 failing endpoints, set by the reset copies; after buffering 24 nets +557 ps and no failing endpoint, worst path `timebase_i` to the `lane_floor_o` flops of bx_reorder (17 cells); the one port-to-port path `lite_req_i` to `lite_rsp_o` takes 253 ps. The largest copy drives 1,806 sinks (bx_ctrl); at 24 links the largest drives 3,935 asynchronous reset pins (bx_merge, counted after elaboration); 17 minutes and 3.1 GB | `syn/synth.sh bx_top SMALL` (the first step of `make gates`) |
| 4-link bx_top placed with the stock floorplan, global placement and `repair_design` at 30% utilization and 10 um macro halos, paths between units timed with placement parasitics and an ideal clock (commit 1e2c0e7, first run, not run again on the candidate) | 538,410 cells and 136 macros. Setup at WC is -288 ps with 52 failing endpoints. 31 of them lie between units: the lane floor of bx_reorder to the table macro `ce_in` of bx_calib in lanes 0, 2 and 3 (worst -227 ps, with 183 ps in bx_reorder, 47 ps of wire and 2,532 ps in bx_calib, or 2,398 ps of cells and 364 ps of wire), and `timebase_i` to the `lane_floor_o` flops of bx_reorder in lanes 3 and 1 (worst -78 ps, with 539 ps of placement buffers and wire from the port to the lane). The other 21 lie inside bx_delay, from the prefetch pointer of `u_delay/u_line` to the row compare of `u_delay/u_tail` (worst -190 ps, 2,661 ps of cells and 104 ps of wire). The worst endpoint is a lane 0 table macro `ce_in`, reached from `swap_time_q` inside bx_calib (2,467 ps of cells and 355 ps of wire), and 16 lane 0 table enables fail both this way and from the lane floor. Setup at BC is +808 ps. Before any hold repair, hold is +33 ps at WC and -19 ps at BC on 705 endpoints. 59 of them lie between units (worst -13 ps from the `out_item_o` flops of bx_reorder to the lane FIFO macros of bx_merge), and 646 lie inside bx_hist, bx_link_rx, bx_lor and bx_lmode, every one at a macro input (worst -19 ps). Global placement ended at a routing congestion of 1.23 against its target. 1 h 44 min on 4 cores with a peak of 12.4 GB, beside another layout's detailed route. The endpoints inside units were named by timing the same placement again with the current report (`syn/top_place.sh bx_top SMALL timing`). The second run on 1e2c0e7, with each lane's table placed as in the bx_calib layout and `timebase_i` at the foot of the lane 1 logic strip, was stopped after 65 minutes, 30 of them in global placement, when free memory fell below 1.5 GB beside the bx_lor detailed route (19.7 GB), so it gave no figure | `make top-timing` |
| Gate level, 4-link netlist (commit 1e2c0e7, not run again on the candidate): 524,134 cells, 64,413 flops, 136 macros | 4 of 4 pass: the two-state cell models against the PDK models, every control output known and low in reset from unknown flop values in Icarus and known for 16 cycles after it, a register test, and twelve pairs through one frame in Verilator with list mode, histograms, dump and counters equal to the model; 52 minutes (synthesis 24, timing 4, the four runs 23, of which 21 for the Verilator build at 4.7 GB) on 8 cores at a load average of about 15 | `make gates` |

### Port budgets

Because you lay out the units one at a time, every unit port carries a budget for the part of the cycle that the
unit on the other side may use. The output maximum delay of a driving port and the input maximum delay of the port it
drives add up to 2,584 ps (the 2,604 ps period less 20 ps of clock uncertainty) plus the share of any glue of bx_top
between them. The minimum delays are 20 ps on inputs and -20 ps on outputs. `syn/port_delays.tcl` holds the budgets
by unit and prints the ports that differ from their unit's default. `syn/synth.sh` times against them, and so does
`make pnr` from the unit's clock tree after clock tree synthesis (`syn/clock_latency.tcl`).

| Boundary | Driver output maximum | Receiver input maximum | Ports |
|---|---|---|---|
| Block port | 780 ps | 780 ps | the ports of bx_top and the unit ports wired straight to them (`link_req_i`, `link_rsp_o`, `timebase_i`, `gate_i`, `lite_req_i`, `lite_rsp_o`, `irq_o`, and `axi_req_o` and `axi_rsp_i` of bx_hist and bx_lmode) |
| Between units | 1,292 ps | 1,292 ps | every other port, the default |
| Registered in the driver | 1,984 ps | 600 ps | `rst_ni` of every unit, `settings_o` and `frame_ctl_o` of bx_ctrl, `lane_floor_o` of bx_reorder, `record_item_o` of bx_lor and `dump_beat_valid_o` of bx_stats |
| Lane handshake through the AND gates of bx_top | 1,500 ps | 1,184 ps | `lane_ready_o` of bx_merge, `out_valid_o` of bx_reorder and `lane_room_o` of bx_stats into `lane_valid_i` of bx_merge, `out_ready_i` of bx_reorder and `lane_ready_i` of bx_stats |
| Lane valid to bx_stats | 1,500 ps | 1,084 ps | `out_valid_o` of bx_reorder into `lane_valid_i` of bx_stats |
| Lane ready through bx_reorder | 800 ps | 1,784 ps | `in_ready_o` of bx_reorder into `out_ready_i` of bx_calib |
| Link events through the OR of bx_top | 1,292 ps | 1,392 ps | `error_event_o` and `watchdog_event_o` of bx_link_rx into `link_error_i` and `link_watchdog_i` of bx_ctrl |

A boundary other than `rst_ni` is registered when its driving port comes straight from a flop and the default budgets
left the receiving unit less than 400 ps of slack before placement. The driver keeps 600 ps because clock to output
reaches 260 ps before placement (`frame_ctl_o` of bx_ctrl). Glue logic in bx_top belongs to no unit, is timed only on
the whole block, and has these shares:

| Glue | Share |
|---|---|
| AND gates of `lane_room` on the lane valid and ready | 100 ps |
| OR of the link error and watchdog events | 100 ps |
| bx_fork of the engine inputs, between `out_valid_o`, `out_item_o` and `out_ready_i` of bx_merge and `in_valid_i`, `in_item_i` and `in_ready_o` of bx_coinc and bx_delay | 1,292 ps on each side, the default |
| Reset synchronizer copy to `rst_ni` of its unit | 600 ps |
| Settings, frame control and counters wiring between bx_ctrl, bx_stats and the other units | wires only |

The lane ready is combinational through bx_merge, bx_reorder and bx_calib, and each unit times its segment in its own
synthesis. Every other combinational port-to-port path stays inside one unit (its `timing_wc_ports.txt`).

| Chain segment | Input maximum, path, output maximum | Slack at WC before placement |
|---|---|---|
| bx_merge `rst_ni` to `lane_ready_o` | 600 + 179 + 1,500 ps | +305 ps |
| bx_merge `lane_enable_i` to `lane_ready_o` | 600 + 173 + 1,500 ps | +311 ps |
| bx_reorder `out_ready_i` to `in_ready_o` | 1,184 + 306 + 800 ps | +294 ps |
| bx_reorder `out_ready_i` to its counter flops | 1,184 ps and 1,124 ps with setup | +276 ps |
| bx_calib `out_ready_i` to its output slice | 1,784 ps and 261 ps with setup | +539 ps |

Each unit was synthesized alone (`syn/synth.sh UNIT BUILD`) at its layout build and timed against these budgets,
with setup given after buffering. bx_lmode, bx_merge, bx_reorder and bx_stats were synthesized from the candidate's
RTL, bx_calib, bx_coinc, bx_delay and bx_lor from that of commit d83f9a4, and bx_link_rx, bx_ctrl and bx_hist from
that of commit f43e65d. Since then bx_link_rx, bx_calib and bx_ctrl have changed, and the layouts of bx_link_rx and
bx_calib give their current figures. A unit past 40,000 cells at the default build takes a reduced build, except
bx_reorder (40,926 cells), whose one lane does not shrink at the reduced builds. `SMALL` has 4 links, and `SHALLOW` has 4 links, window depth 4, delay depth 128 and a smaller histogram
cache (4 sets and 8 MSHRs in bx_hist).

| Unit | Build | Cells | Macros | Setup at WC | Worst path |
|---|---|---|---|---|---|
| bx_link_rx | DEFAULT | 7,276 | 2 | +917 ps | `enable_i` to `link_rsp_o` (port to port, 287 ps) |
| bx_calib | DEFAULT | 6,151 | 16 | +376 ps | `rst_ni` to `table_ready_o` (port to port, 316 ps) |
| bx_reorder | DEFAULT | 40,926 | 0 | +227 ps | `timebase_i` to the `lane_floor_o` flops |
| bx_lor | DEFAULT | 31,110 | 10 | +450 ps | `rst_ni` to the input ready ports (port to port) |
| bx_lmode | DEFAULT | 31,969 | 8 | +368 ps | `axi_rsp_i` to `dump_beat_ready_o` (port to port) |
| bx_ctrl | SMALL | 17,540 | 0 | +341 ps | the `frame_start` flops to `frame_ctl_o` |
| bx_coinc | SHALLOW | 14,942 | 0 | +561 ps | `rst_ni` to `in_ready_o` (port to port) |
| bx_delay | SHALLOW | 22,552 | 4 | +518 ps | `rst_ni` to `in_ready_o` (port to port) |
| bx_hist | SHALLOW | 32,154 | 12 | +1,015 ps | the `lookup_kind_q` flops to `in_ready_o` |
| bx_merge | SMALL | 22,783 | 8 | +305 ps | `rst_ni` to `lane_ready_o` (port to port, 179 ps) |
| bx_stats | SMALL | 38,686 | 16 | +423 ps | `lane_item_i` to the `elapsed_q` flops of a lane bank |

No path fails in any unit, and the only net of more than 64 sinks is `rst_ni` (1,807 sinks in bx_ctrl). The six
reduced units were not synthesized at the default build with these budgets. With 780 ps on every port and the RTL of
the commit before the candidate, their default builds had no failing path and 46,362 cells in bx_ctrl, 52,926 in
bx_coinc, 70,485 and 12 macros in bx_delay, 58,767 and 10 macros in bx_hist, 92,611 and 48 macros in bx_merge, and
191,393 and 96 macros in bx_stats.

## Known issues

| Issue | Reason |
|---|---|
| `test_randoms_24` fails its 3-sigma check on 2 of 276 sector pairs (0-15: 22 delayed pairs against 10.2 expected, z 3.67; 3-18: 23 against 11.9, z 3.21), against 0.90 pairs expected beyond 3 sigma by chance | the seed was fixed before the first run, the total count is at z -0.12, the chi-square of the 276 pairs is 257.0 (points 209.1 and 354.3) and list mode equals the model, and the ten times longer frame of `make randoms` has no pair beyond 3 sigma and a mean z of -0.25 at sector difference 15, so this is taken as a chance exceedance; the test is listed in `KNOWN_ISSUES` of `test_top24.py` |
| The randoms statistic measures S from the same frame's dump, so the shared-single variance term partly cancels: the per-pair sigma is about 1.7% too wide (the chi-square averages about 271 rather than 276) and the total's sigma about 17% too wide | the variance E(1 + 2W(S_a + S_b)) is kept as the test has always used it; a 30% bias in the nine pairs of one sector difference is caught by `make randoms` (10.25 against the bound 4.09) but not by the CI length (2.49) |
| The randoms target is measured at 198 M singles/s with a 0.5 ns window, not at 288 M/s | at 288 M/s the narrowest window gives about 80 M coincidences/s, twice the rated load the test must stay within |
| Key order and lane promises while lane enables change, and the RAM path of the lane FIFOs, are checked bounded only (12 cycles in `make formal`, 15 in `make formal-long`), and key order and the merge node order checks apply only once the tree has settled after an enable change, which under steady traffic can take long (not measured) | the unbounded proofs hold the enables constant and use 2-entry lane FIFOs, which never write their RAM; conservation and lane order through the tree are proved unbounded with enables changing (`merge/flush_tree`) |
| A copy whose window the input floor has passed still counts against the delay line until it leaves the count, in write order, at most one a cycle and only from the line's output buffer of `window_depth` + 4 copies, as Coincidence engines states. After a floor step that passes the windows of a full line, the single taken in the next cycle loses its copy (`delay_tests.py::test_line_floor_passes_all`, row T61 of `doc/design_review.rst`) | taking passed copies out of the count at once needs the times of every copy in the RAM at once, so a second read port or a register per entry. At rated load the line holds about 30 copies at the reset `DELAY` and about 290 at the largest, far below 1,024 |
| `top_reset_tests.py::test_reset_load_cycle` keeps the calibration tables loaded before its reset, where the specification's Reset section says the tables hold undefined contents until you load them | the late-single check must follow the reset within the 680 cycles before the lanes stall, too few to load the tables again; the RTL tables are RAMs without reset, so the test would fail, not pass, if they lost their contents |
| The MSHR merging proofs use 2-bit counters, two a line (4-bit counters, eight a line, in `hist/merge_counters`), and run at no more than 2 sets, 2 ways and 4 MSHRs. They take from the RTL the cycle in which `HIST_ERRORS` counts a beat and the three-cycle delay of the saturation count, and they do not cover bx_hist_watch | this keeps each induction within seconds; a run with 16-bit counters, sixteen a line, was stopped undecided after 7 minutes, and bx_hist_watch runs in the unit tests |
| The delay line's exact count is checked only through two lower bounds, and its rule that a copy is dropped only when the line is full only to 20 cycles. The line's own depth check allows depths below the specification's range of 64 to 1,024, and at `delay_depth` 4 a copy can be dropped while only three are undecided, because the oldest is still on its way from the RAM (found by the proof harness, outside the range the specification allows) | the exact count needs the times of every copy held; `abc pdr` did not close the drop check in 19 minutes, and k-induction at depth 10 fails from an unreachable state. At depth 8 or more the oldest copy of a full line was written at least 7 cycles earlier, so the case cannot arise in a legal build |
| Histogram reads in flight peak at all 32 MSHRs at 41 M coincidences/s (mean 14.1) | no loss was seen, but a burst of misses stalls the binner for as long as every MSHR is busy. Over one 1.04 ms frame (`make soak`) the runs with all 32 busy last at most 41 cycles and no link saw tready low |
| Each window engine emits at most one pair per cycle | settings that give more coincidences than that (an 8 ns window with every sector pair accepted at 288 M singles/s) stall the links |
| The exact model comparison of the random tests draws `HORIZON` and `WATCHDOG_LIMIT` from narrower ranges than the registers allow | outside them singles arrive late or lanes stall at moments the model cannot predict, so the nine wide-range seeds check timing-free invariants instead. Their missing-pair check leaves out discard and highest groups whose window holds a single of unknown fate, the delay-line drop bounds use the model's 50,000 LSB decision slack, seed 223 reaches saturation only through counters preloaded near 65,535 before the arm (the specification asks you to zero both histograms first and does not say how a counter that starts above zero is counted), and the three stress seeds draw `WATCHDOG_LIMIT` from 24,672 LSB upward (seed 227 from 450,000) |
| `make pnr` has passed on the candidate's RTL, with the port budgets, for bx_link_rx and bx_calib (default build), bx_delay, bx_coinc and bx_hist (shallow build) only, so release 1.0 is not marked. bx_lor at the default build (commit 03e13e4, whose bx_lor, `bx_pkg` and common cells are those of the candidate), its first attempt on this RTL, routed every net with no router DRC violation, 35,506 cells, 10 macros, setup +404 ps at WC and +495 ps at BC and hold +28 ps at WC, but missed hold at BC by 1 ps (from the `out_item_o` flops of `u_map_slice` to an input pin of a table macro of `u_tables.u_map_second`, whose hold time is 50 ps), after 81 minutes of which detailed routing took 58 minutes on 3 cores and peaked at 20.6 GB. bx_reorder, bx_merge, bx_stats, bx_lmode and bx_ctrl are still to be laid out on the candidate, and the 4-link and 24-link synthesis, the gate-level run and the whole-block timing are to be run again on it | The layouts of bx_reorder and bx_merge on d83f9a4 and of bx_ctrl on 1e2c0e7 passed and are voided by the long times of this candidate. Every unit was synthesized and timed against the budgets at its layout build with no failing path on earlier RTL (`syn/synth.sh`); on d83f9a4 bx_reorder (default build) gave +284 ps at WC and 40,832 cells, bx_stats (4-link build) +428 ps and 40,352 cells, bx_coinc (shallow) +561 ps, bx_delay (shallow) +518 ps, bx_lor (default) +450 ps and bx_merge (4-link) +307 ps, and on the candidate bx_merge (4-link build) gave +305 ps and 22,783 cells (`rst_ni` to `lane_ready_o`), bx_reorder (default) +227 ps and 40,926 cells (`timebase_i` to the `lane_floor_o` flops), bx_stats (4-link) +423 ps and 38,686 cells and bx_lmode (default) +368 ps and 31,969 cells. Detailed routes run one at a time, and bx_lor needed 20.6 GB and bx_ctrl 16.7 GB. bx_calib passed its layout at commit fa246c1 on the smaller floorplan with the table macros in two halves whose pins face a logic strip (`syn/config.mk`, `syn/calib_macros.tcl`), after three misses on earlier RTL: 9,288 cells, 16 macros, setup +122 ps at WC (`rst_ni` to `in_ready_o`, port to port), hold +31 ps at WC and +3 ps at BC, detailed routing in 24 minutes at 16.6 GB on 5 cores. The candidate gives bx_calib the era of `S` from the frame arm through one more input, and its layout on cdf2fc0 is in the table above. bx_stats (4-link build) routed globally on 75dea04 with no overflow only after its macro halos were widened to 10 um, and its global placement ended at a congestion of 1.33, so its detailed route is the riskiest |
| In the placed 4-link bx_top, the table macro `ce_in` pins of bx_calib fail setup at WC by up to 288 ps in lanes 0, 2 and 3 (24 endpoints, `make top-timing`, first run) | From the lane floor of bx_reorder, bx_calib takes 2,306 to 2,532 ps of the path, more than the 1,984 ps that its 600 ps input budget on the registered lane floor leaves it, while bx_reorder takes 164 to 183 ps, so no split of the budgets fixes it. In lane 0 the worst path starts inside bx_calib at `swap_time_q` (-288 ps, 355 ps of it wire). In that run the flow's macro placer spread the table macros that the unit layout places by hand, and the path is 23 cells deep at synthesis. `make top-timing` now places each lane's table as the unit layout does (`syn/top_macros.tcl`), but the second run was stopped before timing for lack of memory, so the effect is not measured |
| The placed 4-link bx_top (`make top-timing`, first run) has 52 failing setup endpoints at WC, worst -288 ps. Besides the bx_calib paths above, `timebase_i` fails into the `lane_floor_o` flops of bx_reorder in lanes 3 and 1 (worst -78 ps), and 21 endpoints inside bx_delay fail from the prefetch pointer of `u_delay/u_line` to the row compare of `u_delay/u_tail` (worst -190 ps). Hold at BC is -19 ps on 705 endpoints (59 between units, worst -13 ps from the `out_item_o` flops of bx_reorder to the lane FIFO macros of bx_merge) | The wire from the `timebase_i` pins to those lanes took 454 to 637 ps inside the block, mostly placement buffers at about 1 ps per um, which the budget of bx_reorder, with the block's 780 ps on the port, does not leave room for. `make top-timing` now brings the pins in at the foot of the lane 1 logic strip, about 400 um from the far lanes (`syn/top_pins.tcl`), which the stopped second run did not measure. The bx_delay path is 2,661 ps of cells at the 4-link build's delay depth of 1,024, which the bx_delay layout at the shallow build (depth 128) does not cover, and the whole-block run makes no setup repair. The run has no hold repair either, which the flow makes after clock tree synthesis, and the macros need 50 ps of hold where the port budget assumes 20 ps |
| Rules of the specification checked in the unit benches but not at the top level: the ignored epoch and heartbeat payload bits, `R` taken from the time base of the cycle before while a lane is stalled, the lane floor of cycle k + 7 + i choosing the bank, the delay line's cycle-level rules (one copy out a cycle, the output buffer of `window_depth` + 4 copies, a marker passing a full line, the input stall under a held output), a single reaching the delayed engine outside a frame, a second read beat in the very next cycle, the statistics dump's priority, a single released during the dump, and loss from a full 64-record list-mode queue | each was matched against the top-level tests rule by rule from the specification; these are internal to a unit or need timing the ports do not show, and their unit tests pass |
| The per-frame checks of the top-level tests compare every link counter with the model except `OVERFLOWS`, `WATCHDOG` and `TREADY_LOW`, and the testbench memory does not flag a histogram read ID or line read twice while outstanding | those counters are compared only in the tests that target them, and the histogram area tests log the master's reads with their own port logger (`test_mshr_limit_and_merges`, `test_read_beat_before_arready`) |
| `CALIB_LATE` of singles accepted across a `LINK_ENABLE` disable is not shown at the top level; `test_energy_rejects_across_disable` shows the rule for `ENERGY_REJECTS` only | at the default build a swap's late check expires before the frame's dump ends, and `LINK_ENABLE` stays locked until then, so no disable can meet a single that the late check drops |
| A frame gate case (the last item before an arm inside the frame, the next one past its stop) is tested at the top level only with heartbeats 40,000 LSB ahead of the time base, beyond the rule that the time base leads every raw stamp | within that rule the merge floor leads the time base by at most the calibration offset, which is less than a packet takes to reach the merge, so the case is reached only by the merge unit tests and by `top_merge_tests.py::test_gate_floor_ahead_of_timebase` |
| A single of a good packet whose payload word is accepted after a `LINK_ENABLE` write disables its link is discarded without counting, though `SINGLES` has counted it | the specification's Receive checks section states this, and `LINK_ENABLE` is locked while a frame is armed, so it happens only between frames |
| `top_lmode_tests.py::test_idle_timeout_meets_record` bounds the lag from a record's trigger to its idle buffer's writes from below only (the status write after, and a padded last beat no earlier than, `IDLE_TIMEOUT` + 6 cycles after the trigger's trailer), 48 cycles below the lag of 118 cycles seen | the specification gives no cycle in which a record enters its buffer and no write timing of the list-mode master; the test also checks that the lag is equal for every idle buffer and the buffer grouping against the model |
| `RELEASED` of a link disabled and enabled again may fall short of the model by the singles a lane FIFO flush can catch | the flush depends on timing the ports do not show; every other counter of the link must match the model exactly |
| The loss totals past 2^24 - 1 and the descriptor index wrap at 2^32 are tested at the top level from values loaded into the list-mode flops through the simulator (`top_lmode_tests.py::test_loss_totals_saturate` and `test_descriptor_index_wrap`), not reached by counting | 2^24 lost events or 2^32 buffers take far too long to simulate; the values are loaded where nothing is in flight, and the count itself is run to 2^24 in the unit bench by `make lmode-long`. A fault in how the block reaches those states by counting would not be seen |
| At window depth 4 (the `SHALLOW` layout build) the engines do not keep up with rated load: in the unit benches the prompt engine stalled 2,495 cycles over 1,502 items at one single per cycle, and the delayed engine 5,823 of 9,931 cycles at 0.75 per cycle | the specification gives no throughput below the default depth; the depth is a build parameter, and the default build ships |
| The unit port budgets add up to the period less the clock uncertainty and leave no share for the wire between two unit pins in bx_top, nor for the skew between the clock trees of two units (the unit layouts put their flops 191 to 489 ps after their clock pins) | Each unit layout bounds only its own side of a path between units. The wire between the pins is seen only in the placed 4-link bx_top of `make top-timing` (47 ps between bx_reorder and bx_calib), and the skew only once the whole block has one clock tree, which no run here builds. A share for either would change the budget of every unit port and void every unit layout |
| `top_stepsrandom_tests.py` seeds 3301 and 3356 fail against the model: in episode 3 of seed 3301 the lanes hold their input at the lag of Reorder, and the 22 heartbeats of each link that wait behind the hold fail the time check when it ends (`TIME_ERRORS` 22 on every link against 0, `AFTER_STOP` 3 against 4); in episodes 1 and 2 of seed 3356 every lane holds its input behind the histogram hold, and 33 to 45 singles and 8 to 11 heartbeats a link fail the time check | The block follows Time base sampling here. The model sees a hold only as a stretch of `tready` low, and in seed 3301 the waiting words do not fill the receive buffer, so `tready` never falls. The frames of seed 3356 that the model marks as timing dependent go to the timing-free checks of `invariants.py`, whose traffic replay judges every word at its own handshake. The held-frame tests run on with heartbeats after the steps until every link shows `tready` low, which these seeds do not |
| `top_steps_tests.py::test_held_busy_lane_across_time_steps` fails at 4 links, and it and `test_held_busy_lane_across_wrap` fail on the shallow 4-link build: the stimulus leaves 8 singles (47 and 20 on the shallow build) that waited in the busy link's full receive buffer within a few cycles of the time check limit, so the model marks their outcome as timing dependent. Every counter and output equals the model | The test draws its waits before the steps without keeping them clear of `WATCHDOG_LIMIT`. The same cases at 24 links and `test_held_busy_lane_across_wrap` at 4 links pass |
| `top_calib_tests.py::test_swap_after_late_check_expiry` needs the lane floor that a heartbeat moves to reach bank selection of a single sent three cycles later (`FLOOR_FOLLOW` in the test), which the specification does not give, and it compares the link and stage counters with the model but not list mode, the ring or the statistics | With the time base only moving forward, a single before `S` passes its time check only before the time base reaches `S` + 2 * `WATCHDOG_LIMIT`, so the expiry and the swap completion must both fall between its time check and its bank selection. The pipeline model judges each word at its handshake and cannot place a step between those two checks |
| The frame gate gives the first item it takes after reset, or after a cycle with no lane enabled, the era of the time base. An item left in a merge tree node across such a cycle while the time base steps 2^47 LSB or more would take the wrong era | found by reading the RTL and not shown by a test. Every other item takes its era from the item before it, which lies less than 2^47 LSB behind it (Reorder) |
| The merge, delay and coincidence proofs keep every live time within a window shorter than half the range (`formal/merge`, `formal/delay`), so they do not show that the compares of the lane limit, the delay line's closing time and the delayed engine's bound stay exact across long steps | lifting the window needs the helper invariants restated from the gate's last take and sticky flags across a wrap in the harness; the step behaviour is shown by simulation only (`merge_tests.py`, `delay_tests.py`, `steps_tests.py` of the engines and bx_lor, `top_steps_tests.py`, `top_stepsrandom_tests.py`) |
| `LaneOrdered` of bx_merge_lane checks only the items a lane takes, so an item that steps back, which no legal input makes, waits behind a raised lane floor instead of failing the check | a lane step back cannot be told apart from a legal forward step of 2^48 - d LSB, which the lane limit takes in steps |
