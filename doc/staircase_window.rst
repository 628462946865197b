.. ============================================================================
.. staircase_window.rst : banking and beat schedule of the staircase window
.. ============================================================================

==============================
Staircase decoder window
==============================

1. Design
=========

``yf_stc_win`` holds the staircase blocks under decoding and feeds 16
instances of ``yf_bch_hd_stc``. Each decoder takes one whole component of
1022 bits per beat. A block of 512 x 510 bits is stored as 32 x 32 tiles of
16 x 16 bits, so one tile read serves 16 rows or 16 columns. In one beat the
window reads a tile row of the newer block and a tile column of the older
block of a pair, which is exactly the data of 16 components, and every
correction is written back to the tile it was read from.

The window keeps two arrays, both built from the platform's one-port macros
through ``yf_ram_1p``. D holds the decision of every bit, written on arrival
from ``yf_ham_sd`` and then corrected by the pair decodes. G holds the sign
of the channel LLR of every bit for the corrected-bit counters, and it is
never corrected. Both hold the six blocks under decoding and the one
arriving, which takes over the storage of the oldest block tile row by tile
row as egress reads it out.

After block ``n`` has arrived, the window decodes the five pairs ``n-4`` to
``n`` in this order, oldest first, one after the other. Pair ``j`` is the 512
components ``(j, r)`` whose rows lie in block ``j``. No decode starts before
the last write of the decode before it, so every decode sees all corrections
made before it, which is the order of the block-level model. Block ``n-5``
has then had its last decode, and egress reads it out during the period
while block ``n+1`` arrives.

All times are counted in beats, the accepted line beats after realignment.
Every access sits at a fixed beat counted from the start of its period, and
the start of a period is fixed by the position of its block in the frame, so
the schedule, the latency and the visibility of every write are the same on
every run and under any error load.

2. Blocks and periods
=====================

2.1 Tiles
---------

Tile ``(t, u)`` of a block holds rows ``16t`` to ``16t+15`` and columns
``16u`` to ``16u+15``, for ``t`` and ``u`` from 0 to 31. Tile column 31 holds
columns 496 to 509 only, and its two spare columns are never used. Inside a
256-bit word, bit ``16*i + k`` is row ``i``, column ``k`` of the tile.

Component ``(j, r)`` takes row ``r`` of block ``j`` and column ``r-2`` of
block ``j-1``. Issue ``q`` of a pair decode presents components ``16q`` to
``16q+15`` to decoders 0 to 15. It reads tile row ``q`` of block ``j``,
which gives all their row bits, and tile column ``q`` of block ``j-1``,
which gives columns ``16q`` to ``16q+15``. These components need columns
``16q-2`` to ``16q+13``, so columns ``16q+14`` and ``16q+15`` are kept in a
carry register for issue ``q+1``, and issue ``q`` takes columns ``16q-2``
and ``16q-1`` from the carry of issue ``q-1``. Components 0 and 1 take zeros,
which stand for the two zero rows of the interface specification, section
5.2. Every component therefore reaches its decoder complete in one beat.

2.2 Arrival and periods
-----------------------

``yf_ham_sd`` delivers the decisions of up to eight inner codewords per beat,
and the window assembles them into tile rows of 16 block rows. A tile row is
complete, and can be written to D and G, 8 beats after the line beat that
completes the inner codeword holding its last bit. The beat is counted from
the codeword register of ``yf_stc_dec``, and ``yf_ham_sd`` (6 beats), its
output register and the assembly register follow. Staircase bit ``n`` of a frame is
bit ``n mod 119`` of inner codeword ``floor(n/119)``, and inner codeword
``w`` is complete in frame beat ``floor((128w + 255)/992)``. The channel
signs follow the decisions through a delay line as long as ``yf_ham_sd``.

Period ``n`` starts in the beat after tile row 31 of block ``n`` is
complete, and the five pair decodes of section 4 are placed from that beat.
The period lengths repeat every frame and are given in the following table.

===============================  ======================================
Item                             Value
===============================  ======================================
Period length                    283 to 286 beats (283.5 on average)
Longest period                   the period of block 7 of a frame,
                                 286 beats, which ends with the pad
Pair decodes of one period       245 beats (5 x 49)
Spare beats of the shortest      38
period
===============================  ======================================

Block 0 of a lock is the first block of the first frame after lock, and
period 0 starts 292 beats after the first beat of that frame.

3. Arrays and banking
=====================

3.1 Arrays
----------

The arrays are given in the following table. Each word is one tile of one
field.

=====  ==================================  =======  ==============  ===================
Array  Content                             Banks    Buffers         Macro per bank
=====  ==================================  =======  ==============  ===================
D      decision, written on arrival and    128      8 positions,    ``fakeram7_64x256``
       corrected by the pair decodes                7 live
G      channel sign, written on arrival    32       7               ``fakeram7_256x256``
=====  ==================================  =======  ==============  ===================

A tile is held from its arrival write until egress has read it. The
arriving block ``j`` reuses the buffer of block ``j-7`` in G and the buffer
position of block ``j-8`` in D. D has eight buffer positions because its
bank depends on the parity of the block, so four positions serve each
parity.

The hand-off is made tile row by tile row, not block by block. In period
``n`` block ``n+1`` starts arriving while egress still reads block ``n-5``,
so for up to 11 beats of a period eight blocks are held in D, and in G the
arrival of block ``j`` writes its first tile rows about 10 beats before
egress has read the last tile row of block ``j-7``. Tile row ``t`` of the
arriving block is written at least 238 beats after the read of tile row
``t`` of the block it replaces in G, and at least 522 beats after it in D.
No handshake is needed, because both sit at fixed beats. A hand-off per
block would hold the arrival for about 10 beats, and the arrival tile rows
have no room for that.

3.2 Bank and address
--------------------

Tile ``(t, u)`` of block ``j`` is stored as given in the following table,
with the diagonal ``d = (t + u) mod 32``.

=====  ===================================  ======================================
Array  Bank                                 Address
=====  ===================================  ======================================
D      ``(d, j mod 2, t mod 2)``, 0 to 127  ``16 * ((j mod 8) div 2) + t div 2``
                                            (0-63)
G      ``u``, 0 to 31                       ``32 * (j mod 7) + t`` (0-223)
=====  ===================================  ======================================

A tile row or a tile column of D visits every diagonal once, so a stream of
32 tiles uses 32 distinct banks and needs a rotation by ``t`` or ``u`` between
the banks and the decoder bit positions. Blocks ``j`` and ``j-1`` of a pair
lie in banks of different block parity, and the tile row parity separates a
read and a write of the same block. ``j`` restarts at 0 at every lock, and
the RTL keeps buffer and address positions as counters, so no divide or
modulo operator is needed.

3.3 Why no bank is hit twice
----------------------------

Issue ``q`` is read in window beat ``b(q) = q + 2 * floor(q/8)``, so the
issues run in groups of eight with a break ``g`` of 2 beats. Its row
write lands in beat ``b(q) + 9``, and the column write of tile column ``u``
lands in beat ``b(u+1) + 10`` (``b(31) + 11`` for ``u`` = 31). In any beat of
a decode the row read and the row write therefore have tile rows of opposite
parity, and the column read and the column write have tile columns of
opposite parity, because ``g`` is even. The accesses of one diagonal ``d``
in a beat of a decode of pair ``j`` are given in the following table, where
``P = j mod 2``, ``Q`` is the other parity, ``x`` is the tile row or column
index of the stream and ``x'`` that of its partner.

================================  ==========================  ================
Stream                            D bank                      Partner differs
================================  ==========================  ================
Row read, tile row ``x``          ``(d, P, x mod 2)``         row write
Row write, tile row ``x'``        ``(d, P, x' mod 2)``        row read
Column read, tile column ``x``    ``(d, Q, (d - x) mod 2)``   column write
Column write, tile column ``x'``  ``(d, Q, (d - x') mod 2)``  column read
================================  ==========================  ================

The four accesses of a diagonal fall in its four banks, so a beat in the
middle of a decode uses all 128 banks once. Decodes never overlap, so no
beat carries accesses of two decodes.

Arrival writes and egress reads take the banks that the decodes leave free.
A D tile row ``t`` of block ``j`` uses the 32 banks ``(d, j mod 2, t mod 2)``,
and a G tile row uses all 32 G banks. The slot rules of section 4.3 give
each access a beat in which its banks are free. The checker of section 11
confirms one access per bank and beat on every beat of its run.

4. Schedule
===========

4.1 Pair decode
---------------

A pair decode occupies a window of 49 beats. The accesses of pair ``j`` are
given in the following table. Beats are counted from the start of the
window.

=================  =========================  =====  =========================
Access             Tiles                      Array  Beat
=================  =========================  =====  =========================
Row read           tile row ``q`` of ``j``    D      ``b(q)``
Column read        tile column ``q`` of       D      ``b(q)``
                   ``j-1``
Row write          tile row ``q`` of ``j``    D      ``b(q) + 9``
Column write       tile column ``u`` of       D      ``b(u+1) + 10``, and
                   ``j-1``                           ``b(31) + 11`` for
                                                     ``u`` = 31
=================  =========================  =====  =========================

Reads take beats 0 to 37 and the last write lands in beat 48. In beats 8,
9, 18, 19, 28, 29, 38 and 39 neither the column read nor the column write
takes place, so the breaks leave the banks of the older block free for
arrival and egress.

4.2 Period
----------

The windows of period ``n`` are given in the following table, counted from
the start of the period.

======  ===========  ==========  ===========  ==============
Window  Beats        Pair        Rows of      Columns of
======  ===========  ==========  ===========  ==============
0       0 to 48      ``n - 4``   ``n-4``      block ``n-5``
1       49 to 97     ``n - 3``   ``n-3``      block ``n-4``
2       98 to 146    ``n - 2``   ``n-2``      block ``n-3``
3       147 to 195   ``n - 1``   ``n-1``      block ``n-2``
4       196 to 244   ``n``       ``n``        block ``n-1``
======  ===========  ==========  ===========  ==============

Window 4 is the first decode of pair ``n``, and it reads block ``n`` as it
arrived.

A decode of a pair below 0 does not take place, but its window keeps its
beats, so that the slots of section 4.3 are the same at start-up.

4.3 Arrival and egress slots
----------------------------

The slot rules are given in the following table. Each is evaluated in every
beat from counters and the window beat, and it depends on nothing but the
position in the frame.

=============  ===========================================================
Access         Slot
=============  ===========================================================
Arrival, D     the oldest complete tile row of decisions is written in the
               first beat in which its 32 D banks are free of decodes
Egress, D, G   tile row ``t`` of block ``n-5`` is read from D and G in the
               first beat from beat ``50 + 8t`` of period ``n``, and after
               the previous egress read, in which its 32 D banks are free
               of decodes and of the arrival
Arrival, G     the oldest complete tile row of signs is written in the
               first beat without an egress read
=============  ===========================================================

In the steady state the arrival writes D at most 8 beats after its tile row
is complete, and egress reads in beats 52 to 304 of period ``n``. Beat 304 is
reached only in the 286-beat period of block 7 of a frame, which egresses
block 2 of the frame. The last reads overlap window 0 of the next period,
which touches other blocks. The buffers needed, measured by ``make
schedule``, are two tile rows of decisions and two of signs in the arrival,
the one being assembled included, and 2.20 tile rows in egress when it sends
one host beat per beat, for which it has three.

5. Pipeline
===========

5.1 Round trip
--------------

The beats of issue ``q`` read in beat ``r`` are given in the following
table. ``yf_bch_hd_stc`` has a latency of 6 enabled cycles and drives its
outputs from its last register.

============  =================================================================
Beat          Work
============  =================================================================
``r - 1``     accesses of beat ``r``, macro registers
``r``         D reads
``r + 1``     macro outputs, bank select, read registers
``r + 2``     rotation, carry columns, decoder input register
``r + 8``     decoder outputs, result registers
``r + 9``     rotation of the row part into D (row write), column hold and
              column write registers
``r + 10``    column write of the tile column of issue ``q - 1``
============  =================================================================

Every access of D and G is found one beat ahead. ``yf_stc_win_timing``
applies the slot logic of its accesses to the next value of its state, and
each macro loads its enable, write strobe, address and, in D, the source of
its write data into registers of its own in every beat. A macro is enabled
in the next beat, whenever it comes, by its enable register and the beat.
Every access therefore reaches its macro in the same beat as it would
without the registers, and an assertion of ``yf_stc_win_timing`` checks in
every beat that the registered accesses equal those found from the state
of the beat.

The row write drives the macros from the result registers through the
rotation and the source select, with no register between, and the decisions
of the arrival reach D from its output register of the waiting tile row in
the same way. The signs of the arrival are registered at each G macro. A
tile row that completes in beat ``b`` can be written in beat ``b + 1``, so
the arrival hands over the sign tiles of the waiting tile row as they will
be after the beat, and each G macro loads them in the beat before its
write. The sign ring places a beat in the cycle in which the codeword
output register loads it, one beat ahead of the decision ring, and an
assertion of ``yf_stc_win_arrival`` checks that both rings place each beat
at the same units. The column write of tile
column ``u`` needs the results of issues ``u`` and ``u + 1``, because
columns ``16u + 14`` and ``16u + 15`` belong to components ``16u + 16`` and
``16u + 17``. The column hold register keeps the 14 other columns of issue
``u`` for one issue. The round trip, from the read of a tile to its write,
is 9 beats for a row and 11 to 13 beats for a column.

5.2 Registers outside the RAMs
------------------------------

The registers of the window outside the RAMs are given in the following
table. All of them are pipeline or accumulator registers that are read or
written in parallel.

=============================  ===============================  ==========
Registers                      Size                             Bits
=============================  ===============================  ==========
Sign delay                     6 beats of 8 x 128 signs, slot   6,288
                               valid bits and word index
Codeword output register       8 x 128 decisions and signs,     2,124
                               valid, pad position, block and
                               start per slot, beat length
Count stage                    parity and pad counts per slot   169
Arrival tile rows              2 tile rows of decisions and 2   32,640
                               of signs
Parity and pad counts          2 x 16 bits for each of 8        256
                               block positions
Ring half copies               one for each tile of both        65
                               fields, completion
Macro registers                enable, write, address and       1,743
                               source of 128 D macros, enable,
                               write and address of 32 G
                               macros, three rotations
G write data                   one tile of signs for each of    8,192
                               the 32 G macros
Read registers                 tile row and tile column         16,384
Carry columns                  2 columns of 512                 1,024
Result registers               16 words                         16,352
Column hold                    14 columns of 512                7,168
Column write register          one tile column                  8,192
Reject flags                   6 pairs of 512 components and    3,097
                               their write register
Final syndrome accumulators    2 sets of 512 x 32               32,768
Egress read stages             D and G tile row, checked tile   32,059
                               row, hand-over registers
Egress tile rows               3 tile rows of information bits  22,944
=============================  ===============================  ==========

The decoder input registers are the first stage of ``yf_bch_hd_stc``. The
reject flags of an issue are taken from the decoder outputs in the beat of
the result registers into a write register and written in the next cycle,
so the result registers hold the words alone. The write register ends
``yf_stc_win_decode``, so that the known-zero check is not followed by the
write decode of the flags in the same cycle. The egress tile
rows of the table are placed in ``yf_egress``.

5.3 Parameters
--------------

The schedule parameters are given in the following table. The checker of
section 11 takes them from the same values.

===========================  =======  ======================================
Parameter                    Value    Meaning
===========================  =======  ======================================
``STC_GROUP``                8        issues between breaks
``STC_GAP``                  2        beats of a break
``STC_WINDOW``               49       beats of a pair window
``STC_READ_TO_INPUT``        2        read beat to decoder input beat
``STC_WORD_LATENCY``         6        ``yf_bch_hd_stc`` latency
``STC_ROW_WRITE``            9        read to row write, beats
``STC_COLUMN_WRITE``         10       read of issue ``q`` to the write of
                                      tile column ``q - 1``, beats
``STC_HARD_BUFFERS``         8        D buffer positions
``STC_SIGN_BUFFERS``         7        G buffers
``STC_ARRIVAL_LAG``          8        last codeword beat to tile row ready
``STC_ARRIVAL_ROWS``         2        arrival tile rows of each field
``STC_EGRESS_START``         50       period beat of the first egress read
``STC_EGRESS_PITCH``         8        nominal beats between egress reads
``STC_EGRESS_ROWS``          3        egress tile rows
===========================  =======  ======================================

6. Visibility
=============

A read in beat ``b`` sees every write to the same word in a beat before
``b``. Because each decode ends its last write before the next decode reads,
the following rules hold, and they are the rules of the block-level model
``stc_dec_rx``.

- A decode of pair ``j`` sees every correction of every earlier decode, in
  the order of periods and, within a period, of pairs oldest first.
- The first decode of pair ``j`` sees block ``j`` as it left ``yf_ham_sd``.
- Egress of block ``j`` sees its final decisions, after the last decode of
  pair ``j + 1`` in window 0 of period ``j + 5``.
- Bits of the two zero rows and of block ``-1`` are zero and certain. A
  decode whose correction mask holds one of them has found a miscorrection,
  so the component is rejected and its word is written back as it was read.

The idealised schedule of the model is therefore exact, and no separate
exact-schedule model is needed. A pair is never decoded while a decode that
shares one of its blocks is in the pipeline, so no bit is corrected twice
from one stale read, and no two decodes write one bit in one beat.

7. Writes without a write mask
==============================

The macros have no write mask, so every D write stores a whole tile. Every
bit of a written tile belongs to a component of the writing decode, and the
tile holds the decoder's output for those bits. The output is the word that
was read with the corrected bits replaced, so uncorrected bits are written
back with the value they were read with. This is the masked write of the
interface specification, section 9.7, provided that no other write reaches
the tile between its read and its write.

That holds for every tile. A row tile is read and written by the same
issue, and a column tile is read by issue ``u`` and written with the results
of issues ``u`` and ``u + 1`` of the same decode. No other decode runs in
between, the arrival and egress never touch a block under decoding, and the
two parts of a column tile hold different components, so neither
overwrites a correction of the other. The channel signs in G are written
once and never corrected.

A component is also rejected by the window when its ``o_correct_mask`` has a
one in bits 0 to 511 and those bits are known zeros, which holds for
components 0 and 1 of every pair and for every component of pair 0. The
result register then takes ``o_word`` xor ``o_correct_mask``, which is the
word as read, the reject flag is set and the count is zero. The decoder
itself is not changed.

8. Flush, relock and history
============================

A flush (loss of lock, loss of signal, a mode change or
``CTRL.RX_SOFT_RESET``) clears the valid pipeline of ``yf_ham_sd``, the sign
delay, the fill pointer and waiting tile rows of the arrival, the issue
pipeline that drives the read, result, hold and write registers, the block
counters and the valid pipelines of ``yf_bch_hd_stc``. Every access that
has not yet taken place is cancelled, writes in flight included. RAM
contents are not cleared.

The three egress read stages run in every cycle and are not cleared, so a
tile row read before the flush is handed over in its fixed cycle, up to 4
cycles after ``i_flush``. They still need the reject flags and the
syndrome accumulators, which are therefore cleared in the first beat of the
next lock rather than by the flush. A lock cannot start earlier than the
cycle after the flush, and its first beat reaches the window one cycle
later again, after the last hand-over of the old lock has read them.

``yf_ham_sd`` must be cleared because a lock switch (a loss and a lock in
one cycle, interface specification section 9.2) would otherwise leave up to
6 x 8 codewords of the old lock inside it, and they would be assembled as
the start of block 0 and shift every later bit. The arrival counts its
positions from the frame start given by the framer, never from the
codewords it has received, and block 0 is the first block of the frame that
completed the lock.

The egress tile rows are not cleared. Egress reads a block in bursts and
sends one host beat per beat, so host beats whose last bits have been read
can still be waiting in them. In the run of section 11.2, 16 host beats
wait at a flush in beat 156 of period 18 and none at one in beat 137. These
host beats are complete in the sense of interface section 9.4 and leave
after the flush with their flags, within 15 beats. The one
host beat whose first bits have been read and whose last bits have not is
discarded. A stop of the receive direction discards the egress tile rows as
well.

Block ``-1`` is history. It is zero and certain, and it is never read or
written. The column reads of every decode of pair 0 are replaced by zeros,
and its column writes are dropped. Every read of a lock finds a word written
in the same lock, so contents of the old lock are never seen.

9. Fail flags
=============

A component fails when its last decode rejected it or when its final
syndrome or either parity row is non-zero as its block leaves. A rejection
by the window for a correction of a known zero (section 7) counts as a
rejection. A bit of row ``r`` and column ``c`` of block ``j`` lies in the row
component ``(j, r)`` and the column component ``(j + 1, c + 2)``. The rows
flagged are given in the following table.

=====================================  =====================  ================
Cause                                  Rows flagged           Complete after
=====================================  =====================  ================
Component ``(j, r)`` rejected in its   row ``r`` of block     window 0 of
last decode (pair ``j``, period        ``j``                  period ``j + 4``
``j + 4``)
Component ``(j, r)`` with a non-zero   row ``r`` of block     egress read of
final syndrome or parity               ``j``                  its tile row
Component ``(j + 1, c)``,              every row of block     window 0 of
``c`` = 2 to 479, rejected in its      ``j``                  period ``j + 5``
last decode
First block of a lock                  every row of block 0   lock
=====================================  =====================  ================

Every row of a block holds a bit of every column component, so the third
rule flags the whole block for one failed column component, whether or not
row components of the block failed. A component that passes its checks
holds no error or at least eight. A row component decoded into another
codeword therefore passes with its errors, and only the failed column
components through those errors flag its row. An error is left unflagged
only when its row component passes and every column component through its
wrong bits passed its last decode.

The third rule flags whole blocks near the threshold, which is a known
weakness of the rule. The flagged rows and the post-FEC BER of ``make
ber-stc BER_ARGS=--quick`` (fixed-point inner decoder, 37,888 counted rows
at each point) were measured with this rule and are given in the following
table.

======  ============  =============
Es/N0   Rows flagged  Post-FEC BER
(dB)
======  ============  =============
13.7    37,888        2.04e-3
13.8    37,888        5.81e-4
13.9    22,047        2.76e-6
14.0    3,595         1.10e-7
======  ============  =============

At 13.9 dB 58 % of the rows are flagged while 50 of 18.1 million
information bits are wrong, so a host beat is flagged far more often than
it holds an error. No row in error went unflagged in this run.

A component ``(j + 1, c)`` also holds bits of block ``j``, but its final
syndrome is known only when block ``j + 1`` leaves. Like the braided late
failure, it is charged to its own row ``c`` of block ``j + 1``. Components
with ``c`` of 0, 1 or 480 to 511 hold no information bits of block ``j``.

The reject flags of pair ``j`` are written by every decode of the pair and
kept after its last decode until egress of block ``j`` ends. The final check
uses 32-bit syndrome accumulators like those of the encoder. When egress
reads a tile row of block ``j - 1``, column ``c`` adds its 16 bits to the
accumulator of component ``(j, c + 2)``. When it reads tile row ``t`` of
block ``j``, the row bits complete components ``(j, 16t)`` to
``(j, 16t + 15)``. The two sets of 512 accumulators serve blocks of even and
odd index in turn, and an entry is cleared when it is completed. Every flag
of a tile row is complete when egress reads it, and it is handed to egress
with the tile row, 16 row flags and the block flag. Egress reads blocks in
order, so every column contribution is in before a row completes its
component.

The block flag is the OR of the reject flags of components 2 to 479 of
pair ``j + 1``, formed in the tile stage, and it is also set for every tile
row of the first block of a lock.

Egress also forms the corrected-bit counts of interface section 7.6 for the
staircase bits of each tile row it reads, from D and G of all 510 columns.
The Hamming parity and pad bits are final at the inner decoder, so their
counts are formed there. The parity bits of inner codeword ``w`` and its
pad bits belong to the block that holds staircase bit
``min(119w, 2088959)`` of the frame, which is block 7 for a codeword of pad
alone, and they are added with the egress read of tile row 31 of that block.

What the window hands to egress with each tile row read is given in the
following table.

========================  =======  ==============================================
Field                     Bits     Content
========================  =======  ==============================================
Information bits          7,648    columns 0 to 477 of the 16 rows, row by row
Row flags                 16       rules 1 and 2 of the table above
Block flag                1        rule 3, or the first block of a lock
Corrected ones, zeros     2 x 13   staircase bits of the tile row
Uncorrectable             5        row components that fail the final check
First tile row            1        tile row 0 of a block that starts a frame
========================  =======  ==============================================

10. Latency
===========

The budget from ``i_line_rx_llr`` to ``o_rx_tdata`` with the line valid in
every cycle is given in the following table. The window entry runs from the
first line beat of a host beat to the beat in which it leaves the egress
tile rows, one host beat per beat and no earlier than the beat after the
read of its last bits. It is the worst case over the 239 host beats of every
block of a frame, measured by ``make schedule``. The other entries are
allocations for the framer and egress designs.

==============================================  =======  ===========
Step                                            Cycles   Kind
==============================================  =======  ===========
Input register, realignment, pilot removal      6        allocation
Window, Hamming decoding included               1766     measured
Final check, flags and counts                   4        allocation
Host beat assembly and descrambler              12       allocation
Output register and RX FIFO                     4        allocation
Total                                           1792
Limit (line in to host out, staircase mode)     2304
Margin                                          512
==============================================  =======  ===========

The window entry ranges from 1735 to 1766 beats over the host beats of a
frame, and the egress read of the last bits of a host beat comes 1725 to
1765 beats after its first line beat. Both are fixed because every access
sits at a fixed beat.

11. Storage and checks
======================

11.1 Storage
------------

The macros are given in the following table, for the steady state of the
first lock of the ``make schedule`` run. Areas are those of the Liberty
files of the platform. Words used are the words that the buffers address.

=====  ====================  ======  ==============  ============  =================
Array  Macro                 Count   Words used      Area (um2)    Accesses per
                                     / provided                    macro and beat
=====  ====================  ======  ==============  ============  =================
D      ``fakeram7_64x256``   128     8192 / 8192     194,229       0.621
G      ``fakeram7_256x256``  32      7168 / 8192     88,060        0.226
Total                        160     15360 / 16384   282,289       0.542
=====  ====================  ======  ==============  ============  =================

The window uses 160 of the 320 macros allowed. D is sized by bandwidth,
because a decode beat needs 128 tiles, and 128 banks of 64 words hold the
eight buffer positions, 16 words of each bank per position. Every word is
used, because eight blocks are held for up to 11 beats of a period
(section 3.1). G is sized by capacity, because each of its tiles is written
once and read once. A shallower G macro would be busier but larger, and no 256-bit
shape is deeper than 256 words.

The braided window has 448 ``fakeram7_64x256`` macros that are idle in
staircase mode, with 28,672 words, more than the 15,360 used here. They
are not reused, because each braided bank joins five macros on one address,
and the staircase needs every 256-bit tile bank addressed on its own. Reuse
would need a separate address and data select per macro in the braided
window, and it would save the 282,289 um2 above in every instance.

11.2 Schedule checker
---------------------

``dv/model/yf_stc_win_check.py`` builds every tile access of the window from
the tables of sections 3 and 4 and the values of section 5.3. It covers
start-up, two whole frames and a flush 137 beats into period 18, a relock
3001 beats later, the same again with the flush 156 beats into period 18,
and a last relock with one more frame. Every flush cancels the accesses in
flight. The checker replays the accesses in beat order against RAM words
tagged with their writers. Its checks are given in the following table.
``--self-test`` also
runs deliberately broken copies of the schedule that must all fail, and the
checker exits 0 only if every check passes and every broken copy is caught.

==============  ===========================================================
Check           Rule
==============  ===========================================================
bank            at most one access per bank and beat
visibility      every decode read returns the last write of the same tile
                by the arrival or an earlier decode in model order, every
                G read returns the arrival of the same block, and every
                egress read returns the final write of the last column
                decode
merge           every D write stores the tile that its own decode read,
                with no write between, and every bit of a column tile
                comes from an issue whose results the write holds
ring            tiles that share a word never overlap in time, across the
                flush included, so an arriving block never overwrites a
                tile that egress has not read
pipeline        every write finds its results captured, and every decode
                ends within its window
registers       read, carry, result, column hold and column write registers
                are loaded before use and kept until their last use
buffers         arrival and egress hold no more tile rows than provided
periods         the five decodes fit the shortest period
flush           a flush delivers every host beat whose last bits egress has
                read, and no other host beat
==============  ===========================================================

It also reports the margins of the ring hand-off, the blocks held in D and
G, the period beats of the egress reads, and the host beats waiting in the
egress tile rows at each flush, from which the figures of sections 3.1,
4.3 and 8 are taken.

The broken copies move the row write or the column write by one beat, use
breaks of one beat, shorten the windows to 47 and 46 beats, drop the column
hold register, load the carry columns one beat early, start the periods 250
beats early, give D six or four buffer positions and G six buffers, let the
arrival write without waiting for free banks, start egress one window or one
period early, give the arrival one tile row buffer, read egress every six
beats into one buffer, make the word decoder one beat slower, clear the
egress tile rows at a flush, keep the host beat being assembled through a
flush, and hand the G buffer over by block. The broken copies run one
frame and the flush at beat 156 only.

The checker does not model data values, the decoders, cycles between beats,
the inside of ``yf_ham_sd`` and the egress, the clearing of ``yf_ham_sd`` at
a flush, or timing closure. It proves the schedule of this document.
``make schedule`` runs it with ``--self-test`` after the braided checker, on
two workers. Run alone with ``--self-test`` it took 37 to 45 s of wall time
on a shared machine.

12. RTL
=======

12.1 Modules
------------

The window is built from the modules given in the following table. The
modules count positions with counters and hold no divide or modulo
operator on a run-time value.

========================  ==================================================================
Module                    Content
========================  ==================================================================
``yf_stc_dec``            codeword register, lock, ``yf_ham_sd`` and the window
``yf_stc_win``            window top
``yf_stc_win_pkg``        constants, issue and access records, tile rotation, remainders
``yf_stc_win_arrival``    sign delay, codeword output register, assembly ring and fill
                          pointer, ring half copies, output registers, count stage,
                          parity and pad counts per block position
``yf_stc_win_timing``     periods, windows, issue pipeline, bank classes, waiting tile
                          rows, arrival and egress slots, accesses of the next beat,
                          pointer assertions
``yf_stc_win_banks``      128 D banks and 32 G banks with their access select, macro
                          registers and the rotation of the written tile lines
``yf_stc_win_decode``     read registers, rotation, carry columns, 16 ``yf_bch_hd_stc``,
                          known-zero reject, result, reject write, column hold and column
                          write registers
``yf_stc_win_final``      reject flags, egress read stages, syndrome accumulators, flags,
                          counts and hand-over registers
========================  ==================================================================

The D banks fall in four classes of 32 by block parity and tile row parity.
A row stream of the decodes takes one class and a column stream half of
both classes of its block parity, so the free banks of section 4.3 are
found from a four-bit vector of busy classes. The assembly ring holds two
tile rows and places the codewords of a beat at the fill pointer, which is
staircase bit ``n mod 16320`` of the frame, so a tile row lies at a fixed
position in its half. The pointer counts in units of 17 bits, a factor of
the codeword, tile row and ring lengths, so the placement rotates to 960
positions only. The parity and pad bits of a beat are counted in the
count stage after the codeword output register and added to their block
positions one beat later.

The ring half that holds the waiting tile row is the half of the last
completed tile row. The arrival keeps it in a register for each tile of each
field, loaded with the completion, so each select drives the 255 ring bits
of one tile. The hard tiles, the sign tiles and the number of the completed
tile row leave the arrival from registers, which load the values of the
next cycle from the next values of the rings, the half copies and the row
counter. Each output therefore carries its value in the same cycle as it
would without these registers. After a flush the sign tiles keep the signs
of a beat that the codeword output register held, until the next frame
overwrites them. No tile row is waiting then, so nothing is written from
them. The completion of a beat is found in the beat before from the
next values of the codeword output register and the fill pointer, and it is
handed to the timing module from a register. The macro registers of the
banks and these copies load equal values and carry the ``keep`` attribute,
so that synthesis does not join them into one register with the loads of
all.

12.2 Hand-over and latency
--------------------------

The window counts its beats in the cycles after a frame beat at the inputs
of ``yf_stc_dec``, so a window beat is the cycle of the codeword register.
A tile row is handed over 4 cycles after the cycle of its egress read
(D and G read, tile stage, check stage, hand-over registers), whatever the
gaps. The unit tests compare the beat of every egress read with the
schedule of section 4, and every tile row with the block-level model.

The latency of the window from the cycle of the frame beat at the inputs
of ``yf_stc_dec`` that brings the first bit of a tile row to the cycle of
its hand-over is given in the following table, with the line valid in
every cycle, measured by ``make test ONLY=stc_dec_awgn``.

===============================  ==================
Measure                          Cycles
===============================  ==================
First bit of a tile row          1738 to 1769
Last bit of a tile row           1729 to 1760
===============================  ==================

12.3 Pointer proof
------------------

``formal/stc_win`` proves the pointer assertions of
``yf_stc_win_timing`` without a bound. The harness drives the tile row
completions of the frame positions, lets reset, flush and relock happen in
any cycle, and states the period, window, arrival and egress state as
functions of the frame beat, with the egress read beats of the checker of
section 11.2 (``--egress-table``). The properties are that a decode touches
only blocks the arrival has completed and written, that egress reads a
block only after its last decode and the last decode of the next pair, that
the arrival reuses a D position or a G buffer only after egress has left
it, that a waiting tile row reaches D and G before its ring half is
reused, and that the accesses found one beat ahead for the macro registers
are the accesses of their beat. ``make formal`` runs it, by induction of
depth 24.
