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
   * - Error injector in staircase mode
     - ``inject_stc`` compares a staircase line with inversions at 1e-3
       with the model bit for bit, but the staircase receive direction is
       not built, so no staircase loopback with inversions has been
       decoded, and the staircase counts of interface section 7.6 do not
       exist yet.
   * - Injector gap distribution
     - The gaps between inversions of a lane are uniform over ``GAP_BASE``
       to ``GAP_BASE + 2^GAP_SPREAD - 1`` (interface section 7.7), not
       geometric, so the errors are spread more evenly than independent
       errors of the same rate. ``inject`` checks the count against a
       Poisson bound of four standard deviations, which is wider than the
       spread of such gaps.
   * - ``alarm_sf`` host beat check
     - Known to fail. The line stops for 3000 cycles at line beat 3500, and
       in the 21 cycles after its last beat the design delivers 6 host
       beats that the window model does not predict, so the in-order host
       beat check of the recovery mode fails from there on. The 6 beats
       carry the transmitted data without error. Every alarm poll and
       interrupt cause of the test matches the model. The model has
       predicted fewer beats at a line stop since it follows the banked
       window schedule (egress in beat 3 of slot R + 104), and
       ``rx_recovery_valid`` and ``rx_counters`` fail in the same way on
       this tree. Whether the design or the model departs from interface
       section 9.6 has not been settled.
   * - Alarm decisions near an interval end
     - The model places a receive event within 100 cycles after and 16
       cycles before the cycle of the line beat that decides it, so an
       interval whose counts cross a threshold only inside these margins is
       accepted with either outcome. The alarm tests keep their thresholds
       far from the counts, and only the intervals of the first lock and of
       the end of the injection are left open. The corrected-bit and
       failed-beat counts of an interval never saturate in simulation.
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
   * - Receive counter cases
     - ``rx_counters`` zeroes the FAW of TX frame 3, which the framer misses
       while keeping the lock, and of frames 8 to 10, which end the lock by
       FAW misses with the line running. It holds the host off until its
       outage and takes a flagged beat in the setup phase of the snapshot
       with clear, so that beat reaches the counters in the cycle of the
       snapshot. A row pair that reaches the registers after a flush is
       shown only by a testbench count of row counts in the 128 cycles
       after a flush. The test fails on this tree, because the model
       predicts one row pair fewer than the design at each line stop (see
       the ``alarm_sf`` row), and with the original stimulus it fails in the
       same way. The expected drops and failed beats follow the host beats
       that were received, because the model has no timing of the output
       FIFO.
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
       ``m048`` to ``m053`` (alarms and error injector) were drawn after
       these runs and have not been run. ``m019`` and ``m020`` point at
       ``yf_regs_irq.sv`` and ``yf_regs_count.sv``, where their lines moved
       when ``yf_regs`` was split, and ``m018`` at the new line number.
   * - CI run time
     - ``make check`` took 1517 s on a clean clone on the 8-core machine
       (lint 488 s, test 850 s, elab 88 s, formal 166 s and schedule 228 s
       side by side, then mutants 666 s). The ten minutes aimed at for lint,
       test and elab are not met, because the top-level receive tests take
       two to five minutes each and Verilator lint of the full design about
       eight. ``inject`` (91 s), ``inject_stc`` (184 s), ``alarm_sd``
       (470 s) and ``alarm_sf`` (206 s), each timed with another run beside
       it, were added after that run and lengthen ``make test``.
