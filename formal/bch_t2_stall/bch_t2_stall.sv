// =============================================================================
// bch_t2_stall.sv : stall proof harness for the eBCH(8,1) word decoder
// =============================================================================

module bch_t2_stall #(
    localparam int unsigned M = 3,
    localparam int unsigned N = 2 ** M,
    localparam int unsigned K = 1
) (
    input logic         clk,
    input logic         enable,
    input logic         valid,
    input logic [N-1:0] other_word,
    input logic         watch,
    input logic [K-1:0] message,
    input logic [N-1:0] error
);

  localparam logic [M:0] POLY = 4'hB;
  localparam int unsigned PARITY_W = 2 * M;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned AGE_W = $clog2(LATENCY + 1);
  localparam int unsigned MAX_ERRORS = 3;

  // m1(x) m3(x) = (x^3 + x + 1)(x^3 + x^2 + 1)
  localparam logic [PARITY_W:0] GENERATOR = 7'h7F;

  // ===========================================================================
  // Free words, one of them a codeword with errors
  // ===========================================================================
  // v[0] is the highest power, v[K] the top remainder bit
  function automatic logic [N-1:0] encode(logic [K-1:0] info);
    logic [N-1:0] codeword = '0;
    logic [PARITY_W-1:0] remainder = '0;
    logic feedback;
    for (int unsigned k = 0; k < K; k++) begin
      codeword[k] = info[k];
      feedback = info[k] ^ remainder[PARITY_W-1];
      remainder = {remainder[PARITY_W-2:0], 1'b0} ^ (feedback ? GENERATOR[PARITY_W-1:0] : '0);
    end
    for (int unsigned j = 0; j < PARITY_W; j++) begin
      codeword[K+j] = remainder[PARITY_W-1-j];
    end
    codeword[N-1] = ^codeword[N-2:0];
    return codeword;
  endfunction

  logic [N-1:0] codeword;

  assign codeword = encode(message);

  always_comb begin
    assume ($countones(error) <= MAX_ERRORS);
  end

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The proof starts from this value, so the flag keeps its initializer.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ===========================================================================
  // One watched word
  // ===========================================================================
  // Any word may be picked, so the watched word stands for every word. The
  // others are free, and the watched one must leave after LATENCY enabled
  // cycles with the result of its own codeword and error.
  logic               watched_r;
  logic [AGE_W-1:0]   age_r;
  logic [  N-1:0]     watched_codeword_r;
  logic [  N-1:0]     watched_error_r;
  logic               take_watched;
  logic [  N-1:0]     word;

  assign take_watched = enable && valid && watch && !watched_r;
  assign word = take_watched ? codeword ^ error : other_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
    end else if (take_watched) begin
      watched_r          <= 1'b1;
      age_r              <= AGE_W'(1);
      watched_codeword_r <= codeword;
      watched_error_r    <= error;
    end else if (watched_r && enable) begin
      if (age_r == AGE_W'(LATENCY)) begin
        watched_r <= 1'b0;
      end else begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // input valid delayed by LATENCY enabled cycles
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history_r <= '0;
    end else if (enable) begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], valid};
    end
  end

  // ===========================================================================
  // Decoder under test
  // ===========================================================================
  logic         out_valid;
  logic [N-1:0] out_word;
  logic [N-1:0] out_mask;
  logic         out_fail;
  logic [  1:0] out_count;

  yf_bch_hd_word #(
      .M   (M),
      .POLY(POLY)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (enable),
      .i_valid       (valid),
      .i_word        (word),
      .o_valid       (out_valid),
      .o_word        (out_word),
      .o_correct_mask(out_mask),
      .o_fail        (out_fail),
      .o_count       (out_count)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic        watched_out;
  logic [31:0] watched_weight;

  assign watched_out    = watched_r && age_r == AGE_W'(LATENCY);
  assign watched_weight = $countones(watched_error_r);

  a_valid_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history_r[LATENCY-1]);

  a_watched_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_out && watched_weight <= 2) || (out_valid && !out_fail &&
      out_word == watched_codeword_r && out_mask == watched_error_r &&
      32'(out_count) == watched_weight));

  a_watched_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_out && watched_weight == 3) || (out_valid && out_fail && out_mask == '0 &&
      out_word == (watched_codeword_r ^ watched_error_r)));

endmodule
