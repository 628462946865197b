.. ============================================================================
.. staircase_decoder.rst : staircase component and inner code decoders
.. ============================================================================

==============================
Staircase decoder engines
==============================

1. Design
=========

The staircase receive path has two decoding engines. ``yf_ham_sd`` follows
the framer and Chase-decodes eight Hamming(128,119) inner codewords per
enabled cycle. The staircase window then runs 16 instances of
``yf_bch_hd_stc``, each of which decodes one BCH(1022,990) component per
enabled cycle with a fixed latency. Both codes are those of the interface
specification, section 5.

Both engines are fully pipelined. Every register moves only when
``i_enable`` is high, so a stall of the receive datapath stretches the
latency in cycles and changes nothing in enabled cycles. Only the valid
pipeline is reset. The data registers of each stage are clocked through a
clock gate (``yf_clk_gate``) whose enable is the load of the stage, so they
carry no register enable.

2. Component word decoder
=========================

2.1 Structure
-------------

``yf_bch_hd_stc`` registers the word, computes the syndromes ``S1``, ``S3``
and ``S5`` and the two parities with constant XOR trees, solves the error
locator in ``yf_bch_hd_t3`` and decodes up to three locators into a
correction mask. It is parameterised like the braided decoder and builds
over GF(2^10) with x^10+x^3+1 for the staircase and over GF(2^4) for the
proof. Bit ``k`` of the word is ``v[k]``, and an error in bit ``k`` has the
locator ``alpha^(N-1-k)``.

2.2 Decoding rules
------------------

The decoder forms ``S1 = v(alpha)``, ``S3 = v(alpha^3)`` and
``S5 = v(alpha^5)`` of the received word, the parity ``pe`` of the bits with
even ``k`` and the parity ``po`` of the bits with odd ``k``. The outcome is
given in the following table, where ``w`` is the number of errors of the
locator.

=========================================  =================================
Condition                                  Outcome
=========================================  =================================
``S1``, ``S3``, ``S5``, ``pe``, ``po`` 0   success, count 0, nothing changed
``S1 = S3 = S5 = 0``, ``pe`` or ``po`` 1   fail
no locator of ``w <= 3`` errors fits the   fail
syndromes
a root of the locator outside bits 0 to    fail
``N-1``, or fewer distinct roots among
them than ``w``
corrected bits with even ``k`` of a        fail
parity other than ``pe``, or with odd
``k`` of a parity other than ``po``
otherwise                                  the ``w`` bits are flipped, count
                                           ``w``
=========================================  =================================

The locator is that of the fewest errors consistent with ``S1``, ``S3`` and
``S5``, which is unique because the BCH code has a designed distance of 7.
For ``N = 1022`` the only non-zero field element that is no locator is
``alpha^1022``. On a fail the word leaves unchanged, the correction mask is
zero and the count is zero.

The code has a minimum distance of 8, because it is the even-weight subcode
of a BCH code of distance 7. Every pattern of up to three errors is
therefore corrected. A pattern of four errors is never miscorrected: a
locator of at most three errors with the same syndromes would differ from
it by a BCH codeword of weight 7, whose odd weight breaks one of the two
parity rules. Patterns of five or more errors can be miscorrected.

2.3 Locator solution
--------------------

With ``D = S1^3 + S3`` and ``A = S1^5 + S5``, the direct solution for three
errors shifted by ``Y = X + S1`` becomes ``Y^3 + (A/D) Y + D = 0``. ``D = 0``
leaves at most one error, ``X = S1``, which fits only when ``A = 0``. For
``D != 0`` the cubic must have three distinct roots. A root ``X = 0`` marks a
locator of degree two and is dropped. The roots come from constant tables,
because an evaluation of the locator at all 1022 bit positions with
constant multipliers needs a network of 30-input XORs at every position.

* ``A != 0``: ``Y = lambda Z`` with ``lambda = sqrt(A/D)`` gives
  ``Z^3 + Z + c = 0``, ``c = D^(5/2) A^(-3/2)``. A 1024-entry table gives two
  roots ``z1`` and ``z2`` when there are three, and the third is
  ``z1 + z2``.
* ``A = 0``: ``Y^3 = D`` has three roots when ``D`` is a cube, namely a
  cube root ``beta`` from a table, ``beta omega`` and ``beta omega^2`` with
  ``omega = alpha^341``.

A last table gives for each locator whether it lies inside the word and
whether its bit ``k`` is even, for the parity rule.

2.4 Pipeline and latency
------------------------

The stages are given in the following table. The latency is 6 enabled
cycles (``LATENCY`` in ``yf_bch_hd_stc``). The solver decodes the locators
into the correction mask ahead of its last register, so ``o_word`` is driven
from that register and the word delay through one XOR, and the other
outputs are driven from registers alone.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      input word register
2      syndromes and parities
3      ``S1^3``, ``S1^5``, ``D`` and ``A``
4      tables of ``A^(-3/2)``, ``D^(-1/2)`` and the cube root of ``D``
5      ``c``, ``lambda`` and the table of the roots of ``Z^3 + Z + c``
6      locators ``X``, their position and parity tables, decision,
       correction mask
out    correction of the word
=====  ===================================================================

2.5 Ports
---------

The ports of ``yf_bch_hd_stc`` are given in the following table. The
parameters are ``M`` (10), ``POLY`` (``11'h409``) and ``N`` (1022).

==================  =====  =========  ===================================
Port                Dir    Width      Description
==================  =====  =========  ===================================
``i_clk``           in     1          core clock
``i_rst_n``         in     1          synchronous reset, active low
``i_enable``        in     1          pipeline advances only when high
``i_valid``         in     1          ``i_word`` holds a word
``i_word``          in     ``N``      received word, bit ``k`` is ``v[k]``
``o_valid``         out    1          outputs hold a decoded word
``o_word``          out    ``N``      corrected word, ``i_word`` on a fail
``o_correct_mask``  out    ``N``      bits that the decode changed
``o_fail``          out    1          decode failed
``o_count``         out    2          errors corrected, 0 to 3
==================  =====  =========  ===================================

3. Inner code decoder
=====================

3.1 Decoding rules
------------------

``yf_ham_sd`` decodes ``HAM_WORDS`` (8) codewords per enabled cycle, each
with its own valid bit. For every codeword the rules below apply.

1. An LLR of -16 is taken as -15. The hard decision ``y[b]`` is 1 when LLR
   ``b`` is negative, so a zero LLR decides 0. The reliability ``a[b]`` is
   the magnitude of LLR ``b`` (0 to 15).
2. The four least reliable positions ``L0`` to ``L3`` are those with the
   smallest ``a[b]``, ties going to the lower position ``b``. ``L0`` is the
   least reliable.
3. Test pattern ``p`` (0 to 15) flips ``L_i`` for every bit ``i`` set in
   ``p``. Its syndrome ``s`` is ``H`` times ``y`` with the flips, bit ``i``
   of ``s`` being row ``i``. If ``s = 0`` the candidate is ``y`` with the
   flips. If ``s`` equals a column ``h[j]``, the candidate is ``y`` with the
   flips and bit ``j`` toggled, so a flipped ``j`` is toggled back.
   Otherwise the pattern gives no candidate.
4. The metric of a candidate is the sum of ``a[b]`` over the positions
   where it differs from ``y``. The decision is the candidate with the
   smallest metric, ties going to the lowest ``p``.
5. If no pattern gives a candidate, the output is ``y`` and ``o_fail`` is
   set.

The caller replaces the LLRs of pad bits with +15 before decoding, and the
decoder knows nothing of the frame.

3.2 Pipeline and latency
------------------------

The stages are given in the following table. The latency is 6 enabled
cycles (``LATENCY`` in ``yf_ham_sd``). The flips are decoded and applied
ahead of the last register, so the outputs are driven from registers alone.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      hard decisions and reliabilities
2      four least reliable positions of each group of 16, syndrome of ``y``
3      four least reliable positions of each half
4      ``L0`` to ``L3``, pattern syndromes and flip metrics
5      candidate bit ``j`` and metric of every pattern
6      smallest metric, flip decode and decided word
=====  ===================================================================

3.3 Ports
---------

The ports of ``yf_ham_sd`` are given in the following table. ``W`` is
``HAM_WORDS`` and ``n`` is ``HAM_N`` (128).

===============  =====  =================  ================================
Port             Dir    Width              Description
===============  =====  =================  ================================
``i_clk``        in     1                  core clock
``i_rst_n``      in     1                  synchronous reset, active low
``i_enable``     in     1                  pipeline advances only when high
``i_valid``      in     ``W``              codeword ``w`` is present
``i_llr``        in     ``W x n x LLR_W``  LLR ``b`` of codeword ``w``, two's
                                           complement
``o_valid``      out    ``W``              codeword ``w`` is decoded
``o_word``       out    ``W x n``          decided codeword bits
``o_fail``       out    ``W``              no test pattern gave a codeword
===============  =====  =================  ================================

4. Verification
===============

The unit tests ``bch_hd_stc`` and ``bch_hd_stc_stalls`` (``make test``)
compare ``yf_bch_hd_stc`` with vectors of the reference model, which is
cross-checked with galois. ``ham_sd`` and ``ham_sd_stalls`` compare
``yf_ham_sd`` with the model of section 3.1.

``make formal`` proves on a shortened (14,2) instance over GF(2^4) with
x^4+x+1 (``formal/bch_t3_gf16``) that every pattern of up to three errors on
any codeword is corrected with the right mask and count, and that every
pattern of four errors is flagged and leaves the word unchanged. GF(2^4) has
cube roots of unity like GF(2^10), so the ``A = 0`` path is taken, and
``alpha^14`` is the one locator outside the word, as ``alpha^1022`` is for
the staircase component. The proof runs with the stage clock gates of the
decoder and both clock phases, bounded at depth 22 (11 clock cycles), which
covers the reset cycle and the latency of six cycles with constant inputs,
and holds ``i_enable`` high.

``formal/bch_t3_stall`` proves on the same instance that ``yf_bch_hd_t3``,
with free stalls and free neighbouring words, gives every word the locators
of its own error, or flags it, after four enabled cycles. It is bounded at
depth 10, which covers the latency and five stalls. The delay line and
syndrome registers of ``yf_bch_hd_stc`` are checked under stalls by
``bch_hd_stc_stalls`` only.

5. Area and timing
==================

Each engine and each part of the staircase window was synthesized alone
with the unit constraints, its list reading ``rtl/pkg/yf_pkg.f`` and
``rtl/common/yf_common.f`` ahead of its own list, by ``make synth-one
SYNTH_TOP=<unit> SYNTH_FILES=<list> SYNTH_MODEL=0``. The window parts read
``rtl/dec/yf_bch_hd_stc.f`` and the window files, and the decode part takes
``yf_bch_hd_stc`` as a box with its own timing model (``SYNTH_BOXES``). The
results are given in the following table, with the figures of
``syn/README.rst`` section 5 (synthesis WNS, layout estimate, OpenSTA setup
at the slow corner and hold at the fast corner). Slacks are in ps and area
in um2.

=========================  ========  ========  ==========  =====  =======  =========  ========
Unit                       WNS       Estimate  OpenSTA SS  Hold   Cells    Registers  Area
=========================  ========  ========  ==========  =====  =======  =========  ========
``yf_bch_hd_stc``          -184.5    +3        +206.0      +2.3   33,609   6,359      4,541.9
``yf_ham_sd``              -56.0     +11       +312.2      +0.2   301,054  30,112     31,527.7
``yf_stc_win_timing``      +133.6    +9        +165.1      +3.4   1,044    236        126.6
``yf_stc_win_arrival``     -196.0    +6        +181.8      +2.3   177,370  41,556     23,315.7
``yf_stc_win_decode``      -417.2    +14       +38.4       +2.3   317,622  49,120     37,602.3
``yf_stc_win_final``       -299.5    +6        +284.0      -3.0   423,946  67,796     56,736.9
``yf_stc_win_banks``       -248.6    +2        +357.6      -2.6   338,065  9,935      34,912.8
=========================  ========  ========  ==========  =====  =======  =========  ========

The timing part was run on commit ``c6959fc`` and the arrival part on
commit ``237a51e``, after the accesses of D and G were found one beat ahead
and held in registers at the macros (staircase window specification,
section 5.1), and after the arrival was given its ring half copies and a
registered completion. The banks part was run on commit ``46da904``, after
the write data of G were registered at the macros as well, by ``make
synth-units
SYNTH_UNITS=yf_stc_win_banks:rtl/dec/yf_gf.f,rtl/dec/yf_bch_hd_stc.f,rtl/dec/yf_stc_win.f``.
The decode and final parts were not run again. Their cell, register and area counts are those before an earlier
change, which moved registers between them and left their totals about
the same. The banks part also holds the 128 ``fakeram7_64x256`` and 32
``fakeram7_256x256`` macros as cells of their Liberty files, 282,289 um2.
The whole window did not fit the 4 GB allowed to one synthesis run, so it
was run by parts, and with the 16 word decoders it comes to about 1.79
million cells, 270,000 registers and 226,000 um2 of logic.

``yf_bch_hd_stc`` and ``yf_ham_sd`` meet 1739 ps by the estimate and by
OpenSTA, and so do the five window parts. Each address and enable pin of a
bank macro is now driven by a register of its own, so the largest setup
figure of the banks part is the path from the accesses of the next beat
at its inputs into these registers. The write data of G reached the macro
pins straight from the inputs and missed their hold time by 50 ps at both
corners (-50.0 ps, with setup at +338.4 ps, on ``c6959fc``). They are now
loaded into a register at each G macro in the beat before the write, from
the sign tiles that the arrival finds from the next values of its ring, and
every G pin meets its hold time. The worst hold slack of the part, -2.6 ps
at the fast corner, lies on four write data pins of D, which the row,
column and hard tiles reach from the inputs through the source select.
Layout is expected to fix these with delay cells. In the arrival part the
latest estimated path ran from a ring half copy to the tile outputs. The
arrival was not synthesized again after this change, and its sign tile
outputs now leave through the placement of the ring.

In ``yf_bch_hd_stc`` the negative WNS of the unbuffered netlist lies on
nets of 30 to 60 loads from ``D`` into its tables and on the multiplier,
locator tables and decision of the last stage. In ``yf_ham_sd`` it lies in
stage 4, from the halves of the least reliable positions to the pattern
bases. None of them has been through layout.

In ``yf_bch_hd_stc``, 6,132 of the registers are the word delay of six
stages. The 16 word decoders of the staircase window therefore take about
72,700 um2, of which the word delays are about 28,600 um2.

6. Staircase BER
================

The post-FEC BER of the staircase mode is measured by ``make ber-stc`` on a
block-level model of the receive direction. Random information is encoded
into blocks and inner codewords by the transmit model and sent over DP-16QAM
with AWGN, with the even bits of an inner codeword on the sign and the odd
bits on the amplitude of one dimension. The exact LLRs are quantised to five
bits in steps of 0.5 nat, as in the braided study, and the pad bits are set
to +15 ahead of the Chase decoder of section 3.1. The staircase decoder
holds six blocks and, for every new block, decodes the five block pairs
oldest first with the rules of section 2.2. This schedule is idealised,
because every decode sees the corrections of all decodes before it. A
decode that would correct a bit of the two zero rows or of ``B(-1)`` is
rejected and changes nothing, because those bits are known to be zero.

The rows are flagged by the rule of interface section 9.5. A row is flagged
when its component's last decode failed, or when the component is no
codeword as its block leaves, and every row of a block is flagged when a
column component holding information bits of the block failed its last
decode. Errors are counted in the information bits of the blocks that leave
the window, and the first six blocks of every run are left out because they
start from the zero block. A row is in error when one of its information
bits is wrong, and unflagged when it is in error and carries no flag. A
point whose post-FEC BER is at or below 1e-4 and that leaves a row in error
unflagged fails the run.

The post-FEC BER of ``make ber-stc BER_ARGS="--workers 3"`` is given in the
following table. The seeds of a job depend on the number of workers, so a
run with two workers decodes other frames. The pre-FEC BER counts line bits
of the wrong sign, and the inner BER staircase bits in error after the Chase
decoder. All columns except the floating-point post-FEC BER belong to the
fixed-point inner decoder. The floating-point variant decodes the same
frames from the unquantised LLRs.

=====  =======  =======  ===========  =======  ============  ============
Es/N0  Pre-FEC  Inner    Information  Errors   Post-FEC BER  Post-FEC BER
(dB)   BER      BER      bits                  (fixed)       (float)
=====  =======  =======  ===========  =======  ============  ============
13.60  1.22e-2  5.07e-3  124,815,360  438,504  3.51e-3       3.50e-3
13.70  1.15e-2  4.28e-3  124,815,360  258,231  2.07e-3       2.07e-3
13.75  1.11e-2  3.94e-3  124,815,360  166,749  1.34e-3       1.29e-3
13.80  1.08e-2  3.61e-3  124,815,360  62,338   4.99e-4       4.73e-4
13.85  1.04e-2  3.30e-3  124,815,360  6,919    5.54e-5       5.21e-5
13.90  1.01e-2  3.03e-3  312,038,400  2,367    7.59e-6       7.12e-6
13.95  9.77e-3  2.75e-3  499,261,440  727      1.46e-6       1.17e-6
14.00  9.46e-3  2.51e-3  499,261,440  184      3.69e-7       3.45e-7
14.10  8.84e-3  2.06e-3  499,261,440  27       5.41e-8       3.00e-8
=====  =======  =======  ===========  =======  ============  ============

The post-FEC BER reaches 1e-4 at 13.84 dB with both the fixed-point and the
floating-point inner decoder (13.837 and 13.835 dB by log-linear
interpolation).

The rows of the same run are given in the following table, for both
variants. Each point holds one row per 478 information bits. The whole
blocks are the blocks of the fixed-point variant flagged whole for a failed
column component.

=====  =======  =======  =========  ======  =======  =======  =========
Es/N0  Rows in  Flagged  Unflagged  Whole   Rows in  Flagged  Unflagged
(dB)   error                        blocks  error    (float)  (float)
                                            (float)
=====  =======  =======  =========  ======  =======  =======  =========
13.60  118,111  261,120  0          510     115,982  261,120  0
13.70  83,145   261,120  0          510     82,044   261,120  0
13.75  61,063   261,120  0          510     58,814   261,120  0
13.80  28,784   261,120  0          510     27,123   261,120  0
13.85  4,536    253,989  0          496     4,318    250,430  0
13.90  2,034    466,982  0          911     1,879    438,779  0
13.95  707      299,215  0          583     561      288,408  0
14.00  183      98,044   0          191     169      92,406   0
14.10  27       7,710    0          15      15       6,165    0
=====  =======  =======  =========  ======  =======  =======  =========

No point leaves a row in error unflagged in either variant, so the run
passes.

Near the threshold a column component of most blocks fails, so the flag
covers far more rows than are in error. At 13.9 dB 466,982 rows are
flagged in the fixed-point variant while 2,034 are in error.

A rule that flagged a block whole only when none of its row components
failed flagged 99,285 rows at 13.9 dB against 437,264 under the rule above,
in an earlier run of ``make ber-stc`` with two workers, but it left a row
in error without a flag at 13.85 dB in each variant, where the post-FEC BER
is below 1e-4. In the fixed-point variant it was row 7 of block 31 of the
job with seed 3,385,003, with information bits 255, 275 and 327 wrong, and
in the floating-point variant row 292 of block 17 of the job with seed
3,385,000, with information bits 295, 311, 335 and 371 wrong. In both the
row component was decoded into another codeword, so its last decode passed
and its final decisions pass the checks of section 5.1, while the column
components through its wrong bits failed and other row components of the
block failed too (36 and 15 of them). ``yf_model.test_stc_flags`` decodes
both jobs and fails unless each row is in error and flagged, and
``stc_rx_flag_replay`` replays the fixed-point job on the design (design
review row 32).

``BER_ARGS=--quick`` measures four points from 13.7 to 14.0 dB on 18 million
information bits each with the default two workers. The full run took
5,623 s with three workers on a shared machine.
