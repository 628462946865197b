// =============================================================================
// yf_bch_hd_word.sv : eBCH t=2 hard-decision word decoder
// =============================================================================

module yf_bch_hd_word #(
    parameter int unsigned M = 8,
    parameter logic [M:0] POLY = 9'h11D,
    localparam int unsigned N = 2 ** M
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

  localparam int unsigned ORDER = N - 1;
  localparam int unsigned EXT = N - 1;
  localparam int unsigned LOCATORS = 2;

  typedef logic [M-1:0][N-1:0] syndrome_mask_t;

  // ===========================================================================
  // Syndrome masks
  // ===========================================================================
  // bit k < N-1 adds alpha^(power*(N-2-k)) to the syndrome, the extended bit nothing
  function automatic syndrome_mask_t syndrome_masks(int unsigned power);
    syndrome_mask_t masks = '0;
    gf_t            step = gf_alpha_power(power, M, gf_poly_t'(POLY));
    gf_t            term = gf_t'(1);
    for (int k = N - 2; k >= 0; k--) begin
      for (int unsigned j = 0; j < M; j++) begin
        masks[j][k] = term[j];
      end
      term = gf_mul(term, step, M, gf_poly_t'(POLY));
    end
    return masks;
  endfunction

  localparam syndrome_mask_t S1_MASKS = syndrome_masks(1);
  localparam syndrome_mask_t S3_MASKS = syndrome_masks(3);

  // ===========================================================================
  // Input register and word delay
  // ===========================================================================
  // The word is registered ahead of the syndrome trees, because its source is
  // the window's operand select and conversion in the same cycle. Stage s
  // holds the word that entered s+1 enabled cycles ago.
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

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      delay_word_r[0] <= i_word;
    end
    for (int unsigned s = 1; s <= DELAY; s++) begin
      if (i_enable && delay_valid_r[s-1]) begin
        delay_word_r[s] <= delay_word_r[s-1];
      end
    end
  end

  // ===========================================================================
  // Stage 2: syndromes and parity
  // ===========================================================================
  logic [M-1:0] s1_nxt;
  logic [M-1:0] s3_nxt;

  always_comb begin
    for (int unsigned j = 0; j < M; j++) begin
      s1_nxt[j] = ^(delay_word_r[0] & S1_MASKS[j]);
      s3_nxt[j] = ^(delay_word_r[0] & S3_MASKS[j]);
    end
  end

  logic         syndrome_valid_r;
  logic [M-1:0] syndrome_s1_r;
  logic [M-1:0] syndrome_s3_r;
  logic         syndrome_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syndrome_valid_r <= 1'b0;
    end else if (i_enable) begin
      syndrome_valid_r <= delay_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && delay_valid_r[0]) begin
      syndrome_s1_r     <= s1_nxt;
      syndrome_s3_r     <= s3_nxt;
      syndrome_parity_r <= ^delay_word_r[0];
    end
  end

  // ===========================================================================
  // Locator solver
  // ===========================================================================
  logic                       core_valid;
  logic                       core_fail;
  logic [         1:0]        core_count;
  logic [LOCATORS-1:0]        core_loc_valid;
  logic [LOCATORS-1:0][M-1:0] core_loc_exp;
  logic                       core_flip_ext;

  yf_bch_hd_t2 #(
      .M   (M),
      .POLY(POLY)
  ) u_core (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (i_enable),
      .i_valid    (syndrome_valid_r),
      .i_s1       (syndrome_s1_r),
      .i_s3       (syndrome_s3_r),
      .i_parity   (syndrome_parity_r),
      .o_valid    (core_valid),
      .o_fail     (core_fail),
      .o_count    (core_count),
      .o_loc_valid(core_loc_valid),
      .o_loc_exp  (core_loc_exp),
      .o_flip_ext (core_flip_ext)
  );

  // ===========================================================================
  // Position decode and correction
  // ===========================================================================
  // The outputs are left without a register, whose place is the input
  // register above. The user captures them in the cycle of o_valid.
  logic [N-1:0] mask_nxt;

  always_comb begin
    mask_nxt = '0;
    for (int unsigned k = 0; k < ORDER; k++) begin
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        if (core_loc_valid[i] && core_loc_exp[i] == M'(N - 2 - k)) begin
          mask_nxt[k] = 1'b1;
        end
      end
    end
    mask_nxt[EXT] = core_flip_ext;
  end

  assign o_valid        = core_valid;
  assign o_word         = delay_word_r[DELAY] ^ mask_nxt;
  assign o_correct_mask = mask_nxt;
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
  else $error("yf_bch_hd_word: output valid off the latency");

  a_delay_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_valid == delay_valid_r[DELAY])
  else $error("yf_bch_hd_word: word delay and solver out of step");

  a_mask_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $countones(
      o_correct_mask[EXT-1:0]
  ) <= 2)
  else $error("yf_bch_hd_word: more than two BCH bits corrected");

  a_mask_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $countones(
      o_correct_mask
  ) == 32'(o_count))
  else $error("yf_bch_hd_word: mask weight differs from count");

  a_fail_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || o_correct_mask == '0)
  else $error("yf_bch_hd_word: mask set on a failed word");

  a_word_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid || o_word == (check_word ^ o_correct_mask))
  else $error("yf_bch_hd_word: output word is not the input with the mask applied");

  // Simulation forms of the proved results. The proof harnesses state the
  // stronger forms with the sent codeword, which the decoder cannot know.
`ifndef FORMAL
  // input words delayed by LATENCY enabled cycles, apart from the word delay
  logic [LATENCY-1:0][N-1:0] input_history_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      input_history_r <= {input_history_r[LATENCY-2:0], i_word};
    end
  end

  // syndromes and parity of the output word
  logic [M-1:0] out_s1;
  logic [M-1:0] out_s3;

  always_comb begin
    for (int unsigned j = 0; j < M; j++) begin
      out_s1[j] = ^(o_word & S1_MASKS[j]);
      out_s3[j] = ^(o_word & S3_MASKS[j]);
    end
  end

  a_own_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid || (o_word ^ o_correct_mask) == input_history_r[LATENCY-1])
  else $error("yf_bch_hd_word: output is not the word that entered %0d enabled cycles before",
              LATENCY);

  a_decoded_codeword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && !o_fail) || (out_s1 == '0 && out_s3 == '0 && ^o_word == 1'b0))
  else $error("yf_bch_hd_word: decoded word is not a codeword");

  // X checks
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_word, o_correct_mask, o_fail, o_count}
  ))
  else $error("yf_bch_hd_word: unknown output");
`endif
`endif

endmodule
