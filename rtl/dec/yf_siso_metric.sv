// =============================================================================
// yf_siso_metric.sv : candidate metrics and the short position list
// =============================================================================

module yf_siso_metric
  import yf_pkg::*;
  import yf_siso_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_enable,
    input  logic                                     i_valid,
    input  pattern_mask_t                            i_ok,
    input  logic          [ PATTERNS-1:0][FIXES-1:0] i_fix_valid,
    input  gf_exp_t       [ PATTERNS-1:0][FIXES-1:0] i_fix_exp,
    input  pattern_mask_t                            i_fix_last,
    input  lrp_t          [     LRPS-1:0]            i_lrp,
    input  gf_exp_t       [     LRPS-1:0]            i_lrp_exp,
    input  logic          [     LRPS-1:0]            i_lrp_last,
    input  metric_t       [ PATTERNS-1:0]            i_lrp_sum,
    input  metric_t       [ PATTERNS-1:0]            i_lrp_sum_last,
    input  rho_t          [POSITIONS-1:0]            i_rho,
    input  logic          [POSITIONS-1:0]            i_hard,
    output pattern_mask_t                            o_ok,
    output metric_t       [ PATTERNS-1:0]            o_metric,
    output entry_t        [  ENTRIES-1:0]            o_entry
);

  localparam int unsigned FIX_COUNT = PATTERNS * FIXES;
  localparam int unsigned TERM_W = METRIC_W + 2;

  typedef logic signed [TERM_W-1:0] term_t;

  // ===========================================================================
  // Reliability and decision at each corrected position
  // ===========================================================================
  // The core reports exponent e for position 254 - e. The exponent is
  // decoded from two one-hot halves and the fetch is an AND-OR over the
  // positions, which keeps the fanout of each exponent bit small.
  localparam int unsigned HALF_W = BRD_GF_M / 2;
  localparam int unsigned HALF = 2 ** HALF_W;

  typedef logic [HALF-1:0] half_hot_t;

  rho_t [PATTERNS-1:0][FIXES-1:0] fix_rho;
  logic [PATTERNS-1:0][FIXES-1:0] fix_hard;
  pos_t [PATTERNS-1:0][FIXES-1:0] fix_position;

  always_comb begin
    for (int k = 0; k < PATTERNS; k++) begin
      for (int a = 0; a < FIXES; a++) begin
        half_hot_t low_hot;
        half_hot_t high_hot;
        low_hot = half_hot_t'(1) << i_fix_exp[k][a][HALF_W-1:0];
        high_hot = half_hot_t'(1) << i_fix_exp[k][a][BRD_GF_M-1:HALF_W];

        fix_rho[k][a] = '0;
        fix_hard[k][a] = 1'b0;
        for (int e = 0; e < LAST; e++) begin
          if (high_hot[e/HALF] && low_hot[e%HALF]) begin
            fix_rho[k][a] |= i_rho[LAST-1-e];
            fix_hard[k][a] |= i_hard[LAST-1-e];
          end
        end
        fix_position[k][a] = pos_t'(LAST - 1) - pos_t'(i_fix_exp[k][a]);
      end
    end
  end

  // ===========================================================================
  // Coincidences of corrections with the LRPs and with each other
  // ===========================================================================
  // lrp_hit[i][k][a]: correction a of pattern k lies on LRP i
  logic [LRPS-1:0][PATTERNS-1:0][FIXES-1:0] lrp_hit;
  logic [FIX_COUNT-1:0][FIX_COUNT-1:0] fix_same;

  always_comb begin
    for (int i = 0; i < LRPS; i++) begin
      for (int k = 0; k < PATTERNS; k++) begin
        for (int a = 0; a < FIXES; a++) begin
          lrp_hit[i][k][a] = i_fix_valid[k][a] && !i_lrp_last[i] && i_fix_exp[k][a] == i_lrp_exp[i];
        end
      end
    end

    // symmetric, so each pair is compared once
    for (int x = 0; x < FIX_COUNT; x++) begin
      fix_same[x][x] = 1'b1;
      for (int z = x + 1; z < FIX_COUNT; z++) begin
        fix_same[x][z] = i_fix_valid[x/FIXES][x%FIXES] && i_fix_valid[z/FIXES][z%FIXES] &&
            i_fix_exp[x/FIXES][x%FIXES] == i_fix_exp[z/FIXES][z%FIXES];
        fix_same[z][x] = fix_same[x][z];
      end
    end
  end

  // ===========================================================================
  // Metrics
  // ===========================================================================
  // A correction on an inverted LRP undoes the inversion, so its reliability
  // is taken off the LRP sum instead of added. The sum arrives with bit 255
  // already counted for a decode that flips it.
  pattern_mask_t                           last_inverted;
  term_t         [PATTERNS-1:0][FIXES-1:0] fix_term;
  metric_t       [PATTERNS-1:0]            base_sum;
  term_t         [PATTERNS-1:0]            metric_sum;

  always_comb begin
    for (int k = 0; k < PATTERNS; k++) begin
      last_inverted[k] = 1'b0;
      for (int i = 0; i < LRPS; i++) begin
        last_inverted[k] |= k[i] && i_lrp_last[i];
      end

      for (int a = 0; a < FIXES; a++) begin
        logic undone;
        undone = 1'b0;
        for (int i = 0; i < LRPS; i++) begin
          undone |= k[i] && lrp_hit[i][k][a];
        end
        fix_term[k][a] = '0;
        if (i_fix_valid[k][a]) begin
          fix_term[k][a] = undone ? -term_t'(fix_rho[k][a]) : term_t'(fix_rho[k][a]);
        end
      end

      base_sum[k]   = i_fix_last[k] ? i_lrp_sum_last[k] : i_lrp_sum[k];
      metric_sum[k] = term_t'(base_sum[k]) + fix_term[k][0] + fix_term[k][1];
    end
  end

  // ===========================================================================
  // Short list with the patterns that flip each position
  // ===========================================================================
  entry_t [ENTRIES-1:0] entry_nxt;

  always_comb begin
    for (int i = 0; i < LRPS; i++) begin
      entry_nxt[i].valid    = 1'b1;
      entry_nxt[i].position = i_lrp[i].position;
      entry_nxt[i].rho      = i_lrp[i].rho;
      entry_nxt[i].hard     = i_lrp[i].hard;
      for (int k = 0; k < PATTERNS; k++) begin
        entry_nxt[i].flips[k] = k[i] ^ lrp_hit[i][k][0] ^ lrp_hit[i][k][1] ^
            (i_fix_last[k] && i_lrp_last[i]);
      end
    end

    entry_nxt[ENTRY_LAST].valid    = 1'b1;
    entry_nxt[ENTRY_LAST].position = pos_t'(LAST);
    entry_nxt[ENTRY_LAST].rho      = i_rho[LAST];
    entry_nxt[ENTRY_LAST].hard     = i_hard[LAST];
    entry_nxt[ENTRY_LAST].flips    = i_fix_last ^ last_inverted;

    for (int x = 0; x < FIX_COUNT; x++) begin
      entry_nxt[ENTRY_FIX+x].valid    = i_fix_valid[x/FIXES][x%FIXES];
      entry_nxt[ENTRY_FIX+x].position = fix_position[x/FIXES][x%FIXES];
      entry_nxt[ENTRY_FIX+x].rho      = fix_rho[x/FIXES][x%FIXES];
      entry_nxt[ENTRY_FIX+x].hard     = fix_hard[x/FIXES][x%FIXES];
      for (int m = 0; m < PATTERNS; m++) begin
        entry_nxt[ENTRY_FIX+x].flips[m] = fix_same[x][m*FIXES] ^ fix_same[x][m*FIXES+1];
        for (int i = 0; i < LRPS; i++) begin
          if (m[i] && lrp_hit[i][x/FIXES][x%FIXES]) begin
            entry_nxt[ENTRY_FIX+x].flips[m] = !entry_nxt[ENTRY_FIX+x].flips[m];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_ok    <= i_ok;
      o_entry <= entry_nxt;
      for (int k = 0; k < PATTERNS; k++) begin
        o_metric[k] <= metric_t'(metric_sum[k]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // i_valid marks a component at the t=2 results
  for (genvar k = 0; k < PATTERNS; k++) begin : g_range
    a_metric_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_valid && i_ok[k]) || (metric_sum[k] >= 0 && metric_sum[k] <= term_t'(METRIC_MAX)))
    else $error("yf_siso_metric: metric of pattern %0d out of range", k);
  end
`endif

endmodule
