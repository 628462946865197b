// =============================================================================
// yf_siso_compete.sv : best candidate, competitors and list extrinsics
// =============================================================================

module yf_siso_compete
  import yf_pkg::*;
  import yf_siso_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic                         i_valid,
    input  pattern_mask_t                i_ok,
    input  metric_t       [PATTERNS-1:0] i_metric,
    input  entry_t        [ ENTRIES-1:0] i_entry,
    output logic                         o_decoded,
    output logic          [ ENTRIES-1:0] o_valid,
    output pos_t          [ ENTRIES-1:0] o_position,
    output ext_t          [ ENTRIES-1:0] o_extrinsic
);

  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic signed [RHO_W:0] soft_t;

  // ===========================================================================
  // Stage 12: candidate order and best candidate
  // ===========================================================================
  // ahead[m][k]: accepted candidate m comes before candidate k in metric order
  logic [PATTERNS-1:0][PATTERNS-1:0] ahead;
  pattern_mask_t best;
  metric_t best_metric;

  always_comb begin
    for (int m = 0; m < PATTERNS; m++) begin
      for (int k = 0; k < PATTERNS; k++) begin
        if (m < k) begin
          ahead[m][k] = i_ok[m] && i_metric[m] <= i_metric[k];
        end else if (m > k) begin
          ahead[m][k] = i_ok[m] && i_metric[m] < i_metric[k];
        end else begin
          ahead[m][k] = 1'b0;
        end
      end
    end

    best_metric = '0;
    for (int k = 0; k < PATTERNS; k++) begin
      best[k] = i_ok[k];
      for (int m = 0; m < PATTERNS; m++) begin
        best[k] &= !ahead[m][k];
      end
      best_metric |= best[k] ? i_metric[k] : '0;
    end
  end

  // ===========================================================================
  // Stage 12: competitor of every list position
  // ===========================================================================
  // The competitor is found for both values of the best candidate's bit, and
  // stage 13 picks one, so the best candidate stays off this path.
  localparam int unsigned SIDES = 2;

  logic          [ENTRIES-1:0]            best_flip;
  pattern_mask_t [ENTRIES-1:0][SIDES-1:0] differs;
  pattern_mask_t [ENTRIES-1:0][SIDES-1:0] first;
  metric_t       [ENTRIES-1:0][SIDES-1:0] rival_metric;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      best_flip[e] = |(best & i_entry[e].flips);
      for (int side = 0; side < SIDES; side++) begin
        differs[e][side] = i_ok & (side == 0 ? i_entry[e].flips : ~i_entry[e].flips);
        rival_metric[e][side] = '0;
        for (int k = 0; k < PATTERNS; k++) begin
          first[e][side][k] = differs[e][side][k];
          for (int m = 0; m < PATTERNS; m++) begin
            first[e][side][k] &= !(differs[e][side][m] && ahead[m][k]);
          end
          rival_metric[e][side] |= first[e][side][k] ? i_metric[k] : '0;
        end
      end
    end
  end

  logic                             decoded_r;
  metric_t                          best_metric_r;
  logic    [ENTRIES-1:0]            valid_r;
  pos_t    [ENTRIES-1:0]            position_r;
  soft_t   [ENTRIES-1:0]            soft_r;
  logic    [ENTRIES-1:0]            hard_r;
  logic    [ENTRIES-1:0]            best_flip_r;
  logic    [ENTRIES-1:0][SIDES-1:0] rival_r;
  metric_t [ENTRIES-1:0][SIDES-1:0] rival_metric_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      decoded_r     <= |i_ok;
      best_metric_r <= best_metric;
      for (int e = 0; e < ENTRIES; e++) begin
        valid_r[e]     <= i_entry[e].valid;
        position_r[e]  <= i_entry[e].position;
        soft_r[e]      <= i_entry[e].hard ? -soft_t'(i_entry[e].rho) : soft_t'(i_entry[e].rho);
        hard_r[e]      <= i_entry[e].hard;
        best_flip_r[e] <= best_flip[e];
        for (int side = 0; side < SIDES; side++) begin
          rival_r[e][side]        <= |differs[e][side];
          rival_metric_r[e][side] <= rival_metric[e][side];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 13: extrinsic of every list position
  // ===========================================================================
  // Both signs of s * (M_C - M_D) - r are formed and the decision picks one,
  // so no negation follows the saturation.
  logic    [ENTRIES-1:0] decision;
  logic    [ENTRIES-1:0] rival;
  metric_t [ENTRIES-1:0] rival_metric_side;
  margin_t [ENTRIES-1:0] keep_margin;
  margin_t [ENTRIES-1:0] flip_margin;
  margin_t [ENTRIES-1:0] margin;
  ext_t    [ENTRIES-1:0] extrinsic_nxt;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      decision[e] = hard_r[e] ^ best_flip_r[e];
      rival[e] = rival_r[e][best_flip_r[e]];
      rival_metric_side[e] = rival_metric_r[e][best_flip_r[e]];
      keep_margin[e] = margin_t'(rival_metric_side[e]) - margin_t'(best_metric_r) - margin_t'(soft_r[e]);
      flip_margin[e] = margin_t'(best_metric_r) - margin_t'(rival_metric_side[e]) - margin_t'(soft_r[e]);
      margin[e] = decision[e] ? flip_margin[e] : keep_margin[e];

      if (!rival[e]) begin
        extrinsic_nxt[e] = decision[e] ? -ext_t'(BETA) : ext_t'(BETA);
      end else if (margin[e] > margin_t'(EXT_MAX)) begin
        extrinsic_nxt[e] = ext_t'(EXT_MAX);
      end else if (margin[e] < -margin_t'(EXT_MAX)) begin
        extrinsic_nxt[e] = -ext_t'(EXT_MAX);
      end else begin
        extrinsic_nxt[e] = ext_t'(margin[e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_decoded   <= decoded_r;
      o_valid     <= valid_r;
      o_position  <= position_r;
      o_extrinsic <= extrinsic_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // i_valid marks a component at the stage 12 inputs
  a_single_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || ($onehot0(
      best
  ) && (|best) == (|i_ok)))
  else $error("yf_siso_compete: best candidate missing or not unique");
`endif

endmodule
