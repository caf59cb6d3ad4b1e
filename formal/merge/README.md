# Merge proofs

The harness `merge_formal.sv` builds the merge at four links as `bx_merge` wires it: one RAM-backed `bx_fifo_ram` per lane, the
`bx_merge_tree` of lanes and nodes, and the `bx_frame_gate` at the root, whose no-lane input is driven as `bx_merge`
drives it (root infinite and no lane enabled). The lanes take singles and markers from free
inputs, and every other input of the block (lane enables, frame start and stop, arm, output ready) is free within the
assumptions listed below. You run every task with `make formal`, or one task with `sby -f merge.sby <task>` in this
folder.

## Properties

Two singles chosen by the solver are tracked from the lane inputs to the gate output. Each carries a mark in its
crystal field (A or B), and every other single carries none.

| Property | Statement |
|---|---|
| `RootKeyOrder` | Singles leave the root in non-decreasing key (time, link). |
| `RootWithinPromises` | When a single leaves the root, every enabled lane has sent a single or marker, and no lane can still send a single with a smaller key. |
| `RootOnceA`, `RootOnceB` | A tracked single leaves the root only after it entered a lane, at most once, with its own time and link. |
| `RootPairOrderA`, `RootPairOrderB` | A tracked single never leaves the root while the other one, with a smaller key or the same key and an earlier arrival, is still inside. |
| `FloorAfterPops`, floor promise | The root floor, when no single waits, never precedes a single already sent and never passes a lane promise. |
| `GateLeavesOnce` | A single taken by the gate leaves it exactly once, either into the output register or into one of the three drop counters. |
| `GateCountsMerged` | The merged counter counts exactly the singles that enter the output register. |
| `GateNoOverwrite` | The gate writes its output register only when it is empty or being read. |
| `GateOnceA`, `GateOnceB` | A tracked single leaves the gate output at most once, and only after it left the root. |
| `GateOrder` | Within a frame, singles and markers leave the gate in non-decreasing time, and singles of equal time in link order. |
| marker promise | A marker leaving the gate never passes the promise of an enabled lane. |

A lost single shows up as a later single leaving before it (`RootPairOrderA/B`), and a duplicated or invented one as a
second exit (`RootOnceA/B`), so the tracked pair covers conservation without counting every single.

## Tasks

| Task | Engine | Scope | Result | Run time |
|---|---|---|---|---|
| `gate` | `abc pdr` | gate properties, full harness | proved, unbounded | 4 s alone, 18 s in `make ci` |
| `tree` | `smtbmc yices`, k-induction depth 2 | lanes and tree only, with the helper invariants | base case passes, induction undecided (known issue) | stopped at 300 s in CI |
| `bmc` | `abc bmc3` | every property, full harness | passes, depth 10 | 6 min in `make ci` |
| `cover` | `smtbmc yices` | full harness | all 7 cover points reached by step 9 | 7 s alone, 18 s in `make ci` |
| `tree_bmc` | `abc bmc3` | the earlier full-width lane and tree harness `tree_bmc.sv` | passes, depth 10 | 6 min alone, 8 min in `make ci` |

The helper invariants of the `tree` task are the assertions in the `g_invariants` block. They state the window of
live times, key order inside every buffer and from every node down to the lanes below it, node floors against heads
and lane promises, the count of singles held, and the place of each tracked single. In the last runs the base case
passed and the induction step ran past 5 minutes without an answer. The same properties were first run with `abc pdr`
on the full harness at time widths of 6, 4 and 3 bits and on the lanes and tree alone at 3 bits, and none converged
within 25 minutes. The gate properties, which do not depend on time order, were proved by the same engine.

The bounded check does not fill every buffer twice. Each further cycle costs about five times the run time (cycle 9
alone took about 2 minutes), and filling every FIFO, lane buffer and node buffer twice would take an estimated 25 cycles.
Ten cycles reach the first singles at the gate output but cannot drain and refill the buffers, so ordering after a
buffer has wrapped around and the late effects of backpressure are not covered. The covers show that every FIFO and every node buffer can fill within nine
cycles.

## Reductions

`reduce_pkg.sh` writes a copy of `bx_pkg` with narrower fields when the task runs. Every reduction is listed here.

| Item | Design | Proof |
|---|---|---|
| Time width (`TIME_W`) | 48 bits | 4 bits |
| Link width (`LINK_W`) | 5 bits | 2 bits, enough for four links |
| Crystal width (`CRYSTAL_W`) | 18 bits | 2 bits, used only for the marks |
| Energy width (`ENERGY_W`) | 10 bits | 1 bit, held at zero |
| Counter width (`COUNTER_W`) | 32 bits | 3 bits, read only as increments |
| Stamp width (`STAMP_W`) | 36 bits | 1 bit, not used by the merge |
| Lane FIFO depth | 32 | 2, none in the `tree` task |
| Frame gate | present | left out in the `tree` task, where the root is popped by a free input |
| Lane enables | set by the registers | held constant after reset, and all enabled in the `tree` task |
| Lane FIFO flush after a disable (`bx_merge`) | present | left out, because it acts only when an enable changes |

Because the time comparison is modular, the harness keeps all live times within a window. Every accepted lane input
lies at most `WINDOW - 1` (1) ahead of the last single popped from the root, so with a 4-bit time every comparison the
design makes stays within half the range. The window moves only when a single leaves the root, so lanes that send
markers alone cannot advance time beyond it.

## Assumptions

- A lane never sends a single or marker earlier than the last one it sent (the lane promise).
- A disabled lane sends nothing, and the enables do not change after reset.
- The frame is armed only between frames, and the counters are never cleared.
- Each mark is used once and only on a single.
