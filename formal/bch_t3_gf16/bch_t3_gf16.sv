// =============================================================================
// bch_t3_gf16.sv : proof harness for a (14,2) t=3 word decoder
// =============================================================================

module bch_t3_gf16 (
    input logic clk
);

  localparam int unsigned M = 4;
  localparam logic [M:0] POLY = 5'h13;
  localparam int unsigned N = 14;
  localparam int unsigned PARITY_W = 12;
  localparam int unsigned K = N - PARITY_W;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned MAX_ERRORS = 4;

  // m1(x) m3(x) m5(x) (x^2 + 1) over x^4 + x + 1
  localparam logic [PARITY_W:0] GENERATOR = 13'h11EB;

  // ===========================================================================
  // Free codeword and error
  // ===========================================================================
  // Registers that hold their start value, which the solver picks freely.
  logic [K-1:0] message;
  logic [N-1:0] error;

  always_ff @(posedge clk) begin
    message <= message;
    error   <= error;
  end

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
    return codeword;
  endfunction

  logic [N-1:0] codeword;
  logic [ 31:0] weight;

  assign codeword = encode(message);
  assign weight   = $countones(error);

  always_comb begin
    assume (weight <= MAX_ERRORS);
  end

  // ===========================================================================
  // Reset, then one word per cycle
  // ===========================================================================
  // The proof starts from this value, so the counter keeps its initializer.
  /* verilator lint_off PROCASSINIT */
  logic [3:0] cycle = '0;
  /* verilator lint_on PROCASSINIT */
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (cycle != '1) begin
      cycle <= cycle + 1'b1;
    end
  end

  assign rst_n = (cycle != '0);

  logic         out_valid;
  logic [N-1:0] out_word;
  logic [N-1:0] out_mask;
  logic         out_fail;
  logic [  1:0] out_count;

  yf_bch_hd_stc #(
      .M   (M),
      .POLY(POLY),
      .N   (N)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (1'b1),
      .i_valid       (rst_n),
      .i_word        (codeword ^ error),
      .o_valid       (out_valid),
      .o_word        (out_word),
      .o_correct_mask(out_mask),
      .o_fail        (out_fail),
      .o_count       (out_count)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_output_arrives :
  assert property (@(posedge clk) disable iff (!rst_n) cycle != 4'(LATENCY + 1) || out_valid);

  a_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && weight <= 3) ||
      (!out_fail && out_word == codeword && out_mask == error && 32'(out_count) == weight));

  a_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && weight == 4) || (out_fail && out_mask == '0 && out_word == (codeword ^ error)));

endmodule
