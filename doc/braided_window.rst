.. ============================================================================
.. braided_window.rst : banking and beat schedule of the braided window
.. ============================================================================

==============================
Braided decoder window
==============================

1. Design
=========

Each lane of the braided decoder keeps its block rows in a circular window
built from one-port RAMs. Every stage reads all the blocks it needs for one
slot in a single beat, the first beat of the slot, and writes its results a
fixed number of beats later. The banks are chosen so that the reads of one
slot and the writes of one earlier slot always fall in different banks, and no
bank sees two accesses in one beat. Both lanes have the same arrays and the
same schedule, and they complete block rows in the same beat.

All times are counted in beats, the accepted line beats after realignment.
The window advances only on a beat, so a gap in ``i_line_rx_valid`` stretches
every time in cycles and changes nothing in beats.

2. Slots
========

2.1 Slot timing
---------------

A lane receives 80 coded bits in the first beat of a frame and 496 in every
other beat. Frame row ``j`` (0 to 287) is complete in frame beat

::

   c(j) = ceil((2048*(j+1) - 80) / 496)

and slot ``j`` starts in the beat after, so slot ``s`` of a lock starts in
beat ``S(s) = 1190*floor(s/288) + c(s mod 288) + 1`` counted from the first
beat of the first frame after lock. Row ``R`` is complete in slot ``R``.

2.2 Slot lengths
----------------

The slot lengths follow the frame and repeat every 288 slots. They are given
in the following table.

=========================  ==========================================
Item                       Value
=========================  ==========================================
4-beat slots per frame     250
5-beat slots per frame     38
5-beat slots               frame rows 0, 8, 15, 23, 31, 39, 46, 54, ...
                           279, 287 (every 7 or 8 slots)
Frame boundary             rows 287 and 0 are both 5 beats long
Any 2 consecutive slots    8 to 10 beats
Any 3 consecutive slots    12 to 14 beats
Any 4 consecutive slots    16 to 18 beats
Any 5 consecutive slots    20 to 22 beats
Any 7 consecutive slots    28 to 30 beats
=========================  ==========================================

No slot is longer than 5 beats. The first beat of a frame falls into the
5-beat slot of row 0, and the slot before it (row 287) is also 5 beats long,
so the frame boundary holds the only pair of adjacent 5-beat slots.

3. Arrays and banking
=====================

3.1 Arrays
----------

Each lane has the five arrays given in the following table. A RAM word always
holds one whole 16 x 16 block, and every access reads or writes a whole
block.

=======  =======================================  =====  ========  =======
Array    Content per position                     Word   Ring      Banks
=======  =======================================  =====  ========  =======
LLR      channel LLR, written on arrival          1280   66 rows   48
BE       back extrinsic, last soft back decode    1280   66 rows   48
FE       front extrinsic, last soft front decode  1280   66 rows   48
HD       hard decision and channel sign           512    42 rows   48
FIN      final hard decision and channel sign     512    16 rows   8
=======  =======================================  =====  ========  =======

Word widths assume ``LLR_W`` = 5 and ``EXT_W`` = 5 (256 positions per
block). The extrinsic width is a parameter and scales the BE and FE words.
Inside a HD or FIN word, bit ``16*i + j`` of the decision half and of the
sign half belongs to row ``i``, column ``j`` of the block.

3.2 Bank and address
--------------------

Block ``(R, C)`` of a lane is stored as given in the following table.

=================  ===================  ===========================
Array              Bank                 Address
=================  ===================  ===========================
LLR, BE, FE        ``(C, R mod 6)``     ``(R mod 66) div 6`` (0-10)
HD                 ``(C, R mod 6)``     ``(R mod 42) div 6`` (0-6)
FIN                ``C``                ``R mod 16`` (0-15)
=================  ===================  ===========================

The RTL keeps ``R mod 6`` and the address as separate counters per agent, so
no divide or modulo operator is needed. ``R`` restarts at 0 at every lock
(section 8), so ring positions follow the row number of the current lock.

3.3 Why no bank is hit twice
----------------------------

Every stage read takes place in beat 0 of a slot. Every write takes place in
beat 1, 2 or 3 of a slot (section 4.2), so a stage read and a write never
meet in one beat. All soft writes that share a beat come from the decodes of
one slot, and so do all hard writes. It remains to show that the accesses of
one slot to one array and block column use different row classes
``R mod 6``. The row offsets from the slot number ``s`` are given in the
following table, with their classes. Classes only need to differ between
accesses to the same array.

=====================  ============================  =====================
Agent                  Row                           ``(row - s) mod 6``
=====================  ============================  =====================
Arrival                ``s``                         0
Stage 2, 3, 4 back     ``s-20``, ``s-40``, ``s-60``  4, 2, 0
Stage 1, 2, 3 front    ``s-21+2C``, ``s-41+2C``,     3+2C, 1+2C, 5+2C
                       ``s-61+2C``
Stage 4 front          ``s-81+2C``                   3+2C
Stage 5 back, front    ``s-80``, ``s-101+2C``        4, 1+2C
=====================  ============================  =====================

Back rows take the even classes and front rows the odd ones. The three soft
stages are 20 rows apart, and 20 is not a multiple of 3, so they take
different classes too. The arrival and stage 4 both use class 0 of LLR, and
they are kept apart by beat (arrival in beat 1, stage 4 in beat 0).

4. Schedule
===========

4.1 Accesses of one slot
------------------------

In slot ``s``, stage ``t`` decodes the 16 components of block row
``X = s - 20*(t-1)``. Its back blocks are ``(X, C)`` and its front blocks
``(X - 21 + 2C, C)`` for ``C`` = 0 to 7. The accesses of slot ``s`` are given
in the following table. Beats are counted from ``S(s)``.

======================  ======================================  ======  =====
Agent                   Blocks and arrays                       Access  Beat
======================  ======================================  ======  =====
Arrival                 LLR ``(s, C)``                          write   1
Stage 1 back            LLR from the arrival row buffer         none    0
Stage 1 front           LLR, BE of front blocks                 read    0
Stage 2, 3 back         LLR, FE of ``(X, C)``                   read    0
Stage 2, 3 front        LLR, BE of front blocks                 read    0
Stage 1, 2, 3 back      BE ``(X, C)``                           write   19
Stage 1, 2 front        FE of front blocks                      write   19
Stage 3 front           FE of front blocks, ``C`` >= 3 only     write   19
Stage 4 back            LLR, BE, FE of ``(X, C)``               read    0
Stage 4 front           HD of front blocks                      read    0
Stage 5 back, front     HD of back and front blocks             read    0
Stage 4 back            HD ``(X, C)``, whole new word           write   11
Stage 4 front           HD of front blocks                      write   11
Stage 5 back            HD ``(X, C)``                           write   11
Stage 5 front           FIN of front blocks                     write   11
Egress                  FIN ``(s - 101, C)``                    read    12
======================  ======================================  ======  =====

Reads that the rules of section 6 make constant are not issued: the FE read
of stage 1 back and the FE read of stage 2 back for ``C`` = 0, 1 and 2
return zero. Stage 3 writes no FE for ``C`` = 0, 1 and 2, because stage 4
has already converted those rows when the write would land, and no decode
reads it. A stage with ``X < 0`` is idle.

The arrival row buffer must hold row ``s`` until the end of beat 1 of slot
``s``, because stage 1 takes its back LLRs from it in beat 0 and the arrival
write is in beat 1.

4.2 Where the writes land
-------------------------

A write is placed by its offset from the start of its own decode slot, so it
lands in a later slot at a position that depends on the slot lengths between.
The landing positions are given in the following table. They hold for 4- and
5-beat slots and for the frame boundary alike.

=============  ======  ==================  ===========================
Write          Offset  Lands in slot       Beat in that slot
=============  ======  ==================  ===========================
Soft results   19      ``s+4``             3, 2 or 1 (16, 17, 18 beats
                                           in slots ``s`` to ``s+3``)
Hard results   11      ``s+2``             3, 2 or 1 (8, 9, 10 beats in
                                           slots ``s``, ``s+1``)
Egress read    12      ``s+2`` or ``s+3``  4, 3 or 2 in ``s+2``, or 0 in
                                           ``s+3``
Arrival        1       ``s``               1
=============  ======  ==================  ===========================

Only FIN is read outside beat 0, and only by egress, so the egress read never
meets another read.

5. Round trips
==============

5.1 Pipeline
------------

A stage presents its components to its four engines per lane in four batches
of four, one component per engine and beat. The beats of a stage relative to
its slot are given in the following table.

=====================  ============  ============  ===============================
Beat                   Soft stage    Hard stage    Work
=====================  ============  ============  ===============================
0                      read          read          addresses to every bank
1                      batch 0       batch 0       RAM outputs, history select,
                                                   transposing select, to engines
2, 3, 4                batch 1-3     batch 1-3     from the held RAM outputs
5 to 18                engine        --            ``SOFT_LATENCY`` = 14
5 to 10                --            engine        ``HARD_LATENCY`` = 6
15 to 18 / 7 to 10     results       results       captured in result registers
19                     write         --            BE and FE words
11                     --            write         HD and FIN words
=====================  ============  ============  ===============================

Batch ``k`` is presented in beat ``1 + k`` and its result is valid
``LATENCY`` beats later. The last batch is captured at the end of beat
``4 + LATENCY`` and written in the next beat. An engine must have exactly
the latency given, and a shorter engine is padded with beat-enabled delay
registers. A longer one breaks the schedule.

Engine registers move only in a beat. The soft engine's pipeline runs on a
clock gated by its beat enable (``yf_clk_gate``), because the enable would
otherwise reach about 28,000 registers of each engine. The word decoder uses
register enables.

Each bank is read at most once per slot, so its read data stays on the macro
outputs until the next slot and feeds all four batches without input block
registers. The batch select is combinational from the macro outputs to the
engine input registers. A register added in the window would grow the hard
round trip to 12 beats, and section 6.2 would no longer hold.

The stage 4 path from the macro outputs holds the class select, the
conversion sum and the batch select. The word decoder therefore registers its
input word ahead of the syndrome trees, and its outputs have no register. The
window's result registers take the place of that output register, so the
decoder keeps its latency of 6 beats and the schedule is unchanged.

5.2 Parameters
--------------

The schedule parameters are given in the following table. The checker of
section 11 takes them from the same values.

=======================  =======  =========================================
Parameter                Value    Meaning
=======================  =======  =========================================
``WIN_CLASSES``          6        row classes per block column
``WIN_SOFT_ROWS``        66       soft ring, rows per lane
``WIN_HARD_ROWS``        42       HD ring, rows per lane
``WIN_FINAL_ROWS``       16       FIN ring, rows per lane
``WIN_READ_BEAT``        0        beat of every stage read
``WIN_ARRIVAL_BEAT``     1        beat of the arrival write
``WIN_SOFT_LATENCY``     14       soft engine latency, beats
``WIN_HARD_LATENCY``     6        word decoder latency, beats
``WIN_SOFT_ROUND_TRIP``  19       soft read to write, beats
``WIN_HARD_ROUND_TRIP``  11       hard read to write, beats
``WIN_EGRESS_BEAT``      12       egress read after the stage 5 slot start
``WIN_SOFT_VISIBLE``     4        slots until a soft write is seen
``WIN_HARD_VISIBLE``     2        slots until a hard write is seen
=======================  =======  =========================================

6. Visibility
=============

6.1 Beat rule
-------------

A read in beat ``b`` sees every write to the same word in a beat before
``b``, and no write in beat ``b`` or later. The one-bank-one-access rule
means no read and write of one bank share a beat.

6.2 Slot rule
-------------

For the schedule of section 4, the beat rule gives the same result for every
slot length pattern, so the reference model can work in slots. A read made by
a decode in slot ``s`` sees exactly these writes:

- an arrival of row ``R`` if ``R < s``, and stage 1 back sees its own row
  through the arrival buffer;
- a soft write (BE or FE) made by a decode in slot ``s - 4`` or earlier;
- a hard write (HD) made by a decode in slot ``s - 2`` or earlier;
- for egress of row ``R`` in slot ``R + 101``, every FIN write of row ``R``.

Writes to one word are applied in the order of their decode slots, and no two
writes to one word come from the same slot. Two hard writes of one bit in one
beat never occur in braided mode, so the later-stage rule of the interface
specification is not exercised here.

6.3 Cases that differ from an ordered model
-------------------------------------------

A model that runs the stages of each slot in order and lets every decode see
all earlier writes differs from the window in the cases given in the
following table. In every case the read takes place before the write lands,
and the read keeps the older value shown.

=====  ===================================  =====  ===========================
Slots  Write, then read                     ``C``  Read sees instead
=====  ===================================  =====  ===========================
1      stage ``t`` FE, stage ``t+1`` back   1      FE of stage ``t-1``
3      stage ``t`` FE, stage ``t+1`` back   2      FE of stage ``t-1``
1, 3   stage 3 FE, stage 4 conversion       1, 2   FE of stage 2
1      stage ``t`` BE, stage ``t-1`` front  0      BE of stage ``t-1``
1      stage 4 front HD, stage 5 back       1      HD without those fixes
1      stage 5 back HD, stage 4 front       0      HD without those fixes
=====  ===================================  =====  ===========================

Here ``t`` is 1 or 2 for the FE rows and 2 or 3 for the BE row, and the FE
of stage 0 is zero. Stage 4 and stage 5 still apply their corrections as
masked writes in slot order, so for ``C`` = 0 a bit corrected by both ends
with the stage 4 value, and for ``C`` = 1 with the stage 5 value. Within a
stage every front read sees that stage's back result, because front rows are
at least 7 slots (28 beats) old. For ``C`` >= 3 (FE) and ``C`` >= 2 (HD) the
next stage sees the result.

7. Hard writes without a write mask
===================================

The macros have no write mask, so every HD write stores a whole word. The
word is the writer's copy with its own corrected bits replaced. The copy is
normally the writer's own read, because no other write reaches the block
between that read and the write. The two exceptions are given in the
following table. In both, the writer takes the whole word that the other
stage wrote one slot earlier and captured in a 512-bit register per lane.

==========================  ========  ===================================
Writer                      ``C``     Copy taken from
==========================  ========  ===================================
Stage 4 front, slot ``s``   0         stage 5 back HD write of slot ``s-1``
Stage 5 back, slot ``s``    1         stage 4 front HD write of slot ``s-1``
==========================  ========  ===================================

This gives exactly the masked write of interface section 9.7, including the
channel sign half, which no decode changes. Stage 4 back writes a new word
(the decisions of its conversion with its own corrections, and the channel
signs), because the row has no HD content before it. Stage 5 front writes
the final word to FIN instead of HD, because no decode touches the block
afterwards. The memory wrapper is driven with an all-ones mask.

8. Flush, relock and history
============================

A flush (loss of lock, loss of signal or ``CTRL.RX_SOFT_RESET``) clears the
valid bits of every stage pipeline, the merge registers, the fail flags and
the row counters. Every access that has not yet taken place is cancelled,
writes in flight included. RAM contents are not cleared. At the next lock,
row 0 is the first row of the first frame, and slot 0 starts as in
section 2.1.

Rows below 0 are history. They are never read or written. A read of a
history block is replaced by the constants given in the following table, and
a write to one is dropped. A decode whose own row ``X`` is below 0 does not
take place.

===========================  ================================================
Field                        History value
===========================  ================================================
LLR                          +15, with the block's history flag set
BE, FE                       0
HD decision, channel sign    0, 0
===========================  ================================================

A soft engine treats a position with the history flag as a certain zero, with
its channel and a-priori sum at the positive maximum of its input range. The
rules of section 6 guarantee that every issued read finds a word written for
the same row since the lock, so old contents are never seen.

9. Fail flags
=============

The window keeps one fail flag per row and lane in registers. The flag of row
``R`` is set when a stage 5 decode fails for a component ``(R, r)`` (slot
``R + 80``) or for a component ``(R + 21 - 2C, r)``, ``C`` = 0 to 7, which
holds bits of row ``R`` as front bits (slots ``R + 87`` to ``R + 101``). A
stage 5 outcome is valid in beat 10 of its slot and is applied in beat 11.
The flag of row ``R`` is complete after beat 11 of slot ``R + 101`` and is
handed to egress with the FIN read in beat 12. Flags of rows ``s - 101`` to
``s - 80`` are live in slot ``s``, so 22 flags per lane are kept. Components
whose rows are history contribute nothing.

Every block of row ``R`` has had its last write when egress reads it from
FIN, and so have the front blocks of every component ``(R, r)``, which left
earlier. The window therefore checks every component on its final decisions
as its rows leave, with 17-bit partial-syndrome accumulators like those of
the encoder. When row ``R`` is read, column ``c`` of its block ``(R, C)``
adds the front bits ``16*C`` to ``16*C + 15`` of component
``(R + 21 - 2C, c)``, and row ``r`` of the row adds the back bits of
component ``(R, r)``, which completes it. Each contribution is the bit times
its syndrome column: the 16 bits of ``(S1, S3)`` and the parity. A
completed component with a non-zero syndrome or parity fails, and its back
row ``R`` is flagged in the same read, because back bits are the last to
change. History rows contribute zero. The number of such failures of the
row pair is handed to egress with the row (``o_row_uncorrectable``), and 22
block rows of 16 accumulators per lane are live.

The fail flag handed to egress is the flag above, or the final check, or the
row index rule: every row ``R`` below 21 of a lock is flagged.

10. Latency
===========

The egress read of row ``R`` takes place in beat 12 of slot ``R + 101``. From
the line beat that completes row ``R``, this is 430 to 431 beats. A host beat
can leave only when the last block row holding its bits has left the window.
From the first line beat carrying a bit of a host beat to that egress read,
the worst case over the 999 host beats of a frame is 437 beats. Both figures
were measured by ``python3 dv/model/yf_win_check.py``.

With the line valid in every cycle, beats equal cycles. The budget from
``i_line_rx_llr`` to ``o_rx_tdata`` is given in the following table. Only the
window entry is measured; the other entries are allocations for the ingress
and egress designs.

==============================================  =======  ===========
Step                                            Cycles   Kind
==============================================  =======  ===========
Input register, realignment, lane split         6        allocation
Window, first line beat to egress read          437      measured
FIN read data                                   1        schedule
Host beat assembly and descrambler              12       allocation
Output register and RX FIFO                     4        allocation
Total                                           460
Limit (line in to host out, braided mode)       512
Margin                                          52
==============================================  =======  ===========

In the RTL the decoder's input register and the final check and counts after
the FIN read add four cycles to this budget, which leaves a margin of 48.
The top level measures 452 to 456 cycles from the first line beat of a host
beat to the host beat (``make test ONLY=rx_latency``).

11. Storage and checks
======================

11.1 Storage
------------

The storage per lane is given in the following table. The macro counts assume
that the kit generates any shape of at most 4,096 bits.

=======  ==========  ===============  =========  ==========
Array    Bits        Bank shape       Macros     Banks
=======  ==========  ===============  =========  ==========
LLR      675,840     4 x (320 x 11)   192        48
BE       675,840     4 x (320 x 11)   192        48
FE       675,840     4 x (320 x 11)   192        48
HD       172,032     1 x (512 x 7)    48         48
FIN      65,536      2 x (256 x 16)   16         8
Total    2,265,088                    640        200
=======  ==========  ===============  =========  ==========

Both lanes together hold 4,530,176 bits in 1,280 macros and 400 banks. The
soft ring holds 66 rows, 4 more than the 62 that the lifetimes need, because
the ring must be a multiple of the 6 row classes. Outside the RAMs, each lane
holds result registers of 20,480 bits per soft stage and 8,192 bits per hard
stage, two merge registers of 512 bits and 22 fail flags. The RTL also
keeps the channel signs of each hard stage in registers, about 12.5 kbit per
lane and hard stage in all, and an arrival row buffer of 30,720 bits per
lane.

11.2 Schedule checker
---------------------

``dv/model/yf_win_check.py`` builds every access of one lane from the
values of section 5.2 over start-up, four whole frames, a flush in the
middle of a frame (in-flight accesses cancelled), a relock and four more whole
frames. It replays the accesses in beat order against RAM words tagged with
the writer, and its checks are given in the following table. It exits 0 only
if all of them pass. ``--self-test`` also runs deliberately broken copies of
the schedule, which must all fail.

==============  =========================================================
Check           Rule
==============  =========================================================
bank            at most one access per bank and beat
visibility      every issued read returns the writes of the slot rule,
                from the same row and lock, and every substituted read
                has no visible write
merge           every HD word written equals the masked write result
pairs           every close write and read pair has one outcome for all
                slot lengths, equal to the slot rule
within          every front read sees its stage's own back result
ring            rows sharing a ring entry never overlap in time, across the
                flush included
pipeline        round trips at most 25 beats, egress after the last write
==============  =========================================================

The checker does not model data values, engine contents, the second lane
(which has the same schedule), cycles between beats, the ingress and egress
internals, or timing closure. It proves the schedule of this document, and
the RTL must match it, for example with an assertion on one access per bank
and beat and a beat-count assertion on every round trip.
