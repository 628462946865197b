// =============================================================================
// yf_siso.sv : Chase-Pyndiah soft-in soft-out component engine
// =============================================================================

module yf_siso
  import yf_pkg::*;
  import yf_siso_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_enable,
    input  logic                                  i_valid,
    input  logic [BRD_COMPONENT_W-1:0][LLR_W-1:0] i_channel,
    input  logic [BRD_COMPONENT_W-1:0][EXT_W-1:0] i_extrinsic,
    input  logic [BRD_COMPONENT_W-1:0]            i_history,
    input  logic [    EXT_SCALE_W-1:0]            i_scale,
    output logic                                  o_valid,
    output logic [BRD_COMPONENT_W-1:0][EXT_W-1:0] o_extrinsic,
    output logic                                  o_decoded
);

  localparam int unsigned LATENCY = SOFT_LATENCY;

  // ===========================================================================
  // Stages
  // ===========================================================================
  localparam int unsigned STAGE_SOFT = 3;  // r, y and rho registered
  localparam int unsigned STAGE_LRP = 6;  // LRPs and pattern syndromes
  localparam int unsigned STAGE_CORE = 10;  // t=2 results
  localparam int unsigned STAGE_LIST = 13;  // extrinsic of the short list
  localparam int unsigned CORE_LATENCY = 4;

  localparam int unsigned GAINS = 2 ** (EXT_W - 1);  // |E| of 0..15

  typedef logic signed [LLR_W-1:0] channel_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [GAIN_W-1:0] gain_t;

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  // The pipeline runs on a gated clock instead of register enables, because
  // the enable would otherwise reach about 28,000 registers. The gate is open
  // in reset so that the valid pipeline clears.
  logic engine_clk;

  yf_clk_gate u_clk_gate (
      .i_clk        (i_clk),
      .i_enable     (i_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (engine_clk)
  );

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic [LATENCY:1] valid_r;

  always_ff @(posedge engine_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY];

  // ===========================================================================
  // Stage 1: input registers
  // ===========================================================================
  channel_t [  POSITIONS-1:0] channel_r;
  ext_t     [  POSITIONS-1:0] extrinsic_r;
  logic     [  POSITIONS-1:0] history_r;
  logic     [EXT_SCALE_W-1:0] scale_r;

  always_ff @(posedge engine_clk) begin
    channel_r   <= i_channel;
    extrinsic_r <= i_extrinsic;
    history_r   <= i_history;
    scale_r     <= i_scale;
  end

  // ===========================================================================
  // Stage 2: scaled a-priori magnitude
  // ===========================================================================
  // The sixteen products of the component's scale are formed once and
  // selected by |E| at every position. E = -16 is never written, and it
  // takes v, the rounded product of 16.
  gain_t    [    GAINS-1:0] gain;
  channel_t [POSITIONS-1:0] channel_nxt;
  gain_t    [POSITIONS-1:0] apriori_nxt;
  logic     [POSITIONS-1:0] apriori_negative_nxt;

  always_comb begin
    for (int m = 0; m < GAINS; m++) begin
      gain[m] = apriori_gain(EXT_W'(m), scale_r);
    end

    for (int j = 0; j < POSITIONS; j++) begin
      logic [EXT_W-1:0] magnitude;
      magnitude = extrinsic_r[j][EXT_W-1] ? EXT_W'(-extrinsic_r[j]) : EXT_W'(extrinsic_r[j]);
      apriori_nxt[j] = magnitude[EXT_W-1] ? GAIN_W'(scale_r) : gain[magnitude[EXT_W-2:0]];
      apriori_negative_nxt[j] = extrinsic_r[j][EXT_W-1];
      channel_nxt[j] = (channel_r[j] == channel_t'(-16)) ? channel_t'(-15) : channel_r[j];
    end
  end

  channel_t [POSITIONS-1:0] channel_2_r;
  gain_t    [POSITIONS-1:0] apriori_r;
  logic     [POSITIONS-1:0] apriori_negative_r;
  logic     [POSITIONS-1:0] history_2_r;

  always_ff @(posedge engine_clk) begin
    channel_2_r        <= channel_nxt;
    apriori_r          <= apriori_nxt;
    apriori_negative_r <= apriori_negative_nxt;
    history_2_r        <= history_r;
  end

  // ===========================================================================
  // Stage 3: soft input, hard decision and reliability
  // ===========================================================================
  logic [POSITIONS-1:0] hard_nxt;
  rho_t [POSITIONS-1:0] rho_nxt;

  always_comb begin
    for (int j = 0; j < POSITIONS; j++) begin
      sum_t sum;
      sum_t size;
      sum = sum_t'(channel_2_r[j]);
      if (apriori_negative_r[j]) begin
        sum -= sum_t'(apriori_r[j]);
      end else begin
        sum += sum_t'(apriori_r[j]);
      end
      size = sum[SUM_W-1] ? -sum : sum;

      if (history_2_r[j]) begin
        hard_nxt[j] = 1'b0;
        rho_nxt[j]  = rho_t'(SOFT_MAX);
      end else begin
        hard_nxt[j] = sum[SUM_W-1];
        rho_nxt[j]  = (size > sum_t'(SOFT_MAX)) ? rho_t'(SOFT_MAX) : rho_t'(size);
      end
    end
  end

  // Decisions stay until the scatter and reliabilities until the fetch of the
  // corrected positions.
  logic [STAGE_LIST:STAGE_SOFT][POSITIONS-1:0] hard_r;
  rho_t [STAGE_CORE:STAGE_SOFT][POSITIONS-1:0] rho_r;

  always_ff @(posedge engine_clk) begin
    hard_r <= {hard_r[STAGE_LIST-1:STAGE_SOFT], hard_nxt};
    rho_r  <= {rho_r[STAGE_CORE-1:STAGE_SOFT], rho_nxt};
  end

  // ===========================================================================
  // Stages 4 to 6: least reliable positions and pattern syndromes
  // ===========================================================================
  lrp_t          [    LRPS-1:0] lrp;
  syndrome_t     [PATTERNS-1:0] pattern_syndrome;
  pattern_mask_t                pattern_parity;

  yf_siso_lrp u_lrp (
      .i_clk     (engine_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (valid_r[STAGE_LRP]),
      .i_enable  (1'b1),
      .i_rho     (rho_r[STAGE_SOFT]),
      .i_hard    (hard_r[STAGE_SOFT]),
      .o_lrp     (lrp),
      .o_syndrome(pattern_syndrome),
      .o_parity  (pattern_parity)
  );

  // ===========================================================================
  // Stages 7 to 10: t=2 decode of every pattern
  // ===========================================================================
  pattern_mask_t                           core_valid;
  pattern_mask_t                           core_fail;
  logic          [PATTERNS-1:0][FIXES-1:0] fix_valid;
  gf_exp_t       [PATTERNS-1:0][FIXES-1:0] fix_exp;
  pattern_mask_t                           fix_last;
  logic          [PATTERNS-1:0][      1:0] core_count;

  for (genvar k = 0; k < PATTERNS; k++) begin : g_core
    yf_bch_hd_t2 #(
        .M   (BRD_GF_M),
        .POLY(BRD_GF_POLY)
    ) u_core (
        .i_clk      (engine_clk),
        .i_rst_n    (i_rst_n),
        .i_enable   (1'b1),
        .i_valid    (valid_r[STAGE_LRP]),
        .i_s1       (pattern_syndrome[k][SYN_W-1:BRD_GF_M]),
        .i_s3       (pattern_syndrome[k][BRD_GF_M-1:0]),
        .i_parity   (pattern_parity[k]),
        .o_valid    (core_valid[k]),
        .o_fail     (core_fail[k]),
        .o_count    (core_count[k]),
        .o_loc_valid(fix_valid[k]),
        .o_loc_exp  (fix_exp[k]),
        .o_flip_ext (fix_last[k])
    );
  end

  // LRP exponents and pattern sums while the cores run. The second sum
  // already holds bit 255 for a decode that flips it, which undoes an
  // inversion of bit 255 as an LRP.
  gf_exp_t [    LRPS-1:0] lrp_exp_nxt;
  logic    [    LRPS-1:0] lrp_last_nxt;
  metric_t [PATTERNS-1:0] lrp_sum_nxt;
  metric_t [PATTERNS-1:0] lrp_sum_last_nxt;

  always_comb begin
    for (int index = 0; index < LRPS; index++) begin
      lrp_exp_nxt[index]  = gf_exp_t'(LAST - 1) - gf_exp_t'(lrp[index].position);
      lrp_last_nxt[index] = lrp[index].position == pos_t'(LAST);
    end
    for (int k = 0; k < PATTERNS; k++) begin
      logic last_inverted;
      last_inverted  = 1'b0;
      lrp_sum_nxt[k] = '0;
      for (int i = 0; i < LRPS; i++) begin
        if (k[i]) begin
          lrp_sum_nxt[k] += metric_t'(lrp[i].rho);
          last_inverted |= lrp_last_nxt[i];
        end
      end
      if (last_inverted) begin
        lrp_sum_last_nxt[k] = lrp_sum_nxt[k] - metric_t'(rho_r[STAGE_LRP][LAST]);
      end else begin
        lrp_sum_last_nxt[k] = lrp_sum_nxt[k] + metric_t'(rho_r[STAGE_LRP][LAST]);
      end
    end
  end

  localparam int unsigned HOLD = STAGE_CORE - STAGE_LRP;

  lrp_t    [HOLD-1:0][    LRPS-1:0] lrp_r;
  gf_exp_t [HOLD-1:0][    LRPS-1:0] lrp_exp_r;
  logic    [HOLD-1:0][    LRPS-1:0] lrp_last_r;
  metric_t [HOLD-1:0][PATTERNS-1:0] lrp_sum_r;
  metric_t [HOLD-1:0][PATTERNS-1:0] lrp_sum_last_r;

  always_ff @(posedge engine_clk) begin
    lrp_r          <= {lrp_r[HOLD-2:0], lrp};
    lrp_exp_r      <= {lrp_exp_r[HOLD-2:0], lrp_exp_nxt};
    lrp_last_r     <= {lrp_last_r[HOLD-2:0], lrp_last_nxt};
    lrp_sum_r      <= {lrp_sum_r[HOLD-2:0], lrp_sum_nxt};
    lrp_sum_last_r <= {lrp_sum_last_r[HOLD-2:0], lrp_sum_last_nxt};
  end

  // ===========================================================================
  // Stage 11: metrics and short list
  // ===========================================================================
  pattern_mask_t                accepted;
  metric_t       [PATTERNS-1:0] metric;
  entry_t        [ ENTRIES-1:0] entry;

  yf_siso_metric u_metric (
      .i_clk         (engine_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (valid_r[STAGE_CORE]),
      .i_enable      (1'b1),
      .i_ok          (~core_fail),
      .i_fix_valid   (fix_valid),
      .i_fix_exp     (fix_exp),
      .i_fix_last    (fix_last),
      .i_lrp         (lrp_r[HOLD-1]),
      .i_lrp_exp     (lrp_exp_r[HOLD-1]),
      .i_lrp_last    (lrp_last_r[HOLD-1]),
      .i_lrp_sum     (lrp_sum_r[HOLD-1]),
      .i_lrp_sum_last(lrp_sum_last_r[HOLD-1]),
      .i_rho         (rho_r[STAGE_CORE]),
      .i_hard        (hard_r[STAGE_CORE]),
      .o_ok          (accepted),
      .o_metric      (metric),
      .o_entry       (entry)
  );

  // ===========================================================================
  // Stages 12 and 13: best candidate and list extrinsics
  // ===========================================================================
  logic               decoded;
  logic [ENTRIES-1:0] list_valid;
  pos_t [ENTRIES-1:0] list_position;
  ext_t [ENTRIES-1:0] list_extrinsic;

  yf_siso_compete u_compete (
      .i_clk      (engine_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (valid_r[STAGE_CORE+1]),
      .i_enable   (1'b1),
      .i_ok       (accepted),
      .i_metric   (metric),
      .i_entry    (entry),
      .o_decoded  (decoded),
      .o_valid    (list_valid),
      .o_position (list_position),
      .o_extrinsic(list_extrinsic)
  );

  // ===========================================================================
  // Stage 14: scatter to all positions
  // ===========================================================================
  // Entries at the same position carry the same value, so they are ORed.
  logic [  ENTRIES-1:0][POSITIONS-1:0] list_hit;
  ext_t [POSITIONS-1:0]                extrinsic_nxt;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      list_hit[e] = list_valid[e] ? (POSITIONS'(1) << list_position[e]) : '0;
    end

    for (int j = 0; j < POSITIONS; j++) begin
      logic hit;
      ext_t value;
      hit   = 1'b0;
      value = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        hit |= list_hit[e][j];
        value |= list_hit[e][j] ? list_extrinsic[e] : '0;
      end

      if (!decoded) begin
        extrinsic_nxt[j] = '0;
      end else if (hit) begin
        extrinsic_nxt[j] = value;
      end else begin
        extrinsic_nxt[j] = hard_r[STAGE_LIST][j] ? -ext_t'(BETA) : ext_t'(BETA);
      end
    end
  end

  always_ff @(posedge engine_clk) begin
    o_extrinsic <= extrinsic_nxt;
    o_decoded   <= decoded;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (STAGE_CORE - STAGE_LRP != CORE_LATENCY) begin : g_core_latency
    $error("yf_siso: t=2 core latency differs from the stage plan");
  end

  // input valid counted through LATENCY enabled cycles apart from the pipeline
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else if (i_enable) begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("yf_siso: output valid off the latency");

  a_core_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_valid == {PATTERNS{
      valid_r[STAGE_CORE]
  }})
  else $error("yf_siso: t=2 cores out of step with the pipeline");

  // The metrics take every correction from the locators and the extended flip.
  for (genvar k = 0; k < PATTERNS; k++) begin : g_count
    a_corrections_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !core_valid[k] || 32'(core_count[k]) == $countones(
        fix_valid[k]
    ) + 32'(fix_last[k]))
    else $error("yf_siso: pattern %0d has a correction outside the list", k);
  end

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || $past(
      i_enable
  ) || valid_r == $past(
      valid_r
  ))
  else $error("yf_siso: valid pipeline moved without enable");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_enable, i_valid}))
  else $error("yf_siso: unknown enable or valid");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enable && i_valid) || !$isunknown(
      {i_channel, i_extrinsic, i_history, i_scale}
  ))
  else $error("yf_siso: unknown input on a valid component");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_extrinsic, o_decoded}
  ))
  else $error("yf_siso: unknown output on a valid component");

  for (genvar j = 0; j < POSITIONS; j++) begin : g_range
    a_output_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_valid || ext_t'(o_extrinsic[j]) != ext_t'(-16))
    else $error("yf_siso: extrinsic of position %0d out of range", j);
  end

  a_failed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && !o_decoded) || o_extrinsic == '0)
  else $error("yf_siso: extrinsic written on a component without candidate");
`endif

endmodule
