.. ============================================================================
.. receive.rst : units and internal interfaces of the receive direction
.. ============================================================================

==========================
Receive direction units
==========================

1. Design
=========

The braided receive direction is a chain of three units. ``yf_rxfrm`` finds
and tracks the frames, realigns the stream to the frame grid, removes the
FAW, the pad and the pilots and splits the FEC data into the two lanes.
``yf_brd_dec`` holds the braided window (``yf_brd_win``) with its soft
engines (``yf_siso``) and hard word decoders (``yf_bch_hd_word``), and hands
every decoded block row pair to ``yf_egress``. ``yf_egress`` merges the
lanes, descrambles, packs host beats, attaches the fail flags and buffers
the beats in the output FIFO.

Everything from the output of ``yf_rxfrm`` to the row hand-over advances only
on a frame beat (``beat`` below), so every decoder time is counted in beats.
The types and widths named here are in ``yf_pkg``.

In staircase mode (``CTRL.MODE`` 1) the framer searches for frames of 2268
beats and hands the FEC data on as inner codewords (section 5) instead of
lanes. ``yf_stc_dec`` holds the Hamming decoder ``yf_ham_sd`` and the
staircase window ``yf_stc_win``, and hands every decoded tile row of 16 block
rows to ``yf_egress`` (section 6). The alignment hysteresis, the pilot check,
the LOS timeout and the flush rules are those of the braided mode.

``yf_top`` sets the parameter ``STAIRCASE`` of ``yf_rxfrm`` to 1, so
``CTRL.MODE`` selects the frame search and with it the decoder that receives
data. The decoder of the other mode receives nothing. The egress and the
counters take the hand-over of whichever decoder offers one, so the rows that
a decoder read out before a mode change still reach the host and the
counters after it. With ``STAIRCASE`` at 0 the framer searches for braided
frames in both modes. The parameter defaults to 1, and no build sets it to
0.

2. Framing to decoder
=====================

``yf_rxfrm`` drives the signals given in the following table. All of them are
registers.

=====================  ====================  ========================================
Signal                 Type                  Meaning
=====================  ====================  ========================================
``o_beat``             logic                 a frame beat of the locked frame grid
``o_beat_first``       logic                 with ``o_beat``, beat 0 of a frame
``o_lane_llr``         ``brd_lane_llr_t``    lane LLRs of the beat
``o_flush``            logic                 one-cycle pulse, discard all rows
=====================  ====================  ========================================

``o_lane_llr[l][j]`` is the LLR of FEC data bit ``f0 + 2*j + (l xor (j mod 2))``
of the frame, where ``f0`` is the first FEC data bit of the beat (section 3.2
of the interface specification). ``f0`` is a multiple of 4, so this follows
the lane rule of section 4.3 of the interface specification. Beat 0 of a frame carries 80 LLRs per lane in
``j`` = 0 to 79 and every other beat 496. Entries beyond them are zero.

``o_beat`` is high only while locked in braided mode, for every beat of
every frame from the frame whose FAW completed the lock. Frame beats of the
old lock that have not been presented when a loss is decided are dropped, because ``o_flush`` must
come before the first beat of the next lock.

The framer also drives the status and event outputs given in the following
table. Events are one-cycle pulses.

=======================  ======================================================
Signal                   Meaning
=======================  ======================================================
``o_locked``             level, high while locked
``o_los``                pulse, LOS declared
``o_lock_event``         pulse, lock reached
``o_lock_loss_event``    pulse, lock lost by FAW misses or by LOS
``o_frame_event``        pulse, an expected frame start checked while locked
=======================  ======================================================

The first ``o_beat`` after a lock always has ``o_beat_first`` set. ``o_flush`` is raised on every loss of lock, LOS,
stop of the receive direction and mode change, and no ``o_beat`` comes in
the same cycle.

3. Decoder to egress
====================

``yf_brd_dec`` drives the signals given in the following table, once per
slot. ``o_row_valid`` of row ``R`` is high five cycles after the cycle of the
D and G read in beat 3 of slot ``R + 104`` (braided window specification,
sections 9 and 10), whether or not the cycles between carry beats, because
the final check and the counts after the read run on cycles. A row whose D
and G read took place before a flush is still handed over, with its flag and
counts, up to five cycles after the flush. The egress delivers the host beats
that such a row completes and discards only the incomplete one (section 4).

=======================  ====================  ========================================
Signal                   Type                  Meaning
=======================  ====================  ========================================
``o_row_valid``          logic                 a block row pair leaves the window
``o_row_first``          logic                 with ``o_row_valid``, frame row 0
``o_row_info``           ``brd_row_info_t``    information bits of the row pair
``o_row_fail``           logic                 the row of either lane failed
``o_row_ones``           ROW_COUNT_W bits      corrected ones of the row pair
``o_row_zeros``          ROW_COUNT_W bits      corrected zeros of the row pair
``o_row_uncorrectable``  SLOT_COUNT_W bits     back components failing the final check
=======================  ====================  ========================================

``o_row_info[l][111*i + c]`` is the final decision of column ``c`` (0 to
110) of row ``i`` (0 to 15) of the block row of lane ``l``. Frame row ``s``
(0 to 287) holds scrambled information bits ``3552*s`` to ``3552*s + 3551``
of its frame, bit ``3552*s + 2*m + l`` being ``o_row_info[l][m]``.

``o_row_fail`` follows the row rule of interface section 9.5, including the
rows ``R0`` to ``R0+20`` of a lock. Corrected ones are the bits of the 16 x
128 array of each lane whose final decision is 1 and whose channel LLR is
zero or positive, and corrected zeros those whose final decision is 0 and
whose channel LLR is negative.

4. Egress to host
=================

``yf_egress`` takes the row pairs in order. Host beat ``b`` (0 to 998) of a
frame is information bits ``1024*b`` to ``1024*b + 1023``, xored with the
scrambler sequence of interface section 3.4. It is complete when its last row
pair has arrived, and it is flagged when any row pair holding its bits is
flagged. After ``i_flush`` the egress discards every incomplete host beat and
waits for the next ``o_row_first``.

The gearbox of each mode forms its host beat in the cycle that sends it. The
descrambler works on it in the same cycle, and the output FIFO registers the
result at its input (``in_entry_r``) together with its flag, so a host beat
that finds the FIFO empty and ``i_rx_tready`` high is valid on
``o_rx_tdata`` 2 cycles after it is sent. The FIFO holds 64 host beats, of
which the head and skid registers hold 2 and the RAM up to 62. A beat skips
the RAM when the RAM is empty and the registers have room. A beat that finds
64 beats held is dropped, and the next beat taken is flagged (interface
section 9.6).

The RAM stores each 1025-bit entry in the columns given in the following
table.

=========  =============================  ==============================
Column     Entry bits                     Storage
=========  =============================  ==============================
0 to 15    ``64*c`` to ``64*c + 63``      one ``fakeregfile_64x64`` each
16         1024, the flag                 64 registers
=========  =============================  ==============================

Every column has its own read enable, read address, write enable and write
address registers, and the input register drives the write data, so no
macro pin is driven by logic and no register drives the pins of two macros.
The port registers are loaded one cycle ahead from the next values of the
counts and addresses. The RAM is read in every cycle in which it holds a
word, and the read counts only when the word has room in the registers.
Every beat taken is written, and the write address moves on only when the
beat did not skip the RAM, which leaves a free word to be written again.
Synthesis joins registers that are equal from reset on, so the flow keeps
them apart for ``yf_egress`` (``tools/README.rst``).

The proof ``formal/fifo_order/egress_fifo_order.sby`` (``make formal``)
takes the FIFO at a depth of 8 with 2 data bits and every column in
registers. It proves that ``o_rx_tvalid`` follows the count of beats taken
and not yet transferred, which holds the latency of 2 cycles into an empty
FIFO, that a beat is dropped exactly when the FIFO holds its depth, that the
next beat taken after a drop is flagged, and that every beat leaves in order
with its data and flag.

5. Framing to the inner decoder
===============================

5.1 Codeword outputs
--------------------

In staircase mode ``yf_rxfrm`` drives the codeword outputs given in the
following table in place of ``o_beat``, ``o_beat_first`` and ``o_lane_llr``,
which stay low. All of them are registers. The status, event and flush
outputs of section 2 keep their meaning.

=====================  ==================================  ========================================
Signal                 Width                               Meaning
=====================  ==================================  ========================================
``o_words_valid``      ``HAM_WORDS``                       slot ``s`` holds a codeword
``o_words_index``      15                                  frame codeword number of slot 0
``o_words_llr``        ``HAM_WORDS x HAM_N x LLR_W``       LLR ``b`` of the codeword in slot ``s``
=====================  ==================================  ========================================

``o_words_llr[s][b]`` is the LLR of bit ``v[b]`` of inner codeword
``o_words_index + s`` of the frame, which is FEC data bit
``128*(o_words_index + s) + b`` (interface specification, section 5.4). The
message bits of the zero pad, bits 34 to 118 of codeword 17554 and bits 0 to
118 of codewords 17555 to 17575, carry +15, because the receiver knows them.
The channel LLRs of the pad are not passed on. The outputs connect to the
codeword inputs of ``yf_stc_dec`` of the same names, which pass them to
``yf_ham_sd`` without a change.

5.2 Gearbox
-----------

``yf_rxfrm_words`` cuts the FEC data of every frame beat into codewords.
Each beat places the codewords that it completes in slots 0 upwards, in
codeword order, and sets ``o_words_valid`` for exactly these slots. A
codeword that straddles two beats leaves with the second. The LLRs of a slot
without its valid bit are not specified.

Codeword boundaries fall on multiples of 32 data bits, so the part of a
codeword carried over from the previous beat is 0, 32, 64 or 96 LLRs long,
and it shrinks by 32 with every beat. The number of codewords of frame beat
``k`` is given in the following table. A frame holds 17,576 codewords, and
the last beat completes codeword 17575 with no part left over.

============================  ============  ===================
Frame beat ``k``              Carried over  Codewords completed
============================  ============  ===================
0                             none          6
``k mod 4`` = 1               96            8
``k mod 4`` = 2               64            8
``k mod 4`` = 3               32            8
``k mod 4`` = 0, ``k > 0``    0             7
============================  ============  ===================

No beat completes more than eight codewords, so the gearbox never holds a
codeword back and needs no flow control. The codewords of a frame beat leave
in the cycle in which ``o_beat`` would carry that beat in braided mode,
11 cycles after the cycle of the line beat that completes the frame beat
(the latency that the ``rxfrm`` tests of ``make test`` measure). The
gearbox adds one register stage beside the lane split, so both modes have
the same latency. Beat 0 of every frame restarts the gearbox, so the first
codewords after a lock, a loss or a flush need no state of the old lock.

6. Staircase decoder to egress
==============================

6.1 Decoder ports
-----------------

``yf_stc_dec`` holds ``yf_ham_sd`` and the staircase window ``yf_stc_win``.
Its inputs are the codeword outputs of ``yf_rxfrm`` (section 5.1) and the
framer's ``o_flush``. It has the ports given in the following table.

==========================  ===================================  ==================================================
Port                        Type                                 Meaning
==========================  ===================================  ==================================================
``i_words_valid``           ``HAM_WORDS`` bits                   from ``o_words_valid``
``i_words_index``           ``HAM_WORD_INDEX_W`` bits            from ``o_words_index``
``i_words_llr``             ``HAM_WORDS x HAM_N x LLR_W`` bits   from ``o_words_llr``
``i_flush``                 logic                                from ``o_flush``
``o_tile_valid``            logic                                a tile row of 16 block rows leaves the window
``o_tile_first``            logic                                with ``o_tile_valid``, tile row 0 of the first
                                                                 block of a frame
``o_tile_info``             ``stc_tile_info_t``                  information bits of the tile row
``o_tile_row_fail``         ``STC_TILE`` bits                    flag of each of the 16 block rows
``o_tile_block_fail``       logic                                every row of the block is flagged
``o_tile_ones``             ``STC_TILE_COUNT_W`` bits            corrected ones counted with the tile row
``o_tile_zeros``            ``STC_TILE_COUNT_W`` bits            corrected zeros counted with the tile row
``o_tile_uncorrectable``    ``STC_TILE_FAIL_W`` bits             row components failing the final check
==========================  ===================================  ==================================================

A frame beat of the locked grid is a cycle with any bit of
``i_words_valid`` set, and beat 0 of a frame is the one whose
``i_words_index`` is 0. The window counts every time in these beats.

6.2 Tile rows
-------------

The window hands over tile row ``t`` (0 to 31) of block ``j`` once, after
the final decisions of its 16 block rows ``16t`` to ``16t+15`` are known
(staircase window specification, sections 4.3 and 9). ``o_tile_valid`` is
high at most once per frame beat and a fixed number of cycles after the
egress read of the window, so the hand-over of every tile row sits at a
fixed frame beat. Tile rows leave in block order and, within a block, in
tile row order. ``o_tile_first`` marks tile row 0 of a block that is the
first of its frame, which the first tile row after a lock always is.

``o_tile_info[478*i + c]`` is the final decision of ``B(j)[16t + i][c]``
for ``c`` from 0 to 477, which is scrambled information bit
``244736*(j mod 8) + 478*(16t + i) + c`` of its frame (interface
specification, section 5.3). A block holds 239 host beats, so every block
starts a host beat, and a tile row completes 7 or 8 host beats.

``o_tile_row_fail[i]`` flags block row ``16t + i`` and ``o_tile_block_fail``
flags every row of block ``j``, as given in the table of interface section
9.5. The counts follow interface section 7.6. They cover the 16 x 510
staircase bits of the tile row, and with tile row 31 of a block also the
parity and pad bits of the inner codewords that belong to the block.

6.3 Egress in staircase mode
----------------------------

Host beat ``b`` (0 to 1911) of a staircase frame is scrambled information
bits ``1024*b`` to ``1024*b + 1023``, xored with the scrambler sequence of
interface section 3.4. It is complete when the tile row holding its last bit
has been handed over, and it is flagged when a row holding any of its bits
is flagged. ``yf_egress`` keeps up to three tile rows. While a lock runs,
the host beats that a tile row completes leave as one burst of consecutive
cycles, which starts a number of cycles after the hand-over that depends on
the position of the tile row in the frame alone. Host beat ``b`` therefore
leaves in the frame beat of the hand-over of its tile row plus a number of
cycles ``c(b)`` of its own, whatever the line gaps and the error load
(interface section 9.6). The egress needs no handshake with the window,
because without line gaps the bursts leave exactly as one host beat per
frame beat would, and at that rate the window schedule keeps at most 2.20
tile rows waiting (staircase window specification, section 4.3). With the
line valid in every cycle, host beats leave 1,754 to 1,785 cycles after the
line beat of their first bit (``make test ONLY=stc_rx_full_rate``).

The egress takes the frame beats from the input given in the following
table.

====================  ===================  ==================================================
Port                  Type                 Meaning
====================  ===================  ==================================================
``i_words_valid``     ``HAM_WORDS`` bits   the ``o_words_valid`` of ``yf_rxfrm``, any bit set
                                           marks a frame beat at the decoder inputs
====================  ===================  ==================================================

Left unconnected, ``i_words_valid`` is all ones and every cycle counts as a
frame beat.

After ``i_flush`` every complete host beat still leaves with its flag, at
one per cycle because no frame beats follow, the host beat being assembled
is discarded, and the egress waits for the next ``o_tile_first``. A stop of
the receive direction discards the tile rows as well.

6.4 Staircase gearbox
---------------------

``yf_egress_stc`` cuts the tile rows into host beats. A tile row of 7648
bits and a host beat are both whole numbers of 32-bit words, 239 and 32.
Each word is given a flag on arrival, the OR of the flags of the one or two
block rows that it touches and of ``o_tile_block_fail``. The flag of a host
beat is the OR of the flags of its 32 words, which is the rule of section
6.3.

An accepted tile row waits in one of two slots until the stream register
takes it. The stream holds the last 31 words of the previous tile row ahead
of the 239 new words and moves down by one host beat with every beat sent.
A shifter of five stages, driven by a registered offset, takes the 32 words
of the host beat from the lowest 63 words of the stream. A tile row
completes seven host beats, or eight when 17 or more words of the previous
one are left over. The next tile row enters the stream in the cycle that
sends the last host beat of the one before, so its burst can follow that
one in the next cycle. The stream and both slots make the three
tile rows of section 6.3. The schedule of the window keeps fewer than three
tile rows waiting, and an assertion reports a tile row that arrives while
three are held, which would be lost.

A tile row is handed over 5 cycles after its frame beat at the decoder
inputs (codeword register, egress read and 4 cycles of hand-over, section
6.2), in the hand-over slot of that beat, which a delay line of 5
registers on the frame beat gives. The burst of a tile row starts ``w + 2``
cycles after its hand-over slot, where the wait ``w`` is the number of host
beats that a sender of one host beat per frame beat would still hold in
that slot. A backlog register follows that sender. It adds the seven or
eight host beats of every tile row taken and counts down by one in every
hand-over slot, and its value in the hand-over slot of a tile row is the
wait of that tile row. The wait is loaded into a countdown that goes with
the tile row into its slot and then into the stream, and the burst starts
when the countdown of the stream has run out.

The wait counts frame beats, not cycles, so it follows from the hand-over
beats alone, which the window schedule repeats in every frame. A line gap
adds cycles between two hand-overs and moves their bursts apart, so bursts
that do not meet without gaps never meet with them, and the tile rows
waiting stay within the two slots.

Before the first tile row of a lock, and from a flush to the first tile
row of the next lock, every cycle is a send slot, because no frame beats
follow a flush. Assertions report a tile row taken outside a hand-over slot
while a lock runs, a tile row of a running lock that enters the stream
after its first send slot, and a burst that stops before its last host
beat.

The first tile row of a frame restarts the count of words, which discards a
host beat left incomplete by a flush, and marks its first host beat for the
descrambler. A block is 239 host beats, so every block starts and ends on a
host beat boundary.

The braided gearbox and ``yf_egress_stc`` feed one descrambler and the
output FIFO of section 4. The host beat of the gearbox that offers one is
taken, because a decoder still hands over the rows that it read before a
mode change. The two never offer in one cycle, since the decoder of the new
mode needs a lock and several blocks before its first hand-over.

The acceptance rules are given in the following table.

=======================================  ======================================
Case                                     Tile row taken
=======================================  ======================================
``o_tile_first``                         yes, and a frame starts
continuing the frames under way          yes
continuing, up to 16 cycles after a      yes, it was read out before the flush
flush
continuing, later after a flush          no
any, within 8 cycles after a start       no, it was read out before the stop
=======================================  ======================================

The window hands a tile row over 4 cycles after its egress read, so the
16 cycles after a flush leave a margin. With an empty stream and an empty
output FIFO, the first host beat of a tile row is valid on ``o_rx_tdata`` 4
cycles after ``o_tile_valid`` (``make test ONLY=egress_stc``). The tile row
stream of the unit test is written by ``dv/unit/yf_egress/gen_stc_vectors.py``
from random information bits, the scrambler of the model and random row and
block flags. It holds a flush in the middle of a block with tile rows after
it, a stop, and tile rows that must be discarded, and the test compares
every host beat and flag that leaves the FIFO. Every cycle of this stream
but the flush, stop and gap cycles is a frame beat.

``egress_stc_line`` and ``egress_stc_gaps`` drive one lock of three frames
whose tile rows are handed over in the frame beats of the window schedule
(``dv/model/yf_stc_win_check.py``), without line gaps and with a gap after
10 percent of the frame beats. With ``i_rx_tready`` high, every host beat
must leave ``D`` frame beats after the hand-over slot of the tile row that
completes it, plus a number of cycles that is the same for its position in
all three frames. ``D`` is one number for all positions, and every ``D``
from 0 to 31 is tried. A host beat that leaves ahead of the frame beat
ends the search. The results are given in the following table, with the
cycles counted from that frame beat to the host beat on ``o_rx_tdata``.

=======  ======  ==========  ===============  ===========  ==========  ====================================
Test     Seed    Line gaps   ``D`` passing    Cycles       Positions   Make target
                                                           varying
=======  ======  ==========  ===============  ===========  ==========  ====================================
line     1       none        0 to 4           4 to 19      0           ``make test ONLY=egress_stc_line``
gaps     1       10 percent  0                4 to 19      0           ``make test ONLY=egress_stc_gaps``
=======  ======  ==========  ===============  ===========  ==========  ====================================

Without line gaps any ``D`` up to 4 passes, because every cycle is a frame
beat. At the top level ``stc_rx_clean_gaps`` drives five frames with a
line gap after 10 percent of the line beats and measures every host beat
from the egress read of its tile row in the model. All 1,912 positions
keep their cycles at 0 frame beats after the egress read, and leave 20 to
35 cycles after it on the host interface (``make regress
ONLY=stc_rx_clean_gaps``).

7. Clock gates
==============

7.1 Idle decoder
----------------

Only the decoder of ``CTRL.MODE`` receives data, so ``yf_top`` clocks each
decoder through its own ``yf_idle_gate``, which holds one ``yf_clk_gate``.
The gate of a decoder is open while its mode is selected, while ``i_rst_n``
is low and while the receive direction is stopped. It stays open for
``HOLD_CYCLES`` (64) cycles after the last of these conditions ends and then
closes. The gates of both directions are given in the following table.

==================  ==============  ===============================================
Gate                Clocks          Open while
==================  ==============  ===============================================
``u_brd_dec_gate``  ``u_brd_dec``   ``CTRL.MODE`` is 0, in reset or receive stopped
``u_stc_dec_gate``  ``u_stc_dec``   ``CTRL.MODE`` is 1, in reset or receive stopped
``u_brd_enc_gate``  ``u_brd_enc``   braided run, in reset or transmit stopped
``u_stc_enc_gate``  ``u_stc_enc``   staircase run, in reset or transmit stopped
==================  ==============  ===============================================

A mode change reaches the decoder of the old mode as a flush two cycles after
``CTRL.MODE`` changes. The rows and tile rows read before the flush are
handed over within 16 cycles of it, and the engines are reset by it, so the
decoder is empty long before its gate closes. A change back opens the gate in
the cycle in which ``CTRL.MODE`` changes, two cycles ahead of the flush from
the framer. The decoder then starts from the state that this flush leaves,
as it did while it was clocked all the time. The hold after a reset covers
the registered engine resets inside the decoders, which follow
``i_rst_n`` by one cycle.

The transmit encoders are gated in the same way. The mode is the one taken
at the transmit start, and a stopped run clears the encoder of the other
mode before its gate closes.

Nothing changes at the ports. Assertions in ``yf_top`` report a frame beat,
a codeword or a hand-over at a decoder in a cycle in which its gate is
closed, a transfer at a gated encoder, and a closed gate while ``i_rst_n``
is low or its direction is stopped.

7.2 Engine stages
-----------------

The soft engines (``yf_siso``) run on a clock gated by their pipeline
enable. In ``yf_ham_sd`` and ``yf_bch_hd_stc`` the data registers of every
pipeline stage sit behind a clock gate of their own, whose enable is the
load of that stage, the pipeline enable together with the valid bit of the
word that enters the stage. This keeps every register value as it was with
register enables. The valid pipelines keep their enables and their reset.
