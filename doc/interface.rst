=====================================
Borax-CP interface and behaviour
=====================================

Borax-CP takes the singles of up to 24 detector module links, checks and calibrates them, sorts them into one stream in
time order, finds prompt and delayed coincidences, and delivers them as TOF sinograms and as list mode in DRAM. This
document specifies what you see at the ports and registers. It is written so that a testbench and a reference model
can be built from it alone, so every rule that decides an output is given here as an exact integer definition.

All times are 48-bit counts of 8 ps (one LSB). All widths are in bits and all addresses are byte addresses unless a
table says otherwise. Multi-byte values in memory are little-endian.

Build configuration
===================

One configuration struct (``bx_pkg::bx_cfg_t``) sets the build sizes. Everything else is a register.

====================== ========== ============================= ===========================================
Field                  Default    Range                         Meaning
====================== ========== ============================= ===========================================
``links``              24         4 to 24                       Number of module links (L)
``crystals_per_link``  8192       power of two, 256 to 8192     Crystals per module (C)
``window_depth``       32         4 to 32                       Window buffer depth of each engine (M)
``tof_bins_max``       41         1 to 41                       Largest programmable TOF bin count
``delay_depth``        1024       power of two, 64 to 1024      Delay line entries
``hist_sets``          16         power of two                  Histogram cache sets
``hist_ways``          4          power of two                  Ways per histogram cache set
``hist_mshrs``         32         1 to 32                       Histogram MSHRs
``hist_pending_depth`` 32         at least 1                    Write-backs waiting for their response
``hist_write_depth``   4          at least 2                    Write-backs not yet sent
====================== ========== ============================= ===========================================

The global crystal index is 18 bits. Its top bits are the link number, so crystal ``c`` belongs to link
``c >> log2(C)`` and has local index ``c & (C - 1)``. The link number of a crystal is also its sector.

Ports
=====

The top module is ``bx_top``. Request and response structs are type parameters whose defaults are in ``bx_pkg``.

================ ====== ============================ ==============================================================
Port             Dir    Type                         Description
================ ====== ============================ ==============================================================
``clk_i``        in     logic                        Core clock, 384 MHz target
``rst_ni``       in     logic                        Asynchronous reset, active low
``link_req_i``   in     ``link_req_t [L-1:0]``       Link AXI4-Stream: ``tdata`` (64), ``tlast``, ``tvalid``
``link_rsp_o``   out    ``link_rsp_t [L-1:0]``       Link ``tready``
``lite_req_i``   in     ``lite_req_t``               AXI4-Lite host requests (32-bit address and data)
``lite_rsp_o``   out    ``lite_rsp_t``               AXI4-Lite host responses
``irq_o``        out    logic                        Level interrupt
``hist_req_o``   out    ``axi_req_t``                Histogram AXI4 master requests (256-bit data, 40-bit address)
``hist_rsp_i``   in     ``axi_rsp_t``                Histogram AXI4 master responses
``lmode_req_o``  out    ``axi_req_t``                List-mode AXI4 master requests
``lmode_rsp_i``  in     ``axi_rsp_t``                List-mode AXI4 master responses
``gate_i``       in     logic [3:0]                  Gate inputs (ECG, respiratory), synchronous to ``clk_i``
``timebase_i``   in     logic [47:0]                 Scanner time base, synchronous to ``clk_i``
================ ====== ============================ ==============================================================

The AXI4 structs carry every AW, W, B, AR and R field listed below and nothing else. Both masters use an ID width of 5,
``AxSIZE`` of 5 (32 bytes), ``AxBURST`` INCR, ``AxCACHE`` 0 and ``AxPROT`` 0. No burst crosses a 4 KiB boundary.

========== ===================================================================================================
Channel    Fields
========== ===================================================================================================
AW, AR     ``id`` (5), ``addr`` (40), ``len`` (8), ``size`` (3), ``burst`` (2), ``cache`` (4), ``prot`` (3)
W          ``data`` (256), ``strb`` (32), ``last``
B          ``id`` (5), ``resp`` (2)
R          ``id`` (5), ``data`` (256), ``resp`` (2), ``last``
========== ===================================================================================================

The scanner time base must never step backwards and must lead every raw time stamp that reaches the block. The gate
inputs and the time base are sampled on every clock edge without synchronization. The cycle whose time base
each check uses is given in Time base sampling.

Reset
=====

The block has one clock domain and one reset. ``rst_ni`` is asserted asynchronously and released synchronously by the
internal reset synchronizer, so the block leaves reset two clock edges after ``rst_ni`` rises. While the block is in
reset every ``tready``, every AXI4-Lite ready and valid, every AXI4 ``awvalid``, ``wvalid``, ``arvalid``, ``bready``
and ``rready``, and ``irq_o`` are low. The host, the memory and the link sources must be reset together with the
block, as AXI requires, because a reset abandons every transfer in flight. The table gives what a reset leaves behind
on each interface.

====================== =============================================================================================
Interface              Transfer in flight when ``rst_ni`` falls
====================== =============================================================================================
Link                   A packet not yet checked is discarded and not counted. After reset the first word of each
                       link is taken as a header, so a source that carries on in the middle of a packet gives a
                       framing error and the link resyncs after the next ``tlast``.
AXI4-Lite              The access gets no response. A table write that has not been acknowledged may or may not
                       have reached its table.
Histogram master       Reads and write-backs in flight are abandoned, and the histograms in memory are undefined.
                       You must zero them before the next frame.
List-mode master       Descriptor reads, record, status and producer writes and the statistics dump are abandoned.
                       The buffer being filled is never completed. ``RING_PRODUCER``, ``RING_CONSUMER`` and the
                       block's descriptor index restart at zero, so you must set up the ring again.
====================== =============================================================================================

A reset returns every register to its reset value, empties every buffer and clears every counter register. Table RAMs
(calibration, crystal map, ring-difference) keep undefined contents until you load them. After reset the per-crystal
statistics counters are cleared by an initialization sweep of C/8 cycles, which ``STATUS.INIT_DONE`` and the
``INIT_DONE`` interrupt source report. A frame arm before the sweep has finished is refused.

In the first cycle after the block leaves reset, every link asserts ``tready``, and the AXI4-Lite slave accepts an
access. Register reads return reset values, and a write to an unlocked register takes effect. The last cycle of reset is
the cycle between the first and the second clock edge after ``rst_ni`` rises. Every lane loads its reference ``R``, its
newest received time ``N`` and its newest time ``T`` with the value that ``timebase_i`` held in that cycle.

Link format
===========

Each link carries packets of 64-bit words. A packet is a header word, between 0 and 30 payload words and a trailer word,
and only the trailer has ``tlast`` set.

Header word

========= ============== ======================================================================================
Bits      Field          Value
========= ============== ======================================================================================
63:48     sync           ``0xB0C5``
47:40     type           1 singles, 2 epoch, 3 heartbeat
39:24     sequence       packet sequence number, incremented by one per packet of any type, modulo 2^16
23:8      reserved       ignored
7:0       count          number of payload words
========= ============== ======================================================================================

Single payload word (type 1, count 0 to 30)

========= ============== ======================================================================================
Bits      Field          Meaning
========= ============== ======================================================================================
63:46     crystal        global crystal index
45:36     energy         raw energy
35:0      stamp          time stamp bits 35:0
========= ============== ======================================================================================

An epoch packet has one payload word whose bits 11:0 are time bits 47:36 of the module's clock. A heartbeat packet has
one payload word whose bits 47:0 are a time ``h``, used as it is without extension. The heartbeat promises that the
module has sent every single stamped before ``h - 8000`` (64 ns of module disorder). The trailer word holds the CRC-32
in bits 31:0, and bits 63:32 are ignored.

The CRC-32 is the IEEE 802.3 CRC (polynomial ``0x04C11DB7``, reflected input and output, initial value
``0xFFFFFFFF``, final XOR ``0xFFFFFFFF``) computed over the bytes of the header and payload words, each word sent as
eight bytes in little-endian order (bits 7:0 first). It equals ``zlib.crc32`` of those bytes.

The module must send a single or a heartbeat at least every 256 ns of scanner time and must keep every single within
64 ns of time order. Epoch packets and singles packets without payload do not count, because only an accepted single
or heartbeat moves ``N`` (see Link watchdog).

Receive checks
--------------

The payload words of a packet are held in the receive buffer until its trailer arrives, and are used only when all
checks pass. The buffer has room for 64 payload words, and headers and trailers take no room in it. ``tready`` is
deasserted only when the receive buffer is full.

============================================== ============================================ =========================
Case                                           Action                                       Counter
============================================== ============================================ =========================
Good packet                                    payload used, sequence expected = seq + 1    ``PACKETS``
Header sync wrong, type not 1 to 3, count      discard words up to and including the next   ``FRAMING_ERRORS``
above 30, epoch or heartbeat count not 1,      ``tlast``
``tlast`` before or after the counted trailer
CRC mismatch                                   packet dropped, count added to lost singles  ``CRC_ERRORS``,
                                                                                            ``LOST_SINGLES``
Sequence not equal to expected                 packet used, missing = (seq - expected)      ``SEQUENCE_GAPS`` +1,
                                               mod 2^16 packets counted lost                ``LOST_PACKETS`` + missing
Single of another link                         single dropped                               ``RANGE_ERRORS``
Extended time too far from the time base       single or heartbeat dropped                  ``TIME_ERRORS``
============================================== ============================================ =========================

A bad CRC adds the header's count to ``LOST_SINGLES`` whatever the packet type, because the type itself cannot be
trusted. A single of another link is neither time-checked nor allowed to move ``R``. A disabled link keeps ``tready``
high and drops every word without counting, and a packet open when the link is disabled is dropped without counting.
While disabled, the link still follows ``tlast``. Once enabled, it takes the next word as a header when the last word
it saw while disabled had ``tlast`` set, or when no word arrived while it was disabled and it was not already skipping
to a ``tlast`` after a framing error. Otherwise it drops words without counting through the next ``tlast``. The rest of
a packet interrupted by a disable with no word during it therefore gives one framing error, and the link resyncs after
the next ``tlast``.

A ``LINK_ENABLE`` write whose write handshake is in cycle ``H`` reaches the links in cycle ``H + 2``. The new setting
applies to every word that a link takes in cycle ``H + 1`` or later, and the word taken in cycle ``H`` is still handled
with the old setting. ``TREADY_LOW``, the reorder buffer and the merge use the new setting from cycle ``H + 2``. A link
disabled in cycle ``H + 2`` empties its receive buffer at the end of that cycle, so its ``tready`` can still be low in
cycle ``H + 2`` and is high from cycle ``H + 3``.

A good packet is counted in ``PACKETS`` and ``SINGLES`` in the second cycle after its trailer handshake, before its
payload words are judged. Time base sampling gives the cycle in which a payload word is judged, and when the receive
buffer still holds words of earlier packets, a word is judged no earlier than the cycle after the word before it. At a
disable, a payload word judged by cycle ``H + 2`` is checked and passed on as usual. Every later payload word of a good
packet is discarded without counting, so its single is counted in ``SINGLES`` and in no later counter. Without hold-ups,
payload word ``i`` of a packet whose trailer handshake is in cycle ``k`` is discarded in this way when
``k + i >= H - 2``.

An accepted single is calibrated whatever the link enable, and is counted in ``CALIB_LATE`` or ``ENERGY_REJECTS`` as
usual. A kept single reaches the reorder buffer five cycles after its acceptance, later when the lane is held, and is
discarded without counting when the link is disabled in that cycle. When the enable that follows has its write
handshake in cycle ``H'`` with ``H' <= H + 5``, the singles accepted from cycle ``H' - 3`` to cycle ``H + 2`` reach the
reorder buffer after the enable and are taken like new singles.

A framing error that ends on a word with ``tlast`` discards through that word. A framing error seen on a header resyncs
at the next word after ``tlast``. Bad CRC and framing errors do not change the expected sequence number. The first good
packet after reset or link enable is accepted with any sequence number and sets the expected value. ``SINGLES`` counts
the singles of good packets, and ``TREADY_LOW`` counts cycles in which ``tready`` is low while the link is enabled.

Time extension
--------------

Each lane keeps a reference ``R``, a long time (see Eras). A stamp ``s`` extends to
``t = R + sext36((s - R) mod 2^36)``, the long time congruent to ``s`` modulo 2^36 nearest to ``R`` (a distance of
exactly 2^35 extends downwards). An accepted single or heartbeat sets ``R`` to its long time. An epoch packet with
value ``E`` moves ``R`` into epoch ``E``. ``R`` is kept when its bits 47:36 already equal ``E``, becomes ``E << 36``
when ``E`` follows them (``(E - R[47:36]) mod 2^12`` is nonzero and below 2^11), and becomes
``(E << 36) + 2^36 - 1`` otherwise. The era of ``R`` follows the move, which is less than 2^47 LSB forward and at most
2^47 LSB back, so it steps by one when the move crosses a wrap. Only a move back from the last time of an epoch to the
end of the epoch 2^11 before it is exactly 2^47 LSB, and it counts as a move back. ``R`` is loaded from the time base
and its era at reset, at link enable and in every stalled cycle. In a stalled cycle in which a single or heartbeat is
accepted or an epoch packet is taken, ``R`` moves by these rules and is not loaded from the time base. Time base
sampling gives the cycles.

The time check compares an item with one time base sample, which Time base sampling gives. A single passes it when its
candidate, the long time congruent to ``s`` modulo 2^36 nearest to the sample, lies within ``WATCHDOG_LIMIT`` of the
sample and equals ``t``. An ``R`` that is a whole number of eras away from the time base, for example after epoch
packets that moved it 2^48 LSB in all, therefore makes every single a time error until a heartbeat or a stall sets ``R``
again. A heartbeat ``h`` passes when ``|sext48(h - timebase)|`` is at most ``WATCHDOG_LIMIT``, and takes the era that
puts it within 2^47 LSB of the sample. A single or heartbeat that fails is dropped, counted as a time error, and does
not move ``R``.

Time order uses serial-number arithmetic: ``a`` precedes ``b`` when ``(b - a) mod 2^48`` is nonzero and below 2^47. The
block compares two 48-bit times in this order only where they lie less than 2^47 LSB apart, and otherwise compares long
times (Eras) or distances after a frame open (Binning). Forward steps of the time base can therefore add up to any
distance that long times order, also while items wait behind a held memory or a held or stalled lane, and a held single,
pair or marker keeps the order and the decisions that its own time gives it. The exception is a word that has not yet
taken its time check, or a single its late check, which is judged against the time base of the cycle in which its wait
ends (Time base sampling).

Eras
----

Where a time that has waited is compared with one taken from the time base later, the block compares long times. The
era of a time base sample is the number of wraps of the time base past 2^48 since the last cycle of reset: the samples
after that cycle, up to and including this one, whose value lies below the sample of the cycle before. It is 16 bits
and wraps modulo 2^16. A long time is a 48-bit time with an era, ``era * 2^48 + t`` modulo 2^64, and long times order
in serial-number arithmetic on 64 bits, which is exact for two times less than 2^63 LSB apart (2.3 years of a time base
that moves 325.5 LSB a cycle). The era of a time ``t`` taken near a time base sample is the one that puts ``t`` less
than 2^47 LSB after or at most 2^47 LSB before that sample.

Every single and heartbeat carries the era of its time from its time check through calibration into the reorder
buffer, so a lane orders the items it takes against its own times by long time however long it held its input. Each
reorder lane sends its singles and floors with their eras and gives bx_calib its floor as a long time (Calibration,
Reorder, Statistics). Each gate edge takes the era of the time base sample that stamps it (List mode), and the frame
gate gives every item it takes an era of its own (Frames). When a frame arm is accepted, ``S`` takes the era that
places it less than 2^48 LSB at or after the time base sample from which the arm check takes ``lead`` (Time base
sampling).

The merge tree orders the items of different lanes in serial order, which the lane limit of Merge and frame gate keeps
exact. Behind the frame gate times carry no era, because every time of a frame lies at or after ``S`` and less than
2^48 LSB past it (Binning).

Link watchdog
-------------

Each enabled link keeps its newest received time ``N``, a long time: the time of its last accepted single or
heartbeat, or the time base and its era at reset and link enable. The watchdog tests ``N`` and never the lane floor,
because a healthy lane's floor also lags while the merge waits for another link. A lane enters the stalled state when
the distance between the long time base and ``N``, ``|sext64(timebase - N)|``, exceeds ``WATCHDOG_LIMIT``, and stays
stalled until an accepted single or heartbeat. The distance is taken both ways because ``N`` can lead the time base by
up to ``WATCHDOG_LIMIT``. Forward steps of the time base that add up to a whole number of eras, give or take less than
``WATCHDOG_LIMIT``, therefore stall a lane that is quiet or held, although the 48-bit time base ends up near ``N``. On
entering the stall the lane counts ``WATCHDOG`` and raises the ``LINK_WATCHDOG`` interrupt source.

While stalled, the lane sets ``R`` to the time base, and every 16 cycles it gives its reorder buffer a synthetic
heartbeat at ``timebase - WATCHDOG_LIMIT + HORIZON``, so held singles leave first and the lane floor follows
``timebase - WATCHDOG_LIMIT``. The heartbeat takes the era that puts it within 2^47 LSB of the time base sample it was
made from. Every accepted single or heartbeat ends the stall, also one that leaves ``N`` more than
``WATCHDOG_LIMIT`` behind the time base. Such a lane enters the stalled state again by the rule of Time base sampling,
at the earliest two cycles after the acceptance, and counts ``WATCHDOG`` and raises ``LINK_WATCHDOG`` once more.

A link disable also ends the stall, and a disabled link never stalls. When a ``LINK_ENABLE`` write with its handshake
in cycle ``H`` disables a stalled link, ``LINK_STALLED`` clears in cycle ``H + 3``. After the link is enabled again,
``N`` holds the time base of the enable, and a link left quiet stalls once the time base is further than
``WATCHDOG_LIMIT`` from it. That is a new stall, so it counts ``WATCHDOG`` and raises ``LINK_WATCHDOG`` again. A
disabled link has an infinite floor and never holds up the merge.

Time base sampling
------------------

Each use of the time base takes the value that ``timebase_i`` held in one cycle, with the era of that value, which the
table gives relative to an event at the ports. For the receive path, ``k`` is the cycle of a packet's trailer handshake
and ``i`` is the position of a word among the packet's payload words, starting at 0.

============================================== ==========================================================
Use                                            Time base of cycle
============================================== ==========================================================
Time check of payload word ``i``               ``k + 2 + i``
``CALIB_LATE`` check of payload word ``i``     ``k + 4 + i``
Lane stall entry in cycle ``c``                ``c - 2``
``R`` set in a stalled cycle ``c``             ``c - 1``
Synthetic heartbeat given in cycle ``g``       ``g - 2``
``R`` and ``N`` at link enable                 the ``LINK_ENABLE`` write handshake
``T`` at link enable                           two cycles after the ``LINK_ENABLE`` write handshake
Frame arm ``lead`` and the era of ``S``        the ``CONTROL`` write handshake
``TIMEBASE_LO`` and ``TIMEBASE_HI``            the cycle after the ``TIMEBASE_LO`` read address handshake
Gate edge stamp                                the cycle in which ``gate_i`` first shows the new level
============================================== ==========================================================

A single or heartbeat in payload word ``i`` is judged in cycle ``k + 5 + i`` and, when it passes the range and time
checks, is accepted and moves ``R`` and ``N`` at the end of that cycle. An epoch packet is taken in cycle ``k + 5`` and
moves ``R`` at the end of that cycle. A single extends from ``R`` as it stands in the cycle in which it is judged. In a
lane stalled in cycle ``k + 4 + i``, that is the time base of cycle ``k + 3 + i``, or the value that an epoch packet
taken in cycle ``k + 4 + i`` gave ``R``. The time check still uses the time base of cycle ``k + 2 + i``.

A lane enters the stalled state in cycle ``c`` when the time base of cycle ``c - 2`` is further than
``WATCHDOG_LIMIT`` from ``N`` (by the distance of Link watchdog) and no single or heartbeat is accepted in cycle
``c - 1`` or ``c``. Its stalled cycles start with cycle ``c + 1``, in which ``LINK_STALLED`` first shows the stall,
and ``WATCHDOG`` and ``INT_STATUS.LINK_WATCHDOG`` show it from cycle ``c + 2``. The lane leaves the stalled state in the
cycle after an acceptance. The first synthetic heartbeat is given in cycle ``c + 1`` and each later one 16
cycles after the one before, later when the lane is held. A synthetic heartbeat takes the lane in the cycle it is
given, as an accepted heartbeat would.

A single or heartbeat in payload word ``i`` that fails the time check is counted in ``TIME_ERRORS`` in cycle
``k + 6 + i``, and a single in payload word ``i`` dropped by the late check is counted in ``CALIB_LATE`` in cycle
``k + 8 + i``.

These cycles hold when the receive buffer holds no word of an earlier packet at the trailer handshake and nothing holds
the lane. Backpressure behind the link receiver, or a synthetic heartbeat taking the lane for a cycle, delays every
step that a word has not yet taken by the length of the hold. A reorder lane holds its input when its buffer is full
and its output is held, and while its next item lies too far past the last item it sent (Reorder).

A payload word keeps its room in the receive buffer until the cycle in which it is judged. While its lane holds its
input, a link therefore takes words until exactly the last 64 payload words it took wait to be judged, whatever the
sizes of their packets, and then deasserts ``tready``. No other word of the link waits. Every waiting word except at
most the two oldest takes its time check when the hold ends, so a forward step of the time base during the hold, or a
hold longer than the time base takes to move ``WATCHDOG_LIMIT`` LSB, makes it a time error. The exception is a step
that leaves the time base within ``WATCHDOG_LIMIT`` of the word's time plus a whole number of epochs (2^36 LSB), whole
eras included. A lane held across such a step stalls and loads ``R`` from the time base, so the word is accepted at
that later time, in the era of the time base. The two oldest waiting words can have taken their time check before the
hold. Such a word keeps that sample and extends from ``R`` when the hold ends, so after a step of whole eras that
stalled the lane it is a time error.

Calibration
===========

Each link has a calibration table of C entries in two banks. An entry is 64 bits:

========= ================== ===========================================================================
Bits      Field              Meaning
========= ================== ===========================================================================
10:0      time_offset        signed time offset in LSB
22:11     energy_gain        unsigned gain, 1024 is unity
33:23     energy_offset      signed energy offset
43:34     window_low         lowest kept calibrated energy
53:44     window_high        highest kept calibrated energy
63:54     reserved           stored and read back as written, not used
========= ================== ===========================================================================

For a single with extended time ``t``, raw energy ``e`` and local index ``k``, using entry ``k`` of the selected bank:

.. code-block:: text

   t_cal  = (t + sext(time_offset)) mod 2^48
   e_sum  = ((e * energy_gain) >> 10) + sext(energy_offset)
   e_cal  = min(max(e_sum, 0), 1023)
   kept   = window_low <= e_cal <= window_high

A single that is not kept is dropped and counted in ``ENERGY_REJECTS`` (not an error). The era of ``t_cal`` is the one
that puts it within 2^47 LSB of the long time of ``t``, so an offset that takes the time across a multiple of 2^48
moves the era by one. Heartbeats pass unchanged, with their era.

Bank selection
--------------

One bank is active and the other is the shadow bank, which is the only one the host can write. A swap is armed together
with a frame (``CONTROL.SWAP`` with ``CONTROL.ARM``) at the frame's start time ``S``. Bank selection compares long
times: the extended raw time ``t`` of a single with the era it carries, the lane floor with its era, and ``S`` with the
era that the accepted arm gives the frame start (Eras). Every lane therefore swaps at the frame's own ``S``, also after
a forward step of the time base during the arm.

While the swap is pending, a single uses the shadow bank when ``t`` does not precede ``S``, and the active bank
otherwise. A lane has completed the swap once its lane floor no longer precedes ``S``, and from then on the new bank is
that lane's active bank. A single in payload word ``i`` is judged against the lane floor of cycle ``k + 7 + i`` (``k``
and ``i`` as in Time base sampling), so it finds the swap complete when the floor no longer precedes ``S`` in that
cycle. A disabled lane has an infinite floor, so it completes the swap at once. The swap is complete when every enabled
lane has completed it. ``STATUS.SWAP_PENDING`` then falls and the ``SWAP_DONE`` interrupt source is raised.

After a lane has completed a swap, a single whose raw time precedes ``S`` is dropped and counted in ``CALIB_LATE``. This
check expires at the first time base sample whose long time is at or beyond ``S`` plus twice ``WATCHDOG_LIMIT``, also
while the swap is still pending, and stays off until the next swap is armed. Arming a swap also ends the late check of
the previous swap.

Reorder
=======

Each lane keeps up to 32 singles sorted by calibrated time, stable for equal times (arrival order). The lane's newest
time ``T`` is the latest of the calibrated times of its singles and the times of its heartbeats, loaded from the time
base at reset and link enable. The oldest held single is released once it precedes ``T - HORIZON``.

The lane floor is the earlier of ``T - HORIZON`` and the oldest single still held or on its way to the merge. It never
moves backwards while the link stays enabled. When the buffer is full and a single arrives, the older of that single and
the oldest held single (the held one at equal times) is released at once, counted in ``OVERFLOWS``, and the lane floor
is raised to its time. Floor updates travel in order with the singles through the 32-entry lane FIFO and then the
two-entry lane head, which is the end of the lane. The lane sends its floor as a marker in a cycle in which it sends no
single and the floor differs from the time of the last item it sent. A single whose calibrated time precedes the lane
floor is late. It is dropped and counted in ``LATE_SINGLES``, so a late single never passes an earlier one. ``RELEASED``
counts singles sent to the lane FIFO.

The lane keeps ``T`` as a long time and places every arriving single and heartbeat against it by long time (Eras), so
an item that arrives after a forward step of the time base of any length leads ``T``. Every item that a lane sends
lies less than 2^47 LSB past the item it sent before, however long its output or its input is held. While ``T`` lies
2^46 + 2^20 LSB or more past the last item the lane sent, the lane floor moves to 2^46 LSB past that item instead of to
``T - HORIZON``, and a single is released only while it lies less than 2^46 LSB past that item. The lane takes no
single or heartbeat that lies 3 * 2^46 LSB or more past the last item sent, so its link can see ``tready`` low while a
held output keeps an old item waiting. Until the lane has sent the floor loaded at reset or link enable, that floor
counts as the last item sent. Once the output takes the old item, the floor moves on by less than 2^47 LSB an item
until it reaches ``T - HORIZON``.

While a single or heartbeat waits for this limit and ``T`` lies less than 2^47 LSB past the last item sent, ``T`` and
``T - HORIZON`` move 2^46 LSB toward the waiting item in each cycle, also while the output is held. ``T`` stays before
the item, so the steps make no later single late. The floor follows as the output takes its markers, and the lane
takes the item after about one step per 2^46 LSB of its distance from ``T``.

When a link is disabled, the singles and floors held in its reorder buffer, its lane FIFO and its lane head are
discarded without counting, however soon the link is enabled again. This includes the up to two singles in the lane
head, which have already left the lane FIFO. Singles already counted in ``RELEASED`` stay counted, and no later counter
counts them. ``OVERFLOWS`` counts when the arriving single is taken and ``RELEASED`` when a single enters the lane FIFO,
so a single released by an overflow and discarded at a disable before it enters the FIFO counts in ``OVERFLOWS`` only.
Only singles that have left the lane head for a node of the merge tree are kept, and the frame gate counts them like any
other single. After an enable the lane holds up the merge until its FIFO is empty and its first floor has arrived, and
its floor starts again from the reloaded ``T - HORIZON``.

Merge and frame gate
====================

The merge emits the singles of every lane in the order of the key (time, link number, arrival order within the lane), at
up to one single per cycle. Equal times on different links leave in link order. A lane's single can leave only when no
other enabled lane can still deliver an earlier key, which the lane floors decide. The leaves of the merge tree are the
lane heads (see Reorder), and a single that has moved from its lane head into a node of the tree no longer belongs to
its lane.

A lane head takes its next item only while the item lies no more than 2^46 LSB past the last single or floor that the
gate took. While an item waits past that limit, the lane floor is raised to the limit, so the merge floor moves in steps
of at most 2^46 LSB and every time held in the merge lies within 2^47 LSB of every other. Until the gate has taken an
item after reset, or after a cycle with no link enabled, each lane head takes one item only. A raised floor is never sent
as a marker and never opens a frame. It counts as the previous item, it closes an open frame when it lies past the stop,
and an armed frame that it has passed opens and closes at once.

Frames
------

A frame is the interval from ``FRAME_START`` (``S``) to ``FRAME_STOP``, with length ``F = (stop - start) mod 2^48``. The
gate at the merge output decides on long times (Eras). ``S`` has the era that places it less than 2^48 LSB at or after
the time base sample that the arm check takes for ``lead``. Every item the gate takes is given the era that puts it
within 2^47 LSB of the item taken before it. The first item after reset, or after a cycle with no link enabled, is given
the era that puts it within 2^47 LSB of the time base sample of the cycle before the take. An item is inside the frame
when its long time is at or after ``S`` and less than ``F`` past it, before the start when it precedes ``S``, and past
the stop otherwise. The gate passes the singles inside the armed frame. Before the first item inside the frame it emits
a frame open item, and before the first later item that is not inside it emits a frame close item. Items here are
singles and the merge floor, so a silent frame still opens and closes. The open and close items carry the start and stop
times. A disabled lane's items that have not left its lane head are discarded without counting (see Reorder). From reset
or a frame close to the next frame open the gate emits nothing, and every single is dropped and counted by reason:

===================== =======================================================================
Counter               Singles dropped
===================== =======================================================================
``BEFORE_START``      while a frame is armed and not yet open
``AFTER_STOP``        after frame close, until the next arm is accepted
``BETWEEN_FRAMES``    while no frame has been armed since reset
===================== =======================================================================

``MERGED`` counts singles passed inside the frame. Inside the frame the merge emits a marker carrying its floor in a cycle
in which it emits no single and the floor has moved.

A frame can also pass with no item inside it. While the frame is armed and not open, the gate opens and at once closes
it at the first item past the stop that has a previous item. For the first item after the arm, the previous item is the
last item taken before the arm. The gate takes singles and floors between frames too, so at the first arm after reset
this is the last of them taken since reset. When the gate has taken none, the first item after the arm has no previous
item and opens the frame only when it is inside it. An item before the start leaves the frame armed however far it lies
before ``S``, so a single that waited in the merge across a forward step of the time base of nearly 2^48 LSB is counted
in ``BEFORE_START``. If you arm a frame while no link is enabled, it opens and closes at once. Gate edges stamped after
it has closed, even between its start and stop, are neither written nor counted and only update the gate levels.
``LINK_ENABLE`` is locked from an accepted arm until frame done, so the link enables that hold at the arm's write
handshake stay in force until frame done, and a disable never closes a frame.

The merge floor steps back only after a link enable, when the lane's first floor (the reloaded ``T - HORIZON``) lies
before floors already passed. Inside an open frame, a floor that steps back to before ``S`` would close the frame, and
the frame's later singles would be counted in ``AFTER_STOP``. The lower limit that the arm check puts on ``lead`` (see
Frame arm) keeps a frame from opening before the enabled lane's first floor has passed the gate. Every item ahead of
that floor left its lane no later than five cycles after the enable reached the merge. A word takes at least ten cycles
from the link port to leaving its lane, and the arm's write handshake comes at least three cycles after the enable's,
so every such item was made from a time stamp or a time base value taken before the arm's handshake. Because the time
base leads every raw time stamp, no such item leads the time base of the arm by more than 1023 LSB (the largest
calibration time offset), and a frame that starts 1024 LSB or more ahead of it cannot open on one.

Coincidence engines
===================

Both engines use one grouping rule. Every opener starts its own window over the original stream. The opener's group is
the opener plus its partners, and each group is decided alone. The prompt engine's openers are the singles of the stream,
and a single's partners are the singles after it in stream order whose time ``u`` satisfies ``u - t <= W``, so the edge is
inside. The delayed engine's openers are delayed copies, one per single, at time ``t' = t + DELAY``. A copy's partners are
the original singles with ``0 <= u - t' <= W``. ``W`` is ``PROMPT_WINDOW`` for both engines.

For a group with ``k`` partners:

- ``k = 0`` gives nothing.
- ``k = 1`` gives the pair (opener, partner) when its sectors are accepted.
- ``2 <= k < M`` is a multiple. The policy decides: discard gives nothing, take-all gives every accepted pair in stream
  order of the partners, and highest gives the accepted pair with the largest ``energy_opener + energy_partner``, the
  earliest partner winning a tie. Under take-all and highest a multiple with no accepted pair gives nothing.
- ``k >= M`` (the window depth) overflows. The group is discarded and counted, whatever the policy.

Sectors ``a`` and ``b`` are accepted when bit ``max(a, b)`` of ``SECTOR_ACCEPT[min(a, b)]`` is set.

A pair's event time is the opener's time, so each engine's pairs leave in non-decreasing event time, and pairs of one
group leave in stream order of their partners. A delayed copy carries the crystal and energy of its single and the time
``t'``. Only singles inside the frame are openers or partners, and at frame close every open window is decided with the
singles it has.

======================================== ======================================================================
Counter (prompt and delayed each)        Counts
======================================== ======================================================================
``GROUPS``                               groups with ``k >= 1``
``PAIRS``                                pairs emitted
``MULTIPLES``                            groups with ``2 <= k < M``
``REJECTS``                              candidate pairs not accepted, in groups with ``k = 1`` and in
                                         multiples under take-all and highest
``OVERFLOWS``                            groups with ``k >= M``
``DELAY_LINE_DROPS`` (delayed only)      copies dropped because the delay line was full
======================================== ======================================================================

An engine's output floor is the earliest event time it can still emit: the time of its oldest opener whose pairs have
not all been sent, or its input floor when it holds no single. The input floor is the time of the last single or marker
received since the frame open. Until the first one arrives the engine has no floor and sends no marker, because a frame
can open more than 2^47 LSB after the previous one. The engine sends the floor as a marker in a cycle in which it sends
no pair and the floor differs from the last marker sent, also while its input is stalled. Frame open and frame close
items pass in order, with the input item's time in ``event_time`` and its single in ``first``. Before a frame item
passes, every open window is decided. ``PAIRS`` counts pairs as they leave the engine, and the other counters count a
group when it is decided. A group that overflows counts in ``GROUPS`` and ``OVERFLOWS`` but not in ``REJECTS``.

The delayed engine has its own policy (``POLICY.DELAYED``), reset to take-all, which keeps the delayed rate at
``2 (W + 1) S_a S_b`` per sector pair, with the singles rates ``S`` in singles per LSB, because the window holds both
its edges. A full delay line drops the copy (counted) and never stalls the original stream.

The delayed engine's delay line counts up to ``delay_depth`` copies. A copy is decided once the input floor passes
``t' + W``, once the original buffer holds ``window_depth`` of its partners, or at frame close. Decided copies leave the
count in the order of their singles, at most one a cycle. An item is taken in the cycle in which it leaves the
engine's input register, which is the cycle after its input handshake unless the input is stalled. A copy can leave
from the cycle after the engine takes the single or marker that decided it, and only while it is among the
``window_depth + 4`` oldest copies that the engine has not yet compared (the line's output buffer). A single whose
copy finds the count at ``delay_depth`` when the engine takes it has its copy dropped. The count it finds includes a
copy that leaves in the same cycle. The drop is counted in ``DELAY_LINE_DROPS``, and the single still serves as a
partner.

In normal operation the engine takes decided copies from the output buffer as they come, so the count falls by one a
cycle after the floor passes the windows of many copies. The original buffer keeps every original from the oldest copy
not yet compared on, so it can fill and stall the input while passed copies remain in the line. For example, if a
marker passes the windows of every copy in a full line and singles follow it at once, the copy of the first single is
dropped and the copies of the next ``delay_depth`` singles are kept. While a held output keeps a pair waiting, decided
copies leave only until the output buffer holds nothing else, and the input stalls after at most
``window_depth - 1`` further singles.

An opener is decided as closed once the input floor passes ``t + W``, however far the floor moves before its group is
sent. While the prompt engine's output is held its input floor can move any distance, so two consecutive items of its
output can lie 2^47 LSB or more apart, and a pair can follow the pairs of a much earlier opener with no marker between
them.

For the delayed engine the output floor with no copy held is the input floor plus ``DELAY``. The delayed engine's output
floor moves by less than 2^45 LSB a cycle and never more than 2^45 LSB past the oldest original it holds, so after a held
output it reaches the input floor plus ``DELAY`` in steps, each of which can be sent as a marker. While its output floor
may lie 2^46 LSB or more behind the input floor plus ``DELAY``, the engine takes no single but still takes markers, and it
tests no copy for overflow. It takes singles again once the output floor reaches the input floor plus ``DELAY`` or a copy
whose window the input floor has not passed. An engine sends no marker
outside a frame, and sends its first marker of a frame even when it equals the previous frame's last one. A single that
reaches the delayed engine outside a frame is ignored. Delayed pairs of a frame can carry event times up to ``DELAY``
after the frame close item that follows them, so bx_lor orders frame items by stream order and never by time.

The merged stream reaches both engines through a fork with an 8-entry FIFO per branch. An item passes only when both
branches can take it, so a short stall of one engine does not stall the other.

Binning
=======

bx_lor merges the prompt and delayed pair streams by event time, the prompt pair going first at equal times. Both
outputs (histogram increments and list mode) see the same pairs in this order.

Each input's markers carry its floor, and a pair leaves once the other input can no longer deliver an earlier pair. An
input's floor is the later of its last marker and the event time of the pair at its head. An input whose next item is a
frame open or frame close counts as having an infinite floor. Inside a frame the merge orders times by their distance
after the frame open's event time. Every pair and marker of a frame lies at or after the frame open and less than 2^48
LSB past it, so the order is exact however far apart two consecutive items of one input lie. Frame open and frame close
leave once both inputs have sent theirs, with the prompt input's event time. Inside the frame the record stream carries
a marker with the merged floor (the earlier of the two input floors) in a cycle in which no pair leaves and the floor has
moved. Markers and frame open go to the record stream only. Frame close goes to both streams, as a bin item
with close set.

Canonical order
---------------

Of the two singles of a pair, ``a`` is the one with the lower global crystal index, and the first (opener or copy) when
they are equal. The TOF difference is ``tof = t_b - t_a`` (a signed value, at most ``W`` in magnitude), so swapping
the singles negates it.

Geometry
--------

The crystal map holds, for each local index, a 16-bit entry with the ring in bits 15:9 and the local transaxial index
in bits 8:0. For a crystal of link ``l``:

.. code-block:: text

   ring = map[local].ring
   ta   = MODULE_BASE[l] + map[local].transaxial,  minus N if that is N or more

``N`` is ``TRANSAXIAL_COUNT`` (even) and ``V = N / 2`` is the number of views. With ``r_a``, ``r_b``, ``ta``, ``tb`` of
the canonical singles, ``R`` = ``RADIAL_BINS`` (odd) and ``h = (R - 1) / 2``:

.. code-block:: text

   delta  = r_b - r_a                       (signed)
   entry  = RING_DIFF[delta + 256]
   plane  = entry.plane_offset + r_a + r_b  (modulo 2^18)
   s      = ta + tb
   q      = V - |ta - tb|
   if s >= N:  s = s - N,  q = -q
   view   = s >> 1
   radial = q + h

A pair whose ring-difference entry has its valid bit clear is dropped and counted in ``RING_DROPS``. Otherwise a pair
with ``|q| > h`` is dropped and counted in ``RADIAL_DROPS``. A dropped pair reaches neither output.

The same rules hold when R is at or above N. Because ``|q|`` is at most V and h is then at least V, no pair is dropped
for its radial position, and the radial bins below ``h - V`` and above ``h + V`` stay empty.

The ring-difference entry is 32 bits: bit 31 valid and bits 17:0 the signed plane offset. You load it for the chosen
span and maximum ring difference.

TOF bin
-------

With ``w`` = ``TOF_WIDTH`` and ``T`` = ``TOF_BINS``:

.. code-block:: text

   n   = 2 * tof + T * w
   bin = 0                               if n < 0
   bin = min(floor(n / (2 * w)), T - 1)  otherwise

With an odd ``T`` the centre bin ``(T - 1) / 2`` covers ``-w/2 <= tof < w/2``.

Sinogram index
--------------

.. code-block:: text

   index   = ((plane * V + view) * R + radial) * T + bin
   address = (HIST_BASE[class] + 2 * index) mod 2^40

Histogram
=========

Each class (prompt, delayed) has a histogram of 16-bit unsigned counters in DRAM at its base address, which must be
32-byte aligned. Counter ``index`` is at ``address`` above, little-endian. Every pair adds one to its counter, and a
counter stops at 65,535. Every increment that meets a saturated counter is counted in ``SATURATED_PROMPT`` or
``SATURATED_DELAYED``. Two increments to one counter always both count, in any order. You must zero both histograms before
arming a frame.

The histogram master issues single-beat reads (``arlen`` 0) of 32-byte lines with the MSHR index (0 to ``hist_mshrs`` - 1) as ``arid``,
and accepts read data in any order. Write-backs are single-beat writes with ``awid`` 0 and full strobes. A line is never
read while a write of it is waiting for its response. At frame close every dirty line is written back and every line
invalidated, and the histogram reports done once every read and write has its response. Between two frames nothing of
the first frame remains in the cache, so a second frame with the same base starts from memory. A read or write error
response is counted in ``HIST_ERRORS`` and raises ``HIST_ERROR``, and the data returned is used. Read data whose ID has
no read outstanding is dropped and counted in ``HIST_ERRORS``. A write is outstanding from the cycle after the later of
its address and data handshakes to the handshake of its response, and write responses answer the outstanding writes in
order. A write response in a cycle in which no write is outstanding is dropped and counted in ``HIST_ERRORS``. A stray
beat or response that carries SLVERR or DECERR counts once. ``HIST_ERRORS`` counts a write response in the cycle after
its handshake, and a read beat in the cycle in which the cache takes it from its read data register. That is the cycle
after the beat's handshake, or later while the write-back queues are full (``hist_write_depth`` or
``hist_pending_depth`` reached). The prompt and delayed histograms must not overlap.

For each frame and class: the sum of the histogram's counters plus the class's saturation count equals the class's
list-mode events written plus events lost.

The histogram cache protocol document (``doc/hist_protocol.rst``) defines the miss, merge and write-back protocol.

List mode
=========

Records
-------

A record is 16 bytes (128 bits, little-endian). Bits 127:124 give the type.

============== ==== ====================================================================================================
Record         Type Fields (bits)
============== ==== ====================================================================================================
Event          1    time 47:0, crystal_a 65:48, crystal_b 83:66, energy_a 93:84, energy_b 103:94, tof 115:104 (signed),
                    tof_bin 121:116, class 122 (1 delayed)
Time tag       2    time 47:0, frame number 63:48, tag index 95:64
Gate tag       3    time 47:0, gate levels after the edge 51:48, gates that changed 55:52
Loss           4    lost prompt events 31:0, lost delayed events 63:32, lost other records 95:64, frame number 111:96
Frame open     5    start 47:0, frame number 63:48, stop 111:64
Frame close    6    stop 47:0, frame number 63:48, lost prompt events in frame 87:64, lost delayed events 111:88
                    (both saturating at 2^24 - 1)
Gate state     7    time 47:0, gate levels 51:48
============== ==== ====================================================================================================

Unused bits are zero. Records appear in non-decreasing time order. A time tag is due at every ``T_k = S + k *
125,000,000`` (k = 1, 2, ...) inside the frame. It is written before the first record, event time or stream floor at or
after ``T_k`` (by elapsed time from ``S``), and every tag still due inside the frame is written before the frame close
record. Gate edges are stamped with the time base into a 16-entry FIFO and written once the stream floor passes their
stamp. An edge stamped once the time base has passed the frame stop is after the stop, also when its elapsed time reads
as before the start or as inside the frame again because the list-mode stream was held while the time base moved 2^47
LSB or more.

Descriptor ring
---------------

Records go into host buffers described by a ring of ``RING_SIZE`` descriptors (a power of two, 2 to 4096) at
``RING_BASE`` (32-byte aligned). Descriptor ``i`` is at ``RING_BASE + 16 * (i mod RING_SIZE)``:

========== ========== ============================================================================================
Bytes      Written by Field
========== ========== ============================================================================================
0 to 7     host       buffer address, bits 39:0 (32-byte aligned, bits 4:0 and 63:40 ignored)
8 to 11    host       buffer length in bytes, bits 23:0 (a multiple of 32, at least 32, bits 31:24 ignored)
12 to 15   block      status: bytes written 23:0, frame end 24 (the buffer holds the frame close record), idle 25,
                      starts with loss record 26, done 31
========== ========== ============================================================================================

The block takes only length bits 23:5 as the buffer size, so a length that is not a multiple of 32 is rounded down, and
a length below 32 is taken as 32 bytes.

Indices count from zero after reset and wrap modulo 2^32. The block owns descriptor ``i`` while
``i - RING_CONSUMER < RING_SIZE`` (modulo 2^32), so after reset it owns every descriptor. You return a buffer by advancing
``RING_CONSUMER`` past it, which hands the next descriptor of the same slot to the block. The block reads a descriptor as
the 32-byte beat that contains it, only while it owns it, and may read it before it needs the buffer. It can read the
slot as soon as it sees the ``RING_CONSUMER`` write, so you must write the new descriptor to memory before you advance
``RING_CONSUMER``.

A buffer is completed when it is full, at frame close (after the frame close record), or when ``IDLE_TIMEOUT`` cycles (0
disables) have passed since the last record went into a partly filled buffer. Data are written in INCR bursts of up to
16 beats with full strobes, a partly filled last beat padded with zero records. The status word is written only after
every data write of the buffer has its response. The producer index (``i + 1`` after buffer ``i``) is then written as a
32-bit value at the address in ``PRODUCER_ADDR_LO`` and ``PRODUCER_ADDR_HI`` (4-byte aligned), only after the status
write has its response. ``RING_PRODUCER`` and the ``BUFFER_DONE`` interrupt source move when the producer write is
issued, which is the first cycle of its ``awvalid``. ``RING_PRODUCER`` holds the new index from the next cycle, whatever
``awready`` does, and ``BUFFER_DONE`` is raised with it. The status word is therefore in memory when you see them, and
the producer index in memory can lag until its write completes. The list-mode master uses ID 0. A write is outstanding
from the cycle after its address handshake until its response. A write response that arrives with no write outstanding
is dropped and counted in ``LMODE_ERRORS``, and it raises ``LMODE_ERROR``. Descriptor reads are single beats
(``arlen`` 0). A read is outstanding from the cycle after its address handshake until its last data beat. Read data
answer the outstanding reads in order, and their ID is not checked. Read data that arrive with no read outstanding are
dropped and counted in ``LMODE_ERRORS``, and they raise ``LMODE_ERROR``. A stray beat or response that carries SLVERR or
DECERR counts once. ``LMODE_ERRORS`` counts an error response, stray read beat or stray write response of the list-mode
master, the statistics dump included, in the cycle after its handshake.

Bytes written counts the 16-byte records of the buffer, not the zero record that pads a partly filled last beat. The
status and producer writes use the 32-byte beat that contains the word, with strobes on the word's four byte lanes only.
Frame done waits for the producer write's response.

The block reads no descriptor before the first frame arm after reset. Between frames it may read owned descriptors with
the ring settings of the moment. At every arm, descriptors read ahead but not yet used are discarded and read again, so
ring settings changed between frames take effect. While an owned descriptor is being read (after reset, after an arm,
and after a buffer is returned to a full ring) the input waits for that read.

A gate tag is written before the first event, stream floor or time tag whose elapsed time is at or after the tag's
stamp, and at equal elapsed times the time tag goes first. Only edges stamped inside the frame are written. Edges
stamped before the start or at or after the stop only update the gate levels. Edges stamped before the start or while no
frame is armed leave the FIFO at one every two cycles without waiting for the stream, and edges at or after the stop
leave it once the frame close record is written, so edges between frames never take the room of edges inside the next
frame. An edge is compared with the start as a long time, with the era of the time base sample that stamped it and the
era the start has at the arm (Eras). An edge that waited in the FIFO while the time base moved 2^48 LSB or more is
therefore before the start even when its stamp modulo 2^48 lies inside the frame, and so is an edge stamped between the
arm and a start 2^47 LSB or more ahead of the time base. A full gate-edge FIFO drops the edge, and counts it as an other
record lost only when it is stamped inside the armed frame. An edge that arrives while earlier
dropped edges are still waiting to be reported is dropped as well, even when the FIFO has room.

Loss
----

The list-mode master never waits on the host. A record that finds no owned buffer with free space, or finds the
64-record queue full, is dropped and counted per class (prompt events, delayed events, other records). When writing
resumes, a loss record holding the counts since the loss began is written, followed by a gate state record with the gate
levels after the last edge the stream has passed (edges dropped at the full gate-edge FIFO and not yet reported are left
out) and the time of the first record written after it. The loss record follows in the buffer being filled when one is
open, and otherwise starts a new buffer. After a loss to the full queue the buffer is still open, unless it was
completed just before the loss or by ``IDLE_TIMEOUT`` during it. Status bit 26 is set only when a buffer's first record
is a loss record. A loss record is written only when the 64-record queue and the owned buffers have room for it, the
gate state record and the next record, and the three may span two buffers. Time tags and gate tags dropped during the
loss are counted as other records. A frame close record is never dropped. When no buffer is free at frame close, it is
held until you return one, and frame done waits for it. The per-frame loss totals are also in ``LOST_PROMPT``,
``LOST_DELAYED`` and ``LOST_OTHER``. The three counts of a loss record wrap modulo 2^32 like these counters, so a
frame's loss records add up to its ``LOST_*`` modulo 2^32. Only the totals of the frame close record stop at 2^24 - 1.

Dropped gate edges are reported where they fall in the stream, so the gate levels you hold are right again from the
last of them. The block keeps their count, the stamp of the last one and the gate levels after it. When the stream
passes that stamp, in the place a gate tag of that edge would take, it writes a loss record with the count as other
records lost, followed by a gate state record with that stamp and those levels. Records lost just before it are counted
in the same loss record. The two records need room for three records like any loss record, and otherwise the count is
carried into the next loss record. A run of dropped edges that crosses the frame start or stop is split there. The
edges inside the frame are reported at the last of them as above, and the edges outside it are neither counted nor
reported and only update the gate levels, so each frame's loss records add up to its ``LOST_OTHER``.

Statistics
==========

bx_stats keeps a 32-bit singles counter per crystal. After frame close, once its increment queues have drained, it dumps
the frame's counters through the list-mode master to ``STATS_BASE`` (32-byte aligned) and clears each counter as it
reads it:

=================================== =====================================================================
Address                              Contents
=================================== =====================================================================
``STATS_BASE + 4 * (l * C + k)``     singles counter of local crystal ``k`` of link ``l``
``STATS_BASE + 4 * L * C + 64 * l``  the 16 per-link counters of link ``l``, in counter order
``... + 64 * L``                     the 32 per-stage counters
=================================== =====================================================================

The dump uses INCR bursts of up to 16 beats with full strobes. Frame done is raised after the last dump write has its
response.

The counters of a link are kept in one RAM of C/8 words of 256 bits, eight counters to a word. A lane counts a single in
the cycle it leaves the reorder buffer when a frame arm has been accepted since the last close-out and its calibrated
time is inside the frame on long times (see Eras). The reorder buffer sends each item with the era of its time, and
``S`` takes the era that places it less than 2^48 LSB at or after the time base that bx_ctrl samples for the arm check.
A single with long time ``t`` is counted when ``(t - S) mod 2^64`` is below ``F``. The count is therefore exact for a
frame armed far ahead of a lane, for a lane that still holds singles an era or more before ``S``, and for a lane that
moves 2^48 LSB or more past ``S`` before the close-out. No single is counted before ``STATUS.INIT_DONE`` is set, because
an arm before the sweep has finished is refused. Each lane queues up to 16 increments and serves one every two cycles.
When its queue is short of room, the lane's transfer into the merge is held, so a burst of releases is slowed and never
loses a count. Two increments to one counter always both count.

The dump starts once the histogram and list mode have finished the frame's close-out and the increment queues are
empty. Singles released from then on are not counted. The dump writes ``L * C / 8 + 2 * L + 4`` beats in address order,
one per cycle while the memory accepts them (24,628 beats, about 64 us at the default build, plus the memory's response
time). Reading a per-crystal counter clears it, so the next frame starts from zero. The per-link and per-stage counters
are copied as they stand in the cycle their beat is formed, and the dump does not clear them. A dump write error
response is counted in ``LMODE_ERRORS`` and raises ``LMODE_ERROR``. A reset during the dump abandons it, and the
initialization sweep then clears every counter. The dump has the lowest priority on the list-mode master.

Registers
=========

The AXI4-Lite slave decodes a 24-bit window (address bits 31:24 are ignored) and serves one access at a time. Every
register is 32 bits. A write must have all four strobes set. A write is acknowledged only after its target holds it, so
a read that follows returns the new value.

An access receives SLVERR and changes nothing when it is to an unmapped address, a write to a read-only register, a
write with partial strobes, a write of a value outside the register's range, a write to a locked register, or a write
to a calibration shadow bank while a swap is pending. A read that receives SLVERR returns zero.

A value is out of range when it breaks the range in the table or sets a bit above the field of ``FRAME_START_HI``,
``FRAME_STOP_HI`` and ``FRAME_NUMBER`` (bits 31:16), ``IDLE_TIMEOUT`` (bits 31:24) or an address high word (bits
31:8). Other unused bits are ignored without an error: ``INT_STATUS`` and ``INT_ENABLE`` above bit 9, ``CONTROL``
above bit 1, ``POLICY`` outside its two fields, ``LINK_ENABLE`` and ``SECTOR_ACCEPT`` at or above L, the low bits of
the address low words and ``CRYSTAL_MAP`` bits 31:16.

``RADIAL_BINS`` is checked against the ``TRANSAXIAL_COUNT`` held when it is written. A later ``TRANSAXIAL_COUNT`` write
is checked against its own range only and can leave R at or above N, which the binner accepts (see Geometry).

Configuration registers (marked L) are locked from an accepted frame arm until frame done.

=========== ===================== ======= ============= ======================================================================
Offset      Name                  Access  Reset         Description
=========== ===================== ======= ============= ======================================================================
0x0000      ``ID``                RO      0xB0AC0100    block identifier and version
0x0004      ``BUILD``             RO      build         links 4:0, log2(C) 11:8, window depth 21:16, TOF bins max 29:24
0x0008      ``STATUS``            RO      0             INIT_DONE 0, ARMED 1, OPEN 2, CLOSING 3, SWAP_PENDING 4
0x000C      ``INT_STATUS``        W1C     0             interrupt sources (below)
0x0010      ``INT_ENABLE``        RW      0             interrupt enables, same bits
0x0014      ``CONTROL``           WO      0             ARM 0, SWAP 1 (ignored without ARM), reads zero
0x0018      ``ARM_ERROR``         RO      0             reason of the last refused arm (below), cleared by an accepted arm
0x0020      ``FRAME_START_LO``    RW L    0             frame start bits 31:0
0x0024      ``FRAME_START_HI``    RW L    0             frame start bits 47:32
0x0028      ``FRAME_STOP_LO``     RW L    0             frame stop bits 31:0
0x002C      ``FRAME_STOP_HI``     RW L    0             frame stop bits 47:32
0x0030      ``FRAME_NUMBER``      RW L    0             frame number 15:0, copied into frame records
0x0038      ``TIMEBASE_LO``       RO      -             time base bits 31:0, a read latches bits 47:32
0x003C      ``TIMEBASE_HI``       RO      0             time base bits 47:32 latched by the last ``TIMEBASE_LO`` read
0x0040      ``LINK_ENABLE``       RW L    all links     one bit per link, bits at or above L read zero
0x0044      ``HORIZON``           RW L    10240         reorder horizon, 1 to 2^20 - 1
0x0048      ``WATCHDOG_LIMIT``    RW L    250000        link watchdog limit, 1 to 500000 (4 us)
0x004C      ``PROMPT_WINDOW``     RW L    500           window W, 62 to 1000
0x0050      ``DELAY``             RW L    12500         delay D, 2500 to 125000
0x0054      ``POLICY``            RW L    0x101         prompt policy 1:0, delayed policy 9:8 (0 discard, 1 take-all,
                                                        2 highest, 3 out of range)
0x0058      ``TRANSAXIAL_COUNT``  RW L    1024          N, even, 2 to 4096
0x005C      ``RADIAL_BINS``       RW L    511           R, odd, 1 to N - 1
0x0060      ``TOF_WIDTH``         RW L    40            w, 1 to 1023
0x0064      ``TOF_BINS``          RW L    13            T, 1 to ``tof_bins_max``
0x0068      ``HIST_BASE_P_LO``    RW L    0             prompt histogram base bits 31:0 (bits 4:0 read zero)
0x006C      ``HIST_BASE_P_HI``    RW L    0             bits 39:32
0x0070      ``HIST_BASE_D_LO``    RW L    0             delayed histogram base bits 31:0 (bits 4:0 read zero)
0x0074      ``HIST_BASE_D_HI``    RW L    0             bits 39:32
0x0078      ``RING_BASE_LO``      RW L    0             descriptor ring base bits 31:0 (bits 4:0 read zero)
0x007C      ``RING_BASE_HI``      RW L    0             bits 39:32
0x0080      ``RING_SIZE``         RW L    2             descriptors, a power of two, 2 to 4096
0x0084      ``RING_CONSUMER``     RW      0             consumer index, never locked
0x0088      ``RING_PRODUCER``     RO      0             producer index
0x008C      ``PRODUCER_ADDR_LO``  RW L    0             producer index address bits 31:0 (bits 1:0 read zero)
0x0090      ``PRODUCER_ADDR_HI``  RW L    0             bits 39:32
0x0094      ``IDLE_TIMEOUT``      RW L    0             buffer idle timeout in cycles, 0 to 2^24 - 1
0x0098      ``STATS_BASE_LO``     RW L    0             statistics dump base bits 31:0 (bits 4:0 read zero)
0x009C      ``STATS_BASE_HI``     RW L    0             bits 39:32
0x00A0      ``LOST_PROMPT``       RO      0             per-stage counter 22, prompt events lost
0x00A4      ``LOST_DELAYED``      RO      0             per-stage counter 23, delayed events lost
0x00A8      ``LOST_OTHER``        RO      0             per-stage counter 24, other records lost
0x00C0      ``LINK_STALLED``      RO      0             one bit per link, set while its watchdog holds it stalled
0x0100+4l   ``MODULE_BASE[l]``    RW L    0             transaxial base of module l, 0 to 4095
0x0200+4a   ``SECTOR_ACCEPT[a]``  RW L    see below     bit b accepts sectors a and b for b >= a, lower bits kept unused
0x0400+4i   ``STAGE_COUNTER[i]``  RO      0             per-stage counter i, cleared by an accepted arm
0x1000      ``LINK_COUNTER``      RO      0             counter j of link l at 0x1000 + 64 l + 4 j, free running
0x4000+4d   ``RING_DIFF[d]``      RW L    undefined     512 ring-difference entries
0x8000+4k   ``CRYSTAL_MAP[k]``    RW L    undefined     C crystal map entries, bits 15:0
0x100000    ``CALIB[l]``          RW      undefined     shadow bank of link l at 0x100000 + 0x10000 l: entry k low word at
                                                        8 k, high word at 8 k + 4
=========== ===================== ======= ============= ======================================================================

``SECTOR_ACCEPT[a]`` resets to every bit above ``a`` set and bit ``a`` clear, which accepts every pair of different
sectors. Rows and bits at or above L read zero and ignore writes, and so do ``MODULE_BASE`` entries at or above L.
Such a write still gets the checks of every other write, so a ``MODULE_BASE`` value above 4095 at or above L receives
SLVERR, while a value in range is acknowledged and ignored. The configuration lock covers them too, so in an armed
frame they receive SLVERR like the entries below L. Offsets beyond entry 23 of either array are unmapped. The
``LINK_COUNTER`` and ``CALIB`` offsets of links at or above L are unmapped.

A write to a calibration low word is held in a staging register. A write to a high word writes the 64-bit entry made of
that word and the staged low word into the shadow bank, and is acknowledged once the table holds it. One staging
register serves every link and entry, and a high-word write leaves it unchanged, so you must write each entry's low word
just before its high word. A refused low-word write is not staged. A read of either word reads the entry from the shadow
bank and never the staged word. Reads are served while a swap is pending. A lane's shadow bank changes when that lane
completes the swap, so a read returns the incoming bank before then and the outgoing bank after. Table writes and reads
by the host use cycles in which no single needs the RAM, and may wait for one. A crystal map read returns the entry in
bits 15:0 and a ring-difference read returns all 32 bits. Host accesses to the crystal map and ring-difference table
wait for cycles in which bx_lor does not look them up.

Counters
--------

Per-link counters (index ``j``): 0 ``PACKETS``, 1 ``SINGLES``, 2 ``CRC_ERRORS``, 3 ``FRAMING_ERRORS``, 4
``SEQUENCE_GAPS``, 5 ``LOST_PACKETS``, 6 ``LOST_SINGLES``, 7 ``RANGE_ERRORS``, 8 ``TIME_ERRORS``, 9 ``WATCHDOG``, 10
``TREADY_LOW``, 11 ``ENERGY_REJECTS``, 12 ``CALIB_LATE``, 13 ``LATE_SINGLES``, 14 ``OVERFLOWS``, 15 ``RELEASED``. They
count modulo 2^32 from reset.

Per-stage counters (index ``i``): 0 ``BEFORE_START``, 1 ``AFTER_STOP``, 2 ``BETWEEN_FRAMES``, 3 ``MERGED``, 4 to 8
prompt ``GROUPS``, ``PAIRS``, ``MULTIPLES``, ``REJECTS``, ``OVERFLOWS``, 9 to 13 the same for delayed, 14
``DELAY_LINE_DROPS``, 15 ``RING_DROPS``, 16 ``RADIAL_DROPS``, 17 ``SATURATED_PROMPT``, 18 ``SATURATED_DELAYED``, 19
``HIST_ERRORS``, 20 ``RECORDS_PROMPT``, 21 ``RECORDS_DELAYED`` (events written, lost events left out), 22
``LOST_PROMPT``, 23 ``LOST_DELAYED``, 24 ``LOST_OTHER``, 25 ``LMODE_ERRORS``. Indices 26 to 31 read zero. They count
modulo 2^32 and are cleared when a frame arm is accepted.

Interrupts
----------

``irq_o`` is high while any bit of ``INT_STATUS & INT_ENABLE`` is set. A source sets its bit on the event, and writing
one to the bit clears it.

==== =================== ===================================================================================
Bit  Source              Set when
==== =================== ===================================================================================
0    ``FRAME_DONE``      every unit has finished the frame
1    ``ARM_REFUSED``     a frame arm was refused
2    ``SWAP_DONE``       a bank swap completed
3    ``LINK_WATCHDOG``   a lane entered the stalled state
4    ``LINK_ERROR``      a CRC, framing, sequence, range or time error on any link
5    ``HIST_ERROR``      a histogram read or write error response, stray read data or a stray write response
6    ``LMODE_LOSS``      a list-mode record was lost
7    ``LMODE_ERROR``     a list-mode read or write error response, stray read data or a stray write response
8    ``INIT_DONE``       the counter initialization sweep finished
9    ``BUFFER_DONE``     the producer write of a completed list-mode buffer was issued
==== =================== ===================================================================================

Frame arm
---------

Writing ``CONTROL.ARM`` asks to arm a frame with the current frame registers. With ``lead = (FRAME_START - timebase) mod
2^48`` and ``F = (FRAME_STOP - FRAME_START) mod 2^48`` the arm is refused, with a reason bit in ``ARM_ERROR`` and the
``ARM_REFUSED`` source, when:

=== ==========================================================================================
Bit Reason
=== ==========================================================================================
0   a frame is armed, open or closing (frame done has not been raised since the last arm)
1   the counter initialization sweep has not finished
2   ``lead`` is below 2^10, ``F`` is zero, ``lead + F`` is 2^48 - 2^24 or more, or ``CONTROL.SWAP`` is set
    and ``lead`` is 2^47 - 2^24 or more
3   ``CONTROL.SWAP`` is set and a previous swap is still pending
=== ==========================================================================================

The lower limit on ``lead`` keeps the start ahead of every item that can still pass the frame gate before the first
floor of a link enabled just before the arm, as Frames explains, so you can arm at once after a ``LINK_ENABLE`` write.

The frame gate, the statistics, the gate edges and bank selection compare long times with ``S`` (Eras). A time that lags
the time base of the arm therefore precedes ``S`` however far it lags, and a single still on its way to the frame gate
at the arm never reads as inside the frame. A frame can be up to 2^48 - 2^24 - 1 - ``lead`` LSB long, well past 2^47.

The arm check takes ``lead`` from the time base of the handshake only. A forward step of the time base after the
handshake is not checked and can take the time base past ``S``, or past the stop, before the frame is armed. The frame
gate, the statistics, the gate edges and bank selection still decide by the era that ``S`` took at the handshake, so
the frame opens at once and the swap completes as the lane floors pass ``S``.

The arm itself is acknowledged without SLVERR either way. An arm sets ``ARM_ERROR`` to its reasons, or clears it when
it is accepted, in the second cycle after its write handshake. This is one cycle before an accepted arm clears the
per-stage counters and before the write response, so a read that follows the response returns the arm's outcome. An
accepted arm clears the per-stage counters and ``LOST_*`` and locks the configuration. A frame closes in-band: every
unit finishes when the frame close item reaches it (the engines decide every open window, the histogram writes back and
invalidates its cache, list mode writes the frame close record and completes its buffer, and statistics dump), and then
``FRAME_DONE`` is raised, ``STATUS.ARMED`` and ``STATUS.CLOSING`` fall and the configuration unlocks. Dead time between
frames is accepted.

``STATUS.OPEN`` is set in the cycle after the frame open item leaves the frame gate, and cleared in the cycle after
the frame close item leaves it. ``STATUS.CLOSING`` is set in the cycle after ``OPEN`` is cleared, and cleared together
with ``STATUS.ARMED`` by the cycle that raises frame done. Note that ``ARMED`` is set with both ``OPEN`` and
``CLOSING`` clear before the frame opens and also for the one cycle between them.

Errors
======

Every error is counted, and none stops the block. The table lists each case, what the block does, the counter that moves
and the interrupt source it raises.

=============================================== ===================================== ======================= ===============
Case                                            Action                                Counter                 Interrupt
=============================================== ===================================== ======================= ===============
Framing error on a link                         words discarded to the next ``tlast`` ``FRAMING_ERRORS``      ``LINK_ERROR``
CRC mismatch                                    packet dropped                        ``CRC_ERRORS``,         ``LINK_ERROR``
                                                                                      ``LOST_SINGLES``
Sequence gap                                    packet used, gap counted              ``SEQUENCE_GAPS``,      ``LINK_ERROR``
                                                                                      ``LOST_PACKETS``
Single of another link                          single dropped                        ``RANGE_ERRORS``        ``LINK_ERROR``
Time too far from the time base                 single or heartbeat dropped           ``TIME_ERRORS``         ``LINK_ERROR``
No single or heartbeat accepted for longer than lane stalled, floor follows the       ``WATCHDOG``            ``LINK_WATCHDOG``
``WATCHDOG_LIMIT``                              time base
Single below the lane floor                     single dropped                        ``LATE_SINGLES``        none
Reorder buffer full                             older of the arriving and the oldest  ``OVERFLOWS``           none
                                                held single released
Single before a completed swap time             single dropped                        ``CALIB_LATE``          none
Window group of ``M`` or more partners          group discarded                       ``OVERFLOWS`` (stage)   none
Delay line full                                 copy dropped                          ``DELAY_LINE_DROPS``    none
Ring difference outside the table               pair dropped from both outputs        ``RING_DROPS``          none
Radial position outside the range               pair dropped from both outputs        ``RADIAL_DROPS``        none
Histogram counter saturated                     counter stays at 65,535               ``SATURATED_*``         none
Histogram error response, stray read data or    data used, stray data or response     ``HIST_ERRORS``         ``HIST_ERROR``
stray write response                            dropped
List-mode record without room                   record dropped, loss record follows   ``LOST_*``              ``LMODE_LOSS``
Gate edge stamped inside the armed frame meets  edge dropped, loss record follows     ``LOST_OTHER``          ``LMODE_LOSS``
a full gate-edge FIFO
Gate edge stamped outside the armed frame, or   edge dropped, gate levels updated     none                    none
with no frame armed, meets a full gate-edge
FIFO
List-mode or dump error, stray read data or     data used, stray data or response     ``LMODE_ERRORS``        ``LMODE_ERROR``
stray write response                            dropped
Refused frame arm                               nothing armed                         ``ARM_ERROR`` reason    ``ARM_REFUSED``
Refused register or table access                SLVERR, nothing changed               none                    none
=============================================== ===================================== ======================= ===============

Meeting requests
================

A host write belongs to the cycle of its write handshake, the first cycle in which both its AW and its W handshakes
have completed. The write is checked against the state the registers hold in that cycle, and a block event in the same
cycle takes effect after the write. A block event belongs to the cycle before the register that records it first shows
the change. Where two requests meet on one address or resource, the table gives the outcome.

====================================================== ======================================================================
Requests                                               Outcome
====================================================== ======================================================================
AXI4-Lite read and write pending in one cycle          The write is served first. A write is pending once its address and its
                                                       data are both valid, so a read presented before the data is served
                                                       first.
AXI4-Lite read after a write                           The read returns the written value.
Register or counter read and an update                 The read returns the value held in the cycle after its read address
                                                       was accepted.
``TIMEBASE_LO`` read, then ``TIMEBASE_HI`` read        The two words belong to one time base value, latched by the
                                                       ``TIMEBASE_LO`` read.
Configuration write and an accepted frame arm          A write whose handshake is in or after the arm's handshake cycle is
                                                       refused as locked.
Configuration write and frame done                     A write whose handshake is in or before the cycle that raises frame
                                                       done is refused as locked, and one in any later cycle is not. That
                                                       cycle sets ``INT_STATUS.FRAME_DONE`` and clears ``STATUS.ARMED``.
Frame arm and frame done                               An arm whose handshake is in or before the cycle that raises frame
                                                       done is refused with ``ARM_ERROR`` bit 0, and one in any later cycle
                                                       is accepted. An arm written after you read ``FRAME_DONE`` set or
                                                       ``STATUS.ARMED`` clear is not refused for that reason.
Interrupt event and W1C write in one cycle             The bit stays set.
``CONTROL.SWAP`` written without ``ARM``               Nothing is armed, and the write is acknowledged with OKAY.
``LINK_ENABLE`` write that enables a link, then an arm The arm is checked like any other. A frame it arms opens only
                                                       after the enabled lane's first floor has passed the frame gate,
                                                       however few cycles separate the two write handshakes.
Frame arm while an earlier swap is pending             The arm is refused with ``ARM_ERROR`` bit 0, and also bit 3 with
                                                       ``CONTROL.SWAP``. A swap is complete before the frame armed with it
                                                       is done, because the frame can pass its stop only once every
                                                       enabled lane floor has reached ``S``.
Accepted arm and a stage counter event                 An accepted arm clears the per-stage counters and ``LOST_*`` in the
                                                       third cycle after its write handshake. An event in that cycle or
                                                       before is cleared, and a later one is counted. Histogram and
                                                       Descriptor ring give the cycle in which ``HIST_ERRORS`` and
                                                       ``LMODE_ERRORS`` count a response.
Host calibration access and a single in one cycle      The single reads the table RAM, and the host access waits.
Host calibration write and a single on the same entry  They cannot meet. Writes go to the shadow bank, which singles read
                                                       only while a swap is pending, and writes are refused while a swap is
                                                       pending.
Two calibration low-word writes before a high word     The high word is written with the last low word, whichever link or
                                                       entry that was for.
Table or array write and a lookup                      They cannot meet for the crystal map, ring-difference table,
                                                       ``MODULE_BASE`` and ``SECTOR_ACCEPT``, because lookups happen only
                                                       while a frame is armed and writes to them are then refused.
Crystal map or ring-difference read and a lookup       The lookup goes first, and the host read waits.
Swap arm and a single on the swap time                 A single at exactly ``S`` uses the new bank.
Singles with equal times on different links            They leave the merge in link order, and every later stage takes them
                                                       in that order.
Prompt and delayed pairs with equal event times        The prompt pair goes first to both outputs.
Watchdog limit crossed as a single is accepted         A single or heartbeat accepted in that cycle keeps the lane out of the
                                                       stalled state.
Two increments to one histogram counter in flight      Both count, saturating at 65,535.
Read of a histogram line with its write-back pending   The read is issued only after the write has its response.
Frame close and the statistics counters                Counting stops at the close-out, when every single of the frame has
                                                       left its lane. The dump starts once the increment queues are empty.
Single released during the statistics dump             It is not counted.
``RING_CONSUMER`` write and a descriptor read          The block reads the descriptor only once it sees the write, which is
                                                       no later than the cycle after the write response.
Ring settings changed between frames                   Descriptors read ahead with the old settings are discarded and read
                                                       again at the next arm.
Descriptor status and buffer data                      The status is written after every data write of the buffer has its
                                                       response.
Producer index and status                              The producer index is written after the status write's response.
                                                       ``RING_PRODUCER`` and ``BUFFER_DONE`` move when the producer write is
                                                       issued, as Descriptor ring defines.
``IDLE_TIMEOUT`` expiry and a record in one cycle      The record goes into the buffer, and the idle count starts again.
List-mode writes and the statistics dump               The dump issues a burst only in a cycle in which no record, status or
                                                       producer write is issued.
Reset and a transfer in flight                         The transfer is abandoned, as the table in Reset gives.
====================================================== ======================================================================

Verification
============

The behaviour above is checked by simulation against a transaction-level reference model written from this document,
as the Borax-CP test plan describes. Three parts of the block are also checked with SymbiYosys at small sizes, which
you reach only through parameters of the harness and the block. The reductions keep every rule of this document that
the property depends on, and the time comparison stays modular because the harness keeps every live time within half
of the reduced range.

=========================================== ========================================== =================================
Property                                    Size of the check                          Result
=========================================== ========================================== =================================
Frame gate: every single taken leaves once, 4 links, 4-bit time, lane FIFOs of 2       proved, unbounded
into the output or one drop counter
Merge order (key order, lane promises) and  4 links, 4-bit time, 2-bit link, lane      proved, unbounded
conservation of two tracked singles through FIFOs of 2, lane enables constant
lanes, tree and frame gate
Lane flush: conservation and lane order     as above, lane enables changing            proved, unbounded
through the tree
Lane flush: key and node order once the     4 links, lane FIFOs of 32, lane enables    bounded, 12 cycles
tree has settled, lane promises, FIFO flush changing
Histogram line order (one read per line, no 2 sets x 1 way, 2 MSHRs, 2 pending, write  proved, unbounded
read behind a write, writes in order)       queue of 2, 2-bit counters, 2 per line
MSHR merging: no increment dropped or       as above, and 2 sets x 2 ways, 4 MSHRs, 4  proved, unbounded
doubled for a tracked counter               pending, write queue of 3, and 4-bit
                                            counters, 8 per line
``HIST_ERRORS`` counts every error          as above, with stray read data, stray      proved, unbounded
response, stray beat and stray write        write responses and counter clears in any
response, and ``SATURATED_*`` exactly the   cycle
increments lost
Delay line: every copy leaves once, in      ``delay_depth`` 8, ``window_depth`` 5,     proved, unbounded
write order, with its payload, the head     12-bit time
holds until taken, at most ``delay_depth``
copies not passed, and a drop whenever
``delay_depth`` copies are not free to
leave
Delay line: a drop only while               as above                                   bounded, 20 cycles
``delay_depth`` copies are not passed
=========================================== ========================================== =================================

A bounded check holds only for the cycles after reset that it covers. The flush check at 12 cycles (15 in the long
run) does not wrap a 32-entry lane FIFO, so key order after an enable change with a FIFO that has wrapped around is
left to simulation. A delay line copy is passed once the floor has passed its window, and free to leave once that
happened while it was among the ``window_depth + 4`` oldest copies held. The bounded drop check therefore counts a
passed copy as gone before its turn, which is stricter than Coincidence engines asks. The histogram cache protocol
document gives the assertions and cover points of its check in its section Formal proof.
Each proved property, and the merge order rules, also stand as concurrent assertions in the RTL or the testbench,
which the simulations check.
