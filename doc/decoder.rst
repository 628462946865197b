.. ============================================================================
.. decoder.rst : braided decoder algorithm and fixed-point rules
.. ============================================================================

=====================================
Yamba-FEC braided decoder algorithm
=====================================

1. Overview
===========

The braided decoder corrects each lane in five iteration stages. Stages 1 to
3 are soft stages with eight Chase-Pyndiah soft-in soft-out engines
(``yf_siso``, four per lane). Stages 4 and 5 are hard stages with algebraic
t=2 decoders of the eBCH(256,239) component code of interface section 4.1.
Every stage decodes every component of the lane once.

Each array bit is a back bit of one component and a front bit of another
(interface section 4.2). While it is soft, the decoder window stores three
values for it: the channel LLR, the back extrinsic written by the component
that holds it as a back bit (bits 128 to 255), and the front extrinsic written
by the component that holds it as a front bit (bits 0 to 127). A soft decode
reads the channel LLR and the extrinsic of the other role, and writes the
extrinsic of its own role, so no component gets its own extrinsic back. Stage
4 turns every bit into a hard decision, and the hard stages correct the hard
bits.

This document fixes the arithmetic of the soft engine and of the hard stages.
The RTL of both must match the reference model ``dv/model/yf_dec`` bit for
bit. The schedule of the window is not fixed here (section 5).

2. Number formats
=================

The stored and internal quantities of a soft decode are given in the
following table. Every signed value is two's complement.

==========================  ======  ===========  ====================================
Quantity                    Bits    Range        Notes
==========================  ======  ===========  ====================================
Channel LLR ``L``           5       -15 to 15    -16 is read as -15
Extrinsic ``E``, per role   5       -15 to 15    -16 is never written
Soft position               15                   ``L``, back ``E``, front ``E``
Scale value ``v``           5       0 to 31      ``EXT_SCALE.STAGEt``, factor v/16
Scaled a-priori ``A``       6       -29 to 29    section 3.1
Soft input ``r``            6       -31 to 31    saturated
Reliability ``rho``         5       0 to 31      ``|r|``
Candidate metric ``M``      8       0 to 217     section 3.4
Hard bit                    1                    after stage 4
==========================  ======  ===========  ====================================

A positive value favours bit 0 and zero carries no information, as for the
line LLRs.

3. Soft engine
==============

3.1 Soft input
--------------

For every position ``j`` (0 to 255) of the component, the engine receives the
channel LLR ``L[j]`` and the extrinsic ``E[j]`` of the other role. With the
scale value ``v`` of the stage it forms

::

   A[j] = sign(E[j]) * ((|E[j]| * v + 8) >> 4)
   r[j] = sat31(L[j] + A[j])

``sat31`` limits to -31..31. The rounding is half away from zero on the
magnitude, so a value and its negation give results of opposite sign and
equal size. ``A`` is zero when ``E`` is zero.

The hard decision is ``y[j] = 1`` when ``r[j] < 0`` and 0 otherwise, so a
zero input decides 0. The reliability is ``rho[j] = |r[j]|``.

3.2 Least reliable positions
----------------------------

The four least reliable positions ``p0`` to ``p3`` are the four positions with
the smallest key ``rho[j] * 256 + j``, ordered by ascending key. A zero input
is therefore the least reliable value, and among equal reliabilities the lower
position comes first. Every position can be chosen, including the extended
bit 255.

3.3 Test patterns
-----------------

Test pattern ``k`` (0 to 15) is the hard decision ``y`` with position ``p_i``
inverted for every ``i`` whose bit is set in ``k``. Pattern 0 is ``y``
itself, pattern 1 inverts ``p0`` and pattern 15 inverts all four.

Each pattern is decoded by a t=2 core that follows the rules of section 4.1.
The syndromes of a pattern are the syndromes of ``y`` with the syndrome
contributions of its inverted positions added, so one syndrome computation
per component serves all sixteen. A pattern that the core rejects gives no
candidate. A pattern that it accepts gives the candidate ``c_k``, the pattern
with the corrected bits inverted.

3.4 Metric and best candidate
-----------------------------

The metric of a candidate is the sum of the reliabilities of the positions
where it differs from the hard decision.

::

   M_k = sum of rho[j] over every j with c_k[j] != y[j]

A candidate differs from ``y`` in at most seven positions (four pattern bits,
two corrections and the extended bit), so ``M_k`` is at most 217 and fits in
8 bits without saturation.

The best candidate ``D`` is the accepted candidate with the smallest metric.
Among equal metrics the lower pattern index wins. Its bits are the decisions
``d[j]``, and its metric is ``M_D``.

3.5 Extrinsic
-------------

The competitor metric ``M_C[j]`` of position ``j`` is the smallest metric of
the accepted candidates with ``c_k[j] != d[j]``. Only its value is used, so it
needs no tie rule. A position has no competitor when every accepted candidate
agrees with ``D`` there.

With ``s[j] = +1`` for ``d[j] = 0`` and ``s[j] = -1`` for ``d[j] = 1``, the
extrinsic is

::

   E_out[j] = sat15(s[j] * (M_C[j] - M_D) - r[j])    with a competitor
   E_out[j] = s[j] * BETA                           without a competitor

with ``BETA = 4`` and ``sat15`` limiting to -15..15. The engine writes
``E_out`` into the own role of all 256 positions: the back extrinsic for bits
128 to 255 and the front extrinsic for bits 0 to 127. It writes nothing else,
and the window does not store ``d``.

A position can have a competitor only if some accepted candidate differs
from ``D`` there. That is one of the four least reliable positions, bit 255
or a position that one of the sixteen t=2 decodes corrected, so at most 37
positions of a component take the first formula and all others take ``s[j] *
BETA``.

An equivalent form avoids the multiply by ``s[j]``. With ``delta = M_C[j] -
M_D``, the magnitude before the sign is ``delta - rho[j]`` where ``d[j] =
y[j]`` and ``delta + rho[j]`` where ``d[j] != y[j]``. The value before
saturation lies in -248..248, which needs 9 bits.

3.6 No candidate
----------------

When all sixteen patterns are rejected, the engine writes ``E_out[j] = 0``
for all 256 positions. The next decode of each position then uses its
channel LLR and the extrinsic of the other role only. Section 7.3 compares
this with a small reliability in the direction of ``y``, which gave no
measurable gain.

3.7 Properties
--------------

The engine is deterministic, because every choice above has a tie rule.

When ``y`` is a codeword, pattern 0 is accepted with ``M_0 = 0``, so ``D =
y``. Every other candidate differs from ``y`` in at least six positions,
``M_C[j] >= rho[j]``, and so ``s[j] * E_out[j] >= 0`` at every position. The
extrinsic is zero or agrees with the codeword in sign, and a stream whose
channel hard decisions form codewords is left unchanged by any number of
soft stages.

3.8 Worst-case widths
---------------------

The widest intermediate values of the engine are given in the following
table. They need no saturation other than the two named in section 3.

==============================  ======  ================
Value                           Bits    Range
==============================  ======  ================
``|E| * v + 8``                 9       0 to 473
``L + A`` before ``sat31``      7       -44 to 44
LRP key ``rho * 256 + j``       13      0 to 8191
``M_k``, ``M_C``                8       0 to 217
``E_out`` before ``sat15``      9       -248 to 248
Stage 4 sum ``L + E + E``       7       -45 to 45
==============================  ======  ================

4. Hard stages
==============

4.1 t=2 decoder
---------------

The t=2 decoder works on a 256-bit word ``z``. It computes the syndromes

::

   S1 = z(alpha)    S3 = z(alpha^3)

over bits 0 to 254 in the polynomial order of interface section 4.1, and the
parity ``P`` of all 256 bits. The number of errors ``w`` in bits 0 to 254
follows from the syndromes.

- ``S1 = 0`` and ``S3 = 0`` gives ``w = 0``.
- ``S1 != 0`` and ``S3 = S1^3`` gives ``w = 1``, at the position whose locator
  is ``S1``.
- Otherwise, with ``S1 != 0``, the locator ``1 + S1 x + (S1^2 + S3/S1) x^2``
  gives ``w = 2`` when it has two distinct roots. The error locators are the
  inverses of the roots.
- ``S1 = 0`` with ``S3 != 0``, or a locator without two roots, is a failure.

Bit ``k`` (0 to 254) has the locator ``alpha^(254-k)``. After the ``w``
corrections, the extended bit 255 is inverted when ``P xor (w mod 2) = 1``.
The decode fails when ``w`` plus that inversion exceeds 2. A failed decode
changes nothing. Every pattern of three errors is therefore reported as a
failure, never miscorrected, and the core of the soft engine rejects the same
patterns.

4.2 Conversion at stage 4
-------------------------

Stage 4 converts a block row before it decodes it. Every bit of block row
``R`` gets the hard value

::

   h = 1 when L + E_back + E_front < 0, else 0

which needs no scale factor and decides 0 on a zero sum. Front bits of a stage
4 decode lie in older block rows, which were converted by their own stage 4
decode. The soft fields of a converted bit are no longer read by the hard
stages.

4.3 Write-back
--------------

A hard decode writes only the bits it corrected, with their corrected value,
as interface section 9.7 requires. A failed hard decode writes nothing.

5. Schedule of the reference model
==================================

The model in ``dv/model/yf_dec/braid.py`` uses an idealised schedule. Stage
``t`` decodes the 16 components of block row ``R`` of both lanes when block
row ``R + 20*(t-1)`` arrives. Within one arrival the stages run from 1 to 5,
and every decode sees every earlier write. The decodes of one arrival share
no bit, because a stage reads block rows ``R - 21 + 2C`` and ``R`` and the
stages are 20 block rows apart, so their order does not change the result.

Note that block row ``R`` is converted at stage 4 when block row ``R + 60``
arrives, while stage 3 of block row ``R + 21`` runs one arrival later. The
bits of block column 0 of block row ``R`` (one eighth of the row) are thus
converted before their last front extrinsic is written.

The model in ``dv/model/yf_dec/window.py`` follows the slot schedule of the
window RTL instead (``doc/braided_window.rst``), with its visibility delays,
its banking and the fail flags of its egress. Section 7.5 gives the study on
that schedule.

6. Reference model
==================

The model files are given in the following table. All of them work on NumPy
arrays with many components at once.

==================================  ==============================================
File                                Contents
==================================  ==============================================
``dv/model/yf_dec/ebch.py``         GF(2^8), encoder, syndromes, t=2 decoder
``dv/model/yf_dec/siso.py``         soft engine, fixed and floating point
``dv/model/yf_dec/braid.py``        lane encoder, windowed decoder of section 5
``dv/model/yf_dec/channel.py``      DP-16QAM channel, LLRs, quantiser
``dv/model/yf_dec/window.py``       decoder on the window schedule of section 5
``dv/model/yf_dec/sim.py``          one BER trial
``dv/model/yf_dec/test_model.py``   checks of the model
``dv/model/yf_ber.py``              BER study of section 7, idealised schedule
``dv/model/yf_ber_window.py``       BER study of section 7.5, window schedule
==================================  ==============================================

The floating-point variant (``Engine.floating``) applies the same rules to
real numbers. It does not round, and it keeps the two saturations at the same
values in nats (``sat31`` and ``sat15`` times the LLR step). ``BETA`` and the
failure value are also converted to nats.

The checks run with ``python3 -m unittest yf_dec.test_model`` in
``dv/model``. They compare the t=2 decoder with galois on random codewords
with 0 to 5 errors and on every single and double error, compare the encoder
and the generator polynomial with galois, compare the vectorised engine with
a per-component engine that uses galois as its t=2 core, check the codeword
property of section 3.7, and decode an error-free braided stream.

7. BER study
============

7.1 Channel
-----------

Random information bits are split into the two lanes and encoded as in
interface section 4, from zero history. Frames, pilots and the scrambler are
left out, because they do not change the BER. Lane coded bit ``n`` of both
lanes falls on one 4-PAM dimension with the level
``(1 - 2*sign) * (3 - 2*amplitude)``. Lane ``n mod 2`` supplies its sign bit
and the other lane its amplitude bit (interface section 4.3), so each lane
carries as many sign bits as amplitude bits.

The noise is white Gaussian with variance ``N0/2`` per dimension, and Es is
the mean energy of one polarization symbol (10 for these levels). The LLRs
are exact log-MAP values. The fixed-point model receives
``clip(round(LLR / 0.5), -15, 15)``, which clips at 7.5 nats. The
floating-point model receives the LLRs unquantised.

7.2 Method
----------

One trial encodes, transmits and decodes four lane pairs of 800 block rows.
The zero history keeps the first block rows nearly free of errors, and the
error rate reaches its steady level only after about 100 block rows. The last
50 or so block rows have more errors, because they miss their partner
components. Block rows 0 to 119 and the last 63 block rows are therefore not
counted, and a trial counts 8,766,336 information bits. The two variants use
the same seeds at each Es/N0, so they see the same bits and noise.

A point runs rounds of six trials until it has reached its least number of
rounds and its error count. The Es/N0 at a post-FEC BER of 1e-4 is
interpolated linearly in ``log10(BER)`` between the two points that bracket
it, and the grid is extended in steps of 0.05 dB until 1e-4 is bracketed. The
limits of the two modes are given in the following table.

=======  ======================================  ======  ======  ============================================
Mode     Es/N0 grid (dB)                         Rounds  Errors  Command
=======  ======================================  ======  ======  ============================================
full     12.95, 13.00, 13.05, 13.10              2 to 6  2000    ``python3 dv/model/yf_ber.py``
quick    13.00, 13.05, 13.10                     1 to 2  200     ``python3 dv/model/yf_ber.py --quick``
=======  ======================================  ======  ======  ============================================

The study passes when the fixed-point model needs at most 0.2 dB more Es/N0
than the floating-point model. Otherwise, or when 1e-4 cannot be bracketed,
``yf_ber.py`` exits with status 1. It also exits with status 1 when only one
variant is run, because the limit is then not checked.

7.3 Design choices
------------------

The settings were chosen on the fixed-point model with an earlier lane
assignment, in which lane 0 carried every sign bit and lane 1 every amplitude
bit. These runs have not been repeated with the assignment of section 7.1. The
settings were changed one at a time from the chosen set (LLR step 0.5 nat, ``BETA`` 4, failure value 0,
scale values 8, 10 and 12, ``sat31``, ``sat15``). Every row was run as
``python3 dv/model/yf_ber.py --quick --variants fixed`` with the option
shown, which simulated 157,794,048 bits per row (three points of 52,598,016
bits). The results are given in the following table. The runs share their
seeds, so they see the same noise, but differences below about 0.01 dB are
within the spread of the bursty error counts.

=====================================  ==========  =========  ==========  =============
Setting (option)                       BER at      Errors at  All errors  Es/N0 at 1e-4
                                       13.50 dB    13.50 dB
=====================================  ==========  =========  ==========  =============
chosen set                             9.327e-05   4,906      36,156      13.498 dB
``BETA`` 2 (``--beta 2``)              9.118e-05   4,796      31,058      13.497 dB
``BETA`` 8 (``--beta 8``)              5.331e-04   28,039     122,310     13.536 dB
failure value 2 (``--fail-value 2``)   1.131e-04   5,948      37,722      13.502 dB
scales 6, 8, 10 (``--scales 6 8 10``)  1.016e-04   5,346      27,042      13.500 dB
scales 10, 12, 14                      2.855e-04   15,016     not run     not run
=====================================  ==========  =========  ==========  =============

The run with scale values 10, 12 and 14 was stopped after its 13.45 dB and
13.50 dB points to free the machine, so it has no Es/N0 at 1e-4. A ``BETA``
of 2 to 4 is best, and larger values give too much weight to positions on
which all candidates agree. A non-zero failure value gives no gain, so a
failed decode writes zero, which is also the simplest rule. The register
reset values 8, 10 and 12 are as good as the lower set and better than the
higher one, so they are kept.

The LLR step, the width of the soft input and the width of the extrinsic
were chosen in earlier runs of the same model that counted block rows 21 to
238 of 260-row streams, before the steady state of section 7.2 was known,
and partly with ``BETA`` 12. Those runs favoured a step of 0.5 nat over 0.4,
0.75 and 1.0 nat, showed no gain from a 7-bit soft input without ``sat31``
and a loss from a 4-bit extrinsic. In the same runs, a floating-point variant
without the two saturations needed about 0.25 dB more than the one with
them, which is why the floating-point variant keeps them. These runs were
not repeated with the present counting, so their numbers are not listed.

7.4 Results
-----------

The Es/N0 at a post-FEC BER of 1e-4 of both variants is given in the
following table. The bits and errors are the totals over all points of the
run, and the command is run by ``make ber``.

========  =============  ===========  =========  ==============================================
Variant   Es/N0 at 1e-4  Bits         Errors     Command
========  =============  ===========  =========  ==============================================
float     13.043 dB      578,578,176  262,184    ``python3 dv/model/yf_ber.py``
fixed     13.030 dB      631,176,192  205,911    ``python3 dv/model/yf_ber.py``
========  =============  ===========  =========  ==============================================

The fixed-point model needs 0.012 dB less Es/N0 than the floating-point
model, which meets the limit of 0.2 dB more. The difference is within the
spread of the measurement. The run took 589 s with six worker processes.

The points of the run are given in the following table. The errors are
split about evenly between the two lanes, because each carries as many sign
bits as amplitude bits (section 7.1).

========  =======  ===========  =======  =========  ===========
Variant   Es/N0    Bits         Errors   BER        Block rows
                                                    with errors
========  =======  ===========  =======  =========  ===========
float     12.95    105,196,032  196,647  1.869e-03  42,795
float     13.00    105,196,032  55,268   5.254e-04  19,548
float     13.05    105,196,032  7,918    7.527e-05  4,070
float     13.10    262,990,080  2,351    8.940e-06  1,540
fixed     12.95    105,196,032  160,157  1.522e-03  38,256
fixed     13.00    105,196,032  39,754   3.779e-04  15,074
fixed     13.05    105,196,032  4,411    4.193e-05  2,417
fixed     13.10    315,588,096  1,589    5.035e-06  1,046
========  =======  ===========  =======  =========  ===========

The 1e-4 point of both models lies between 13.00 and 13.05 dB. With the
earlier lane assignment, in which lane 1 carried every amplitude bit and
nearly every error, the same study gave 13.500 dB (fixed) and 13.507 dB
(floating). All figures were measured with the idealised schedule of
section 5.

7.5 Exact window schedule
-------------------------

``dv/model/yf_ber_window.py`` runs the study of sections 7.1 and 7.2 on the
window schedule of section 5. A trial decodes four lane pairs of 800 block
rows from a lock at block row 0 and counts block rows 21 to 778, which gives
10,769,664 information bits. A round runs one trial per worker, so the
seeds and the bits of a round depend on the number of workers. The two
variants use the same seeds. The grid is extended in steps of 0.1 dB until
1e-4 is bracketed. The modes are given in the following table.

=======  ==========================================  ======  ======
Mode     Es/N0 grid (dB)                             Rounds  Errors
=======  ==========================================  ======  ======
full     13.00, 13.05, 13.10, 13.15, 13.20, 13.30    2 to 8  2000
quick    13.50, 13.60                                1 to 2  200
=======  ==========================================  ======  ======

The study also counts the block rows in error that leave the window without
their fail flag. The flag is the one of the window egress, set by a failed
stage 5 decode of the row or of a row that holds it as a front row, or by a
non-zero final check of its back components. Such a row is counted as
miscorrected when every wrong information bit in it shows the one miss of
interface section 9.5, and as missed otherwise. The study takes this from
the words and the sent codewords, not from the flag: the last decodes of
both components of the bit passed, the back component holds a codeword other
than the sent one on its final decisions, and the last decode of the front
component gave a codeword other than the sent one. The study fails when a
missed row is found at an Es/N0 at or above the 1e-4 point of its variant,
when the fixed-point model needs more than 0.2 dB over the floating-point
model, or when 1e-4 is not bracketed. Every unflagged row is printed with
the components of its wrong bits, and ``--seed`` with a single point in
``--points`` runs that one trial of both variants again.

The Es/N0 at a post-FEC BER of 1e-4 of both variants on the window
schedule, measured by ``make ber-window BER_ARGS="--workers 2"``, is given
in the following table with the figures of section 7.4 on the idealised
schedule. The full run on ``570f8ab`` took 1,979 s with two worker
processes on a machine shared with other jobs, and passed.

========  =========  =============  ===========  =======  ==================================
Variant   Schedule   Es/N0 at 1e-4  Bits         Errors   Command
========  =========  =============  ===========  =======  ==================================
float     window     13.132 dB      430,786,560  124,521  ``make ber-window``
fixed     window     13.121 dB      516,943,872  100,971  ``make ber-window``
float     idealised  13.043 dB      578,578,176  262,184  ``make ber``
fixed     idealised  13.030 dB      631,176,192  205,911  ``make ber``
========  =========  =============  ===========  =======  ==================================

On the window schedule the fixed-point model needs 0.011 dB less Es/N0 than
the floating-point model, which meets the limit of 0.2 dB more. The window
schedule costs both variants about 0.09 dB against the idealised schedule.

The points of the run are given in the following table. Flagged rows are
lane block rows that leave with their fail flag. Miscorrected and missed
rows are lane block rows in error that leave without it, counted as above.
Every point was run with the split count, and each gave the same counts of
bits, errors and flagged rows as the earlier run that counted both kinds
as missed. The one unflagged row, at 13.15 dB in the floating-point model,
is counted as miscorrected (section 7.6). No point of either variant has a
missed row.

========  =======  ===========  ======  =========  ===========  =======  ============  ======
Variant   Es/N0    Bits         Errors  BER        Rows with    Flagged  Miscorrected  Missed
                                                   errors       rows     rows          rows
========  =======  ===========  ======  =========  ===========  =======  ============  ======
float     13.00    43,078,656   77,462  1.798e-03  18,385       24,063   0             0
float     13.05    43,078,656   31,998  7.428e-04  11,790       22,516   0             0
float     13.10    43,078,656   9,146   2.123e-04  4,746        16,943   0             0
float     13.15    43,078,656   2,807   6.516e-05  1,782        10,330   1             0
float     13.20    86,157,312   2,074   2.407e-05  1,375        10,733   0             0
float     13.30    172,314,624  1,034   6.001e-06  793          6,006    0             0
fixed     13.00    43,078,656   63,570  1.476e-03  16,744       23,841   0             0
fixed     13.05    43,078,656   23,736  5.510e-04  9,508        21,252   0             0
fixed     13.10    43,078,656   7,303   1.695e-04  3,945        14,995   0             0
fixed     13.15    64,617,984   3,103   4.802e-05  1,929        11,729   0             0
fixed     13.20    150,775,296  2,308   1.531e-05  1,624        13,032   0             0
fixed     13.30    172,314,624  951     5.519e-06  694          4,403    0             0
========  =======  ===========  ======  =========  ===========  =======  ============  ======

7.6 Unflagged row at 13.15 dB
-----------------------------

The one unflagged row in error of the run is block row 732 of lane 1 of
lane pair 1 in the floating-point trial of seed 2,315,000 at 13.15 dB. It
holds one wrong bit, in row 1 and column 32 of the block. The back
component of the bit is ``(732, 1)`` and its front component ``(749, 0)``.
The hard decodes of both components are given in the following table, with
the number of bits of each word that differ from the sent codeword.

=====  ==========================  ======  =====  =====  ==========================
Slot   Decode                      Passed  Wrong  Wrong  Bit
                                           in     out
=====  ==========================  ======  =====  =====  ==========================
792    stage 4 of ``(732, 1)``     yes     4      6      set wrong
809    stage 4 of ``(749, 0)``     no      5      5      kept wrong
812    stage 5 of ``(732, 1)``     yes     4      6      kept wrong, same codeword
829    stage 5 of ``(749, 0)``     yes     4      6      kept wrong, final value
836    egress read of row 732      --      --     --     final check passes
=====  ==========================  ======  =====  =====  ==========================

Both components were decoded into other codewords, so this is the miss of
interface section 9.5, and no check of the flag rule can see it. The other
five wrong bits of ``(732, 1)`` lie in block rows 711 to 725, which leave
flagged. Stage 4 of block row 770 corrected two back bits of ``(749, 0)`` in
slot 830, after its last decode, so its final check fails when block row 749
leaves in slot 853, and that row leaves flagged.

The fixed-point model decodes the same trial without this error. Stage 4 of
``(732, 1)`` corrects the one wrong bit it finds, block row 732 of that lane
holds no error and leaves flagged by a failed stage 5 decode, and no row in
error of the trial leaves unflagged. Both results are printed by
``python3 dv/model/yf_ber_window.py --points 13.15 --seed 2315000``. The case
has not been run on the RTL.
