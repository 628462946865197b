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
   * - Staircase receive direction
     - Not in the top level. The staircase frame search and codeword stream
       of ``yf_rxfrm`` (``STAIRCASE`` off in ``yf_top``), ``yf_ham_sd`` and
       ``yf_bch_hd_stc`` are built and pass their unit tests, and the
       staircase window is specified with a checked schedule, but the window,
       the staircase egress and the top-level wiring have no RTL. In mode 1
       the receive direction still searches braided frames, and the
       staircase counts of interface section 7.6 do not exist.
   * - Staircase flags near the threshold
     - In the block-level model a rejected column component flags every row
       of the previous block, so near the threshold most rows are flagged
       while few bits are wrong (22,047 of 37,888 rows at 13.9 dB with 50
       wrong bits of 18.1 M, ``make ber-stc BER_ARGS=--quick``). The full
       curve of ``doc/staircase_decoder.rst`` section 6 was measured before
       this rule and the rejection of known-zero corrections, and then left
       rows in error without a flag below 13.85 dB, because the errors and
       corrections of a component can add up to another codeword.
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
   * - ``rx_mode_switch`` after the window moved onto macros
     - Known to fail. At each of its two mode changes the design drops 3 or
       4 complete host beats whose last row was read out of the window with
       the line beat 11 cycles before the change, which interface section
       9.4 requires to be delivered. The hand-over from the window to the
       egress now passes a capture register and the final check, so a row
       read that close to the change is still inside the decoder when the
       flush arrives. Every other receive test passes against the model.
       Either the hand-over must be kept through a mode-change flush, or
       the specification must give the longer drop window.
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
   * - Timing closure
     - By the netlist timing of synthesis (``syn/README.rst``), the output
       FIFO misses 1739 ps by 789 ps in ``yf_egress`` and by 1,771 ps in the
       top run, because the nets to the address and enable pins of its 17
       macros are left unbuffered. The layout estimate passes by 30 ps, and
       two attempts with copied address and enable registers made it worse.
       The window lane was synthesized with its earlier banking only
       (-6,299 ps), and the banking on ``fakeram7_64x256`` has not been
       synthesized, so its timing is not known. The soft and hard engines,
       the framer and the transmit units meet the clock by the estimate and
       by the netlist timing. Input ports with a minimum delay of 0 show hold
       violations of up to 18 ps before layout.
   * - Window registers
     - The braided window keeps about 290 kbit of pipeline registers per
       lane outside its macros (``doc/braided_window.rst`` section 5.2),
       twice the earlier banking. H is built with 10 entries for every
       column rather than ``2C - 4``, so up to about 5,000 of its flops are
       never written. The window lane file is 625 lines, at the house limit.
   * - Window macro fill
     - The braided window uses 448 macros against the cap of 640, and 80
       percent of their beats, but only 49 percent of their words hold live
       data (``make schedule``), short of most of them. The soft arrays are
       set by bandwidth, since a soft word is read about every 9 slots and
       lives about 60. Storing what a stage reads, which would cut the
       reads, widened the fields and needed more macros.
   * - Verilator build
     - ``make test SIM=verilator`` builds the top-level testbench with the
       engines as hierarchical blocks in 445 s and 1.8 GB with two jobs, and
       923 s with four jobs on a loaded machine, just over the 15 minutes
       aimed at. Every receive test passed in Verilator on the earlier
       window. ``count_ones`` of ``yf_rxfrm_corr`` is inlined 4,096 times,
       which gives 66 MB of C++. Coverage has not been collected.
   * - Engine enable fanout
     - The pipeline of each soft engine runs on a clock gated by its enable
       through ``yf_clk_gate``, which synthesis maps to the library's
       integrated clock gate, so the enable no longer reaches about 28,000
       register enables. The gated clocks have not been through layout.
       The elaboration check warns that the enable register clocks the
       engines, because it takes the clock gate as a black box.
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
       after a flush. The expected drops and failed beats follow the host
       beats that were received, because the model has no timing of the
       output FIFO.
   * - Fixed-point loss
     - Measured in full on the idealised schedule (``make ber``) and in
       quick mode on the exact window schedule
       (``make ber-window BER_ARGS=--quick``). The full exact-schedule study
       has not been run.
   * - Staircase decoder units outside the top level
     - ``yf_bch_hd_stc`` and ``yf_ham_sd`` are not in ``rtl/yf_top.f``,
       because the top does not instantiate them yet. ``make lint`` checks
       each alone, ``make elab`` and ``make synth`` do not take them, and
       their synthesis figures come from ``make synth-one`` runs given in
       ``doc/staircase_decoder.rst``. ``yf_ham_sd`` takes about 31,500 um2
       of logic, and its area has not been reduced.
   * - Proof properties in the RTL
     - The ring distance properties of the window proof are stated in the
       proof harness only. The window RTL keeps its ring and timing
       assertions, but the distance properties are not repeated as
       concurrent assertions that the simulator runs.
   * - Coverage
     - Not collected yet. The testbenches build in Verilator for it.
   * - Layout and equivalence
     - ``make pnr`` does not exist yet. No layout or equivalence check has
       been run.
   * - Mutants
     - 52 live rows. In the last full ``make mutants`` 43 rows were killed
       and 5 proved equivalent by the Yosys equivalence flow on the mutated
       module, because the loop pass that each adds only writes past the end
       of an array. After that run ``m053`` and ``m061`` were proved
       equivalent in the same way, ``m030`` and ``m042`` left the table
       because their lines were rewritten (the RAM wrapper has no write mask
       now, and the root tables of ``yf_bch_hd_t3`` are cleared whole), and
       ``m060`` was waived. Two rows are waived: ``m022``, whose register is
       always loaded before it is read, and ``m060``, whose extra generate
       pass assigns past the end of two vectors, which the equivalence flow
       cannot read. ``m027`` and ``m028`` left with the window control that
       held their lines.
   * - CI run time
     - ``make check`` took 2383 s on a clean clone on the 8-core machine
       (lint 605 s, test 1196 s, elab 75 s, formal 190 s and schedule 555 s
       side by side, then mutants 1187 s), over the 30 minutes that it must
       stay within. The mutants ran beside other runs of the machine, so
       their figure is high. The tests took 8,032 CPU seconds, so on two
       cores the tests alone take over an hour, and ``make check`` is
       expected to take more than the 100 minutes allowed there. It has not been measured with two
       cores. The longest tests (``rx_throughput``, ``alarm_sd``,
       ``rx_mode_switch``, ``reset_domains``, ``rx_counters``) take 6 to 9
       minutes each, and both window schedule checks take over 9 minutes
       beside the tests.
