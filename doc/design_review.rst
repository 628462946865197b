.. ============================================================================
.. design_review.rst : review findings against the architecture
.. ============================================================================

=======================
Design review findings
=======================

1. Findings
===========

The architecture was reviewed before design work by readers who had no part
in it and worked concrete cases through it. The findings and their fixes are
given in the following table. The last column names the test, assertion or
run that covers each finding, and says so where that check does not exist
yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With two guard rows the back results of a block row had to be written
       17 beats after issue, less than a soft engine needs. Results landing
       mid-slot were seen or not depending on slot lengths and line gaps, so
       no model could be bit-exact.
     - serious
     - G = 3, so front rows are at least 28 beats old. The receive datapath
       advances only on accepted beats and every engine round trip is fixed
       in beats, so visibility follows from beat arithmetic in the RTL and
       the model alike.
     - ``make schedule`` checks the beat schedule for every slot pattern.
       ``brd_dec`` compares the decoder with the exact-schedule model bit for
       bit, and ``brd_dec_gaps`` repeats it with random beat gaps. The window
       asserts every engine round trip. ``rx_awgn_near`` compares the top
       level with the models.
   * - 2
     - A row flag waited for a component whose back bits later decodes could
       still change, about 530 cycles after the line beat.
     - serious
     - A row flag combines the final syndrome and parity of its own back
       components with the last hard outcome of the components holding its
       front bits, and is complete 101 slots after the row.
     - ``rx_latency`` measures line-in to host-out. ``brd_dec`` (seed 3, near
       the threshold) compares every row flag with the model.
   * - 3
     - The staircase window held six blocks, so the arriving block overwrote
       rows that egress had not read.
     - serious
     - Seven block buffers. The arriving block reuses the oldest buffer
       behind the egress read.
     - ``stc_rx_full_rate`` takes one LLR beat in every cycle for 20,000
       cycles with no drop and compares every host beat with the model.
       ``formal/stc_win`` proves without a bound that decodes stay behind
       the arrival, egress behind the last decodes, and the arrival behind
       egress, and the window asserts the same in simulation.
   * - 4
     - After a bit slip the receiver relocks onto a transmitter that never
       restarted. Zero history is then wrong, and wrong bits could leave
       unflagged.
     - serious
     - Every host beat holding bits of rows R0 to R0+20 after a reset or
       relock (staircase, the first block) is flagged by row index.
     - ``rx_recovery_slip`` at the top level, and ``stc_rx_recovery_slip``
       in staircase mode, where block 0 of the new lock is flagged.
       ``brd_dec`` and the model check
       that rows 0 to 20 of every lock are flagged. ``brd_dec_relock`` checks
       that after a flush the decoder again takes zero, certain history, on a
       relock to a transmitter that restarted.
   * - 5
     - Loss of signal delivered as zero LLRs decodes to an all-zero codeword,
       which passes every check and leaves unflagged.
     - serious
     - A pilot check on every locked beat declares loss of signal within a
       few beats and flushes before those rows reach the host.
     - ``rxfrm_outage_zero``, ``rxfrm_outage_random`` and
       ``rxfrm_outage_valid`` on the framer, ``stc_rx_recovery_los`` at the
       top level in staircase mode, and ``rx_recovery_zero``,
       ``rx_recovery_random`` and ``rx_recovery_valid`` at the top level in
       ``make regress``.
   * - 6
     - Signal fail cleared during an outage because no output means no
       corrected bits.
     - serious
     - Signal fail is also raised for an interval that held unlocked time,
       loss of signal or too many failed beats.
     - ``alarm_sf`` polls the alarms once per interval of 1000 cycles
       across a line outage of 3000 cycles and compares every poll and
       interrupt cause with the model. SF is raised before the first lock,
       cleared once locked, raised by the outage, held through it and the
       relock, and cleared after. The test is a known issue for its host
       beat check (``doc/known_issues.rst``). That SD keeps its state
       through an interval that raises SF is checked only by an assertion
       of ``yf_regs_alarm`` and by the model.
   * - 7
     - A braided frame carried a fractional number of host beats, so the
       host beat grid moved at every relock.
     - minor
     - Braided frame of 1190 beats with 704 pad bits and exactly 999 host
       beats of information (interface section 3.2).
     - ``tx_frames`` checks the frame layout against the model.
       ``rx_clean`` and ``rx_recovery_slip`` compare the host RX beats with
       the TX beats in order after every lock.
   * - 8
     - The transmitter counted an underrun at every enable, before the host
       had sent anything.
     - minor
     - Underruns are counted only after the first host beat since the
       transmit direction started (interface section 6.1).
     - ``tx_underrun``
   * - 9
     - Three errors in one column of a braided block are corrected by the
       last hard stage, while the earlier hard stage reads the stale block,
       rejects and writes it back one slot later, restoring the errors.
       Toggle writes would instead flip a bit twice.
     - serious
     - A decode writes only the bits it corrected, with bit enables, and
       writes the value, not a toggle. Same-beat writes to one bit resolve
       to the later stage (interface section 9.7).
     - The exact-schedule model applies masked hard writes in slot order and
       ``test_window`` checks two directed cases of it. ``brd_dec`` compares
       the window with that model. ``brd_dec_overwrite`` builds the case at
       several places in both lanes, checks in the model that stage 4
       rejects the stale column after stage 5 corrected it and that the
       correction stays, and compares the decoder with the model bit for
       bit.
   * - 10
     - Every window bank needs a read and a write per beat, which the
       one-port macros of the kit cannot give, and the flow has one clock.
     - serious
     - The windows are banked for one-port RAMs with at most one access per
       bank and beat (interface section 9.7).
     - ``make schedule`` proves the schedule free of bank conflicts, and the
       window asserts one access per bank and beat in every simulation.
       Layout with the one-port macros has not been run.
   * - 11
     - A line that stops asserting valid never advances the pilot check or
       the FAW check, so a dead link reports as healthy.
     - serious
     - A programmable timeout in core cycles without line valid declares
       loss of signal (``LOS_TIMEOUT``), and the SD and SF interval is
       counted in core cycles (interface sections 9.3 and 9.8).
     - ``rxfrm_los_timeout`` and ``rxfrm_outage_valid`` on the framer and
       ``rx_recovery_valid`` at the top level. ``alarm_sf`` shows intervals
       that end while the line sends no valid beat and raise SF.

2. Review of later changes
==========================

The lane assignment of the line bits, the flush rules of the egress, the
clock gate of the soft engines and the input register of the hard word
decoder were reviewed after they were made, in the same way. The findings
are given in the following table. The lane assignment, the clock gate and
the register move held in every case that was worked.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 12
     - A receive stop of two cycles resets the egress while the decoder keeps
       running, and a row pair of the old lock that leaves the decoder just
       after the start is taken as the start of a frame, so three host beats
       of the old lock reach the host.
     - serious
     - The egress takes no row pair in the first 8 cycles after a start.
     - ``egress_gearbox`` hands over a row pair 1 to 4 cycles after a
       two-cycle stop and expects no host beat.
   * - 13
     - A row pair of the old lock with the frame flag, taken just after a
       flush, opened the frame check of the egress, so the first row pair of
       the next lock failed an assertion and the simulation stopped.
     - minor
     - A row pair taken within the drain time of a flush does not open the
       frame check.
     - ``egress_gearbox`` hands over such a row pair 0 to 3 cycles after a
       flush and then starts a new lock.
   * - 14
     - A change of ``CTRL.MODE`` restarts the framer one cycle after the
       cycle that the specification gave, and the line beats of two cycles
       are not searched, so a FAW in them is found one frame later than the
       model expected.
     - minor
     - The specification states that the line beats of the change cycle and
       the next are not searched (interface section 9.4), and the model
       skips them.
     - ``rx_mode_switch`` places its changes away from a FAW, so the case is
       not reached by a test.

3. Review of the window on macros
=================================

The banking and beat schedule that put the braided window on the platform's
one-port macros were reviewed in the window document, before its RTL, by a
reader who had no part in them and had only the requirements and that
document. The reader rebuilt every access of the document and replayed it by
beat over three frames, with flushes at every beat offset of five slots and
relocks after gaps of 0 to 50 beats. Bank use, ring depths, the slot rule and
flush and relock held in every case. The findings are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 15
     - The merge copy that stage 5 back takes for block column 1 was held in
       one register from beat 0 of slot ``s+2`` to beat 3 of slot ``s+3``,
       but a new copy is captured in every slot. In slot 83 stage 5 back of
       row 0 stored row 1's decisions.
     - serious
     - Stage 5 back keeps two merge registers, used in turn by the parity of
       the writer's slot.
     - ``make schedule`` checks every merge register lifetime, and a broken
       variant with one register must fail its self-test.
   * - 16
     - At the frame boundary (slots 286 to 288 of 4, 5 and 5 beats) the
       stage 1 BE write of row 284 landed one beat after the result set
       it used had been loaded with row 286.
     - serious
     - Every stage reads in one beat and presents its batches from two beats
       after the read. The stage 1 back BE write moved to beat 1.
     - ``make schedule`` checks every result set lifetime over four frames
       and a flush.
   * - 17
     - In every 4-beat slot the stage 3 BE front input was loaded for the
       next slot before batch 3 of the current one had been presented.
     - serious
     - As row 16. The input registers are loaded again no earlier than the
       beat of batch 3.
     - ``make schedule`` checks every input register lifetime.
   * - 18
     - The document presented batch 0 one beat after a read, but also
       captured each block one beat after its read, so several margins were
       one beat short.
     - minor
     - The document states that ``LATENCY`` counts from the beat in which a
       batch is selected from the input registers, two beats after the read.
     - ``make schedule`` takes the same values.
   * - 19
     - H was written once at beat 21, with no register for batches 0 to 2.
       Writing it per batch overwrote an entry that stage 4 still read at the
       frame boundary (row 229 of column 3).
     - minor
     - A staging register of 960 bits per lane holds batches 0 to 2.
     - ``make schedule`` checks the staging and H lifetimes.
   * - 20
     - The merged word needs the writer's correction mask. An XOR of the
       result, the merge word and the writer's read is wrong for a bit that
       both stages corrected.
     - minor
     - The result set of the merge block keeps the correction mask.
     - ``make schedule`` compares every D word with the masked write in slot
       order. The directed decoder case ``brd_dec_overwrite`` fails when a
       hard write restores bits that the other hard stage corrected.
   * - 21
     - A flush did not clear the syndrome accumulators of the final check,
       so entry 21 could carry a sum of the old lock into row 21.
     - minor
     - A flush clears every accumulator, and an entry is cleared by the read
       that completes it.
     - ``brd_dec_relock`` and ``rx_recovery_slip`` compare the row flags and
       counts after a relock with the model.
   * - 22
     - The BE bank of stage 4 was ambiguous, and stage 4 as ``t`` = 4 would
       clash with the stage 3 front read.
     - minor
     - ``t`` is the stage that owns the region, so stage 4 uses ``t`` = 3.
     - ``make schedule``.
   * - 23
     - The register table did not match the fixes.
     - minor
     - Updated.
     - None needed.

4. Review of the staircase window
=================================

The staircase window document was reviewed before its RTL in the same way.
The reader rebuilt every tile access of the document over 40 blocks from
start-up and across frame boundaries, and found no bank clash, no ring
overrun and no missed limit. The findings are given in the following table.
The checks named below are those of the schedule checker and of the tests
written once the window was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 24
     - A loss of lock at beat 156 of period 18 cleared the egress tile rows
       and dropped 16 host beats of block 13 that had been read out of the
       window, which interface section 9.4 requires to be delivered.
     - serious
     - A flush no longer clears the egress tile rows. A staircase host beat
       is complete once the tile row holding its last bits has been read,
       and interface section 9.4 says so.
     - ``make schedule`` flushes a second lock at beat 156 of period 18 and
       checks that every complete host beat leaves. ``stc_dec_flush`` checks
       every tile row handed over after a flush, and ``stc_rx_mode_change``
       checks at the top level that the complete host beats of the old lock
       leave.
   * - 25
     - A decode that located an error in one of the two zero rows dropped
       that flip and applied the others, so a weight-8 miscorrection left
       row 0 with 7 errors and no reject.
     - minor
     - A locator on a known-zero or history bit rejects the decode, and
       nothing is written. The model does the same.
     - The block-level model (``make ber-stc``), which ``stc_dec_awgn`` and
       ``stc_rx_errors`` follow bit for bit. A copy of the window without
       the known-zero rejection fails ``stc_dec_flush``.
   * - 26
     - The document gave egress reads up to beat 302, but the 286-beat
       period reads tile row 31 in beat 304.
     - minor
     - Corrected to beats 52 to 304.
     - ``make schedule`` measures the range.
   * - 27
     - Buffer reuse was claimed per block, but for about 11 beats of every
       period eight blocks are live, so a per-block hand-over would stall
       arrival.
     - minor
     - The hand-over is stated per tile row, with margins of 238 beats in G
       and 522 in D.
     - ``make schedule`` catches a broken copy that hands G over per block.
   * - 28
     - The flush list did not name the Hamming decoder, so codewords of the
       old lock could start block 0 of the new one after a lock switch.
     - minor
     - The flush clears the valid pipeline of ``yf_ham_sd``, and arrival
       positions count from the framer's frame start.
     - ``stc_dec_relock`` starts a new lock in the cycle after the flush and
       compares every tile row of it with the model.
   * - 29
     - Interface section 9.6 gave the braided latency bound for both modes.
     - minor
     - The bound is given per mode, 512 and 2,304 cycles.
     - ``make schedule`` measures 1,792 cycles for the staircase window, and
       ``stc_rx_full_rate`` measures 1,754 to 1,786 cycles from line in to
       host out.
   * - 30
     - The staircase flag and counter rules stood only in the window
       document, from which no model is written.
     - minor
     - Interface sections 7.6 and 9.5 give them.
     - ``stc_rx_clean`` and ``stc_rx_errors`` compare every host beat flag
       and the counter snapshots with the staircase receive model.

5. Findings of the release work
===============================

The changes of the release were checked against the specification by the
model, the tests and the BER studies, and the faults found are given in the
following table. Each row names the run that found it and the check that now
covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 31
     - A failed column component flagged every row of the block before it,
       so at 13.9 dB 437,264 of 609,280 rows were flagged while 2,238 bits
       were wrong.
     - minor
     - A failed row component flagged its own row, and a failed column
       component flagged the block whole only when no row component of the
       block failed its last decode. Withdrawn for the fault of row 32, so
       the earlier rule stands.
     - ``make ber-stc`` gives the flagged rows of the earlier rule
       (``doc/staircase_decoder.rst`` section 6).
   * - 32
     - Under the rule of row 31 a row component decoded into another
       codeword passes its checks, and it leaves unflagged when other row
       components of its block failed. ``make ber-stc`` leaves row 7 of
       block 31 (seed 3,385,003, fixed point) and row 292 of block 17 (seed
       3,385,000, floating point) in error at 13.85 dB, at a post-FEC BER
       of 6.1e-5 and 5.6e-5.
     - critical
     - The earlier rule is restored. Every row of a block is flagged when
       the last decode of a column component holding information bits of
       the block failed, whatever its row components, and a row is flagged
       when its own component failed its last decode or its final checks
       (interface section 9.5).
     - ``yf_model.test_stc_flags``, run in the pre-command of
       ``stc_rx_flag_replay``, replays both jobs in the model and fails if
       either row is not in error or leaves unflagged. ``stc_rx_flag_replay``
       replays the fixed-point frames at the top level and checks that the
       design flags every host beat of row 7 of block 31. ``make ber-stc``
       fails a point at or below 1e-4 that leaves a row in error unflagged,
       and prints the block, row, wrong columns and failed components.
   * - 33
     - ``rx_counters`` failed in the coverage build with a flagged host
       beat that the model left unflagged. Two host beats completed four
       cycles before a loss of lock, the first was dropped at the full
       output FIFO, and the check took the second for a beat that never
       completed.
     - minor
     - The design is right (interface 9.6). The check accepts the flag of
       a received beat that follows only optional beats left out. Every
       bus-functional model draws from its own seeded generator, so a
       ready pattern replays in both simulators.
     - ``rx_counters_drop`` keeps the case in both simulators.
   * - 34
     - With line gaps the staircase egress sent up to one host beat per
       cycle, so 188 host beat positions left up to 3 cycles apart from
       frame to frame.
     - minor
     - The staircase egress sends its host beats on frame beats, counted
       from the codeword valids of the staircase decoder inputs.
     - ``egress_stc_gaps`` checks every position with 10 percent line
       gaps, and ``stc_rx_clean_gaps`` checks the rule of interface 9.6 at
       the top level.
   * - 35
     - From a random start state the first clock edge of reset let the
       staircase bank registers, added to drive each macro from its own
       register, access a macro past its depth.
     - minor
     - Reset gates the bank macro enables.
     - ``random_init`` and ``stc_random_init`` start the DUT from a random
       two-state value.
   * - 36
     - Both decoders and both encoders were clocked in either mode.
     - minor
     - The decoder and the encoder of the idle mode run on clocks gated by
       ``yf_idle_gate``, open while their mode is selected, in reset or
       while their direction is stopped, and for 64 cycles after. The 64
       cycles are a margin over the hand-over after a flush (5 cycles
       braided, 16 staircase), not a derived figure.
     - Assertions in ``yf_top`` check the ports of a gated coder in every
       closed cycle. ``stc_rx_mode_change`` holds an RX soft reset while
       the braided decoder is gated, and the gate enables were read in its
       waves and in those of ``tx_mode_change``.
   * - 37
     - ``make ber-window`` let block row 732 of lane 1 of lane pair 1
       (seed 2,315,000, 13.15 dB, floating point) leave with one wrong bit
       and no flag, and exited with 1.
     - minor
     - No change to the design. Stage 4 of the back component ``(732, 1)``
       set the bit wrong on a miscorrection, and its stage 5 decode and the
       last decode of the front component ``(749, 0)`` passed with other
       codewords that hold it. Neither the final check of a component nor
       the outcome of its last decode can see this before the row leaves,
       and interface section 9.5 names it as the one error the flag can
       miss. The study counts such rows apart, from
       the decoded words and the sent codewords, and fails on any other
       unflagged row in error.
     - ``python3 dv/model/yf_ber_window.py --points 13.15 --seed 2315000``
       replays the trial in both variants (``doc/decoder.rst`` section 7.6).
       ``make ber-window BER_ARGS="--workers 2"`` passes over all 12
       points with the row counted as miscorrected and no missed row.

6. Review of the 800G gang
==========================

The gang of two instances changes the architecture, so its plan was reviewed
in the same way before any design work. The reviewer recomputed the deskew
depth, the widths of the link and the latency and recovery budgets, which
held, and worked cases through the plan in normal operation, at the limits,
with errors and with mode changes. The findings are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - Exchanging lane 1 between the lines spreads no code, because each
       lane is a braided code of its own. With one line 1 dB worse, the
       codes that see only that line fail as an instance alone on it would,
       and the pair gains nothing.
     - serious
     - The bits of the odd block columns of both lanes are exchanged, so
       the back row and the front columns of every component each put 64
       bits on each line (interface section 11.3).
     - ``yf_model.test_gang`` checks that every component of the pair has
       128 bits on each line, and ``make ber-gang`` compares the pair with
       the two instances alone on lines 1 dB apart.
   * - G2
     - A skew of one frame plus 10 beats pairs frame F of one line with
       frame F-1 of the other, 10 beats apart. Both codes run across frames
       and the descrambler restarts at each frame, so every host beat mixes
       two frames, unflagged and with no cause raised.
     - serious
     - The pad carries a frame counter, equal on both lines, and the pair
       locks only on equal counters. A difference counts as a lead beyond
       the limit (interface section 11.4).
     - ``gang_lead_frame`` delays the secondary's line by 1,200 beats and
       expects no pair lock, the ``LEAD`` cause and no host beat, and
       ``gang_lead_frame_relock`` brings the lead back and expects the
       pair to lock. ``gang_rx_skew_frame`` checks the lead and the cause
       at the unit.
   * - G3
     - With the host sink stalled and both output FIFOs at 40 beats, an RX
       soft reset of the secondary empties its FIFO while the primary
       keeps its 40. After the relock every 2048-bit beat joins beat j+40
       of the primary with beat j of the secondary, unflagged.
     - serious
     - A stop of the pair receive direction empties both FIFOs in the same
       cycle and counts their beats as drops. The pair top gives each
       instance its host handshake only while the other can take part, so
       neither takes or delivers a host beat alone (interface sections 11.1
       and 11.5).
     - ``gang_reset_secondary``, ``gang_reset_primary`` and
       ``gang_reset_soft`` reset one instance or one direction in
       mid-traffic with random sink backpressure and compare every
       2048-bit beat with the model, with the ready and valid equality
       assertions of ``yf_gang_pair`` on.
   * - G4
     - A soft reset of one direction counted as a pair state change stopped
       both lines and flushed both receivers, so the far end lost lock for
       about 2,940 cycles on a link that never had a fault.
     - minor
     - Pair events act by direction. A transmit stop of either instance
       stops both transmit directions only, and a receive stop both receive
       directions only (interface section 11.2).
     - ``gang_events`` and ``gang_events_swap`` reset one direction of each
       instance and check the other direction beat by beat against the
       model, with no gap on the line and no gap or flag on the host.
   * - G5
     - Each decoder corrects bits of both lines, so with one line at a
       pre-FEC BER of 2e-3 and the other clean both instances count about
       1e-3, neither raises SD at 1.5e-3, and software cannot find the bad
       line.
     - minor
     - Corrected ones and zeros, and with them SD and SF, are counted by
       line. A decoder counts its even block columns for its own line and
       returns the counts of its odd block columns to its partner
       (interface section 11.7).
     - ``gang_loopback`` injects errors at 2e-3 on the secondary's line
       only and expects SD on the secondary alone, with the counters of
       both instances equal to the model's counts by line.
