// =============================================================================
// yf_brd_win.sv : braided decoder window of both lanes
// =============================================================================

module yf_brd_win
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_beat,
    input logic i_beat_first,
    input brd_lane_llr_t i_lane_llr,
    input logic i_flush,
    // soft engines
    output logic o_engine_rst_n,
    output logic [BRD_LANES-1:0][SOFT_STAGES-1:0] o_soft_enable,
    output logic [BRD_LANES-1:0][SOFT_STAGES-1:0] o_soft_valid,
    output llr_component_t [BRD_LANES-1:0][SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_channel,
    output ext_component_t [BRD_LANES-1:0][SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_extrinsic,
    output bit_component_t [BRD_LANES-1:0][SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_history,
    input logic [BRD_LANES-1:0][SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_valid,
    input ext_component_t [BRD_LANES-1:0][SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_extrinsic,
    // hard word decoders
    output logic [BRD_LANES-1:0][WIN_HARD_STAGES-1:0] o_hard_enable,
    output logic [BRD_LANES-1:0][WIN_HARD_STAGES-1:0] o_hard_valid,
    output bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] o_hard_word,
    input logic [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_valid,
    input bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_word,
    input bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_mask,
    input logic [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_fail,
    // row hand-over
    output logic o_row_valid,
    output logic o_row_first,
    output brd_row_info_t o_row_info,
    output logic o_row_fail,
    output logic [ROW_COUNT_W-1:0] o_row_ones,
    output logic [ROW_COUNT_W-1:0] o_row_zeros,
    output logic [SLOT_COUNT_W-1:0] o_row_uncorrectable,
    output logic [ROW_COUNT_W-1:0] o_row_ones_odd,
    output logic [ROW_COUNT_W-1:0] o_row_zeros_odd
);

  localparam int unsigned SUMS = 4;
  localparam int unsigned SUM_COUNT_W = $clog2(BRD_B * BRD_N / SUMS + 1);
  localparam int unsigned CHECK_COUNT_W = $clog2(BRD_B + 1);

  localparam logic signed [LLR_W-1:0] LLR_MIN = -(2 ** (LLR_W - 1));

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // Beats are accepted from the first beat of a lock until the next flush.
  logic          locked_r;
  logic          accept;
  logic          beat_r;
  logic          first_r;
  logic          flush_r;
  logic          engine_rst_n_r;
  brd_lane_llr_t llr_r;

  assign accept = i_beat && (i_beat_first || locked_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      beat_r   <= 1'b0;
      first_r  <= 1'b0;
      flush_r  <= 1'b0;
    end else begin
      if (i_flush) begin
        locked_r <= 1'b0;
      end else if (i_beat && i_beat_first) begin
        locked_r <= 1'b1;
      end
      beat_r  <= accept;
      first_r <= accept && i_beat_first;
      flush_r <= i_flush;
    end
  end

  // engines drop their valid bits with the flush
  always_ff @(posedge i_clk) begin
    engine_rst_n_r <= i_rst_n && !i_flush;
  end

  assign o_engine_rst_n = engine_rst_n_r;

  // -16 reads as -15
  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned l = 0; l < BRD_LANES; l++) begin
        for (int unsigned j = 0; j < BRD_LANE_BEAT_W; j++) begin
          llr_r[l][j] <= (i_lane_llr[l][j] == LLR_MIN) ? LLR_MIN + 1'b1 : i_lane_llr[l][j];
        end
      end
    end
  end

  // One copy of the beat per engine group keeps the enable fan-out local.
  // Every copy equals beat_r, so engines and window count the same beats.
  logic [BRD_LANES-1:0][    SOFT_STAGES-1:0] soft_enable_r;
  logic [BRD_LANES-1:0][WIN_HARD_STAGES-1:0] hard_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_enable_r <= '0;
      hard_enable_r <= '0;
    end else begin
      soft_enable_r <= {BRD_LANES * SOFT_STAGES{accept}};
      hard_enable_r <= {BRD_LANES * WIN_HARD_STAGES{accept}};
    end
  end

  assign o_soft_enable = soft_enable_r;
  assign o_hard_enable = hard_enable_r;

  // ===========================================================================
  // Slot timing and ring positions
  // ===========================================================================
  localparam int unsigned CHUNK_W = $clog2(BRD_B * BRD_N / BRD_B);
  localparam int unsigned FLAG_INDEX_W = 5;

  logic                                           slot_step;
  logic      [       CHUNK_W-1:0]                 fill;
  logic                                           buffer;
  win_time_t                                      timing;
  logic      [    WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip;
  logic      [    WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip_set;
  win_pos_t                                       pos;
  logic      [WIN_SLOT_BEATS-1:0]                 phase_next;
  logic      [    WIN_STAGES-1:0]                 active_next;
  win_pos_t                                       pos_next;
  win_next_t                                      next;

  yf_brd_win_timing u_timing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (beat_r),
      .i_beat_first (first_r),
      .i_flush      (flush_r),
      .o_slot_step  (slot_step),
      .o_fill       (fill),
      .o_buffer     (buffer),
      .o_time       (timing),
      .o_phase_next (phase_next),
      .o_active_next(active_next),
      .o_trip       (trip),
      .o_trip_set   (trip_set)
  );

  yf_brd_win_rings u_rings (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush_r),
      .i_slot_step(slot_step),
      .o_pos      (pos),
      .o_pos_next (pos_next)
  );

  // the lanes load their bank registers a cycle ahead
  assign next = '{
          beat: i_rst_n && accept,
          phase: phase_next,
          active: active_next,
          pos: pos_next
      };

  // ===========================================================================
  // Egress row and stage 5 flag rows
  // ===========================================================================
  // The slot count modulo 32 places the fail flags. The egress rings give the
  // first row of a frame and the rows below 21 of a lock.
  logic [FLAG_INDEX_W-1:0] slot_r;
  logic [FLAG_INDEX_W-1:0] egress_slot_r;
  logic                    egress_read;
  logic [             3:0] egress_r;
  logic                    egress_first;
  logic                    egress_early;
  logic                    egress_first_r;
  logic                    egress_early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      slot_r <= '1;
    end else if (slot_step) begin
      slot_r <= slot_r + 1'b1;
    end
  end

  yf_brd_win_egress_row u_egress_row (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush_r),
      .i_slot_step(slot_step),
      .o_first    (egress_first),
      .o_early    (egress_early)
  );

  assign egress_read = beat_r && timing.phase[WIN_EGRESS_BEAT] && !pos.egress_hard.history;

  // A flush leaves this pipeline alone, so that a row read before the flush
  // still leaves with its flag, check and counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_r <= '0;
    end else begin
      egress_r <= {egress_r[2:0], egress_read};
    end
  end

  always_ff @(posedge i_clk) begin
    if (egress_read) begin
      egress_slot_r  <= slot_r;
      egress_first_r <= egress_first;
      egress_early_r <= egress_early;
    end
  end

  // stage 5 decodes: slot and rows that are not history, carried to the outcome
  typedef struct packed {
    logic [FLAG_INDEX_W-1:0] slot;
    logic [BRD_COLUMNS:0]    rows;
  } flag_info_t;

  flag_info_t [WIN_HARD_DONE:1] flag_info_r;
  flag_info_t                   flag_info;
  logic                         flag_set;

  always_comb begin
    flag_info.slot = slot_r;
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      flag_info.rows[c] = !pos.front_hard[WIN_HARD_STAGES-1][c].history;
    end
    flag_info.rows[BRD_COLUMNS] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (beat_r) begin
      flag_info_r <= {flag_info_r[WIN_HARD_DONE-1:1], flag_info};
    end
  end

  assign flag_set = trip[WIN_STAGES-1][WIN_HARD_DONE];

  // ===========================================================================
  // Arrival row chunks
  // ===========================================================================
  logic [WIN_ROW_CHUNKS-1:0] chunk_current;
  logic [WIN_ROW_CHUNKS-1:0] chunk_next;
  logic [         CHUNK_W:0] fill_end;

  assign fill_end = (CHUNK_W + 1)'(first_r ? '0 : fill) +
      (CHUNK_W + 1)'(first_r ? WIN_FIRST_CHUNKS : WIN_BEAT_CHUNKS);

  always_comb begin
    for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
      chunk_current[p] = ((CHUNK_W + 1)'(p) >= (CHUNK_W + 1)'(first_r ? '0 : fill)) &&
          ((CHUNK_W + 1)'(p) < fill_end);
      chunk_next[p] = ((CHUNK_W + 1)'(p + WIN_ROW_CHUNKS) < fill_end);
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  logic [BRD_LANES-1:0][BRD_ROW_INFO_W-1:0]                  lane_info;
  logic [BRD_LANES-1:0]                                      lane_flag;
  logic [BRD_LANES-1:0]                                      lane_check_fail;
  logic [BRD_LANES-1:0][ CHECK_COUNT_W-1:0]                  lane_check_count;
  logic [BRD_LANES-1:0][          SUMS-1:0][SUM_COUNT_W-1:0] lane_ones;
  logic [BRD_LANES-1:0][          SUMS-1:0][SUM_COUNT_W-1:0] lane_zeros;

  for (genvar l = 0; l < BRD_LANES; l++) begin : g_lane
    llr_block_t [BRD_COLUMNS-1:0] arrival_row;
    bit_block_t [BRD_COLUMNS-1:0] final_word;
    bit_block_t [BRD_COLUMNS-1:0] final_sign;
    logic                         stage5_fail;

    yf_brd_win_arrival u_arrival (
        .i_clk          (i_clk),
        .i_beat         (beat_r),
        .i_llr          (llr_r[l]),
        .i_fill         (fill),
        .i_buffer       (buffer),
        .i_chunk_current(chunk_current),
        .i_chunk_next   (chunk_next),
        .i_load         (timing.phase[0]),
        .o_row          (arrival_row)
    );

    yf_brd_win_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_time          (timing),
        .i_pos           (pos),
        .i_next          (next),
        .i_trip          (trip),
        .i_trip_set      (trip_set),
        .i_arrival_row   (arrival_row),
        .o_soft_valid    (o_soft_valid[l]),
        .o_soft_channel  (o_soft_channel[l]),
        .o_soft_extrinsic(o_soft_extrinsic[l]),
        .o_soft_history  (o_soft_history[l]),
        .i_soft_valid    (i_soft_valid[l]),
        .i_soft_extrinsic(i_soft_extrinsic[l]),
        .o_hard_valid    (o_hard_valid[l]),
        .o_hard_word     (o_hard_word[l]),
        .i_hard_valid    (i_hard_valid[l]),
        .i_hard_word     (i_hard_word[l]),
        .i_hard_mask     (i_hard_mask[l]),
        .i_hard_fail     (i_hard_fail[l]),
        .o_final         (final_word),
        .o_sign          (final_sign),
        .o_stage5_fail   (stage5_fail)
    );

    yf_brd_win_final u_final (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_beat       (beat_r),
        .i_clear      (flush_r),
        .i_flag_set   (flag_set && stage5_fail),
        .i_flag_slot  (flag_info_r[WIN_HARD_DONE].slot),
        .i_flag_rows  (flag_info_r[WIN_HARD_DONE].rows),
        .i_egress_slot(egress_slot_r),
        .i_load       (egress_r[0]),
        .i_check      (egress_r[1]),
        .i_sum        (egress_r[2]),
        .i_decision   (final_word),
        .i_sign       (final_sign),
        .o_info       (lane_info[l]),
        .o_flag       (lane_flag[l]),
        .o_check_fail (lane_check_fail[l]),
        .o_check_count(lane_check_count[l]),
        .o_ones       (lane_ones[l]),
        .o_zeros      (lane_zeros[l])
    );
  end

  // ===========================================================================
  // Row hand-over
  // ===========================================================================
  logic                    hand_over;
  logic [ ROW_COUNT_W-1:0] ones_total;
  logic [ ROW_COUNT_W-1:0] zeros_total;
  logic [SLOT_COUNT_W-1:0] check_total;
  logic [ ROW_COUNT_W-1:0] ones_odd_total;
  logic [ ROW_COUNT_W-1:0] zeros_odd_total;

  assign hand_over = egress_r[3];

  // sums SUMS/2 and up hold the odd block columns
  always_comb begin
    ones_total      = '0;
    zeros_total     = '0;
    check_total     = '0;
    ones_odd_total  = '0;
    zeros_odd_total = '0;
    for (int unsigned l = 0; l < BRD_LANES; l++) begin
      for (int unsigned k = 0; k < SUMS; k++) begin
        ones_total += ROW_COUNT_W'(lane_ones[l][k]);
        zeros_total += ROW_COUNT_W'(lane_zeros[l][k]);
      end
      for (int unsigned k = SUMS / 2; k < SUMS; k++) begin
        ones_odd_total += ROW_COUNT_W'(lane_ones[l][k]);
        zeros_odd_total += ROW_COUNT_W'(lane_zeros[l][k]);
      end
      check_total += SLOT_COUNT_W'(lane_check_count[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_valid <= 1'b0;
    end else begin
      o_row_valid <= hand_over;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand_over) begin
      o_row_first         <= egress_first_r;
      o_row_info          <= lane_info;
      o_row_fail          <= (lane_flag != '0) || (lane_check_fail != '0) || egress_early_r;
      o_row_ones          <= ones_total;
      o_row_zeros         <= zeros_total;
      o_row_uncorrectable <= check_total;
      o_row_ones_odd      <= ones_odd_total;
      o_row_zeros_odd     <= zeros_odd_total;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_enable_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    soft_enable_r == {BRD_LANES * SOFT_STAGES{beat_r}} &&
    hard_enable_r == {BRD_LANES * WIN_HARD_STAGES{beat_r}})
  else $error("yf_brd_win: engine enable copies differ from the beat");

  a_no_beat_with_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_beat)
  else $error("yf_brd_win: beat in the cycle of a flush");

  a_row_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_row_valid |=> !o_row_valid)
  else $error("yf_brd_win: row valid longer than one cycle");
`endif

endmodule
