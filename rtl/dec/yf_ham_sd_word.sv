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

  always_ff @(posedge i_clk) begin
    if (load[0]) begin
      input_hard_r <= hard_nxt;
      input_rel_r  <= rel_nxt;
    end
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

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    yf_ham_sd_rank #(
        .LISTS(GROUP),
        .DEPTH(1)
    ) u_rank (
        .i_lists   (leaf[g]),
        .o_smallest(group_nxt[g])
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

  always_ff @(posedge i_clk) begin
    if (load[1]) begin
      group_r          <= group_nxt;
      group_syndrome_r <= hard_syndrome;
      group_hard_r     <= input_hard_r;
      group_rel_r      <= input_rel_r;
    end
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
        .o_smallest(half_nxt[h])
    );
  end

  ham_lrp_t      [HALVES-1:0][HAM_LRPS-1:0] half_r;
  ham_syndrome_t                            half_syndrome_r;
  logic          [ HAM_N-1:0]               half_hard_r;
  ham_rel_t      [ HAM_N-1:0]               half_rel_r;

  always_ff @(posedge i_clk) begin
    if (load[2]) begin
      half_r          <= half_nxt;
      half_syndrome_r <= group_syndrome_r;
      half_hard_r     <= group_hard_r;
      half_rel_r      <= group_rel_r;
    end
  end

  // ===========================================================================
  // Stage 4: L0 to L3, pattern syndromes and flip metrics
  // ===========================================================================
  ham_lrp_t      [    HAM_LRPS-1:0] lrp;
  ham_syndrome_t [    HAM_LRPS-1:0] lrp_column;
  ham_syndrome_t [HAM_PATTERNS-1:0] pattern_syndrome_nxt;
  ham_metric_t   [HAM_PATTERNS-1:0] pattern_base_nxt;

  yf_ham_sd_rank #(
      .LISTS(HALVES),
      .DEPTH(HAM_LRPS)
  ) u_rank_final (
      .i_lists   (half_r),
      .o_smallest(lrp)
  );

  always_comb begin
    for (int i = 0; i < HAM_LRPS; i++) begin
      lrp_column[i] = HAM_COLUMNS[lrp[i].position];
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
  ham_syndrome_t [    HAM_LRPS-1:0] pattern_column_r;
  ham_syndrome_t [HAM_PATTERNS-1:0] pattern_syndrome_r;
  ham_metric_t   [HAM_PATTERNS-1:0] pattern_base_r;
  logic          [       HAM_N-1:0] pattern_hard_r;
  ham_rel_t      [       HAM_N-1:0] pattern_rel_all_r;

  always_ff @(posedge i_clk) begin
    if (load[3]) begin
      for (int i = 0; i < HAM_LRPS; i++) begin
        pattern_position_r[i] <= lrp[i].position;
        pattern_rel_r[i]      <= lrp[i].rel;
      end
      pattern_column_r   <= lrp_column;
      pattern_syndrome_r <= pattern_syndrome_nxt;
      pattern_base_r     <= pattern_base_nxt;
      pattern_hard_r     <= half_hard_r;
      pattern_rel_all_r  <= half_rel_r;
    end
  end

  // ===========================================================================
  // Stage 5: corrected bit and metric of every pattern
  // ===========================================================================
  // A syndrome equal to the column of a flipped position undoes that flip,
  // which takes its reliability off the metric instead of adding it.
  logic        [HAM_PATTERNS-1:0] candidate_nxt;
  logic        [HAM_PATTERNS-1:0] toggle_nxt;
  ham_pos_t    [HAM_PATTERNS-1:0] toggle_position_nxt;
  ham_metric_t [HAM_PATTERNS-1:0] metric_nxt;

  always_comb begin
    logic     hit;
    logic     undo;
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

      undo = 1'b0;
      for (int i = 0; i < HAM_LRPS; i++) begin
        if (p[i] && pattern_syndrome_r[p] == pattern_column_r[i]) begin
          undo = 1'b1;
        end
      end

      candidate_nxt[p] = hit || (pattern_syndrome_r[p] == '0);
      toggle_nxt[p]    = hit;
      if (undo) begin
        metric_nxt[p] = pattern_base_r[p] - HAM_METRIC_W'(toggle_rel);
      end else begin
        metric_nxt[p] = pattern_base_r[p] + HAM_METRIC_W'(toggle_rel);
      end
    end
  end

  logic        [HAM_PATTERNS-1:0] metric_candidate_r;
  logic        [HAM_PATTERNS-1:0] metric_toggle_r;
  ham_pos_t    [HAM_PATTERNS-1:0] metric_toggle_position_r;
  ham_metric_t [HAM_PATTERNS-1:0] metric_r;
  ham_pos_t    [    HAM_LRPS-1:0] metric_position_r;
  logic        [       HAM_N-1:0] metric_hard_r;

  always_ff @(posedge i_clk) begin
    if (load[4]) begin
      metric_candidate_r       <= candidate_nxt;
      metric_toggle_r          <= toggle_nxt;
      metric_toggle_position_r <= toggle_position_nxt;
      metric_r                 <= metric_nxt;
      metric_position_r        <= pattern_position_r;
      metric_hard_r            <= pattern_hard_r;
    end
  end

  // ===========================================================================
  // Stage 6: smallest metric, ties to the lowest pattern
  // ===========================================================================
  typedef struct packed {
    logic         candidate;
    ham_metric_t  metric;
    ham_pattern_t pattern;
    logic         toggle;
    ham_pos_t     toggle_position;
  } choice_t;

  localparam int unsigned LEVELS = HAM_LRPS;

  choice_t [LEVELS:0][HAM_PATTERNS-1:0] choice;

  always_comb begin
    choice = '0;
    for (int p = 0; p < HAM_PATTERNS; p++) begin
      choice[0][p].candidate       = metric_candidate_r[p];
      choice[0][p].metric          = metric_r[p];
      choice[0][p].pattern         = ham_pattern_t'(p);
      choice[0][p].toggle          = metric_toggle_r[p];
      choice[0][p].toggle_position = metric_toggle_position_r[p];
    end

    for (int level = 0; level < LEVELS; level++) begin
      for (int n = 0; n < (HAM_PATTERNS >> (level + 1)); n++) begin
        if (choice[level][2*n].candidate && (!choice[level][2*n+1].candidate
            || choice[level][2*n].metric <= choice[level][2*n+1].metric)) begin
          choice[level+1][n] = choice[level][2*n];
        end else begin
          choice[level+1][n] = choice[level][2*n+1];
        end
      end
    end
  end

  // a fail leaves the hard decision, so no flip at all
  logic                        select_fail_r;
  ham_pattern_t                select_pattern_r;
  logic                        select_toggle_r;
  ham_pos_t                    select_toggle_position_r;
  ham_pos_t     [HAM_LRPS-1:0] select_position_r;
  logic         [   HAM_N-1:0] select_hard_r;

  always_ff @(posedge i_clk) begin
    if (load[5]) begin
      select_fail_r            <= !choice[LEVELS][0].candidate;
      select_pattern_r         <= choice[LEVELS][0].candidate ? choice[LEVELS][0].pattern : '0;
      select_toggle_r          <= choice[LEVELS][0].candidate && choice[LEVELS][0].toggle;
      select_toggle_position_r <= choice[LEVELS][0].toggle_position;
      select_position_r        <= metric_position_r;
      select_hard_r            <= metric_hard_r;
    end
  end

  // ===========================================================================
  // Flip decode
  // ===========================================================================
  // The outputs are left without a register, whose place is the input
  // register of stage 1. The user captures them in the cycle of o_valid.
  logic [HAM_N-1:0] flip;

  always_comb begin
    for (int b = 0; b < HAM_N; b++) begin
      flip[b] = select_toggle_r && select_toggle_position_r == ham_pos_t'(b);
      for (int i = 0; i < HAM_LRPS; i++) begin
        if (select_pattern_r[i] && select_position_r[i] == ham_pos_t'(b)) begin
          flip[b] = !flip[b];
        end
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_word  = select_hard_r ^ flip;
  assign o_fail  = select_fail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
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

  a_fail_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || o_word == select_hard_r)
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
