.. ============================================================================
.. staircase_encoder.rst : staircase and inner encoder of the transmit path
.. ============================================================================

==================
Staircase encoder
==================

1. Design
=========

``yf_stc_enc`` encodes the staircase code of the interface specification,
section 5, and its Hamming(128,119) inner code. It takes one information row
pair (rows ``2p`` and ``2p+1`` of a block, 956 bits) per transfer and hands
out one coded word of eight inner codewords (1024 bits) per transfer. A frame
is 2048 row pairs in and exactly 2197 coded words out, so frames start on a
word boundary and the 2,584 pad bits fill the end of the last three words.

The encoder is a pipeline of four stages that all move together whenever the
spare output register is empty.

=====  ====================  ===================================================
Stage  Register              Work
=====  ====================  ===================================================
0      row pair in           slot schedule, information bits
1      coded row pair        row parities from the information and left parities
2      message word          gearbox of 68-bit units, 14 units a word
3      coded word            eight Hamming(128,119) encoders, output and spare
=====  ====================  ===================================================

The parity of component ``(i, r)`` is the XOR of the contribution of its
information bits and the contribution of its left part, column ``r-2`` of
``B(i-1)``. The left contributions are formed by partial-parity
accumulators. Every row pair that leaves stage 1 is folded into one 32-bit
accumulator per column with a Horner step, ``a = a x^2 + b[2p] x + b[2p+1]``
modulo ``g(x)``, so that after the last row pair of a block the accumulator
of column ``c`` holds the left part of component ``(i+1, c+2)`` up to a
fixed factor ``x^510``. At that fold the 510 accumulators are copied into a
shift register of 255 words of 64 bits, and the accumulators restart with
the next block. Stage 0 reads the head word for row pair ``p >= 1`` and
shifts by one word, so the head always holds columns ``2p-2`` and ``2p-1``.
Row pair 0 and every row of block 0 use a zero left part.

Both banks hold 16,320 bits and every bit of them changes with every row pair
that the pipeline moves. A one-port RAM cannot take the place of the shift
register, because all 510 values become final in the same cycle and the first
pair of them is needed two row pairs later. Every other store of the unit is
smaller than 4,096 bits, so the unit has no RAM macro.

2. Ports
========

The ports are given in the following table. Both streams follow the
AXI4-Stream rules, so a transfer takes place in a cycle in which valid and
ready are both high.

===================  =====  =====  ===========================================
Port                 Dir    Width  Function
===================  =====  =====  ===========================================
``i_clk``            in     1      core clock
``i_rst_n``          in     1      synchronous reset, active low
``i_run``            in     1      encoder runs, low clears it
``i_info_valid``     in     1      information row pair valid
``o_info_ready``     out    1      information row pair ready
``i_info``           in     956    information row pair
``o_coded_valid``    out    1      coded word valid
``i_coded_ready``    in     1      coded word ready
``o_coded``          out    1024   coded word, eight inner codewords
``o_coded_first``    out    1      coded word is word 0 of a frame
===================  =====  =====  ===========================================

Bit ``j`` of ``i_info`` is bit ``j`` of row ``2p`` for ``j < 478`` and bit
``j - 478`` of row ``2p+1`` otherwise. The row pairs of a frame arrive in
order, so bit ``j`` of row pair ``q`` of a frame (0 to 2047) is scrambled
information bit ``956*q + j`` of that frame.

Bit ``128*w + b`` of ``o_coded`` is bit ``v[b]`` of inner codeword ``w`` of
the word, so bit ``k`` of word ``q`` of a frame is FEC data bit
``1024*q + k``.

3. Operation
============

While ``i_run`` is low, every valid and the slot schedule are cleared,
``o_info_ready`` is low and ``o_coded_valid`` falls in the next cycle. The
first row pair transferred after ``i_run`` rises is row pair 0 of block 0
and of frame 0, and the code then runs on without a break. ``o_info_ready``
depends on ``i_run`` and registers only, and ``o_coded_valid`` on registers
only. ``o_coded`` and ``o_coded_first`` hold while ``o_coded_valid`` is high
and ``i_coded_ready`` is low.

Every cycle in which the pipeline moves offers one slot. A slot takes a row
pair, and is then counted as one word, or it empties the gearbox without a
row pair. The rules of the slots are given in the following table, with
the fill counting the 68-bit units that the gearbox holds.

==========================================  ===============================
Condition at the slot                       Slot
==========================================  ===============================
one of the three slots after row pair 2047  pad word, ``o_info_ready`` low
fill of 14 units                            full word, ``o_info_ready`` low
otherwise                                   row pair, ``o_info_ready`` high
==========================================  ===============================

A slot that offers a row pair and does not get one passes as an empty slot.
A row pair adds 15 units and a word takes 14, so one slot in every 15 takes
no row pair, and a frame takes 2048 row pair slots, 146 full word slots and 3
pad word slots.

4. Latency
==========

With ``i_coded_ready`` high, a row pair transferred in cycle ``t`` reaches
stage 1 in cycle ``t+2``, and the word that it completes is on ``o_coded`` in
cycle ``t+4``. While the output is held, the next word waits in the spare
register and the pipeline stops one cycle later. The unit therefore emits a
word in every cycle in which the output is taken and a row pair is offered
in every row pair slot.

5. Transmit path
================

``yf_ingress`` splits every host beat into two lanes of even and odd bits in
both modes. A staircase row pair takes 478 bits of each lane, and its bit
``j`` is bit ``floor(j/2)`` of lane ``j mod 2``, so the pair holds 956
consecutive scrambled information bits. The gearbox moves in steps of two
bits and forms one braided group or one row pair whenever its output
register is free. A staircase frame is 2048 row pairs from 1912 host beats.

``yf_txfrm`` keeps the coded words in the same ring of four slots as the
braided groups. A staircase word is written into the two lanes in
alternating units of 16 bits, so every beat reads 31 units of each lane,
and the first beat of a frame reads 27 units after the FAW. A frame is 2197
words in 2268 beats.

The transmit section of ``yf_top`` takes ``CTRL.MODE`` in the first cycle of
a run, as ``STATUS.TX_MODE`` does. Only the encoder of that mode runs, and
its coded stream goes to the framer. The clock of the other encoder stops 64
cycles after the start, once its low ``i_run`` has cleared it, and runs
again while ``i_rst_n`` is low or the transmit direction is stopped
(receive units, section 7.1).

6. Synthesis
============

The unit alone was synthesized at the slow corner with the unit
constraints, by ``make synth-one SYNTH_TOP=yf_stc_enc`` with a file list of
the package, the common cells and ``rtl/tx/yf_stc_enc.f``. The results are
given in the following table.

==================================  ==============
Figure                              Value
==================================  ==============
Cells                               119,550
Registers                           38,603
Area                                19,192 um2
RAM macros                          0
Setup slack, layout estimate        55 ps
Setup slack, netlist, slow corner   262 ps
Hold slack, netlist, fast corner    2.3 ps
==================================  ==============

The two accumulator banks account for 32,640 of the registers. The latest
path of the layout estimate runs from the fold enable to the accumulators,
whose load it drives.

7. Verification
===============

The unit tests ``stc_enc`` and ``stc_enc_stall`` (``make test``) compare
every coded word with the staircase model of ``dv/model``, with gaps on both
streams and stops inside a run. The top-level tests ``stc_frames``,
``stc_backpressure``, ``stc_underrun``, ``stc_reset_rst_n``,
``stc_reset_soft`` and ``tx_mode_change`` check the line of the staircase
mode and a change of mode between two starts against the transmit model.
