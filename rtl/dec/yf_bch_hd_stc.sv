// =============================================================================
// yf_bch_hd_stc.sv : staircase BCH t=3 hard-decision word decoder
// =============================================================================

module yf_bch_hd_stc #(
    parameter int unsigned M    = 10,
    parameter logic [M:0]  POLY = 11'h409,
    parameter int unsigned N    = 1022
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_enable,
    input  logic         i_valid,
    input  logic [N-1:0] i_word,
    output logic         o_valid,
    output logic [N-1:0] o_word,
    output logic [N-1:0] o_correct_mask,
    output logic         o_fail,
    output logic [  1:0] o_count
);

  import yf_gf_pkg::*;

  localparam int unsigned CORE_LATENCY = 4;
  localparam int unsigned LATENCY = CORE_LATENCY + 2;

  typedef logic [M-1:0][N-1:0] syndrome_mask_t;

  // ===========================================================================
  // Syndrome masks and parity bits
  // ===========================================================================
  // bit k adds alpha^(power*(N-1-k)) to the syndrome
  function automatic syndrome_mask_t syndrome_masks(int unsigned power);
    syndrome_mask_t masks;
    gf_t            step = gf_alpha_power(power, M, gf_poly_t'(POLY));
    gf_t            term = gf_t'(1);
    for (int unsigned j = 0; j < M; j++) begin
      masks[j] = '0;
    end
    for (int k = N - 1; k >= 0; k--) begin
      for (int unsigned j = 0; j < M; j++) begin
        masks[j][k] = term[j];
      end
      term = gf_mul(term, step, M, gf_poly_t'(POLY));
    end
    return masks;
  endfunction

  function automatic logic [N-1:0] even_bits();
    logic [N-1:0] mask = '0;
    for (int unsigned k = 0; k < N; k += 2) begin
      mask[k] = 1'b1;
    end
    return mask;
  endfunction

  localparam syndrome_mask_t S1_MASKS = syndrome_masks(1);
  localparam syndrome_mask_t S3_MASKS = syndrome_masks(3);
  localparam syndrome_mask_t S5_MASKS = syndrome_masks(5);
  localparam logic [N-1:0] EVEN_BITS = even_bits();

  // ===========================================================================
  // Input register and word delay
  // ===========================================================================
  // The word is registered ahead of the syndrome trees, because its source is
  // the window's operand select in the same cycle. Stage s holds the word
  // that entered s+1 enabled cycles ago.
  localparam int unsigned DELAY = CORE_LATENCY + 1;

  logic [DELAY:0]        delay_valid_r;
  logic [DELAY:0][N-1:0] delay_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else if (i_enable) begin
      delay_valid_r <= {delay_valid_r[DELAY-1:0], i_valid};
    end
  end

  // Each word register is clocked only in the cycles of its load, because a
  // load enable would reach every bit of the word in every stage.
  logic [DELAY:0] load;
  logic [DELAY:0] stage_clk;

  assign load = {(DELAY + 1) {i_enable}} & {delay_valid_r[DELAY-1:0], i_valid};

  for (genvar s = 0; s <= DELAY; s++) begin : g_stage
    yf_clk_gate u_clk_gate (
        .i_clk        (i_clk),
        .i_enable     (load[s]),
        .i_test_enable(1'b0),
        .o_clk        (stage_clk[s])
    );

    logic [N-1:0] word_nxt;
    logic [N-1:0] word_r;

    if (s == 0) begin : g_input
      assign word_nxt = i_word;
    end else begin : g_delay
      assign word_nxt = delay_word_r[s-1];
    end

    always_ff @(posedge stage_clk[s]) begin
      word_r <= word_nxt;
    end

    assign delay_word_r[s] = word_r;
  end

  // ===========================================================================
  // Stage 2: syndromes and parities
  // ===========================================================================
  logic [M-1:0] s1_nxt;
  logic [M-1:0] s3_nxt;
  logic [M-1:0] s5_nxt;

  always_comb begin
    for (int unsigned j = 0; j < M; j++) begin
      s1_nxt[j] = ^(delay_word_r[0] & S1_MASKS[j]);
      s3_nxt[j] = ^(delay_word_r[0] & S3_MASKS[j]);
      s5_nxt[j] = ^(delay_word_r[0] & S5_MASKS[j]);
    end
  end

  logic         syndrome_valid_r;
  logic [M-1:0] syndrome_s1_r;
  logic [M-1:0] syndrome_s3_r;
  logic [M-1:0] syndrome_s5_r;
  logic         syndrome_parity_even_r;
  logic         syndrome_parity_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syndrome_valid_r <= 1'b0;
    end else if (i_enable) begin
      syndrome_valid_r <= delay_valid_r[0];
    end
  end

  // the syndromes load with the first delay stage
  always_ff @(posedge stage_clk[1]) begin
    syndrome_s1_r          <= s1_nxt;
    syndrome_s3_r          <= s3_nxt;
    syndrome_s5_r          <= s5_nxt;
    syndrome_parity_even_r <= ^(delay_word_r[0] & EVEN_BITS);
    syndrome_parity_odd_r  <= ^(delay_word_r[0] & ~EVEN_BITS);
  end

  // ===========================================================================
  // Locator solver
  // ===========================================================================
  logic         core_valid;
  logic         core_fail;
  logic [  1:0] core_count;
  logic [N-1:0] core_mask;

  // The locators themselves serve the proofs and assertions of the solver.
  /* verilator lint_off PINCONNECTEMPTY */
  yf_bch_hd_t3 #(
      .M   (M),
      .POLY(POLY),
      .N   (N)
  ) u_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_enable),
      .i_valid      (syndrome_valid_r),
      .i_s1         (syndrome_s1_r),
      .i_s3         (syndrome_s3_r),
      .i_s5         (syndrome_s5_r),
      .i_parity_even(syndrome_parity_even_r),
      .i_parity_odd (syndrome_parity_odd_r),
      .o_valid      (core_valid),
      .o_fail       (core_fail),
      .o_count      (core_count),
      .o_loc_valid  (),
      .o_locator    (),
      .o_mask       (core_mask)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Correction
  // ===========================================================================
  // The outputs are left without a register, whose place is the input
  // register above. The user captures them in the cycle of o_valid. The
  // solver registers the flip mask, so only one XOR lies behind a register.
  assign o_valid        = core_valid;
  assign o_word         = delay_word_r[DELAY] ^ core_mask;
  assign o_correct_mask = core_mask;
  assign o_fail         = core_fail;
  assign o_count        = core_count;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // received word as it stood at the output, for the correction check
  logic [N-1:0] check_word;

  assign check_word = delay_word_r[DELAY];

  // input valid delayed by LATENCY enabled cycles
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
  else $error("yf_bch_hd_stc: output valid off the latency");

  a_delay_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_valid == delay_valid_r[DELAY])
  else $error("yf_bch_hd_stc: word delay and solver out of step");

  a_mask_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $countones(
      o_correct_mask
  ) == 32'(o_count))
  else $error("yf_bch_hd_stc: mask weight differs from count");

  a_fail_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || o_correct_mask == '0)
  else $error("yf_bch_hd_stc: mask set on a failed word");

  a_word_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid || o_word == (check_word ^ o_correct_mask))
  else $error("yf_bch_hd_stc: output word is not the input with the mask applied");

  // A successful decode leaves both parities even.
  a_parity_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && !o_fail)
      || (^(o_word & EVEN_BITS) == 1'b0 && ^(o_word & ~EVEN_BITS) == 1'b0))
  else $error("yf_bch_hd_stc: corrected word with odd parity");

  // X checks, simulation only
`ifndef FORMAL
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_word, o_correct_mask, o_fail, o_count}
  ))
  else $error("yf_bch_hd_stc: unknown output");
`endif
`endif

endmodule
