// =============================================================================
// yf_brd_dec.sv : braided decoder with window, soft and hard engines
// =============================================================================

module yf_brd_dec
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic          [ SOFT_STAGES-1:0][EXT_SCALE_W-1:0] i_ext_scale,
    input  logic                                              i_beat,
    input  logic                                              i_beat_first,
    input  brd_lane_llr_t                                     i_lane_llr,
    input  logic                                              i_flush,
    output logic                                              o_row_valid,
    output logic                                              o_row_first,
    output brd_row_info_t                                     o_row_info,
    output logic                                              o_row_fail,
    output logic          [ ROW_COUNT_W-1:0]                  o_row_ones,
    output logic          [ ROW_COUNT_W-1:0]                  o_row_zeros,
    output logic          [SLOT_COUNT_W-1:0]                  o_row_uncorrectable,
    output logic          [ ROW_COUNT_W-1:0]                  o_row_ones_odd,
    output logic          [ ROW_COUNT_W-1:0]                  o_row_zeros_odd
);

  // ===========================================================================
  // Engine connections
  // ===========================================================================
  logic                                                                      engine_rst_n;
  logic           [BRD_LANES-1:0][    SOFT_STAGES-1:0]                       soft_enable;
  logic           [BRD_LANES-1:0][    SOFT_STAGES-1:0]                       soft_issue;
  llr_component_t [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_channel;
  ext_component_t [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_extrinsic;
  bit_component_t [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_history;
  logic           [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_valid;
  ext_component_t [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_result;
  logic           [BRD_LANES-1:0][    SOFT_STAGES-1:0][WIN_ENGINES-1:0]      soft_decoded;

  logic           [BRD_LANES-1:0][WIN_HARD_STAGES-1:0]                       hard_enable;
  logic           [BRD_LANES-1:0][WIN_HARD_STAGES-1:0]                       hard_issue;
  bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0]      hard_word;
  logic           [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0]      hard_valid;
  bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0]      hard_result;
  bit_component_t [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0]      hard_mask;
  logic           [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0]      hard_fail;
  logic           [BRD_LANES-1:0][WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0][1:0] hard_count;

  // ===========================================================================
  // Window
  // ===========================================================================
  yf_brd_win u_win (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_beat             (i_beat),
      .i_beat_first       (i_beat_first),
      .i_lane_llr         (i_lane_llr),
      .i_flush            (i_flush),
      .o_engine_rst_n     (engine_rst_n),
      .o_soft_enable      (soft_enable),
      .o_soft_valid       (soft_issue),
      .o_soft_channel     (soft_channel),
      .o_soft_extrinsic   (soft_extrinsic),
      .o_soft_history     (soft_history),
      .i_soft_valid       (soft_valid),
      .i_soft_extrinsic   (soft_result),
      .o_hard_enable      (hard_enable),
      .o_hard_valid       (hard_issue),
      .o_hard_word        (hard_word),
      .i_hard_valid       (hard_valid),
      .i_hard_word        (hard_result),
      .i_hard_mask        (hard_mask),
      .i_hard_fail        (hard_fail),
      .o_row_valid        (o_row_valid),
      .o_row_first        (o_row_first),
      .o_row_info         (o_row_info),
      .o_row_fail         (o_row_fail),
      .o_row_ones         (o_row_ones),
      .o_row_zeros        (o_row_zeros),
      .o_row_uncorrectable(o_row_uncorrectable),
      .o_row_ones_odd     (o_row_ones_odd),
      .o_row_zeros_odd    (o_row_zeros_odd)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================
  for (genvar l = 0; l < BRD_LANES; l++) begin : g_lane
    for (genvar t = 0; t < SOFT_STAGES; t++) begin : g_soft
      for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_engine
        yf_siso u_siso (
            .i_clk      (i_clk),
            .i_rst_n    (engine_rst_n),
            .i_enable   (soft_enable[l][t]),
            .i_valid    (soft_issue[l][t]),
            .i_channel  (soft_channel[l][t][e]),
            .i_extrinsic(soft_extrinsic[l][t][e]),
            .i_history  (soft_history[l][t][e]),
            .i_scale    (i_ext_scale[t]),
            .o_valid    (soft_valid[l][t][e]),
            .o_extrinsic(soft_result[l][t][e]),
            .o_decoded  (soft_decoded[l][t][e])
        );
      end
    end

    for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
      for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_engine
        yf_bch_hd_word #(
            .M   (BRD_GF_M),
            .POLY(BRD_GF_POLY)
        ) u_word (
            .i_clk         (i_clk),
            .i_rst_n       (engine_rst_n),
            .i_enable      (hard_enable[l][h]),
            .i_valid       (hard_issue[l][h]),
            .i_word        (hard_word[l][h][e]),
            .o_valid       (hard_valid[l][h][e]),
            .o_word        (hard_result[l][h][e]),
            .o_correct_mask(hard_mask[l][h][e]),
            .o_fail        (hard_fail[l][h][e]),
            .o_count       (hard_count[l][h][e])
        );
      end
    end
  end

  // decode outcomes of the soft engines and the hard counts are not used
  logic unused_outcomes;
  assign unused_outcomes = ^{soft_decoded, hard_count};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_scale_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_ext_scale))
  else $error("yf_brd_dec: unknown extrinsic scale");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_beat, i_flush}))
  else $error("yf_brd_dec: unknown beat or flush");
`endif

endmodule
