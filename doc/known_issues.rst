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
the same reason there. No test of release 1.0 is marked so, and none of the
items below is a known data corruption, hang or missing feature. The one
block row in error without a flag of the braided study is the error that
interface section 9.5 names as beyond the flag, a wrong bit whose two
components were both decoded into other codewords.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Staircase egress at the end of a lock
     - The staircase egress sends the host beats of each tile row as one
       burst after a wait counted in frame beats. ``stc_rx_los_end`` ends a
       lock by the LOS timeout at frame beat 1,133 of its fourth frame, with
       10 percent line gaps and the line running on after the outage. The
       1,411 host beats of the third frame that leave before the LOS keep
       the latency of their positions in the two frames before (20 to 35
       cycles after the egress read), and ``a_burst_on_time`` holds
       (``make test ONLY=stc_rx_los_end``). Only this one end of a lock is
       run with gaps. A lock ended by FAW misses or by a flush in another
       phase of the frame is not run with gaps, and the tile rows that
       would be read after the LOS are dropped by the flush, so they are
       never measured.
   * - Staircase window proof
     - ``formal/stc_win`` proves the pointer order and the accesses found
       one beat ahead for the macro registers on the timing module alone.
       Its harness computes tile-row completions from the frame position,
       7 beats after the beat of the last codeword of each row, rather than
       from the arrival's fill counter, and assumes that line gaps add no
       state, which the proof file argues but does not prove. Bank
       conflicts and data are checked by simulation assertions and by
       ``make schedule`` only.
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
     - ``stc_inject_loopback`` loops a staircase line with inversions at
       1e-3 back to the receiver. The transmitted line matches the injector
       model (5,644 bits inverted), and the 1,448 host beats of its one lock
       and three counter snapshots match the staircase receive model, with
       the 239 beats of block 0 flagged and no unflagged beat in error
       (``make coverage``). It runs 2.5 frames at one rate, and the
       loopback LLRs are all of size 15, so the inner decoder sees hard
       errors only.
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
     - By OpenSTA on the synthesized netlists of ``d2507d6``, timed by parts
       with every part and unit as a box of the port times of its own run
       (``syn/README.rst`` sections 5 to 7), every unit, engine and part
       meets setup at the slow corner and hold at the fast corner from
       register to register, the least being +8.6 ps of hold from the
       enable register of a bank macro to its pin in the lane shell
       (``make synth-part-yf_brd_win_lane``). The stage 3 bypass wire of
       the lane, which missed by 347.8 ps between two budgeted boxes, meets
       setup by 1,269.6 ps and hold by 41.9 ps with the times of both
       stages, and the completion wire of the staircase window, which
       missed in the same way, meets setup by 1,286.7 ps (``make
       synth-part-yf_brd_win_lane`` and ``make synth-part-yf_stc_win``
       with the steps of ``make synth-time``). The units and parts other
       than the lane and the staircase window were synthesized and timed
       again with the split port budgets of ``syn/README.rst`` section 3
       (``make synth-units`` and ``make synth-part-<part>``, section 6.1).
       Every inner slack meets, the least being +15.3 ps of setup in
       ``yf_txfrm``. Against the budgets alone ``yf_egress`` misses setup
       by 86.9 ps on an input path from ``i_rx_tready`` and ``yf_txfrm`` by
       24.0 ps on an input path from ``i_inject``, and the layout estimate
       misses on output paths of ``yf_txfrm`` (326 ps), ``yf_bch_hd_stc``
       (180 ps), ``yf_gang`` (146 ps) and ``yf_ham_sd`` (31 ps). The lane
       and the staircase window keep their figures with 0.4 of the period
       outside both sides of every port, against which the staircase
       arrival missed by 112.0 ps and the decode stage by 175.8 ps. The
       layout estimate of the staircase window misses by 228 ps on a path
       that the window shell meets by 390.1 ps. The hold figures are of
       ideal clocks, and the hold of the box ports in layout rests on the
       skew between the blocks, which no run has measured. These
       synthesis figures predate the output stages of the retimed units
       (next items), and were not measured again.
   * - Whole-design timing
     - The whole design, timed by parts with every part and unit as a box of
       the port times of its own run, meets setup at the slow corner by
       0.6 ps and misses hold at the fast corner by 2.1 ps (``make
       synth-top``, ``make synth-time SYNTH_TOP=yf_top`` and ``make
       synth-total`` on the RTL of ``d2507d6``, ``syn/README.rst`` section
       6.2). The setup figure is that of the top input ``i_tx_tvalid`` into
       ``yf_ingress`` against the budget of ``yf_top.sdc``, and every path
       between two units meets setup by 140.4 ps or more and hold by 28.6
       ps or more. The hold misses, of up to 2.1 ps, lie on inputs of the
       top with a minimum delay of 0 (``i_rst_n`` into ``yf_ingress``, and
       ``i_line_rx_llr``, the APB inputs and the reset into ``yf_rxfrm``,
       ``yf_regs`` and the decoder shells), and layout is expected to fix
       them with delay cells. The figures are of ideal clocks and pin loads,
       without wires or clock trees. The arc of a box from its inputs to an
       output takes the longest delay of any input in its fan-in, and the
       lane and window parts were timed while the port-time script took its
       present form (``syn/README.rst`` section 6.1). The whole design was
       not timed again with the unit netlists of the split budgets, nor on
       the RTL of ``f1637bd``, in which ``o_tx_tready`` is also gated with
       the run state of the transmit direction, so the path from the run
       registers of ``yf_regs`` and ``yf_gang`` through ``yf_ingress`` to
       that port is untimed at the top. ``make synth`` as one target and
       ``make synth-table`` were not run.
   * - Window registers
     - The braided window keeps about 290 kbit of pipeline registers per
       lane outside its macros (``doc/braided_window.rst`` section 5.2),
       twice the earlier banking. The banks moved out of the lane, which is
       now 426 lines.
   * - Window macro fill
     - The braided window uses 448 macros against the cap of 640, and 80
       percent of their beats, but only 49 percent of their words hold live
       data (``make schedule``), short of most of them. The soft arrays are
       set by bandwidth, since a soft word is read about every 9 slots and
       lives about 60. Storing what a stage reads, which would cut the
       reads, widened the fields and needed more macros.
   * - Correlator slices in Verilator
     - The framer correlators stand in eight slices for the proof by
       parts. Verilated alone they give 2.1 MB of C++ against 0.4 MB as
       one loop (``dv/tests/README.rst`` section 5). The coverage build of
       the top, which ``make coverage`` runs in CI, has not been run with
       them, so its time and memory are not measured.
   * - Verilator build
     - The coverage build of the top-level testbench took 1,676 s of wall
       time and 1,509 s of CPU time at 4.8 GB on two cores beside the
       mutants (``make coverage`` in ``make check`` on ``e6e55d9``), past
       the 15 minutes aimed at. It is the longest chain of the 2-core run.
       Most of its C++ is one coroutine of the tests of ``tb_top``, into
       which Verilator inlines the tasks of the APB model at every call.
       Verilator 5.052 refuses to keep these tasks out of line, because
       they write variables of their module and drive the bus beside
       nonblocking assignments. A lower optimisation level of the C++
       compile was not measured. Leaving ``dv/tb`` out of the coverage
       instrumentation takes only 0.6 MB off the 331.5 MB of C++ of the top,
       and did not shorten the build beyond the spread of the load, so the
       testbench stays instrumented (``dv/tests/README.rst`` section 5).
   * - Random state of the models in Verilator
     - The bus-functional models passed their random state to the draw
       function as an ``inout`` argument. In the coverage build with
       ``dv/tb`` left out of the instrumentation, Verilator 5.052 made that
       state a local of the drawing process, which started from zero at
       every call, and dropped its seeding, so every draw was zero. The line
       driver then took three gaps before every beat, so ``rx_clean`` ran
       into its watchdog, and the host sink was always ready, so
       ``rx_backpressure`` and ``stc_rx_backpressure`` dropped nothing. The
       design was not at fault. The models now step their state by value
       and a zero state ends the run (``dv/tests/README.rst`` section 4).
       The three tests and eleven variants of their patterns pass in both
       simulators with the same host captures (section 6.5 there). The
       C++ of the plain ``SIM=verilator`` build of ``tb_top`` with the old
       models (``ee35af8``) holds the same locals, so the tests of
       ``tb_top`` drew only zeros under ``make test SIM=verilator`` before,
       which was read from the C++ and not run.
       That of the instrumented build of ``make coverage`` keeps the four
       states and seeds them, so CI was not affected. No other variable of
       a module is passed as an ``inout`` argument in ``dv``, and only the
       model state has the zero check.
   * - Coverage
     - ``make coverage`` is part of ``make check`` and fails below 90
       percent of the lines or branches of ``yf_top``. Over its 33 runs on
       ``b254ea3`` it reads 96.8 percent of lines and 97.5 percent of
       branches, with ``yf_stc_enc`` at 79.6 percent of its lines,
       ``yf_txfrm`` at 84.0 and ``yf_stc_dec`` at 88.3, and all 63
       cover-point bins are hit (``make coverage``, ``dv/tests/README.rst``
       sections 6.2 and 6.3). Two bins were removed, the braided correction
       of three errors, which the t=2 code cannot make, and the staircase
       egress slots 6 and 7, which its slot counter of six values never
       takes. ``bch_hd_stc.refused`` still counts every refusal, because no
       rule gives the distance of a refused t=3 word, and its t+1 patterns
       are the planted ones of ``stc_rx_errors``. The burst bins count the
       bursts of the line stimulus, one braided and two staircase, not what
       the design does with them. The flush covergroup keeps a cross bin of
       a braided flush in slot 5, which no run can hit.
   * - Engine enable fanout
     - The soft engines, the six stages of ``yf_ham_sd`` and the word delay
       of the t=3 decoders run on clocks gated by their load enables
       through ``yf_clk_gate``. The gated clocks have not been through
       layout. ``make elab`` warns (about 18 times) that a register clocks
       a block that reads registers of the same edge at every register
       that drives a clock-gate enable, because it takes the clock gate as
       an empty black box and does not see its latch. The register and
       area figures of ``doc/staircase_decoder.rst`` section 5 predate the
       stage gates.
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
   * - Shorter CI runs
     - ``rx_clean`` runs four frames, so its check that a host beat position
       keeps its latency from frame to frame sees 631 of the 999 positions
       twice. ``rx_latency`` checks every position.
   * - CI run time
     - ``bash .ci/run`` on a clean clone of ``2bd18c4`` with an empty
       ``HOME`` took 2,939 s and 2,860 s on 8 cores, each with about
       21,000 s of CPU time, over the aim of 30 minutes. On the same day
       and machine ``56fef66`` took 2,845 s, where it had taken 1,309 s
       when the times of ``dv/tests/README.rst`` section 7 were measured,
       so the rise is the speed of the machine and not the work of the
       run. The 2-core time was not measured at that speed, and it could
       exceed the limit of 100 minutes.
   * - Braided rows in error without a flag
     - A wrong bit whose two components were both decoded into other
       codewords leaves without a flag (interface section 9.5).
       ``make ber-window`` found one such block row at 13.15 dB in the
       floating-point model (seed 2,315,000, lane pair 1, lane 1, block
       row 732) and counts such rows apart (``doc/decoder.rst`` section
       7.6). The fixed-point model, which the RTL matches, left none in
       the full study, so the case cannot be replayed on the RTL. In that case stage 4 of block row 770 corrected back bits
       of the front component in the slot after its last decode, before
       row 732 left. A rule that flags the front rows of a component when a
       later decode changes one of its bits would have flagged the row, but
       it sees only changes that land before those rows leave. A probe of
       it on that one trial, outside the study, flagged the row and raised
       the flagged rows by about 10 percent in both variants. The rule is
       not specified.
   * - Layout
     - ``make pnr`` fails on eight of its 34 units (``syn/README.rst``
       sections 9.5 to 9.7, ``make pnr-<unit>``). Of the 27 units laid out,
       25 meet setup and hold at ``WC`` and ``BC``, route every net with no
       router violation and have their routed netlists proved equal to
       their RTL. ``yf_gang`` misses setup at ``WC`` by 71.3 ps and hold by
       539.8 ps at ``WC`` and 316.5 ps at ``BC``, and ``yf_stc_win_final``
       misses setup at ``WC`` by 69.1 ps through hold buffers on its
       inputs. The framer shell ``yf_rxfrm.shell``, laid out around its
       six parts as blocks, stops at global routing with 16.6 percent of
       its die over capacity. The staircase banks did not finish global
       placement in 46 minutes, and the staircase decode part was not run
       again. The two braided soft stages and the braided bank array now
       fit their pins, but stop in the hold repair of the clock tree stage
       behind trees of 550 to 1,120 ps, which their pin-sized dies set.
       The logic of the braided lane around its parts, the windows, the
       decoders and the top are laid out by no run, and ``make pnr`` as
       one target was not run. ``make synth`` was not run again after the
       output stages of ``yf_txfrm``, ``yf_ham_sd``, ``yf_bch_hd_stc``,
       ``yf_gang``, ``yf_stc_win_arrival`` and ``yf_brd_win_stage4`` moved
       ahead of their registers, so its figures are those of the earlier
       RTL. Minimum port delays at ``WC`` are those read from trees at
       ``BC``. The minimum input delay credited to ``yf_egress`` exceeds
       its routed tree less its skew by 25.5 ps, more than its hold slack
       of 13.9 ps, so its inputs may be short of hold in the block.
   * - Gang shell layout
     - ``yf_gang`` misses setup at ``WC`` by 71.3 ps and hold by 539.8 ps
       at ``WC`` and 316.5 ps at ``BC`` (``make pnr-yf_gang``). Its
       registers are clocked 484 to 532 ps after the edge at ``WC`` on a
       die set by its 78 deskew macros and its pins, so even an output
       straight from a register misses. The clock pins of the macros are
       the earliest sinks of its tree, 172.6 ps ahead of the latest
       register at ``BC``, so its inputs are credited with -40.9 ps, and
       the partner link inputs, which enter registers through one or two
       cells, need more delay than the hold repair places before its
       buffer limit. A tree built without the insertion delays of the
       macros gave the same tree. The gang shell would be laid out with
       its neighbours in a larger block.
   * - Retimed unit outputs between valid beats
     - The retimed output stages hold data registers without reset, so
       some outputs differ from the earlier RTL in cycles in which their
       valid is low: ``o_correct_mask`` of ``yf_bch_hd_stc`` is unknown
       until its first word and then holds the last mask, where the
       earlier RTL gave 0 in simulation, ``o_gang_line`` of ``yf_txfrm``
       holds its last beat, or an unknown value after a reset, while
       ``o_gang_valid`` is low, and
       ``o_next_sign_tiles`` of ``yf_stc_win_arrival`` already holds the
       signs of a waiting beat after a flush while no tile row is
       complete. Every user reads them only with their valid. A
       side-by-side run of the earlier and present units in 14 top-level
       tests found no other difference at any port. A proof of each
       present unit against the earlier one was not reached: the checker
       gave no answer for four units and stopped on input sequences that
       the units' own assertions refuse for the other two.
   * - Testbench delays by build
     - The bus-functional models draw from generators of their own, so the
       host and line streams are the same in every build, but the delays
       that the tests of ``tb_top`` draw with ``$urandom_range`` and
       ``$urandom`` take other values in the simulator and in each
       Verilator build. These tests therefore run the same sequence at
       other cycles in each build. A check that depends on the cycle of an
       event against the host stream must hold the host gaps off around
       it, as ``reset_domains`` does at its receive restart. Drawing the
       test delays from a generator of the testbench would change the
       stimulus of about 15 tests and was not done.
   * - Discarded underruns
     - Interface section 6.1 gives 8 braided and 10 staircase zero beats,
       and section 11.3 gives 9 for each instance of the pair, as the most
       that a stop can discard after they were counted. The figures come
       from a cycle model of the flow control of the transmit units written
       from the RTL, not from a simulation of the design. Worked by hand,
       the braided figure is exact, and the staircase and pair figures are
       bounded by 11 and 10.
   * - Gang tests of the regression list
     - ``gang_change_enable`` clears ``GANG.ENABLE`` of the secondary and
       then of the primary in traffic. The assertions of the encoder and of
       the row counts that it first tripped now hold, after the stop of a
       cleared ``GANG.ENABLE`` was made four cycles long and the counts
       were made to change path only after five cycles without a row pair.
       Its check still expects two host beats of each half whose last rows
       left the decoders about 27 cycles before the stop, which the design
       discards with the stop as a stop does (interface section 9.4). The
       model or the design was not traced further. ``gang_reset_soft`` fails in the model on ``CNT_RX_FRAMES`` of the
       primary (5 read, 4 expected), because the model stops the framer of
       the primary at the receive stop of the secondary, where interface
       section 11.2 keeps it searching while its own ``rx`` field is set
       and the pair is formed. ``gang_reset_primary`` stops in the
       testbench with ``o_apb_pready`` low after the reset of the primary
       alone has ended, which the testbench forces on the port of the
       primary and which was not traced further. Both are in
       ``dv/tests/gang.regress.list`` and outside CI, and CI checks the
       same properties in ``gang_reset_secondary`` and ``gang_events``.
   * - Gang lead flush
     - The lead of the pair is computed three cycles after the pair view
       that it describes, so a lead beyond 32 beats flushes the locked pair
       three cycles late, and the beats read in those cycles still reach
       the decoders before the flush. When the lead goes beyond the limit
       and comes back within those cycles while the later line starts a
       frame, the pair locks one frame later than interface section 11.4
       gives. The proof of ``formal/gang_rx`` bounds the flush to three
       cycles of the pair view.
   * - Gang coverage and cover points
     - The line and branch coverage of ``yf_gang`` and of the gang paths
       of ``yf_top`` has not been measured, because ``tb_gang`` with two
       instances has not been built in Verilator, and ``make coverage``
       runs ``tb_top``, where no pair forms. The coverage figure of
       ``yf_top`` therefore counts ``yf_gang`` in its release behaviour
       only. The cover points of the pair (each flush cause, the pair
       formed and lost, the lead at its limit and flush events of both
       instances in one cycle) are not written.
   * - Gang lint
     - Verilator cannot hold the two instances of ``yf_gang_pair`` in the
       memory of a lint run (stopped at 9.7 GB), so the Verilator run of
       ``make lint`` reads the pair top against the port list of
       ``yf_top`` in ``rtl/lint/yf_top_ports.sv``, and slang reads the
       pair whole. A port list that drifted from ``yf_top`` would show in
       the slang run only.
   * - Gang timing
     - The whole-design timing of section 6.2 of ``syn/README.rst`` is of
       ``d2507d6``, before the gang. ``yf_gang`` alone meets setup at the
       slow corner by 225.2 ps and misses hold at the fast corner by 50.0
       ps on its line input into the write data of its deskew macros
       (``make synth-one SYNTH_TOP=yf_gang``), and ``yf_top`` with it was
       synthesized (1,371,773 cells, estimate +1 ps) but not timed. The
       link ports take the stream budget of ``yf_top.sdc``.
   * - Gang swapped lines
     - Swapped lines show as both receivers unlocked with the pair
       formed, as interface section 11.4 gives. No status bit tells a
       swap from a line without a FAW of either role.
   * - Gang model and testbench
     - The model of the pair does not follow the cycles of the pair view,
       the buffer and the exchange. It places pair events at the line beat
       that decides them and lets pair beats within 14 cycles of a flush
       leave or not. At a stop of the pair receive direction it checks
       ``CNT_FIFO_DROPS`` between bounds, because the testbench logs the
       host transfers and not the beats that the FIFO held. The testbench
       compares the two instances except in the three cycles after a
       write of ``GANG`` and while an instance runs without
       ``GANG.ENABLE``. The events of the pair test lists are placed for
       the lock times of seed 1.
   * - Role swap of a formed pair
     - When both instances of a formed pair change ``GANG.PRIMARY`` in the
       same cycle, or one cycle apart, the pair breaks for one cycle of the
       pair view, so the transmit direction stops for one cycle. The
       encoders were not built for a stop shorter than two cycles, which
       is why a ``GANG.ENABLE`` change stops for four. By reading the
       source, the line then has a gap while the direction runs again,
       which ``a_line_continuous`` of ``yf_txfrm`` would flag. No test
       swaps both roles, and no run has shown it.
   * - Assertions across a reset in Verilator
     - Without the sampled reset in their antecedents,
       ``a_count_after_clear`` of ``yf_regs_count`` and ``a_event_wins``
       of ``yf_gang_regs`` fail in ``reset_pulse_counts`` and
       ``reset_pulse_gang`` in the simulator and pass in Verilator. Both
       tests therefore run in the simulator in CI, and the Verilator build
       can miss assertion faults across a reset of one cycle.
   * - Host source at a transmit start
     - ``tx_start`` of ``tb_top`` clears the gap budget of the host source
       with a blocking write, which a refill of the source at the same
       clock edge can overwrite. After a reset with the host stalled, the
       host took random gaps in the first cycles of the next run, which is
       why ``reset_line_idle`` allows underruns. The race was read from the
       source and is not proven.
   * - Minimum port delays of layout
     - The minimum port delays assume that the register beyond a port sits
       on a tree with the latency and skew of the unit's own tree. In the
       block the tree is deeper and the two registers can sit on distant
       branches, so the margin holds only as far as the block's skew
       between them stays within it, which no run has measured. Only
       ``yf_regs``, ``yf_rxfrm_words``, ``yf_rxfrm_shift``,
       ``yf_brd_win_stage4``, ``yf_egress`` and ``yf_gang`` have their own
       tree in the constraints, and that of ``yf_gang`` credits less than
       the default (previous items). A tree moves from run to run: the tree of stage 4 came
       out 16.6 ps earlier on the merge register than the entry that it
       replaced, with a skew 5.3 ps larger, and that of ``yf_egress`` 9.0 ps earlier
       after routing than at the clock tree stage where it was read, so
       its credit exceeds the routed tree less its skew by 5.5 ps, which
       its hold slack of 16.3 ps covers. Every other unit takes the tree of
       ``yf_regs`` (47.3 ps at BC), so a deep tree such as that of
       ``yf_siso`` (171.0 ps) still takes most of its delay cells, and four
       small window parts have trees shallower than that credit, by up to
       20.1 ps, which their hold slack covers.
   * - Mutants
     - 85 live rows, of which ``make check`` on ``7804528`` killed 70,
       proved 14 equivalent and waived 1. The rows ``m096`` to ``m099``
       were drawn over the gang shell and committed before their first run:
       ``m096``, ``m098`` and ``m099`` are killed by the unit tests of the
       gang, and ``m097`` adds a generate pass past the last unit of a lane
       and is proved equivalent, for which the proof read now drops an
       out-of-range part select as it drops an out-of-range index. Before
       the gang there were 81 live rows, 38 in control logic, of which 67
       were killed, 13 proved equivalent and 1 waived. The 2-core run of ``make check`` on
       ``e6e55d9`` killed 60 of the first 73 rows, proved 11 and waived 2
       (``make mutants``, 1,514 s, 2,095 s of CPU time). The rows ``m088``
       to ``m095`` came later and were run alone with ``make mutants``,
       which killed 7 in 5 to 27 s of CPU time each and proved ``m089``,
       and ``m060``, waived before, was proved once the reads let an index
       past the end of an array through. The 8-core run of ``make check`` on
       ``47d9e27`` settled all 81 rows in 502 s with 1,744 s of CPU time
       (``make mutants``). The rows that a long top-level or decoder test
       killed now name short tests of the regression lists, each seen to
       kill them (``dv/tests/README.rst`` section 7.1). ``m052`` is killed
       by an injected error that lands in the frame header on the fixed
       seed of ``inject_short``. Rows prove equivalent on the mutated
       modules before anything is simulated, by netlist identity where
       both copies elaborate the same and otherwise by the Yosys
       equivalence flow. ``m067`` lies in a function of a package and is
       proved on a wrapper that calls it, and ``m013`` on a wrapper with
       the parameters of both its instances. The waived row is ``m022``,
       whose register is always loaded before it is read. ``m088`` hangs
       the simulator at time 0 in the position check of a ring without
       rows, and is killed only because the braided decoder testbench
       checks the shape of every ring and exits the process at time 0.
       ``m023``, ``m025``, ``m063`` and ``m068`` left the table with their
       lines in the egress and window timing changes. ``m080`` writes ones
       into the spare staircase columns 510 and 511, which no read uses,
       and is killed by the assertion that these columns are written as
       zeros.
   * - Idle mode clock gates
     - A gate of the idle mode closes 64 cycles after its mode, reset and
       the stop of its direction have all ended. The 64 cycles are a margin
       over the hand-over after a flush (5 cycles braided, 16 staircase),
       not a derived figure, and the assertions check the ports of a gated
       coder but not that it is empty inside when the gate closes.
   * - Equivalence
     - The routed netlists of the laid-out units of ``syn/README.rst``
       section 9.5 and the synthesized
       netlists of ``yf_regs``, ``yf_bch_hd_word``, ``yf_bch_hd_stc``,
       ``yf_ingress``, ``yf_txfrm``, ``yf_brd_enc``, ``yf_stc_enc`` and
       ``yf_egress`` are proved equal to their RTL (``make equiv``,
       ``syn/README.rst`` section 6.3). ``yf_siso`` and the window lane are
       proved by parts, each kept module alone and the shell with the kept
       modules as boxes (``make equiv-yf_siso``, ``make
       equiv-yf_brd_win_lane``, the lane on ``47d9e27`` with 16 GiB for
       the checker of its two soft variants). For ``yf_siso`` that is a netlist
       synthesized again with its parts kept, so the flat netlist of ``make
       synth-part-yf_siso`` is not proved. ``yf_rxfrm`` is proved by parts
       in the same way, with its correlators as eight slices of 128
       positions (``make equiv-yf_rxfrm`` on ``e25947d``). The slice took
       1,870 s of the default budget of 2,400 s on ``775537b``, so that
       run on ``e25947d`` was given 3,600 s (``EQUIV_WALL``), of which it
       took 1,121 s. The flat correlator as one module gave no
       verdict, synthesized or routed, so the flat netlist of ``make
       synth-units`` is not proved, and the routed netlist of ``make
       pnr-yf_rxfrm_corr`` is proved through its synthesized netlist. The
       lane was proved on ``47d9e27``, before stage 4 took the merge
       register of column 0 from the lane shell, and has not been proved
       again since. The top has not been proved, because its netlist
       holds every unit but the boxed parts flat. The proofs of units with
       a clock gate run without the control rule, so glitches and
       crossings there are unchecked, and the reference of
       ``yf_rxfrm_lock`` holds unknown values, so its proof takes unknown
       values as don't care.
   * - Gate-level runs
     - The whole netlist has not run. The largest run that passed took the
       top netlist, its 16 ``yf_bch_hd_word``, ``yf_ham_sd`` and the 16
       ``yf_bch_hd_stc`` as gates (2.15 million cells), with the 24
       ``yf_siso``, both braided lanes and the rest of the staircase window
       in RTL. It passed ``rx_clean_loopback`` from unknown values in 370 s
       at 5.1 GB, with every control output of the top known after reset
       (``make gatesim``, ``syn/README.rst`` section 6.4). The top run
       with the lanes as gates (3.8 million cells) was killed twice when the
       shared machine ran out of memory, and the whole netlist comes to
       about 11.7 million cells. A gate-level build of ``tb_top`` leaves out
       two underrun checks of ``regs`` and the row count that ``rx_counters``
       needs, which then fails (``dv/tests/README.rst`` section 9). The soft
       engine and BCH testbenches read ``u_dut.LATENCY``, which a netlist
       need not keep.
   * - Stall proofs
     - The t=2 stall proof runs on GF(2^3), and the t=3 stall proof covers
       ``yf_bch_hd_t3`` only. The delay line and syndrome registers of
       ``yf_bch_hd_stc`` are checked under stalls by ``bch_hd_stc_stalls``
       only. That three or four errors are flagged is proved but checked
       in simulation by the test vectors only, not by assertions.
   * - Unknown values in Verilator
     - The top-level tests that run in the Verilator coverage build cannot
       see unknown outputs. Only the tests kept in the simulator make that
       check (``dv/tests/README.rst`` section 4).
   * - Proved properties without a simulation assertion
     - The properties that need the sent codeword or the error weight
       stand in the proof harnesses only: that every pattern of three
       (t=2) or four (t=3) errors is flagged, and the corrections of a
       watched word in the stall proofs. Their simulation forms are the
       assertions named in ``doc/hard_decoder.rst`` section 4 and
       ``doc/staircase_decoder.rst`` section 4, and the flagging is checked
       by the test vectors. The watched-entry order of ``formal/fifo_order``
       is checked in simulation by the scoreboard of ``fifo_random``, not by
       an assertion, and about 30 immediate invariants of the
       ``formal/stc_win`` harness, which give the timing state as functions
       of the frame beat, have no simulation form.
