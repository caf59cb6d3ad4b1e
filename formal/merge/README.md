# Merge proofs

The harness `merge_formal.sv` builds the merge at four links as `bx_merge` wires it: one RAM-backed `bx_fifo_ram` per lane, the
`bx_merge_tree` of lanes and nodes, and the `bx_frame_gate` at the root, whose no-lane input is driven as `bx_merge`
drives it (root infinite and no lane enabled). The lanes take singles and markers from free
inputs, and every other input of the block (lane enables, frame start and stop, the start's era, arm, output ready,
time base and its era) is free within the assumptions listed below, so the gate may place any item before, inside or
past the frame. The harness `flush_formal.sv` instantiates `bx_merge` itself, with its 32-entry lane FIFOs
and the lane flush, and lets every lane enable change in any cycle. The harness `flush_tree_formal.sv` does the same
for the lanes and tree alone, with free times. The configuration, the mark inputs and assumptions, the tracking of the
two marked singles and the lane-head and root checks of the flush harnesses are shared through `merge_harness.svh`,
which each harness includes after setting its flags. You run every task with `make formal`, or one task
with `sby -f merge.sby <task>` in this folder.

A lane takes an item only up to its limit, and while the next item waits past the limit it raises its floor to it.
`bx_merge` sets the limit 2^46 LSB past the last item its gate took. The flush harness keeps that wiring. In
`merge_formal.sv` the limit sits at the far end of the live-time window, so no lane waits on it or raises its floor
there. `flush_tree_formal.sv` takes the limit from a free input, and `tree_bmc.sv` from a free offset inside its window
of times, so their checks also cover raised floors.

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
second exit (`RootOnceA/B`), so the tracked pair covers conservation without counting every single. The helper
invariants of the proved tasks also state that the singles held in the lane FIFOs, lane heads and nodes equal the
singles taken less those popped.

The flush harness follows the interface specification, sections Reorder and Merge and frame gate. A single is
discarded when it reaches a disabled lane, or when its lane is disabled before the single has left the lane head
(`bx_merge_lane`) for a node. A single that has left the lane head is never discarded.

| Property | Statement |
|---|---|
| `FlushLeaveOnceA`, `FlushLeaveOnceB` | A tracked single leaves its lane head at most once, and never after it was discarded. |
| `FlushPopOnceA`, `FlushPopOnceB` | A tracked single leaves the root at most once, with its own time and link, only after it left its lane head and never after it was discarded. |
| `FlushLaneOrderA`, `FlushLaneOrderB` | Two tracked singles of one lane leave the root in arrival order, across disables and enables, unless the earlier one was discarded. |
| `FlushKeyOrder` | Singles leave the root in key order once the tree has settled, that is the enables have not changed since the lane heads and nodes last held no single. |
| settled promise | Once the tree has settled, a single leaves the root only when every enabled lane has sent an item since its enable and no enabled lane can still send a smaller key. |
| `FlushNodeFloorMonotonic` | Once the tree has settled, a valid node floor never steps back from its valid value of the cycle before. |
| `FlushNodePushOrdered` | Each node takes singles in non-decreasing time among those it took since the tree settled. A stored push time is dropped once the newest floor of an enabled lane, raised floors included, has passed it by a quarter of the time range (4 LSB here, 2^46 LSB at full width), as `bx_merge_tree` drops it. |
| `FlushNodePushAboveFloor` | Once the tree has settled, a node never takes a single before its own valid floor. |
| `FlushNodeEntriesOrdered` | Once the tree has settled, the two singles in a node buffer are in time order. |
| `TreeLeaveOnceA/B`, `TreePopOnceA/B`, `TreeLaneOrderA/B` | As `FlushLeaveOnceA/B`, `FlushPopOnceA/B` and `FlushLaneOrderA/B`, for the lanes and tree alone. |
| `TreeSinglesConserved` | The singles held in the lane heads and nodes equal those taken, less those popped and those a disable discarded. |

Before the tree has settled, a lane enabled again can send a smaller key than singles already taken under the
previous enables, which the specification allows (the merge floor steps back only after a link enable), so key order
and the node checks are not checked there. A cover shows a node floor stepping back in that window. The node checks
are the formal copies of the assertions that `bx_merge_tree` places on each node in simulation.

## Tasks

Run times are those of one task at a time on the shared build machine.

| Task | Engine | Scope | Result | Run time |
|---|---|---|---|---|
| `tree` | `smtbmc bitwuzla`, k-induction depth 2 | root properties, lanes and tree only | proved, unbounded | 9 s |
| `fifo_tree` | `smtbmc bitwuzla`, k-induction depth 2 | root properties, lane FIFOs, lanes and tree | proved, unbounded | 13 s |
| `full` | `smtbmc bitwuzla`, k-induction depth 2 | every property, full harness | proved, unbounded | 35 s |
| `gate` | `abc pdr` | gate properties, full harness | proved, unbounded | 1 s |
| `bmc` | `abc bmc3` | every property, full harness, without the helper invariants | passes, depth 10 | 36 s |
| `cover` | `smtbmc yices` | full harness | all 7 cover points reached by step 9 | 4 s |
| `tree_bmc` | `abc bmc3` | the earlier full-width lane and tree harness `tree_bmc.sv` | passes, depth 10 | 58 s |
| `flush` | `smtbmc bitwuzla` | flush properties, `bx_merge` with enables changing | passes, depth 12 | 61 s |
| `flush_cover` | `smtbmc bitwuzla` | `bx_merge` with enables changing | all 5 cover points reached by step 9 | 9 s |
| `flush_deep` (`long/merge_long.sby`, `make formal-long`) | `smtbmc bitwuzla` | as `flush`, last run before the node checks were added | passes, depth 15 | 18 min |
| `flush_tree` | `smtbmc bitwuzla`, k-induction depth 2 | `TreeLeaveOnce`, `TreePopOnce`, `TreeLaneOrder`, `TreeSinglesConserved`, lanes and tree with enables changing | proved, unbounded | 3 s |
| `flush_tree_cover` | `smtbmc bitwuzla` | lanes and tree with enables changing | all 3 cover points reached by step 4 | 2 s |

The helper invariants of the `tree`, `fifo_tree` and `full` tasks are the assertions in the `g_invariants` block. Every
live time, lane promise and valid node floor lies in the window that starts at the last single popped, so the
invariants compare distances from it, and a key is the distance joined with the link. They state:

- the reset state and the infinite flags of the first three cycles, after which a node is infinite exactly when no
  lane below it is enabled, and a disabled lane holds nothing and has no floor,
- each lane FIFO holds its own items in time order, from the lane head floor up to the lane promise, and its
  prefetch registers, the word being read and the stored words add up to its count,
- each lane head holds its own singles in time order, up to its floor, and no earlier than the last key popped,
- no lane or node floor is raised, and no raised floor is staged in the gate,
- a node floor is valid once its node holds a single, lies in the window, and never passes the bound (head, or else
  floor) of a side that is not open or the floor of an enabled lane below it,
- each node buffer holds singles of its own lanes in key order, no later than its floor, and no later in key than
  every single and floor below it (the root also against the floors of both nodes),
- the singles held add up to the singles taken less those popped, each mark is held at most once and with its own
  time and link, and a tracked pair of equal key sits in arrival order (the earlier one nearer the root),
- in the gate, a staged single is the last single popped, a staged floor (or an output marker with nothing staged)
  lies between the last single popped and the root, the output register holds singles and markers only in an open
  frame and no later than the staged item, and the last item emitted in the frame precedes both. Items in the gate
  lie at most one window step behind the last single popped for each single popped after them.

The `flush_tree` task needs no window or lane promise, because which single a node takes does not decide whether a
single is held once. Its helper invariants state that each mark is held at most once, in its lane head until it
leaves and in a node until it is popped, that held singles add up, and that a tracked pair of one lane sits in arrival
order.

The flush task is bounded. Each further cycle costs about twice the run time of the one before, and 12 cycles cover a
disable with singles in the lane FIFO and the lane head, an enable while the FIFO is still flushing, and later singles
of the same lane leaving in order, as the cover points show. The same check at 15 cycles takes 18 minutes, so it runs
in `make formal-long` and not in `make ci`. The 32-entry lane FIFOs never fill within these depths.

The `bmc` task, kept as a check without the helper invariants, is bounded at 10 cycles. A single passes five levels
of two entries from lane to output: the lane FIFO, the lane head, the level-one node, the root, and the gate's staged
and output registers. Filling one path twice takes 20 singles at one per cycle after a latency of 5 cycles, so about
25 cycles. Filling every path twice can take longer, because the 24 entries of all paths (16 in the lanes, 4 in the
level-one nodes, 2 in the root and 2 in the gate) are full after about 9 cycles (the covers show every FIFO and node
buffer full by step 9) and leave at one per cycle, so up to about 33 cycles. In the last cycles run, each further
cycle multiplied the run time by about six with `abc bmc3` and by about four with `smtbmc bitwuzla`, so neither depth
is in reach. The `full` task proves the same properties on the same harness unbounded, so the depth no longer limits
them. What stays bounded is the flush, with enables changing, at 12 cycles (15 in `make formal-long`).

With two entries, a lane FIFO never writes its RAM, because every item finds a free prefetch register (a cover of a
stored word is unreached in 14 cycles). The RAM path of `bx_fifo_ram` is therefore covered only by the flush tasks,
whose 32-entry FIFOs use it, within their 12 or 15 cycles.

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
| Lane FIFO depth | 32 | 2 (the RAM is never written), none in the `tree` task, 32 in the flush tasks |
| Frame gate | present | left out in the `tree` and `fifo_tree` tasks, where the root is popped by a free input |
| Lane enables | set by the registers | held constant after reset in `merge_formal.sv`, free in the flush tasks |
| Lane limit | 2^46 LSB past the gate's last item | the far end of the window in `merge_formal.sv`, free in `flush_tree_formal.sv` and within the window of `tree_bmc.sv`, as `bx_merge` sets it in the flush tasks |
| Lane FIFO flush after a disable (`bx_merge`) | present | present in the flush tasks only |

Because the time comparison is modular, the harnesses keep all live times within a window. Every item offered to a
lane in `merge_formal.sv` lies at most `WINDOW - 1` (1) ahead of the last single popped from the root, so with a 4-bit
time every comparison the design makes stays within half the range. The window moves only when a single leaves the
root, so lanes that send markers alone cannot advance time beyond it. The lane limit bounds live times in the design
itself, but the window stays, because the helper invariants measure every time from the last single popped, and with
the gate's limit they would have to be restated from the last item the gate took, floors included.

## Assumptions

- A lane never sends a single or marker earlier than the last one it sent (the lane promise). In the flush tasks the
  promise starts again at each enable, and a disabled lane can still present items, which the merge discards.
- In `merge_formal.sv` a disabled lane sends nothing, and the enables do not change after reset.
- The frame is armed only between frames, and the counters are never cleared.
- Each mark is used once and only on a single.

## Failure checks

Each proof was run once with a weakened harness or a changed copy of the RTL to show that it can fail. Without the
lane promise, the `fifo_tree` and `full` tasks end undecided. A copy of `bx_frame_gate` that stages every time one LSB
late leaves `full` undecided and fails the marker promise of `bmc` at step 8. Without the lane promise the `tree` task
ends undecided (the induction step fails) and a bounded run of its harness fails the helper invariants at step 3 and,
without them, the root promise at step 4. Marking two singles A fails `RootOnceA` and `RootPairOrderA`. In the flush
harness, marking two singles A fails `FlushLeaveOnceA` (and `FlushPopOnceA` with that check removed), not recording a
discard fails `FlushLaneOrderA`, dropping the lane promise fails the settled promise, and checking key order before
the tree has settled fails `FlushKeyOrder` at step 8. Checking node floors before the tree has settled fails
`FlushNodeFloorMonotonic` at step 8, where the cover also finds a step back. Copies of `bx_merge_node` whose floor
drops by its entry count, whose floor leads by one LSB, that stores a second single ahead of the first, or that takes
the later head first fail `FlushNodeFloorMonotonic` (step 5), `FlushNodePushAboveFloor` (step 4),
`FlushNodeEntriesOrdered` (step 5) and `FlushNodePushOrdered` (step 4). In the `flush_tree` harness, marking two
singles A, not recording a discard and leaving the discards out of the count each leave the induction undecided and
fail a bounded run of 10 cycles at step 3. With the helper invariants removed, the first two fail `TreeLeaveOnceA`
(and `TreePopOnceA` with that check removed) and `TreeLaneOrderA`, and the third fails `TreeSinglesConserved`.
