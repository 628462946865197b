.. ============================================================================
.. known_issues.rst : open limitations and failing checks
.. ============================================================================

=============
Known issues
=============

1. Open items
=============

The following table lists every feature that is not built yet, every target
that is not met or not measured, every test that is known to fail, and every
weakness found so far. Each line gives the reason. Tests marked as known
issues in ``dv/tests/*.list`` carry the same reason there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Staircase mode
     - Not built. ``CTRL.MODE`` is stored, and a change flushes the receive
       direction, but both directions always run the braided code.
   * - Error injector, SD and SF alarms
     - Not built. Interrupt causes 5 and 6 read as 0.
   * - Lane assignment of the line bits
     - Each lane carries sign and amplitude bits in equal share (interface
       section 4.3). The design choices of ``doc/decoder.rst`` section 7.3
       were made with the earlier assignment, in which lane 1 carried every
       amplitude bit, and have not been measured again.
   * - Stage 4 lag
     - Stage 4 converts one eighth of each row before the last stage 3 front
       extrinsic of it is written. A scratch run with larger lags, with the
       earlier lane assignment, lowered the BER at 13.5 dB by about 13
       percent. Not adopted.
   * - Transmit direction at a mode change
     - Specified (interface section 6.2, ``CTRL.MODE`` is taken at a start of
       the transmit direction) but not tested.
   * - Timing closure
     - Synthesis meets 1739 ps by its layout estimate and by the static
       timing of the netlist, but its own timing before buffer repair shows
       negative slack on high-fanout nets in ``yf_ingress``, ``yf_siso``,
       ``yf_rxfrm`` and ``yf_egress``. Only layout can settle it. The host
       valid of ``yf_ingress`` selects 2048 key bits and is the worst such
       net. Input ports with a minimum delay of 0 show hold violations of
       up to 9 ps before layout.
   * - Stage 4 input path
     - ``yf_bch_hd_word`` registers its input word ahead of the syndrome
       trees, so the cycle from the bank outputs holds the class select, the
       conversion sum and the batch select. A wrapper with one of the four
       engines meets 1739 ps by 34 ps in the synthesis estimate, and about
       1,000 ps of the path is the buffer tree of the class select
       (``syn/README.rst`` section 6). In the lane this select carries four
       times the load. The window has not been synthesized as a whole, so
       only layout can settle the path.
   * - Verilator build of the decoder
     - A Verilator build of ``yf_brd_dec`` did not finish within 30 minutes
       and 4.4 GB, so the decoder and top-level receive tests run only in
       the simulator, and coverage of the decoder cannot be collected yet.
   * - Engine enable fanout
     - The pipeline of each soft engine runs on a clock gated by its enable
       through ``yf_clk_gate``, so the enable no longer reaches about 28,000
       register enables (``syn/README.rst`` section 6). Synthesis times the
       enable into the gate's latch against the falling edge. The gated
       clocks have not yet been through layout, and the Verilator build of
       the decoder has not been tried with them.
   * - Soft engine tie rule
     - A change to the tie rule among equal best candidates never changes an
       output, so only an assertion checks it. Two planted faults in the
       cancelling of a correction on a flipped position cannot change an
       output either.
   * - Counter saturation
     - Saturation at 2^48-1 is never reached in simulation and is covered
       only by assertions.
   * - Receive counter cases not reached
     - ``rx_counters`` compares counters 0 to 6 with the model, but its
       outage ends the lock by the LOS timeout. A missed FAW that keeps the
       lock (counted as a frame start by the model), a row pair handed over
       after a flush and a count in the cycle of a snapshot do not occur in
       it. The expected drops and failed beats follow the host beats that
       were received, because the model has no timing of the output FIFO.
   * - Fixed-point loss
     - Measured in full on the idealised schedule (``make ber``) and in
       quick mode on the exact window schedule
       (``make ber-window BER_ARGS=--quick``). The full exact-schedule study
       has not been run.
   * - Coverage
     - Not collected yet. The testbenches build in Verilator for it.
   * - Layout and equivalence
     - ``make pnr`` does not exist yet. No layout or equivalence check has
       been run.
   * - Mutants
     - 36 live rows for ten units, 19 of them control and 17 datapath as the
       drawing script labels them (``m040``, a handshake term, is labelled
       datapath). ``m011`` and ``m021`` left the table because lint refuses
       the index past the array that they create, and ``m012`` and ``m024``
       because their lines were rewritten. In ``make mutants`` 29 rows are
       killed and six (``m008``, ``m013``, ``m027``, ``m028``, ``m033``,
       ``m037``) survive their tests and are proved equivalent by the Yosys
       equivalence flow on the mutated module, because the loop pass that
       each adds only writes past the end of an array. ``m022`` is waived as
       equivalent, because its register is always loaded before it is read.
   * - CI run time
     - ``make check`` took 1517 s on a clean clone on the 8-core machine
       (lint 488 s, test 850 s, elab 88 s, formal 166 s and schedule 228 s
       side by side, then mutants 666 s). The ten minutes aimed at for lint,
       test and elab are not met, because the top-level receive tests take
       two to five minutes each and Verilator lint of the full design about
       eight.
