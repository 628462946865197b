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
     - FEC data bit ``2i`` goes to lane 0 and ``2i+1`` to lane 1, and the
       data bits of a symbol alternate sign and amplitude, so lane 0 carries
       every sign bit and lane 1 every amplitude bit of DP-16QAM. Lane 1 then
       sees nearly all errors. A scratch run of the BER study that alternated
       the roles gained about 0.4 dB. Changing it touches the interface
       specification, the framers and the models.
   * - Stage 4 lag
     - Stage 4 converts one eighth of each row before the last stage 3 front
       extrinsic of it is written. A scratch run with larger lags lowered the
       BER at 13.5 dB by about 13 percent. Not adopted.
   * - Recovery after LOS
     - ``rx_recovery_zero`` and ``rx_recovery_random`` pass, but their
       checker allows the frame beats of the last 6 cycles before a LOS to
       be dropped, and 4 host beats whose row left the decoder 5 cycles
       before the LOS are lost in them. Whether the egress drops them at the
       flush is not visible at the ports.
   * - Timing closure
     - Synthesis meets 1739 ps by its layout estimate and by the static
       timing of the netlist, but its own timing before buffer repair shows
       negative slack on high-fanout nets in ``yf_ingress``, ``yf_siso``,
       ``yf_rxfrm`` and ``yf_egress``. Only layout can settle it. The host
       valid of ``yf_ingress`` selects 2048 key bits and is the worst such
       net. Input ports with a minimum delay of 0 show hold violations of
       up to 9 ps before layout.
   * - Stage 4 input path
     - The window's class and batch selects, the stage 4 conversion sum and
       the syndrome trees that ``yf_bch_hd_word`` computes before its first
       register sit in one cycle, an estimated 23 to 31 gate levels. The
       decoder has not been synthesized as a whole, so this is unmeasured
       and likely to miss 1739 ps.
   * - Verilator build of the decoder
     - A Verilator build of ``yf_brd_dec`` did not finish within 30 minutes
       and 4.4 GB, so the decoder and top-level receive tests run only in
       the simulator, and coverage of the decoder cannot be collected yet.
   * - Engine enable fanout
     - ``i_enable`` of each soft engine drives about 28,000 register enables.
       It should come from replicated registers or a clock gate behind
       ``yf_clk_gate``.
   * - Soft engine tie rule
     - A change to the tie rule among equal best candidates never changes an
       output, so only an assertion checks it. Two planted faults in the
       cancelling of a correction on a flipped position cannot change an
       output either.
   * - Counter saturation
     - Saturation at 2^48-1 is never reached in simulation and is covered
       only by assertions.
   * - Fixed-point loss
     - Measured on the idealised schedule (``make ber``) and, in quick mode,
       on the exact window schedule (``make ber-window BER_ARGS=--quick``).
       The full exact-schedule study has not been run.
   * - Coverage
     - Not collected yet. The testbenches build in Verilator for it.
   * - Layout and equivalence
     - ``make pnr`` does not exist yet. No layout or equivalence check has
       been run.
   * - Mutants
     - 26 rows for nine units. Two rows were dropped because lint refuses
       the index past the array that they create. ``m022`` is waived as
       equivalent (its register is always loaded before it is read), and
       ``m008``, ``m013``, ``m027`` and ``m028`` survive as equivalent and
       are proved so by the Yosys equivalence flow in ``make mutants``. The
       proofs of ``m027`` and ``m028`` read the whole window lane and take
       tens of minutes. The drawing labels more rows control than datapath
       (18 to 10 before the drop), short of the half-and-half split.
   * - CI run time
     - The full design makes Verilator lint take several minutes and each
       top-level receive simulation one to five minutes, so ``make check``
       runs longer than the ten minutes aimed at.
