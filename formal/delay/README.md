# Delay line proofs

The harness `delay_formal.sv` drives `bx_delay_line` alone, as `bx_delay` does, at a reduced build: `delay_depth` 8
and `window_depth` 5, so the prefetch buffer holds 9 copies and the line at most 17. Writes, originals, the input
floor, the window and delay settings and the engine's pops come from free inputs within the assumptions listed below.
The rules checked are those of the delay line in the interface specification, section Coincidence engines. You run
every task with `make formal`, or one task with `sby -f delay.sby <task>` in this folder.

## Properties

The harness follows one copy chosen by the solver (the watched copy) from its write until it leaves. It counts the
copies held, that is those accepted less those taken, and for the watched copy it counts the copies held ahead of it
and the copies accepted after it. Copies leave the line count in write order, so the line counts `delay_depth` copies
exactly when the copy accepted `delay_depth - 1` before the newest is still counted. The count checks use the watched
copy in that place.

A decided copy can leave the count from the cycle after the floor passes `t' + W`, one a cycle and only while it is
among the `window_depth + 4` oldest copies held, and a copy taken by the engine leaves at once. The harness marks the
watched copy passed once the floor has passed its window, and free to leave once that happened while fewer than
`window_depth + 4` copies were held ahead of it. A copy that is not free to leave is still counted, and one that is
not passed is counted under the earlier rule of the specification too, where a decided copy left at once.

| Property | Statement |
|---|---|
| `WatchedAtHead` | When the copies ahead of the watched copy have left and the head is shown, the head is the watched copy with its own crystal, link, energy and delayed time. |
| `WatchedInside` | While the watched copy is held, fewer copies are ahead of it than are held. |
| `HeadShownSoon` | While the line holds a copy, the head is never hidden for four cycles in a row. |
| `HeadValidHeld`, `HeadCopyHeld`, `HeadDecisionHeld` | A head that is not taken stays shown, with the same copy, and stays decided once decided. |
| `HeadNeedsCopy`, `EmptyMatchesHeld`, `HeldWithinLine` | A head is shown only while a copy is held, `empty_o` is high exactly when none is, and at most 17 copies are held. |
| `DropOnlyOnWrite` | `drop_o` is high only with `write_i`. |
| `NoDropBelowDepth` | A copy is dropped only while at least `delay_depth` copies are held. |
| `DropOnlyWhenFull` | A copy is dropped only while the line holds `delay_depth` copies that are not passed, which is the earlier and stricter rule. |
| `DropWhenFull` | A copy that arrives while the line holds `delay_depth` copies that are not free to leave is dropped, also in a cycle in which one of them becomes free. |
| `CountWithinDepth` | The line never holds more than `delay_depth` copies that are not passed. |
| `DecidedAfterFloor` | The head is shown decided only once it is free to leave. |

The counter of copies ahead of the watched copy falls by one at every pop and the watched copy leaves at the pop that
finds it at zero, so `WatchedAtHead` checks conservation, write order and the payload together. A lost copy shows up as
a later one in its place, and a copy shown twice as the wrong copy at the next pop. `HeadShownSoon` makes sure that a
held copy always reaches the head, where the engine can take it.

A copy that leaves the count in the cycle of a write still counts against that write, so the watched copy is marked
passed and free to leave in the cycle after the floor passes its window.

## Tasks

Run times were taken on the shared build machine, the longer ones while it was heavily loaded.

| Task | Engine | Scope | Result | Run time |
|---|---|---|---|---|
| `prove` | `smtbmc bitwuzla`, k-induction depth 4 | every property except `DropOnlyWhenFull`, with the helper invariants | proved, unbounded | 3 to 33 s |
| `lag` | `smtbmc bitwuzla` | `DropOnlyWhenFull`, every other property assumed as proved by `prove` | passes, depth 20 | 34 to 154 s |
| `cover` | `smtbmc yices` | harness without the helper invariants | all 5 cover points reached by step 14 | 4 to 23 s |

The helper invariants of `prove` restate the assertions of `bx_delay_line` on its registers, which `read_slang` does
not read, and add the place of the watched copy: a prefetch slot counted from the read slot, the read data of the
pending read, the RAM word counted from the read pointer, or the write stage. They also state that a watched copy the
line has decided is free to leave, that a copy free to leave is passed, and that a watched copy taken is both.

The line counts the copies whose windows the floor has passed by testing the floor against the closing time `t' + W`
of the newest copy written, and decides the counted ones at their turn. Five more helpers cover it: the count never
exceeds the copies waiting, a watched copy past the write stage closes no later than the newest closing time, which
stays below 1536, a counted watched copy is passed, a passed watched copy stays passed, and the watched copy is no
later than the last original written plus D.

`DropOnlyWhenFull` is checked bounded only. The line decides one copy a cycle and only in its prefetch buffer, so a
passed copy can still count while it waits in the RAM behind a full prefetch buffer. Whether that can cost a copy
depends on how many originals `bx_delay` can still write, which its window buffer limits (the last assumption below).
The induction would need that limit stated over every copy held. With the other properties assumed, `abc pdr` had not
closed the check after 15 minutes, and a k-induction of depth 10 fails from a state that no trace from reset reaches.
The bound of 20 cycles covers a full prefetch buffer with a passed copy waiting in the RAM behind it
(`CoverPassedInRam`, cycle 13).

The exact count of the specification, under which a passed copy leaves only at its turn, needs the times of every copy
held. A trial harness that kept them and checked the drop rule and the count against that model passed 12 cycles and
needed six minutes for the 13th, so it is not kept. The kept checks use two lower bounds of that count, the copies not
passed and the copies not free to leave. A count above `delay_depth`, or a missing drop while the count is at
`delay_depth` only through passed copies that have not had their turn, is therefore not ruled out by a proof.

## Reductions

`../merge/reduce_pkg.sh` writes a copy of `bx_pkg` with narrower fields when the task runs.

| Item | Design | Proof |
|---|---|---|
| `delay_depth` | 1024 (64 to 1024) | 8 |
| `window_depth` | 32 (4 to 32) | 5, so 9 prefetch entries |
| Time width (`TIME_W`) | 48 bits | 12 bits, the least `beyond_window` takes with a 10-bit window |
| Link, crystal and energy widths | 5, 18 and 10 bits | 2, 2 and 1 bits, carried as payload |
| Original times | any | below 1024 within a frame |
| Input floor | any | below 2048 |
| Delay and window settings | 17 and 10 bits | below 256 each |

With these limits every delayed time plus the window stays below 2048, so the differences the line takes in 12 bits
never wrap, and the harness compares times as plain integers. After a frame open, where the floor is forgotten, the
times can start again from any value below these limits.

Because no time wraps, every compare the line makes is exact here whatever its age, so the proof shows that the
passed count never decides a copy early and keeps the count rules, but not that the count keeps the compares exact
after the floor has moved half the time range past a waiting copy. A changed line that takes the newest closing time
from the copy being accepted, a cycle before the floor of that copy is tested against the one before it, passes a
bounded run of 12 cycles with the helper invariants. Lifting the limits needs a harness that tracks the watched copy and the window buffer rule across a wrap with
sticky flags of its own, which is not done. The unit tests cover those steps (`test_copies_through_floor_steps` and
the tests after it in `delay_tests.py`).

## Assumptions

Besides the limits of the reduced build above, each assumption is a rule that `bx_delay` keeps at the ports of its
line.

- The engine takes a copy only while the head is shown (`IssueNeedsCopy` of `bx_delay`).
- Originals are written in stream order within a frame and never before the floor, because the merged stream is in
  time order and the floor is the time of the last single or marker taken.
- The floor never falls within a frame, and in the cycle after a write it is valid and equals the original's time.
- The floor is forgotten (a frame open) only while no copy is held (`NoCopyAtOpen` of `bx_delay`).
- The window and delay settings do not change while a copy is held, because both registers are locked during a frame.
- While a copy is shown at the head, an original at or after the copy's time is written only while fewer than
  `window_depth` of the last originals of the frame are at or after that time. The window buffer of `bx_delay` keeps
  every original from the time of the oldest copy not yet retired, so it would be full.

## Failure checks

Each property was shown to fail on a changed copy of `bx_delay_line` or of the harness, with a bounded run of 8 to 18
cycles (`smtbmc --keep-going bitwuzla`). The first 14 changes below were run without the helper invariants and the
others with them. The copies were made for the check and are not kept.

| Change to the copy of `bx_delay_line` | Fails |
|---|---|
| `drop_o` without `write_i` | `DropOnlyOnWrite`, `NoDropBelowDepth` |
| copies dropped at `delay_depth - 1` waiting | `NoDropBelowDepth`, `DropOnlyWhenFull` |
| no full test, only the RAM room | `DropWhenFull`, `CountWithinDepth` |
| waiting count lowered by every pop, also of a decided copy | `DropWhenFull`, `CountWithinDepth`, `DecidedAfterFloor` |
| one payload bit flipped on the way into the prefetch buffer | `WatchedAtHead` |
| prefetch write slot held once, so a copy is overwritten | `WatchedAtHead`, `HeadCopyHeld`, `DecidedAfterFloor` |
| prefetch read slot held once, so a copy is shown twice | `WatchedAtHead` |
| `empty_o` from the waiting count | `EmptyMatchesHeld` |
| head hidden while the write stage is busy | `HeadValidHeld`, `HeadShownSoon` |
| head taken from the write slot during a read | `HeadCopyHeld`, `WatchedAtHead` |
| decision hidden during a read | `HeadDecisionHeld` |
| copy decided when the floor reaches `t' + W` | `DecidedAfterFloor` |
| reads stopped while the write stage is busy | `HeadShownSoon`, `DropOnlyWhenFull` |
| prefetch count not lowered by the last pop | `HeadNeedsCopy`, `HeldWithinLine`, `WatchedInside` |
| stored count not lowered by a read beside a write | `PartsAddUp`, `WritePointerFollows`, `WatchedStored`, `DropOnlyWhenWaitingFull` |
| decide slot not moved by a pop of an undecided copy | `DecideSlotFollows`, `WatchedDecidedPassed` |
| read bank taken from the write pointer | `ReadBankFollows`, `WatchedBeingRead`, `WatchedInPrefetch` |
| waiting count not lowered by a pop of an undecided copy | `HeldSplits`, `DecideSlotFollows` |
| decided count raised by a decision popped in the same cycle | `DecidedInPrefetch`, `HeldSplits`, `WaitingInRange` |
| held count not lowered by a pop beside a write | `HeldMatches`, `PartsAddUp` |
| write stage cleared after one cycle of back-to-back writes | `PartsAddUp`, `WatchedStaged` |
| read data not written into the prefetch buffer during a pop | `WatchedInPrefetch`, `WatchedAtHead` |
| no bank conflict test | `OneAccessPerBank`, `WatchedBeingRead` |
| prefetch room test allowing one entry more | `PrefetchInRange`, `HeadCopyHeld` |
| prefetch slots wrapping one entry late | `ReadSlotInRange`, `PrefetchWriteFollows`, `DecideSlotFollows`, `WatchedInPrefetch` |
| passed count loaded with the copy in the write stage | `DecidedAfterFloor`, `DropWhenFull`, `CountWithinDepth`, `WatchedCoveredPassed`, `WatchedDecidedPassed` |
| newest closing time kept without the window | `DecidedAfterFloor`, `DropWhenFull`, `CountWithinDepth`, `WatchedBeforeNewest`, `WatchedCoveredPassed` |
| passed count not lowered when a copy leaves | `DecidedAfterFloor`, `DropWhenFull`, `CountWithinDepth`, `PassedWithinWaiting`, `WatchedCoveredPassed` |

| Change to the copy of the harness | Fails |
|---|---|
| copies accepted in a cycle with a pop not counted behind the watched copy | `WatchedBehind`, `WatchedTakenBehind` |
| copies counted behind the watched copy only while it is held | `WatchedTakenBehind` |
| watched copy marked decided when taken only if the head was decided | `WatchedTakenGone`, `DropWhenFull` |
| original times allowed up to 3072 | `WatchedInRange` |
| watched copy free to leave whenever fewer than `window_depth + 4` copies are ahead, passed or not | `WatchedMayLeavePassed` |

`StoredInRange` was not shown to fail. A RAM that takes more than `delay_depth` copies needs a full line behind a full
prefetch buffer, which is beyond these bounds.

At `delay_depth` 4 and `window_depth` 4, below the range of the specification, `DropOnlyWhenFull` fails at cycle 5.
The floor passes the window of the oldest copy while that copy is still on its way through the RAM, and the next write
is dropped with only three copies undecided. At `delay_depth` 8 the oldest of eight undecided copies was written at
least seven cycles before, so it has reached the prefetch buffer unless the buffer is full, and that case is limited
by the last assumption.
