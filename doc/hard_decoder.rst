.. ============================================================================
.. hard_decoder.rst : t=2 algebraic decoder of the braided components
.. ============================================================================

=======================
Hard-decision decoder
=======================

1. Design
=========

``yf_bch_hd_word`` decodes one extended BCH word of ``n = 2^m`` bits per
enabled cycle. It computes the syndromes ``S1`` and ``S3`` and the overall
parity with XOR trees, solves the error locator directly in
``yf_bch_hd_t2``, and applies the correction. The same RTL builds over
GF(2^8) with x^8+x^4+x^3+x^2+1 for the braided components and over GF(2^4)
with x^4+x+1 for the proof. Every pipeline register moves only when
``i_enable`` is high, because the receive datapath advances on accepted line
beats.

The word convention is that of the interface specification, section 4.1.
Bit ``k`` of the word is ``v[k]``, and an error in bit ``k < n-1`` has the
locator ``alpha^(n-2-k)``.

2. Decoding rules
=================

The core decides from ``S1``, ``S3`` and the received parity ``p`` (1 for an
odd number of ones) as given in the following table. ``w`` is the number of
errors found among bits 0 to ``n-2``.

==========================================  ==================================
Syndromes                                   Outcome
==========================================  ==================================
``S1 = 0`` and ``S3 = 0``                   ``w = 0``
``S1 != 0`` and ``S3 = S1^3``               ``w = 1``, locator ``S1``
``S1 != 0``, locator with two roots         ``w = 2``, both roots
``S1 != 0``, locator without roots          fail
``S1 = 0`` and ``S3 != 0``                  fail
==========================================  ==================================

The locator ``X^2 + S1 X + (S3 + S1^3)/S1`` is solved with ``X = S1 y`` and
``y^2 + y + c = 0``, ``c = (S3 + S1^3) / S1^3``. A root exists exactly when
the trace of ``c`` is 0, and ``y`` is then a fixed GF(2)-linear function of
``c``. Bit ``n-1`` is flipped when ``p xor (w mod 2)`` is 1, and the decode
fails when ``w`` plus that flip exceeds 2. Every pattern of one or two errors
is therefore corrected and every pattern of three errors is flagged.

On a fail the word leaves unchanged, the correction mask is zero, and the
count, the locators and the flip of the core are zero.

3. Ports and latency
====================

The latencies are given in the following table, in enabled cycles.

=====================  =======  ==========================================
Module                 Latency  Outputs
=====================  =======  ==========================================
``yf_bch_hd_t2``       4        fail, count, two locator exponents, flip
``yf_bch_hd_word``     6        corrected word, correction mask, fail, count
=====================  =======  ==========================================

The correction mask marks the bits that the decode changed, so a window can
write exactly those bits.

4. Verification
===============

The unit test ``bch_hd`` (``make test``) compares the word decoder over
GF(2^8) with vectors from ``dv/unit/yf_bch_hd/gen_vectors.py``. They cover
every single and every double error position on random codewords, errors on
the extended bit, three-error patterns including those that a decoder
without the parity rule would miscorrect, and patterns of four to eight
errors, for which only the rule that a successful decode is a codeword is
checked. Expected values come from the injected pattern and from galois. The
GF(2^4) instance is checked with every codeword and every pattern of up to
three errors.

``make formal`` runs the two proofs given in the following table.

=========================  ========  ===========================================
Job                        Depth     Property
=========================  ========  ===========================================
``formal/bch_t2_gf16``     10        GF(2^4), constant inputs, ``i_enable``
                                     high: every pattern of up to two errors
                                     on any codeword is corrected and every
                                     pattern of three errors is flagged
``formal/bch_t2_stall``    16        GF(2^3), eBCH(8,1), a free word in every
                                     cycle and ``i_enable`` free: a watched
                                     word leaves after six enabled cycles with
                                     the correction or flag of its own
                                     codeword and error
=========================  ========  ===========================================

Depth 10 covers the reset cycle, the latency of six cycles and three more.
Depth 16 covers the reset cycle, the latency and nine stalls of the first
word, and fewer for the words behind it. The watched word may be any word
that enters, so it stands for every word, and the other words are left free
so that a word that mixes with its neighbours is caught. The stall proof
runs on GF(2^3) to keep the solver time short, because the pipeline control
does not depend on ``m``, and the field arithmetic is covered by the first
proof. A stage that moves without ``i_enable`` fails it at step 9.

The proved results cannot be written in the RTL as they stand, because the
decoder does not know the sent codeword. Its assertions check their
simulation forms in every test that builds it: the output word with its
mask undone is the word that entered six enabled cycles before
(``a_own_word``, from a delay line of its own), a word that is not flagged
is a codeword (``a_decoded_codeword``), and the valid leaves after six
enabled cycles (``a_latency``). That three errors are always flagged is
checked by the vectors of ``bch_hd`` only.
