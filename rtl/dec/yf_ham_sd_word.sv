// =============================================================================
// yf_ham_sd_word.sv : Chase decoder of one Hamming(128,119) codeword
// =============================================================================

module yf_ham_sd_word
  import yf_pkg::*;
  import yf_ham_sd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_valid,
    input  logic [HAM_N-1:0][LLR_W-1:0] i_llr,
    output logic                        o_valid,
    output logic [HAM_N-1:0]            o_word,
    output logic                        o_fail
);

  localparam int unsigned LATENCY = 6;

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = HAM_N / GROUP;  // 8
  localparam int unsigned HALVES = 2;
  localparam int unsigned GROUPS_PER_HALF = GROUPS / HALVES;

  localparam logic [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // stage s registers load when the word enters them
  logic [LATENCY-1:0] load;

  assign load = {LATENCY{i_enable}} & {valid_r[LATENCY-2:0], i_valid};

  // ===========================================================================
  // Stage clock gates
  // ===========================================================================
  // Each stage bank is clocked only in the cycles of its load, because a
  // load enable would reach every register of the stage.
  logic [LATENCY-1:0] stage_clk;

  for (genvar s = 0; s < LATENCY; s++) begin : g_stage_gate
    yf_clk_gate u_clk_gate (
        .i_clk        (i_clk),
        .i_enable     (load[s]),
        .i_test_enable(1'b0),
        .o_clk        (stage_clk[s])
    );
  end

  // ===========================================================================
  // Stage 1: hard decisions and reliabilities
  // ===========================================================================
  // -16 has no positive counterpart in five bits and is taken as -15.
  logic     [HAM_N-1:0] hard_nxt;
  ham_rel_t [HAM_N-1:0] rel_nxt;

  always_comb begin
    for (int b = 0; b < HAM_N; b++) begin
      hard_nxt[b] = i_llr[b][LLR_W-1];
      if (i_llr[b] == LLR_MOST_NEGATIVE) begin
        rel_nxt[b] = '1;
      end else if (hard_nxt[b]) begin
        rel_nxt[b] = HAM_REL_W'(-i_llr[b]);
      end else begin
        rel_nxt[b] = HAM_REL_W'(i_llr[b]);
      end
    end
  end

  logic     [HAM_N-1:0] input_hard_r;
  ham_rel_t [HAM_N-1:0] input_rel_r;

  always_ff @(posedge stage_clk[0]) begin
    input_hard_r <= hard_nxt;
    input_rel_r  <= rel_nxt;
  end

  // ===========================================================================
  // Stage 2: four least reliable of each group, syndrome of the hard decision
  // ===========================================================================
  ham_lrp_t [GROUPS-1:0][GROUP-1:0][0:0] leaf;
  ham_lrp_t [GROUPS-1:0][HAM_LRPS-1:0] group_nxt;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        leaf[g][i][0].rel      = input_rel_r[g*GROUP+i];
        leaf[g][i][0].position = ham_pos_t'(g * GROUP + i);
      end
    end
  end

  // Only the last rank needs its select.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    yf_ham_sd_rank #(
        .LISTS(GROUP),
        .DEPTH(1)
    ) u_rank (
        .i_lists   (leaf[g]),
        .o_smallest(group_nxt[g]),
        .o_select  ()
    );
  end

  ham_syndrome_t hard_syndrome;

  always_comb begin
    hard_syndrome = '0;
    for (int b = 0; b < HAM_N; b++) begin
      if (input_hard_r[b]) begin
        hard_syndrome ^= HAM_COLUMNS[b];
      end
    end
  end

  ham_lrp_t      [GROUPS-1:0][HAM_LRPS-1:0] group_r;
  ham_syndrome_t                            group_syndrome_r;
  logic          [ HAM_N-1:0]               group_hard_r;
  ham_rel_t      [ HAM_N-1:0]               group_rel_r;

  always_ff @(posedge stage_clk[1]) begin
    group_r          <= group_nxt;
    group_syndrome_r <= hard_syndrome;
    group_hard_r     <= input_hard_r;
    group_rel_r      <= input_rel_r;
  end

  // ===========================================================================
  // Stage 3: four least reliable of each half
  // ===========================================================================
  ham_lrp_t [HALVES-1:0][HAM_LRPS-1:0] half_nxt;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    yf_ham_sd_rank #(
        .LISTS(GROUPS_PER_HALF),
        .DEPTH(HAM_LRPS)
    ) u_rank (
        .i_lists   (group_r[h*GROUPS_PER_HALF+:GROUPS_PER_HALF]),
        .o_smallest(half_nxt[h]),
        .o_select  ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  ham_lrp_t      [HALVES-1:0][HAM_LRPS-1:0] half_r;
  ham_syndrome_t                            half_syndrome_r;
  logic          [ HAM_N-1:0]               half_hard_r;
  ham_rel_t      [ HAM_N-1:0]               half_rel_r;

  always_ff @(posedge stage_clk[2]) begin
    half_r          <= half_nxt;
    half_syndrome_r <= group_syndrome_r;
    half_hard_r     <= group_hard_r;
    half_rel_r      <= group_rel_r;
  end

  // ===========================================================================
  // Stage 4: L0 to L3, pattern syndromes and flip metrics
  // ===========================================================================
  ham_lrp_t      [    HAM_LRPS-1:0]                           lrp;
  logic          [    HAM_LRPS-1:0][HALVES-1:0][HAM_LRPS-1:0] lrp_select;
  ham_syndrome_t [      HALVES-1:0][HAM_LRPS-1:0]             half_column;
  ham_syndrome_t [    HAM_LRPS-1:0]                           lrp_column;
  ham_syndrome_t [HAM_PATTERNS-1:0]                           pattern_syndrome_nxt;
  ham_metric_t   [HAM_PATTERNS-1:0]                           pattern_base_nxt;

  yf_ham_sd_rank #(
      .LISTS(HALVES),
      .DEPTH(HAM_LRPS)
  ) u_rank_final (
      .i_lists   (half_r),
      .o_smallest(lrp),
      .o_select  (lrp_select)
  );

  // The columns are looked up beside the rank and chosen by its select, which
  // keeps the lookup off the path into the pattern syndromes.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int i = 0; i < HAM_LRPS; i++) begin
        half_column[h][i] = HAM_COLUMNS[half_r[h][i].position];
      end
    end

    lrp_column = '0;
    for (int k = 0; k < HAM_LRPS; k++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int i = 0; i < HAM_LRPS; i++) begin
          if (lrp_select[k][h][i]) begin
            lrp_column[k] |= half_column[h][i];
          end
        end
      end
    end

    for (int p = 0; p < HAM_PATTERNS; p++) begin
      pattern_syndrome_nxt[p] = half_syndrome_r;
      pattern_base_nxt[p]     = '0;
      for (int i = 0; i < HAM_LRPS; i++) begin
        if (p[i]) begin
          pattern_syndrome_nxt[p] ^= lrp_column[i];
          pattern_base_nxt[p] += HAM_METRIC_W'(lrp[i].rel);
        end
      end
    end
  end

  ham_pos_t      [    HAM_LRPS-1:0] pattern_position_r;
  ham_rel_t      [    HAM_LRPS-1:0] pattern_rel_r;
  ham_syndrome_t [HAM_PATTERNS-1:0] pattern_syndrome_r;
  ham_metric_t   [HAM_PATTERNS-1:0] pattern_base_r;
  logic          [       HAM_N-1:0] pattern_hard_r;
  ham_rel_t      [       HAM_N-1:0] pattern_rel_all_r;

  always_ff @(posedge stage_clk[3]) begin
    for (int i = 0; i < HAM_LRPS; i++) begin
      pattern_position_r[i] <= lrp[i].position;
      pattern_rel_r[i]      <= lrp[i].rel;
    end
    pattern_syndrome_r <= pattern_syndrome_nxt;
    pattern_base_r     <= pattern_base_nxt;
    pattern_hard_r     <= half_hard_r;
    pattern_rel_all_r  <= half_rel_r;
  end

  // ===========================================================================
  // Stage 5: corrected bit and metric of every pattern
  // ===========================================================================
  // A syndrome equal to the column of a flipped L_i toggles it back. The
  // metric then counts its reliability twice instead of not at all, which is
  // left so. The word is that of the pattern without bit i, which is lower
  // and has the right metric, so the pattern never wins.
  logic        [HAM_PATTERNS-1:0] candidate_nxt;
  logic        [HAM_PATTERNS-1:0] toggle_nxt;
  ham_pos_t    [HAM_PATTERNS-1:0] toggle_position_nxt;
  ham_metric_t [HAM_PATTERNS-1:0] metric_nxt;

  always_comb begin
    logic     hit;
    ham_rel_t toggle_rel;
    for (int p = 0; p < HAM_PATTERNS; p++) begin
      hit                    = 1'b0;
      toggle_rel             = '0;
      toggle_position_nxt[p] = '0;
      for (int j = 0; j < HAM_N; j++) begin
        if (pattern_syndrome_r[p] == HAM_COLUMNS[j]) begin
          hit = 1'b1;
          toggle_rel |= pattern_rel_all_r[j];
          toggle_position_nxt[p] |= ham_pos_t'(j);
        end
      end

      candidate_nxt[p] = hit || (pattern_syndrome_r[p] == '0);
      toggle_nxt[p]    = hit;
      metric_nxt[p]    = pattern_base_r[p] + HAM_METRIC_W'(toggle_rel);
    end
  end

  logic        [HAM_PATTERNS-1:0] metric_candidate_r;
  logic        [HAM_PATTERNS-1:0] metric_toggle_r;
  ham_pos_t    [HAM_PATTERNS-1:0] metric_toggle_position_r;
  ham_metric_t [HAM_PATTERNS-1:0] metric_r;
  ham_pos_t    [    HAM_LRPS-1:0] metric_position_r;
  logic        [       HAM_N-1:0] metric_hard_r;

  always_ff @(posedge stage_clk[4]) begin
    metric_candidate_r       <= candidate_nxt;
    metric_toggle_r          <= toggle_nxt;
    metric_toggle_position_r <= toggle_position_nxt;
    metric_r                 <= metric_nxt;
    metric_position_r        <= pattern_position_r;
    metric_hard_r            <= pattern_hard_r;
  end

  // ===========================================================================
  // Stage 6: smallest metric, ties to the lowest pattern
  // ===========================================================================
  // All pairs are compared at once, and the winner is the candidate that
  // beats every other. A tree of compare and select was too deep for the
  // clock.
  logic [HAM_PATTERNS-1:0][HAM_PATTERNS-1:0] beats;
  logic [HAM_PATTERNS-1:0]                   win;

  always_comb begin
    for (int p = 0; p < HAM_PATTERNS; p++) begin
      for (int q = 0; q < HAM_PATTERNS; q++) begin
        if (q == p) begin
          beats[p][q] = 1'b1;
        end else if (p < q) begin
          beats[p][q] = !metric_candidate_r[q] || metric_r[p] <= metric_r[q];
        end else begin
          beats[p][q] = !metric_candidate_r[q] || metric_r[p] < metric_r[q];
        end
      end
      win[p] = metric_candidate_r[p] && &beats[p];
    end
  end

  logic         select_fail_nxt;
  ham_pattern_t select_pattern_nxt;
  logic         select_toggle_nxt;
  ham_pos_t     select_toggle_position_nxt;

  always_comb begin
    select_fail_nxt            = !(|metric_candidate_r);
    select_pattern_nxt         = '0;
    select_toggle_nxt          = 1'b0;
    select_toggle_position_nxt = '0;
    for (int p = 0; p < HAM_PATTERNS; p++) begin
      if (win[p]) begin
        select_pattern_nxt         |= ham_pattern_t'(p);
        select_toggle_nxt          |= metric_toggle_r[p];
        select_toggle_position_nxt |= metric_toggle_position_r[p];
      end
    end
  end

  // The flips are decoded ahead of the stage register, so that the outputs
  // leave registers with no logic behind them. A fail leaves the hard
  // decision, because no pattern wins and nothing is flipped.
  logic [HAM_N-1:0] flip_nxt;

  always_comb begin
    for (int b = 0; b < HAM_N; b++) begin
      flip_nxt[b] = select_toggle_nxt && select_toggle_position_nxt == ham_pos_t'(b);
      for (int i = 0; i < HAM_LRPS; i++) begin
        if (select_pattern_nxt[i] && metric_position_r[i] == ham_pos_t'(b)) begin
          flip_nxt[b] = !flip_nxt[b];
        end
      end
    end
  end

  logic             select_fail_r;
  logic [HAM_N-1:0] select_word_r;

  always_ff @(posedge stage_clk[5]) begin
    select_fail_r <= select_fail_nxt;
    select_word_r <= metric_hard_r ^ flip_nxt;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_word  = select_word_r;
  assign o_fail  = select_fail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // hard decision of the word at the output
  logic [HAM_N-1:0] check_hard_r;

  always_ff @(posedge stage_clk[5]) begin
    check_hard_r <= metric_hard_r;
  end

  ham_syndrome_t out_syndrome;

  always_comb begin
    out_syndrome = '0;
    for (int b = 0; b < HAM_N; b++) begin
      if (o_word[b]) begin
        out_syndrome ^= HAM_COLUMNS[b];
      end
    end
  end

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || $past(
      i_enable
  ) || valid_r == $past(
      valid_r
  ))
  else $error("yf_ham_sd_word: valid pipeline moved without enable");

  for (genvar i = 0; i + 1 < HAM_LRPS; i++) begin : g_order
    a_lrp_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[3]
        || {pattern_rel_r[i], pattern_position_r[i]}
        < {pattern_rel_r[i+1], pattern_position_r[i+1]})
    else $error("yf_ham_sd_word: L%0d not below L%0d in key order", i, i + 1);
  end

  a_codeword_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && !o_fail) || out_syndrome == '0)
  else $error("yf_ham_sd_word: decided word is no codeword");

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !valid_r[4] || $onehot0(win) && (win != '0) == (metric_candidate_r != '0))
  else $error("yf_ham_sd_word: smallest metric not taken by exactly one pattern");

  a_fail_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || o_word == check_hard_r)
  else $error("yf_ham_sd_word: failed word differs from the hard decision");

`ifndef FORMAL
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_word, o_fail}
  ))
  else $error("yf_ham_sd_word: unknown output");
`endif
`endif

endmodule
