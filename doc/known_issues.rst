.. ============================================================================
.. known_issues.rst : open limitations and failing checks
.. ============================================================================

=============
Known issues
=============

1. Open items
=============

The following table lists every target that is not met or not measured,
every test that is known to fail, and every weakness found so far. Each line
gives the reason. Tests marked as known issues in ``dv/tests/*.list`` carry
the same reason there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Staircase flags near the threshold
     - A rejected column component flags every row of the previous block
       (interface section 9.5), so near the threshold most rows are flagged
       while few bits are wrong (22,047 of 37,888 rows at 13.9 dB with 50
       wrong bits of 18.1 M, ``make ber-stc BER_ARGS=--quick``). The full
       curve of ``doc/staircase_decoder.rst`` section 6 was measured before
       this rule and the rejection of known-zero corrections, and then left
       rows in error without a flag below 13.85 dB, because the errors and
       corrections of a component can add up to another codeword.
   * - Staircase latency with line gaps
     - With the line valid in every cycle each host beat position leaves at
       the same latency in every frame (``stc_rx_full_rate``). With 10
       percent line gaps (``stc_rx_clean``) 188 of the 1,912 host beat
       positions left up to 3 cycles apart in two frames, counted from the
       egress read of their last bits, because the egress sends at most one
       host beat per cycle and a burst of tile rows queues behind earlier
       beats. Interface section 9.6 asks for a fixed number of cycles per
       position, so the staircase egress meets it only without gaps. The
       tests check the latency only over gap-free spans.
   * - Staircase window proof
     - ``formal/stc_win`` proves the pointer order on the timing module
       alone. Its harness computes tile-row completions from the frame
       position rather than from the arrival's fill counter, takes the
       egress read beats from the table of the schedule checker, and
       assumes that line gaps add no state, which the proof file argues but
       does not prove. Bank conflicts and data are checked by simulation
       assertions and by ``make schedule`` only.
   * - Staircase window registers
     - The window keeps about 32,000 flops of egress read stages beyond the
       register table of the reviewed schedule (``doc/staircase_window.rst``
       section 5.2). The egress gearbox keeps three tile rows and relies on
       the window never leaving more than two waiting, which only an
       assertion checks, and its 16-cycle flush drain assumes the window's
       hand-over of at most 4 cycles after a flush.
   * - Staircase egress drops
     - The staircase egress unit test never drops a beat at the output
       FIFO. The drop rule in staircase mode is checked at the top level by
       ``stc_rx_backpressure`` (532 drops, each followed by a flagged beat).
   * - Error injector in staircase mode
     - ``inject_stc`` compares a staircase line with inversions at 1e-3
       with the model bit for bit, but no test decodes an injected
       staircase loopback, so the staircase receive counts under injection
       are checked only on model-written lines.
   * - Injector gap distribution
     - The gaps between inversions of a lane are uniform over ``GAP_BASE``
       to ``GAP_BASE + 2^GAP_SPREAD - 1`` (interface section 7.7), not
       geometric, so the errors are spread more evenly than independent
       errors of the same rate. ``inject`` checks the count against a
       Poisson bound of four standard deviations, which is wider than the
       spread of such gaps.
   * - Alarm decisions near an interval end
     - The model places a receive event within 100 cycles after and 16
       cycles before the cycle of the line beat that decides it, so an
       interval whose counts cross a threshold only inside these margins is
       accepted with either outcome. The alarm tests keep their thresholds
       far from the counts, and only the intervals of the first lock and of
       the end of the injection are left open. The corrected-bit and
       failed-beat counts of an interval never saturate in simulation.
   * - Mid-run counter snapshots
     - A counter snapshot taken during traffic is compared with a range,
       because the model places an event 16 cycles early to 100 cycles late.
       Snapshots at the end of a run are compared exactly.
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
       FIFO misses 1739 ps by 1,940 ps at the slow corner in ``yf_egress``
       (``make synth-units``), because the read enable of its 17 macros
       hangs on one gate. The layout estimate passes by 17 ps, and two
       earlier attempts with copied address and enable registers made it
       worse (best -788.7 ps). The bank part of the staircase window misses
       by 1,340.5 ps, and its hold by 50 ps, for the same reason at the
       address and write data pins of its macros
       (``doc/staircase_decoder.rst`` section 5). Registered copies at the
       pins need every access computed one beat early by the timing module,
       which has not been tried, so these pins need buffer trees in layout
       or that change. The arrival part of the staircase window misses the
       layout estimate by 260 ps on paths from the ring half select to the
       tile outputs after three runs. The batch select of the braided soft
       stages misses by 20.1 ps (stage 3) and 8.7 ps (stages 1 and 2), and
       the window lane misses the estimate by 146 ps. ``yf_ingress`` meets
       the clock by 0.6 ps. Input ports with a minimum delay of 0 show hold
       violations of up to 9.2 ps before layout.
   * - Whole-design timing
     - ``make synth`` synthesizes the units, the engines and every distinct
       stage of the braided window lane (``syn/README.rst``), but OpenSTA
       gave no result for the lane on its shell (stopped after 20 minutes of
       CPU with 301,028 budgeted pins) or for the top (slow corner stopped
       after 23 minutes, fast corner not started), so there is no
       whole-design figure. This was the second attempt, after a timing
       model of the lane that ran past 9 GB. The lane with ``H`` of
       ``2C - 4`` entries has not been synthesized again.
   * - Window registers
     - The braided window keeps about 290 kbit of pipeline registers per
       lane outside its macros (``doc/braided_window.rst`` section 5.2),
       twice the earlier banking. The window lane file is 632 lines, above
       the house limit of about 600.
   * - Window macro fill
     - The braided window uses 448 macros against the cap of 640, and 80
       percent of their beats, but only 49 percent of their words hold live
       data (``make schedule``), short of most of them. The soft arrays are
       set by bandwidth, since a soft word is read about every 9 slots and
       lives about 60. Storing what a stage reads, which would cut the
       reads, widened the fields and needed more macros.
   * - Verilator build
     - With the staircase decoder in the top, ``make test SIM=verilator``
       built the top-level testbench in 1,086 s and 2.4 GB with two jobs
       while the machine held a load average of 25 to 60, over the 15
       minutes aimed at (``dv/tests/README.rst`` section 5). The braided
       top took 872 s. The build was not timed on an idle machine, and
       hierarchical blocks for the staircase engines did not shorten it.
   * - ``rx_counters`` in the coverage build
     - In the Verilator build with line coverage, whose host sink draws
       another ready pattern, one host beat is flagged that the model leaves
       unflagged (lock 1, frame 4, host beat 629, 152 cycles after a loss
       of lock). The plain Verilator build and the simulator pass. Whether
       the design or the model is wrong under that pattern is not settled.
       Verilator draws every ``$urandom`` from one generator, so the sink's
       pattern cannot be replayed in the simulator.
   * - Coverage
     - Measured in Verilator over the braided receive tests only, before
       the staircase decoder was placed: 97.2 percent of lines and 93.4
       percent of branches of ``yf_top``, with ``yf_stc_enc`` at 69 and 25
       percent because those tests run no staircase traffic. The staircase
       receive path has no coverage figure, and coverage is not part of
       ``make check``.
   * - Engine enable fanout
     - The pipeline of each soft engine runs on a clock gated by its enable
       through ``yf_clk_gate``, which synthesis maps to the library's
       integrated clock gate, so the enable no longer reaches about 28,000
       register enables. The gated clocks have not been through layout.
       The elaboration check warns that the enable register clocks the
       engines, because it takes the clock gate as a black box. The enable
       of ``yf_ham_sd`` still reaches about 30,000 register enables.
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
       output FIFO. ``tb_yf_regs`` leaves the tile-row count ports of the
       staircase at zero, so those counts are checked at the top level only.
   * - Shorter CI runs
     - ``rx_clean`` runs four frames, so its check that a host beat position
       keeps its latency from frame to frame sees 631 of the 999 positions
       twice. ``rx_latency`` checks every position.
   * - Fixed-point loss
     - Measured in full on the idealised schedule (``make ber``) and in
       quick mode on the exact window schedule
       (``make ber-window BER_ARGS=--quick``). The full exact-schedule study
       has not been run.
   * - Layout and equivalence
     - ``make pnr`` does not exist yet. No layout or equivalence check has
       been run.
   * - Mutants
     - 61 live rows, 30 in control logic. Eight are noted as equivalent,
       because the loop pass that each adds only writes past the end of an
       array, and ``make mutants`` proves each of them on the mutated
       modules before anything is simulated. Where both copies elaborate to
       the same netlist, source lines aside, that identity is the proof, and
       otherwise the Yosys equivalence flow decides. ``m067`` lies in a
       function of a package, and its note names the two window modules
       that call it, which are both proved. Two rows are waived: ``m022``,
       whose register is always loaded before it is read, and ``m060``,
       whose extra generate pass assigns past the end of two vectors, which
       the equivalence flow cannot read. ``m065`` left the table with the
       frame-end guard of the staircase tile-row completion that held its
       line. It survived every test, and the guard never decides, because
       the 2,584 pad bits after tile row 255 start on a ring boundary and
       never complete a tile row, so it was removed and an assertion now
       checks that no tile row completes past the end of a frame.
   * - CI run time
     - ``make check`` must end within 30 minutes on 8 cores and within
       100 minutes on 2. The run of this release on a clean clone passed
       every target in 2,457 s under ``taskset -c 2-7`` (six cores) while a
       second run held the other two cores, so the 8-core figure is not
       measured on its own and this one is over the 30 minutes. The 2-core
       run at an earlier commit, on a machine loaded by other jobs, took
       6,211 s, over the 100 minutes, and lost its lint to the
       out-of-memory killer (``dv/tests/README.rst`` section 7). The tests
       of this release take about 7,000 s of CPU time, so two free cores
       are expected to need about 90 minutes, close to the limit. The tail
       of the mutants is the 11-minute equivalence proof of ``m061``, and
       Verilator lint of the top takes 5.6 GB.
