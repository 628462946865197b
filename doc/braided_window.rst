.. ============================================================================
.. braided_window.rst : banking and beat schedule of the braided window
.. ============================================================================

==============================
Braided decoder window
==============================

1. Design
=========

Each lane of the braided decoder keeps its block rows in circular rings built
from the one-port macro ``fakeram7_64x256`` of the ASAP7 platform, reached
through the RAM wrapper ``yf_ram_1p``. Every RAM access takes place in one
of the beats 0 to 3 of a slot, at a position fixed by the agent, the array
and the slot of the decode, so no access depends on the lengths of the slots
in between. The banks are chosen so that no bank sees two accesses in one beat,
and the reads of every stage are spread over the four beats. Both lanes have
the same arrays and the same schedule, and they complete block rows in the
same beat.

Every stage reads all its blocks in one beat of the slot into input
registers and presents them to its engines over the four beats that follow
the capture. Results are held in result registers and written back in a
fixed beat of a fixed later slot. Stage 3 front decodes of block columns 3
to 7 hand their hard decisions to stage 4 through registers, so stage 4
reads channel and extrinsic values only for block columns 0 to 2.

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
Any 3 consecutive slots    12 to 14 beats
Any 4 consecutive slots    16 to 18 beats
Any 5 consecutive slots    20 to 22 beats
=========================  ==========================================

Beat 4 of a 5-beat slot carries no RAM access. A bank is therefore sized for
the 4-beat slot, and the fifth beat only lengthens the time between accesses.

3. Arrays and banking
=====================

3.1 Arrays
----------

Each lane has the arrays given in the following table. A RAM word holds one
field of one whole 16 x 16 block, and every access reads or writes a whole
field of a block. A bank is 1280 bits wide for L, BE and FE, five
``fakeram7_64x256`` macros side by side at one address, and 256 bits wide
(one macro) for D and G. Each macro is a ``yf_ram_1p`` of its own with its
own pin registers (section 3.4).

=====  ========================================  ======  ==============  ==========
Array  Content per position                      Word    Banks per       Ring
                                                         block column
=====  ========================================  ======  ==============  ==========
L      channel LLR, written on arrival           1280    2               62 rows
BE     back extrinsic of stage ``t``, one        1280    2               18 rows
       region per stage                                                  per stage
FE     front extrinsic, last soft front decode   1280    1               38 rows
D      hard decision, then final decision        256     2               42 rows
G      channel sign                              256     1               57 rows
H      stage 3 front decision, registers         256     none            ``2C-4`` rows
=====  ========================================  ======  ==============  ==========

Word widths assume ``LLR_W`` = 5 and ``EXT_W`` = 5 (256 positions per
block). Inside a D, G or H word, bit ``16*i + j`` belongs to row ``i``,
column ``j`` of the block. The decision and the channel sign of a block are
kept in separate arrays because only the decision is ever corrected. The
stage 3 front extrinsic is not stored, and stage 3 writes no FE.

3.2 Bank and address
--------------------

Block ``(R, C)`` of a lane is stored as given in the following table. In
the BE row, ``t`` is the stage that owns the region, and the region is
``t - 1`` (0 to 2). Stage 4 reads region 2 and therefore uses ``t`` = 3 for
both bank and address. H exists for ``C`` = 3 to 7 only.

=====  =======================  ======================================
Array  Bank                     Address
=====  =======================  ======================================
L      ``(C, R mod 2)``         ``(R mod 62) div 2`` (0-30)
BE     ``(C, (R + t) mod 2)``   ``9*(t-1) + (R mod 18) div 2`` (0-26)
FE     ``C``                    ``R mod 38`` (0-37)
D      ``(C, R mod 2)``         ``(R mod 42) div 2`` (0-20)
G      ``C``                    ``R mod 57`` (0-56)
H      registers of ``C``       ``R mod (2C - 4)``
=====  =======================  ======================================

The RTL keeps each ring position as a counter per agent, so no divide or
modulo operator is needed. ``R`` restarts at 0 at every lock (section 8), so
ring positions follow the row number of the current lock. The assertions of
``yf_brd_win_rings`` check that every agent keeps the distance of its row
offset from the reference agent of its ring. They run in every simulation of
the window, and ``make formal`` proves them across resets and flushes.

3.3 Why no bank is hit twice
----------------------------

In slot ``s`` every agent of one block column touches a row at a fixed
offset from ``s``, so the bank it touches is fixed by the parity of ``s``
alone. Call ``P`` the bank of a pair whose index has the parity of ``s`` and
``Q`` the other one. The accesses of one block column in slot ``s`` are
given in the following table, bank by bank. Every bank has at most one access
per beat for either parity of ``s``, because the table holds for both.

==========  ====================  ====================  ====================  ====================
Bank        Beat 0                Beat 1                Beat 2                Beat 3
==========  ====================  ====================  ====================  ====================
L ``P``     stage 4 read (C<3)    stage 2 back read     stage 3 back read     arrival write
L ``Q``     stage 1 front read    stage 2 front read    stage 3 front read    --
BE ``P``    stage 1 front read    stage 1 back write    stage 3 front read    stage 3 back write
BE ``Q``    stage 4 read (C<3)    stage 2 front read    stage 2 back write    --
FE, C<3     stage 4 read          stage 1 front write   stage 3 back read     stage 2 front write
FE, C=3     stage 1 front write   stage 2 back read     --                    --
FE, C>3     stage 1 front write   stage 2 back read     stage 3 back read     stage 2 front write
D ``P``     stage 4 front write   stage 5 back read     stage 5 front write   egress read
D ``Q``     stage 4 front read    stage 5 front read    stage 4 back write    stage 5 back write
G           stage 3 front write   --                    --                    egress read
            (C>=3), stage 4
            write (C<3)
==========  ====================  ====================  ====================  ====================

The rows behind the table follow from the schedule of section 4. Back rows
of the soft stages (``s``, ``s-20``, ``s-40``, ``s-60``) share the parity of
``s`` and front rows (``s-21+2C`` and so on) have the other parity, so L
splits by row parity. All three BE writes of a slot and all three BE reads
have odd row offsets, so a plain row parity would put six accesses in one
bank. Adding the stage number to the row moves stage 2 to the other bank. In
D a write lands three slots after its decode, so its row has the other
parity than the read of the same decode, and the egress read of row
``s-104`` takes the last free beat. The FE bank of column 3 would need five
accesses, so stage 3 back takes that block from the stage 2 result
registers (section 4.1), and stage 2 front never writes it.
The checker of section 11 confirms the table on every beat of its run.

3.4 Macro pins
--------------

The enable, write enable and address pins of every macro are driven by
registers of that macro alone, and so is the select of its write data, so
that no gate drives the pins of more than one macro. The registers are
loaded in the cycle before the access from the beat, slot phase, active
stages and ring positions of the next cycle, which ``yf_brd_win_timing``
and ``yf_brd_win_rings`` give beside their current values. Every access
therefore reaches its macro in the beat of the table above. The write data
are taken in the beat of the write from the result registers of the writing
stage or from the arrival row, through an AND-OR gate per bit that the
select registers steer. Reset gates every macro enable, because the first
clock edge of reset samples the enable registers before they are reset.

The pin registers of one lane are given in the following table.

=====  ======  ========  =======  =======  ======  ===============
Array  Macros  Enable    Write    Address  Write   Registers
                         enable            select
=====  ======  ========  =======  =======  ======  ===============
L      80      1         1        5        1       640
BE     80      1         1        5        3       800
FE     40      1         1        6        2       400
D      16      1         1        5        4       176
G      8       1         1        6        1       72
Total  224                                         2,088
=====  ======  ========  =======  =======  ======  ===============

An assertion of the lane checks in every cycle that the beat, timing and
ring positions equal those that the registers were loaded from in the
cycle before, and an assertion of every bank checks that it has at most one
access in a beat.

4. Schedule
===========

4.1 Accesses of one slot
------------------------

In slot ``s``, stage ``t`` decodes the 16 components of block row
``X = s - 20*(t-1)``. Its back blocks are ``(X, C)`` and its front blocks
``(X - 21 + 2C, C)`` for ``C`` = 0 to 7. The reads of slot ``s`` are given
in the following table. Beats are counted from ``S(s)``.

================  ==============================  ==========  =====  =================
Reader            Blocks                          Array       Beat   Columns
================  ==============================  ==========  =====  =================
Stage 1 front     front blocks                    L, BE       0      all
Stage 2 back      ``(X, C)``                      L, FE       1      all, 3 to 7
Stage 2 front     front blocks                    L, BE       1      all
Stage 3 back      ``(X, C)``                      L, FE       2      all, all but 3
Stage 3 front     front blocks                    L, BE       2      all
Stage 4 back      ``(X, C)``                      L, BE, FE   0      0 to 2
Stage 4 front     front blocks                    D           0      all
Stage 5 back      ``(X, C)``                      D           1      all
Stage 5 front     front blocks                    D           1      all
Egress            ``(s - 104, C)``                D, G        3      all
================  ==============================  ==========  =====  =================

Stage 1 back takes its channel values from the arrival row buffer, and its
front extrinsics are zero. Reads that the rules of section 6 make zero are
not issued: the FE read of stage 1 back and the FE read of stage 2 back for
``C`` = 0, 1 and 2. Stage 4 back takes the decisions of columns 3 to 7 from
H. Stage 3 back takes the FE of column 3 from the front result of the stage
2 decode of slot ``s - 5``, which is due to land in slot ``s`` and is still
held in the stage 2 result registers. It is captured at the end of beat 3
with the blocks read in beat 2. A stage with ``X < 0`` is idle, and reads of
rows below 0 are replaced as section 8 gives.

4.2 Where the writes land
-------------------------

A write is placed in a fixed beat of a fixed later slot, counted from the
slot of its decode. The writes are given in the following table.

===================  ======  ===========================  =====  ======  ============
Writer               Array   Block                        Slot   Beat    Columns
===================  ======  ===========================  =====  ======  ============
Arrival              L       ``(s, C)``                   s      3       all
Stage 1 back         BE      ``(X, C)``, region 0         s + 5  1       all
Stage 1 front        FE      front blocks                 s + 5  0       3 to 7
Stage 1 front        FE      front blocks                 s + 5  1       0 to 2
Stage 2 back         BE      ``(X, C)``, region 1         s + 5  2       all
Stage 2 front        FE      front blocks                 s + 5  3       all but 3
Stage 3 back         BE      ``(X, C)``, region 2         s + 5  3       all
Stage 3 front        G       front blocks                 s + 1  0       3 to 7
Stage 3 front        H       front blocks                 s      21      3 to 7
Stage 4 back         G       ``(X, C)``                   s + 1  0       0 to 2
Stage 4 back         D       ``(X, C)``                   s + 3  2       all
Stage 4 front        D       front blocks                 s + 3  0       all
Stage 5 back         D       ``(X, C)``                   s + 3  3       all
Stage 5 front        D       front blocks, final          s + 3  2       all
===================  ======  ===========================  =====  ======  ============

The channel signs do not depend on a decode, so G is written from the input
registers in beat 0 of the next slot, before they are loaded again. H is a
register array, so its entry is written at the end of beat 21
counted from the start of the decode slot, whatever slot that beat falls in.
Writes to rows below 0 are dropped. The stage 3 front decisions of columns 0
to 2 are not written, because stage 4 has converted those rows from L, BE
and FE before they would land.

5. Round trips
==============

5.1 Pipeline
------------

A stage reads all its blocks in one beat ``r`` of the slot, as given in
section 4.1. The macro output arrives about 218 ps into beat
``r + 1`` and drives only its bank select and the stage's input registers,
which capture the block at the end of beat ``r + 1``. Stage 4 forms the
decisions of columns 0 to 2 from L, BE and FE ahead of its input registers,
so for those columns the sum also lies on that path. Each stage presents
its components to its four engines per lane in four batches of four, one
component per engine and beat. Batch ``k`` is selected from the input
registers in beat ``r + 2 + k`` and enters the engine's first register at
the end of that beat. ``LATENCY`` counts from that beat: the engine output
of batch ``k`` is valid in beat ``r + 2 + k + LATENCY`` and is captured in
the result registers at the end of it. The beats of each stage are given in
the following table.

=====  =====  ==========  ==========  ===========  ==================
Stage  Read   Batches     Results     Writable     Round trip (beats)
                          captured    from
=====  =====  ==========  ==========  ===========  ==================
1      0      2 to 5      16 to 19    20           21 to 23
2      1      3 to 6      17 to 20    21           22 to 24
3      2      4 to 7      18 to 21    22           21 to 23
4      0      2 to 5      8 to 11     12           14 to 16
5      1      3 to 6      9 to 12     13           14 to 16
=====  =====  ==========  ==========  ===========  ==================

Five slots are at least 20 beats, so a soft write in beat ``b`` of slot
``s + 5`` finds its results ready when ``20 + b`` is at least the writable
beat. Three slots are at least 12 beats, so every hard write in slot
``s + 3`` finds its results ready. The round trip is counted from the read of
a decode to its last write, and the limit is 25 beats. A start-up decode
that skips the reads of history rows can have a shorter one. An engine must
have exactly the latency given, and a shorter engine is padded with
beat-enabled delay registers.

The input registers are loaded again at the end of beat ``r + 1`` of the next
slot, which is no earlier than the beat of batch 3. This is why a stage reads
all its blocks in the same beat: a block read one beat earlier than the
others would be replaced before batch 3 in every 4-beat slot.

Engine registers move only in a beat. The soft engine's pipeline runs on a
clock gated by its beat enable (``yf_clk_gate``), because the enable would
otherwise reach about 28,000 registers of each engine. The word decoder uses
register enables.

The results of slot ``s + 1`` start to arrive before the writes of slot
``s`` have all taken place, so every stage has two sets of result registers
used in turn by slot parity. The set of slot ``s`` is overwritten when batch
0 of slot ``s + 2`` is captured, which leaves at least 0 beats for the stage
2 front write and the stage 3 back bypass of section 4.1 and at least 1 beat
for every other write.

Stage 3 front forms the stage 4 decision of every front position of columns
3 to 7 as ``L + E_back + E_out < 0``, from the channel and back values it
read and the extrinsic its engine produced. The soft engine does not return
its inputs, so the 6-bit sum ``L + E_back`` of these 80 positions of every
component follows the batch through a delay line of ``LATENCY`` beats. The
decisions of batches 0 to 2
wait in a staging register, and H is written at the end of beat 21 with the
decisions of batch 3. Writing H per batch would overwrite an entry that
stage 4 still reads at the frame boundary (for example row 229 in column 3,
read by stage 4 in slot 289 until beat 1205 and overwritten by batch 0 of
the stage 3 front decode of slot 286 at the end of beat 1204). Stage 4
captures the H entries of columns 4 to 7 with its input registers at the end
of beat 1 and reads the entry of column 3 in its batch beats 2 to 5, because
that entry can be written at the end of beat 1 itself.

5.2 Registers outside the RAMs
------------------------------

The registers of one lane outside the RAMs are given in the following table.

===================================  =======================  ==========
Registers                            Size                     Bits
===================================  =======================  ==========
Soft stage input, stage 1            16 L blocks, 8 BE        30,720
                                     blocks
Soft stage input, stages 2 and 3     16 blocks, 2 fields      2 x 40,960
Stage 4 input                        D front, decisions and   4,608
                                     channel signs of
                                     columns 0 to 2, H of
                                     columns 4 to 7
Stage 5 input                        16 D blocks              4,096
Soft results, stages 1 and 2         BE and FE blocks,        4 x 20,480
                                     two sets
Soft results, stage 3                BE blocks, two sets      2 x 10,240
Hard results, stage 4                D blocks, correction     2 x 4,352
                                     mask of column 0, two
                                     sets
Hard results, stage 5                D blocks, correction     2 x 4,352
                                     mask of column 1, two
                                     sets
H                                    30 block rows            7,680
Stage 3 decision sums                14 beats of 4 x 80       26,880
                                     6-bit sums
Stage 3 decision staging             batches 0 to 2,          960
                                     columns 3 to 7
Merge registers                      3 D blocks               768
Arrival row buffer                   3 rows                   30,720
Macro pins                           224 macros (section      2,088
                                     3.4)
===================================  =======================  ==========

The fail flags and the syndrome accumulators of section 9 come on top.

5.3 Parameters
--------------

The schedule parameters are given in the following table. The checker of
section 11 takes them from the same values.

========================  =======  ===========================================
Parameter                 Value    Meaning
========================  =======  ===========================================
``WIN_LLR_ROWS``          62       L ring, rows
``WIN_BACK_ROWS``         18       BE ring per stage, rows
``WIN_FRONT_ROWS``        38       FE ring, rows
``WIN_HARD_ROWS``         42       D ring, rows
``WIN_SIGN_ROWS``         57       G ring, rows
``WIN_DECISION_ROWS``     2C-4     H ring of column ``C`` (3 to 7), rows
``WIN_ARRIVAL_BEAT``      3        beat of the arrival write
``WIN_READ_TO_BATCH``     2        beats from a stage read to its batch 0
``WIN_RESULT_SETS``       2        result register sets per stage
``WIN_SOFT_LANDING``      5        slots from decode to soft write
``WIN_HARD_LANDING``      3        slots from decode to hard write
``WIN_SOFT_LATENCY``      14       soft engine latency, beats
``WIN_HARD_LATENCY``      6        word decoder latency, beats
``WIN_EGRESS_SLOTS``      104      slots from row ``R`` to its egress read
``WIN_EGRESS_BEAT``       3        beat of the egress read
``WIN_SOFT_VISIBLE``      5        slots until a soft write is seen
``WIN_HARD_VISIBLE``      3        slots until a hard write is seen
========================  =======  ===========================================

6. Visibility
=============

6.1 Beat rule
-------------

A read in beat ``b`` sees every write to the same word in a beat before
``b``, and no write in beat ``b`` or later. The one-bank-one-access rule
means no read and write of one bank share a beat. Because every access sits
at a fixed beat of a fixed slot, the outcome of every write and read pair is
the same for every pattern of slot lengths.

6.2 Slot rule
-------------

The beat rule gives the following slot rule, which the reference model
follows. A read made by a decode in slot ``s`` sees exactly these writes:

- an arrival of row ``R`` if ``R < s``, and stage 1 back sees its own row
  through the arrival buffer;
- a soft write (BE or FE) made by a decode in slot ``s - 5`` or earlier;
- a hard write (D) made by a decode in slot ``s - 3`` or earlier;
- for egress of row ``R`` in slot ``R + 104``, every write of row ``R``.

Writes to one word are applied in the order of their decode slots. Every
close pair of a write and a read of one block is an odd number of slots
apart, so the rule gives the same values as a rule of 4 and 2 slots, which
``test_window`` confirms on a noisy stream. Two soft writes are due in the
slot in which the same block is read, both for column 3. The stage 1 front
FE lands in beat 0 before the stage 2 back read in beat 1, and the stage 2
front FE is taken by stage 3 back from the result registers. Stage 4 front
writes land in slot ``s + 3`` before stage 5 back reads the same block of
column 2.

The BE regions of the three stages are separate. A stage's front decode
reads its own stage's region, which holds the value that the slot rule gives
for the single BE array of the model, because the next stage's back write of
the same block is never visible to it.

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
1      stage 4 front D, stage 5 back        1      D without those fixes
1      stage 5 back D, stage 4 front        0      D without those fixes
=====  ===================================  =====  ===========================

Here ``t`` is 1 or 2 for the FE rows and 2 or 3 for the BE row, and the FE
of stage 0 is zero. Stage 4 and stage 5 still apply their corrections as
masked writes in slot order, so for ``C`` = 0 a bit corrected by both ends
with the stage 4 value, and for ``C`` = 1 with the stage 5 value. Within a
stage every front read sees that stage's back result, because front rows are
at least 7 slots old. For ``C`` >= 3 (FE) and ``C`` >= 2 (D) the next stage
sees the result.

6.4 Stage 4 decisions
---------------------

The model converts block ``(X, C)`` in slot ``X + 60`` from ``L``, the BE
of stage 3 and the FE that the slot rule shows. For ``C`` >= 3 that FE is the
one that stage 3 front wrote in slot ``X + 61 - 2C``, and ``L`` and the BE
have not changed since stage 3 front read them, so the decision that stage 3
front places in H is the model's conversion. The H entry is written at the
end of beat 21 counted from the start of slot ``X + 61 - 2C``, and slot
``X + 60`` starts at least ``8C - 4`` beats later (section 2.2). For ``C`` = 3
the write can therefore fall at the end of beat 1 of slot ``X + 60``, and
stage 4 reads the entry in beats 2 to 5. For ``C`` >= 4 the entry is written
before slot ``X + 60`` starts, and stage 4 captures it with its input
registers at the end of beat 1. The next write to the entry comes from the
decode of slot ``X + 57``, no earlier than the end of beat 7 of slot
``X + 60``, so batch 3 still sees the entry. For ``C`` <= 2 stage 4 reads L,
BE and FE itself.

7. Hard writes without a write mask
===================================

The macros have no write mask, so every D write stores a whole word, which is
the writer's copy with its own corrected bits replaced. The copy is normally
the writer's own read, because no other write reaches the block between that
read and the write. The two exceptions are given in the following table. In
both, the writer takes the whole word that the other stage wrote for the
decode of the slot before, captured in a 256-bit merge register when that
write took place.

==========================  ========  =====================================
Writer                      ``C``     Copy taken from
==========================  ========  =====================================
Stage 4 front, slot ``s``   0         stage 5 back D write of slot ``s-1``,
                                      landed in beat 3 of slot ``s + 2``
Stage 5 back, slot ``s``    1         stage 4 front D write of slot ``s-1``,
                                      landed in beat 0 of slot ``s + 2``
==========================  ========  =====================================

The stage 4 front copy is captured in beat 3 of slot ``s + 2`` and used in
beat 0 of slot ``s + 3``, so one register serves. The stage 5 back copy is
held from beat 0 of slot ``s + 2`` to beat 3 of slot ``s + 3``, and a new
one is captured in every slot. Stage 5 back therefore has two merge
registers, loaded and used in turn by the parity of the writer's slot.

The merged word is the merge register with the writer's own corrected bits
replaced by the writer's decisions. The result set of the merge block
therefore keeps the correction mask of the word decoders beside the
decisions. An XOR of the result, the merge word and the writer's own read
would be wrong for a bit that both stages corrected.

This gives exactly the masked write of interface section 9.7. Stage 4 back
writes a new word (the decisions from H or from its conversion with its own
corrections), because the row has no D content before it. Stage 5 front
writes the final word in place, and only egress reads it afterwards. The
channel signs sit in G, which is written once per block and never corrected,
so the merge covers the decision only. Two hard writes of one word never
share a beat, so the later-stage rule of the interface specification is not
exercised.

The merge is tested at three levels. The checker of section 11 replays every
D write against words tagged with their writers and compares each word with
the masked write in slot order. ``test_window`` builds both cases in the
model, and ``brd_dec_overwrite`` compares the decoder with the model where
stage 5 corrects a column that stage 4 then rejects.

8. Flush, relock and history
============================

A flush (loss of lock, loss of signal, a change of ``CTRL.MODE`` or
``CTRL.RX_SOFT_RESET``) clears the valid bits of every stage pipeline, the
result and merge registers, H, the stage 3 decision staging, the fail flags,
the syndrome accumulators of the final check and the row counters. Every
access that has not yet taken place is cancelled, writes in flight included.
RAM contents are not cleared. At the next lock, row 0 is the first row of the
first frame, and slot 0 starts as in section 2.1.

A row whose egress read took place before the flush still leaves, with its
fail flag, its final check and its counts. The hand-over that follows the
egress read runs on cycles and is not cleared, so ``o_row_valid`` of such a
row comes up to five cycles after the flush. The leaving row takes its flag
in the cycle in which the fail flags are cleared. The syndrome accumulators
are cleared one cycle later, together with the check of a row read in the
last beat before the flush, which still uses their contents. No beat comes in
the cycle of a flush, and the next lock makes its first egress read 104 slots
after it starts, so nothing of the old lock reaches a row of the new one.

Rows below 0 are history. They are never read or written. A read of a
history block is replaced by the constants given in the following table, and
a write to one is dropped. A decode whose own row ``X`` is below 0 does not
take place.

===========================  ================================================
Field                        History value
===========================  ================================================
L                            +15, with the block's history flag set
BE, FE                       0
D decision, G sign           0, 0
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
stage 5 outcome is valid at the end of beat 12 of its slot and is applied in
beat 13. The flag of row ``R`` is complete after beat 13 of slot ``R + 101``
and is handed to egress with the D read in beat 3 of slot ``R + 104``. Flags
of rows ``s - 104`` to ``s - 80`` are live in slot ``s``, so 25 flags per
lane are kept. Components whose rows are history contribute nothing.

Every block of row ``R`` has had its last write when egress reads it, and so
have the front blocks of every component ``(R, r)``, which left earlier. The
window therefore checks every component on its final decisions as its rows
leave, with 17-bit partial-syndrome accumulators like those of the encoder.
When row ``R`` is read, column ``c`` of its block ``(R, C)`` adds the front
bits ``16*C`` to ``16*C + 15`` of component ``(R + 21 - 2C, c)``, and row
``r`` of the row adds the back bits of component ``(R, r)``, which completes
it. Each contribution is the bit times its syndrome column: the 16 bits of
``(S1, S3)`` and the parity. A completed component with a non-zero syndrome
or parity fails, and its back row ``R`` is flagged in the same read, because
back bits are the last to change. History rows contribute zero. The number
of such failures of the row pair is handed to egress with the row
(``o_row_uncorrectable``), and 22 block rows of 16 accumulators per lane are
live. The entry of row ``R`` is cleared in the read that completes it, so
that row ``R + 22`` starts from zero, and every entry is cleared one cycle
after a flush (section 8). Without that clear an entry left by the old lock
would be added to a row of the new one.

The fail flag handed to egress is the flag above, or the final check, or the
row index rule: every row ``R`` below 21 of a lock is flagged.

10. Latency
===========

The egress read of row ``R`` takes place in beat 3 of slot ``R + 104``. From
the line beat that completes row ``R``, this is 433 to 435 beats. A host beat
can leave only when the last block row holding its bits has left the window.
From the first line beat carrying a bit of a host beat to that egress read,
the worst case over the 999 host beats of a frame is 440 beats. Both figures
were measured by ``make schedule``.

With the line valid in every cycle, beats equal cycles. The budget from
``i_line_rx_llr`` to ``o_rx_tdata`` is given in the following table. Only the
window entry is measured; the other entries are allocations for the ingress,
decoder and egress designs.

==============================================  =======  ===========
Step                                            Cycles   Kind
==============================================  =======  ===========
Input register, realignment, lane split         6        allocation
Window, first line beat to egress read          440      measured
D and G read data                               1        schedule
Decoder input register, final check, counts     4        allocation
Host beat assembly and descrambler              12       allocation
Output register and RX FIFO                     4        allocation
Total                                           467
Limit (line in to host out, braided mode)       512
Margin                                          45
==============================================  =======  ===========

The latency stays fixed because every position in the schedule is fixed in
beats. From line in to host out, ``make test ONLY=rx_latency`` measures 457 to
460 cycles from the first line beat of a host beat, with the line valid in
every cycle.

11. Storage and checks
======================

11.1 Storage
------------

The storage of one lane is given in the following table, for the run of
``make schedule`` over the steady part of its first lock. Every macro is
``fakeram7_64x256`` with a Liberty area of 1517.411 um2. Words used are the
words that the rings address. Accesses per macro and beat count every beat,
the fifth beat of a slot included.

=======  ======  =======  ==============  ============  =================
Array    Banks   Macros   Words used      Area (um2)    Accesses per
                          / provided                    macro and beat
=======  ======  =======  ==============  ============  =================
L        16      80       2480 / 5120     121,393       0.771
BE       16      80       2160 / 5120     121,393       0.771
FE       8       40       1520 / 2560     60,696        0.908
D        16      16       336 / 1024      24,279        0.968
G        8       8        456 / 512       12,139        0.484
Total    64      224      6952 / 14336    339,900       0.800
=======  ======  =======  ==============  ============  =================

Both lanes use 448 macros with an area of 679,800 um2 (0.680 mm2), 49
percent of their words and 80 percent of their beats. Every bank has at most
four accesses in a slot. The two L banks of a column and the two BE banks
each hold half of a ring, so they fill about half their words. A smaller
soft macro would fill better but give fewer bits per access, and the
bandwidth of the soft arrays sets the bank count, because a soft word is
accessed about every 9 slots and lives about 60. H is the only addressed
array kept in registers, at most 2,560 bits per column. The other registers
of section 5.2 are pipeline registers, which are read in parallel by the
batch selects and cannot sit in a macro, and the pin registers of the
macros.

11.2 Schedule checker
---------------------

``dv/model/yf_win_check.py`` builds every access of one lane from the
tables of sections 3 and 4 and the values of section 5.3 over start-up,
four whole frames, a flush in the middle of a frame (in-flight accesses
cancelled), a relock and four more whole frames. It replays the accesses in
beat order against RAM words tagged with the writer, and its checks are given
in the following table. ``make schedule`` runs it with ``--self-test``,
which also runs deliberately broken copies of the schedule that must all
fail, and exits 0 only if every check passes and every broken copy is caught.

==============  =========================================================
Check           Rule
==============  =========================================================
bank            at most one access per bank and beat, none in beat 4 of
                a slot
visibility      every issued read returns the writes of the slot rule,
                from the same row and lock, every substituted read has no
                visible write, and egress reads after the final write
conversion      every H entry is ready for stage 4 and equals the model's
                conversion of section 6.4
merge           every D word written equals the masked write result
pairs           every close write and read pair has one outcome for all
                slot lengths
within          every front read sees its stage's own back result
ring            rows sharing a word never overlap in time, across the
                flush included
pipeline        every write finds its results ready, round trips at most
                25 beats
registers       every input register, result set, merge register, the
                stage 3 decision staging and the arrival row buffer is
                loaded before its first use and not loaded again before
                its last, and the smallest margin of each is printed
==============  =========================================================

The broken copies move the arrival write into a read beat, write the stage 1
FE after the stage 2 read, land soft writes one slot early and a stage 4
front write in slot ``s + 2``, put all BE regions on plain row parity,
shorten the L, FE, D, G and H rings, drop either merge, give stage 5 back one
merge register, read the column 3 FE of stage 3 back from its bank, give
stage 1 one result set, present batch 0 one beat early or one beat late,
swap the stage 2 front and stage 4 BE reads, keep two arrival rows, write H
per batch, capture the H entry of column 3 with the stage 4 input registers,
write the channel signs one slot late, widen either visibility, and read
egress one slot early.

The checker does not model data values, engine contents, the second lane
(which has the same schedule), cycles between beats, the ingress and egress
internals, or timing closure. It proves the schedule of this document, and
the RTL must match it, for example with an assertion on one access per bank
and beat and a beat-count assertion on every round trip.
