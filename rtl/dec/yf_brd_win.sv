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
    output logic [SLOT_COUNT_W-1:0] o_row_uncorrectable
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
  // Slot control
  // ===========================================================================
  win_ctrl_t ctrl;
  logic      egress_first;
  logic      egress_early;

  yf_brd_win_ctrl u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat        (beat_r),
      .i_beat_first  (first_r),
      .i_flush       (flush_r),
      .o_ctrl        (ctrl),
      .o_egress_first(egress_first),
      .o_egress_early(egress_early)
  );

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
    yf_brd_win_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_ctrl          (ctrl),
        .i_llr           (llr_r[l]),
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
        .o_info          (lane_info[l]),
        .o_flag          (lane_flag[l]),
        .o_check_fail    (lane_check_fail[l]),
        .o_check_count   (lane_check_count[l]),
        .o_ones          (lane_ones[l]),
        .o_zeros         (lane_zeros[l])
    );
  end

  // ===========================================================================
  // Row hand-over
  // ===========================================================================
  logic                    hand_over;
  logic [ ROW_COUNT_W-1:0] ones_total;
  logic [ ROW_COUNT_W-1:0] zeros_total;
  logic [SLOT_COUNT_W-1:0] check_total;

  assign hand_over = ctrl.egress_event[WIN_EGRESS_STEPS-1];

  always_comb begin
    ones_total  = '0;
    zeros_total = '0;
    check_total = '0;
    for (int unsigned l = 0; l < BRD_LANES; l++) begin
      for (int unsigned k = 0; k < SUMS; k++) begin
        ones_total += ROW_COUNT_W'(lane_ones[l][k]);
        zeros_total += ROW_COUNT_W'(lane_zeros[l][k]);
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
      o_row_first         <= egress_first;
      o_row_info          <= lane_info;
      o_row_fail          <= (lane_flag != '0) || (lane_check_fail != '0) || egress_early;
      o_row_ones          <= ones_total;
      o_row_zeros         <= zeros_total;
      o_row_uncorrectable <= check_total;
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

  a_row_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid |=> !o_row_valid)
  else $error("yf_brd_win: row valid longer than one cycle");
`endif

endmodule
