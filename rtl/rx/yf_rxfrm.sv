// =============================================================================
// yf_rxfrm.sv : receive framer, alignment and lane split
// =============================================================================

module yf_rxfrm
  import yf_pkg::*;
#(
    parameter bit STAIRCASE = 1'b1,
    localparam int unsigned WORD_INDEX_W = $clog2(HAM_WORDS_PER_FRAME)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_run,
    input  config_t                                                i_config,
    input  logic                                                   i_line_valid,
    input  llr_beat_t                                              i_line_llr,
    input  logic                                                   i_loop_valid,
    input  beat_t                                                  i_loop_data,
    output logic                                                   o_beat,
    output logic                                                   o_beat_first,
    output brd_lane_llr_t                                          o_lane_llr,
    output logic                                                   o_flush,
    output logic          [   HAM_WORDS-1:0]                       o_words_valid,
    output logic          [WORD_INDEX_W-1:0]                       o_words_index,
    output logic          [   HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] o_words_llr,
    output logic                                                   o_locked,
    output logic                                                   o_los,
    output logic                                                   o_lock_event,
    output logic                                                   o_lock_loss_event,
    output logic                                                   o_frame_event,
    // gang
    input  logic                                                   i_gang,
    input  logic                                                   i_secondary,
    output logic          [GANG_COUNT_W-1:0]                       o_frame_count
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================
  localparam int unsigned POSITION_W = $clog2(BEAT_W);
  localparam int unsigned CONTROL_LAG = 5;  // input register to frame grid decision
  localparam int unsigned PILOT_LLRS = PILOTS_PER_BEAT * SYMBOL_W;
  localparam int unsigned PAD_END = FAW_W + BRD_PAD_W;  // 832

  localparam logic [LLR_W-1:0] LLR_ZERO_BIT = LLR_W'(15);
  localparam logic [LLR_W-1:0] LLR_ONE_BIT = LLR_W'(-15);
  localparam logic [LLR_W-1:0] LLR_MINIMUM = {1'b1, {(LLR_W - 1) {1'b0}}};

  typedef logic [BEAT_W-1:0][LLR_W-1:0] llrs_t;

  // one slot of the frame grid, a beat or an event
  typedef struct packed {
    logic beat;
    logic first;
    logic window_start;
    logic frame;
    logic lock;
    logic loss;
    logic flush;
  } slot_t;

  function automatic int unsigned data_line(input int unsigned data_bit);
    return 256 * (data_bit / DATA_PER_QUARTER) + SYMBOL_W + data_bit % DATA_PER_QUARTER;
  endfunction

  // ===========================================================================
  // Configuration and run state
  // ===========================================================================
  logic                          run_r;
  logic                          run_prev_r;
  mode_e                         mode_r;
  mode_e                         mode_prev_r;
  logic                          loopback_r;
  logic  [     LOCK_COUNT_W-1:0] lock_count_r;
  logic  [     LOSS_COUNT_W-1:0] loss_count_r;
  logic  [  FAW_TOLERANCE_W-1:0] tolerance_r;
  logic  [   PILOT_WINDOW_W-1:0] window_r;
  logic  [PILOT_THRESHOLD_W-1:0] threshold_r;
  logic  [    LOS_TIMEOUT_W-1:0] timeout_cycles_r;
  logic  [    LOS_TIMEOUT_W-1:0] timeout_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r            <= 1'b0;
      run_prev_r       <= 1'b0;
      mode_r           <= MODE_BRAIDED;
      mode_prev_r      <= MODE_BRAIDED;
      loopback_r       <= 1'b0;
      lock_count_r     <= '0;
      loss_count_r     <= '0;
      tolerance_r      <= '0;
      window_r         <= '0;
      threshold_r      <= '0;
      timeout_cycles_r <= '0;
      timeout_last_r   <= '0;
    end else begin
      run_r            <= i_run;
      run_prev_r       <= run_r;
      mode_r           <= i_config.mode;
      mode_prev_r      <= mode_r;
      loopback_r       <= i_config.loopback;
      lock_count_r     <= i_config.lock_count;
      loss_count_r     <= i_config.loss_count;
      tolerance_r      <= i_config.faw_tolerance;
      window_r         <= i_config.pilot_window;
      threshold_r      <= i_config.pilot_threshold;
      timeout_cycles_r <= i_config.los_timeout;
      timeout_last_r   <= timeout_cycles_r - LOS_TIMEOUT_W'(1);
    end
  end

  logic config_unused;
  assign config_unused = ^{i_config.tx_enable, i_config.rx_enable, i_config.tx_soft_reset,
                           i_config.rx_soft_reset, i_config.ext_scale};

  // A stop or a mode change returns every stage to its start state. LOS
  // clears the lock and every slot not yet delivered.
  logic mode_change;
  logic restart;
  logic restart_flush;
  logic los_fire;
  logic drop_lock;

  assign mode_change   = mode_r != mode_prev_r;
  assign restart       = !run_r || mode_change;
  assign restart_flush = (run_prev_r && !run_r) || mode_change;
  assign drop_lock     = restart || los_fire;

  // Without STAIRCASE the framer searches braided frames in both modes.
  logic staircase;

  assign staircase = STAIRCASE && mode_r == MODE_STAIRCASE;

  // ===========================================================================
  // Input register
  // ===========================================================================
  llrs_t              line_llr;
  llrs_t              select_llr;
  logic               select_valid;
  logic  [BEAT_W-1:0] select_nonpositive;

  assign line_llr = i_line_llr;

  always_comb begin
    select_valid = loopback_r ? i_loop_valid : i_line_valid;
    for (int i = 0; i < BEAT_W; i++) begin
      if (loopback_r) begin
        select_llr[i] = i_loop_data[i] ? LLR_ONE_BIT : LLR_ZERO_BIT;
      end else if (line_llr[i] == LLR_MINIMUM) begin
        select_llr[i] = LLR_ONE_BIT;
      end else begin
        select_llr[i] = line_llr[i];
      end
      select_nonpositive[i] = select_llr[i][LLR_W-1] || select_llr[i] == '0;
    end
  end

  logic               in_valid_r;
  llrs_t              in_llr_r;
  logic  [BEAT_W-1:0] in_sign;
  logic  [BEAT_W-1:0] in_nonpositive_r;

  // The register takes the first beat of a start, while run_r still holds
  // the stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mode_change) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_run && select_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_llr_r         <= select_llr;
    in_nonpositive_r <= select_nonpositive;
  end

  for (genvar i = 0; i < BEAT_W; i++) begin : g_sign
    assign in_sign[i] = in_llr_r[i][LLR_W-1];
  end

  // Gang secondary
  // The complement FAW is searched as the FAW on negated LLRs. A negated LLR
  // is negative where the LLR is positive, and non-positive where the LLR is
  // not negative, so the two correlator inputs swap and invert. The select
  // is static while the direction runs.
  logic              negate_r;
  logic [BEAT_W-1:0] corr_sign;
  logic [BEAT_W-1:0] corr_nonpositive;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      negate_r <= 1'b0;
    end else begin
      negate_r <= i_gang && i_secondary;
    end
  end

  assign corr_sign        = negate_r ? ~in_nonpositive_r : in_sign;
  assign corr_nonpositive = negate_r ? ~in_sign : in_nonpositive_r;

  // ===========================================================================
  // FAW search and lock
  // ===========================================================================
  logic                  match_valid;
  logic [    BEAT_W-1:0] match;
  logic                  found_valid;
  logic                  found_any;
  logic [POSITION_W-1:0] found_first;
  logic                  found_any_above;
  logic [POSITION_W-1:0] found_first_above;
  logic                  search_match;
  logic                  lock_match;
  logic [POSITION_W-1:0] search_position;
  logic [POSITION_W-1:0] lock_position;

  yf_rxfrm_corr u_corr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (restart),
      .i_valid      (in_valid_r),
      .i_sign       (corr_sign),
      .i_nonpositive(corr_nonpositive),
      .i_tolerance  (tolerance_r),
      .o_valid      (match_valid),
      .o_match      (match)
  );

  yf_rxfrm_find u_find (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (restart),
      .i_valid          (match_valid),
      .i_match          (match),
      .i_search_position(search_position),
      .i_lock_position  (lock_position),
      .o_valid          (found_valid),
      .o_any            (found_any),
      .o_first          (found_first),
      .o_any_above      (found_any_above),
      .o_first_above    (found_first_above),
      .o_search_match   (search_match),
      .o_lock_match     (lock_match)
  );

  slot_t                  slot_0;
  logic  [POSITION_W-1:0] shift;
  logic                   lock_ahead;
  logic                   relock_ahead;

  yf_rxfrm_lock u_lock (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (drop_lock),
      .i_lock_count     (lock_count_r),
      .i_loss_count     (loss_count_r),
      .i_staircase      (staircase),
      .i_valid          (found_valid),
      .i_any            (found_any),
      .i_first          (found_first),
      .i_any_above      (found_any_above),
      .i_first_above    (found_first_above),
      .i_search_match   (search_match),
      .i_lock_match     (lock_match),
      .o_search_position(search_position),
      .o_lock_position  (lock_position),
      .o_beat           (slot_0.beat),
      .o_beat_first     (slot_0.first),
      .o_window_start   (slot_0.window_start),
      .o_shift          (shift),
      .o_frame_event    (slot_0.frame),
      .o_loss           (slot_0.loss),
      .o_lock_ahead     (lock_ahead),
      .o_relock_ahead   (relock_ahead)
  );

  assign slot_0.lock  = 1'b0;
  assign slot_0.flush = slot_0.loss;

  // ===========================================================================
  // Beat delay to the frame grid decision
  // ===========================================================================
  llrs_t                   delay_llr_r   [CONTROL_LAG];
  logic  [CONTROL_LAG-1:0] delay_valid_r;

  always_ff @(posedge i_clk) begin
    delay_llr_r[0] <= in_llr_r;
    for (int i = 1; i < CONTROL_LAG; i++) begin
      delay_llr_r[i] <= delay_llr_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[CONTROL_LAG-2:0], in_valid_r};
    end
  end

  // ===========================================================================
  // Realignment
  // ===========================================================================
  llrs_t aligned;

  yf_rxfrm_shift u_shift (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (delay_valid_r[CONTROL_LAG-1]),
      .i_llr    (delay_llr_r[CONTROL_LAG-1]),
      .i_shift  (shift),
      .o_aligned(aligned)
  );

  // ===========================================================================
  // Slots
  // ===========================================================================
  // A lock is announced in the slot ahead of its first beat. A lock that
  // replaces another also takes the flush into that slot and drops its beat,
  // because the new frame may start in the very next slot.
  slot_t slot_1_r;
  slot_t slot_2_r;
  slot_t slot_3_r;
  slot_t slot_4_r;
  slot_t slot_ahead;

  always_comb begin
    slot_ahead = slot_1_r;
    if (lock_ahead) begin
      slot_ahead.lock = 1'b1;
    end
    if (relock_ahead) begin
      slot_ahead.beat         = 1'b0;
      slot_ahead.first        = 1'b0;
      slot_ahead.window_start = 1'b0;
      slot_ahead.loss         = 1'b1;
      slot_ahead.flush        = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop_lock) begin
      slot_1_r <= '0;
      slot_2_r <= '0;
      slot_3_r <= '0;
      slot_4_r <= '0;
    end else begin
      slot_1_r <= slot_0;
      slot_2_r <= slot_ahead;
      slot_3_r <= slot_2_r;
      slot_4_r <= slot_3_r;
    end
  end

  // ===========================================================================
  // Pilot check
  // ===========================================================================
  logic [PILOT_LLRS-1:0][LLR_W-1:0] pilot_llr;
  logic                             pilot_los;

  for (genvar s = 0; s < PILOTS_PER_BEAT; s++) begin : g_pilot
    for (genvar b = 0; b < SYMBOL_W; b++) begin : g_bit
      assign pilot_llr[s*SYMBOL_W+b] = aligned[PILOT_PERIOD*SYMBOL_W*s+b];
    end
  end

  yf_rxfrm_pilot u_pilot (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (drop_lock),
      .i_beat        (slot_3_r.beat),
      .i_beat_first  (slot_3_r.first),
      .i_window_start(slot_3_r.window_start),
      .i_pilot_llr   (pilot_llr),
      .i_window      (window_r),
      .i_threshold   (threshold_r),
      .o_los         (pilot_los)
  );

  // ===========================================================================
  // Loss of signal timeout
  // ===========================================================================
  logic [LOS_TIMEOUT_W-1:0] idle_r;
  logic                     timeout_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop_lock || in_valid_r || !o_locked) begin
      idle_r    <= '0;
      timeout_r <= 1'b0;
    end else begin
      if (idle_r != '1) begin
        idle_r <= idle_r + LOS_TIMEOUT_W'(1);
      end
      timeout_r <= timeout_cycles_r != '0 && idle_r == timeout_last_r;
    end
  end

  assign los_fire = pilot_los || (timeout_r && o_locked);

  // ===========================================================================
  // Lane split
  // ===========================================================================
  // Lanes swap on odd bit pairs as in the framer. Beat 0 starts at data bit 832.
  brd_lane_llr_t lane_llr_r;

  for (genvar l = 0; l < BRD_LANES; l++) begin : g_lane
    for (genvar j = 0; j < BRD_LANE_BEAT_W; j++) begin : g_llr
      localparam int unsigned LINE = data_line(2 * j + (l ^ (j % 2)));
      if (j < BRD_LANE_FIRST_W) begin : g_both
        localparam int unsigned FIRST_LINE = data_line(PAD_END + 2 * j + (l ^ (j % 2)));
        always_ff @(posedge i_clk) begin
          lane_llr_r[l][j] <= slot_3_r.first ? aligned[FIRST_LINE] : aligned[LINE];
        end
      end else begin : g_later
        always_ff @(posedge i_clk) begin
          lane_llr_r[l][j] <= slot_3_r.first ? '0 : aligned[LINE];
        end
      end
    end
  end

  // ===========================================================================
  // Gang frame counter
  // ===========================================================================
  // Every bit of the counter is sent in 44 pad positions and read by majority.
  // The count is split over the lane split register, in four parts of 11
  // LLRs, and the output register.
  localparam int unsigned COUNT_PARTS = 4;
  localparam int unsigned PART_COPIES = GANG_COUNT_COPIES / COUNT_PARTS;  // 11
  localparam int unsigned PART_W = $clog2(PART_COPIES + 1);
  localparam int unsigned VOTE_W = $clog2(GANG_COUNT_COPIES + 1);
  localparam logic [VOTE_W-1:0] VOTE_HALF = VOTE_W'(GANG_COUNT_COPIES / 2);  // 22

  logic [GANG_COUNT_W-1:0][COUNT_PARTS-1:0][PART_COPIES-1:0] pad_negative;
  logic [GANG_COUNT_W-1:0][COUNT_PARTS-1:0][     PART_W-1:0] vote_part_r;
  logic [GANG_COUNT_W-1:0][     VOTE_W-1:0]                  vote;

  for (genvar b = 0; b < GANG_COUNT_W; b++) begin : g_count_bit
    for (genvar p = 0; p < COUNT_PARTS; p++) begin : g_part
      for (genvar c = 0; c < PART_COPIES; c++) begin : g_copy
        localparam int unsigned PAD_LINE =
            data_line(FAW_W + GANG_COUNT_W * (PART_COPIES * p + c) + b);
        assign pad_negative[b][p][c] = aligned[PAD_LINE][LLR_W-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_3_r.first) begin
      for (int b = 0; b < GANG_COUNT_W; b++) begin
        for (int p = 0; p < COUNT_PARTS; p++) begin
          vote_part_r[b][p] <= PART_W'($countones(pad_negative[b][p]));
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < GANG_COUNT_W; b++) begin
      vote[b] = '0;
      for (int p = 0; p < COUNT_PARTS; p++) begin
        vote[b] += VOTE_W'(vote_part_r[b][p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_frame_count <= '0;
    end else if (slot_4_r.first) begin
      for (int b = 0; b < GANG_COUNT_W; b++) begin
        o_frame_count[b] <= (vote[b] > VOTE_HALF);
      end
    end
  end

  // ===========================================================================
  // Codeword gearbox
  // ===========================================================================
  logic [DATA_PER_BEAT-1:0][LLR_W-1:0] data_llr;
  logic [HAM_WORDS-1:0] words_valid;
  logic [WORD_INDEX_W-1:0] words_index;
  logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] words_llr;

  for (genvar d = 0; d < DATA_PER_BEAT; d++) begin : g_data
    assign data_llr[d] = aligned[data_line(d)];
  end

  yf_rxfrm_words u_words (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat      (slot_3_r.beat && staircase),
      .i_beat_first(slot_3_r.first),
      .i_data      (data_llr),
      .o_valid     (words_valid),
      .o_index     (words_index),
      .o_llr       (words_llr)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic deliver;

  assign deliver = !restart && !los_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat            <= 1'b0;
      o_beat_first      <= 1'b0;
      o_words_valid     <= '0;
      o_flush           <= 1'b0;
      o_locked          <= 1'b0;
      o_los             <= 1'b0;
      o_lock_event      <= 1'b0;
      o_lock_loss_event <= 1'b0;
      o_frame_event     <= 1'b0;
    end else begin
      o_beat            <= deliver && slot_4_r.beat && !staircase;
      o_beat_first      <= deliver && slot_4_r.first && !staircase;
      o_words_valid     <= (deliver && slot_4_r.beat && staircase) ? words_valid : '0;
      o_flush           <= restart_flush || (!restart && (los_fire || slot_4_r.flush));
      o_locked          <= deliver && (slot_4_r.lock || (o_locked && !slot_4_r.loss));
      o_los             <= !restart && los_fire;
      o_lock_event      <= deliver && slot_4_r.lock;
      o_lock_loss_event <= !restart && (los_fire ? o_locked : slot_4_r.loss);
      o_frame_event     <= deliver && slot_4_r.frame;
    end
  end

  logic slot_unused;
  assign slot_unused = slot_4_r.window_start;

  always_ff @(posedge i_clk) begin
    if (slot_4_r.beat && !staircase) begin
      o_lane_llr <= lane_llr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_4_r.beat && staircase) begin
      o_words_index <= words_index;
      o_words_llr   <= words_llr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [$clog2(STC_FRAME_BEATS)-1:0] beats_since_first_r;
  logic                               seen_first_r;
  logic                               words_r;
  logic                               words_first;
  logic                               frame_beat;
  logic                               frame_first;

  assign words_r     = o_words_valid[0];
  assign words_first = words_r && o_words_index == '0;
  assign frame_beat  = o_beat || words_r;
  assign frame_first = o_beat_first || words_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_locked || o_lock_event) begin
      beats_since_first_r <= '0;
      seen_first_r        <= 1'b0;
    end else if (frame_beat) begin
      beats_since_first_r <= frame_first ? 1 : beats_since_first_r + 1'b1;
      seen_first_r        <= 1'b1;
    end
  end

  if (COUNT_PARTS * PART_COPIES != GANG_COUNT_COPIES) begin : g_count_parts
    $error("yf_rxfrm: counter copies do not split into whole parts");
  end

  a_beat_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_beat |-> o_locked);
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_beat && words_r));
  a_first_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_first |-> o_beat);
  a_no_beat_with_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> !frame_beat);
  a_first_after_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_beat && !seen_first_r |-> frame_first);
  a_first_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_beat && seen_first_r |-> frame_first == (beats_since_first_r == $bits(
      beats_since_first_r
  )'(words_r ? STC_FRAME_BEATS : BRD_FRAME_BEATS)));
  a_relock_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_event && o_lock_loss_event |-> o_flush);
  a_loss_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_loss_event |-> o_flush);
  a_los_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_los |-> o_flush && o_lock_loss_event);
  a_lock_event_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_event |-> o_locked);
`endif

endmodule
