// =============================================================================
// bch_t3_stall.sv : stall proof harness for the t=3 locator solver
// =============================================================================

module bch_t3_stall #(
    localparam int unsigned M = 4,
    localparam int unsigned N = 14,
    localparam int unsigned K = 2
) (
    input logic         clk,
    input logic         enable,
    input logic         valid,
    input logic [N-1:0] other_word,
    input logic         watch,
    input logic [K-1:0] message,
    input logic [N-1:0] error
);

  localparam logic [M:0] POLY = 5'h13;
  localparam int unsigned ORDER = 2 ** M - 1;
  localparam int unsigned PARITY_W = N - K;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned AGE_W = $clog2(LATENCY + 1);
  localparam int unsigned LOCATORS = 3;
  localparam int unsigned MAX_ERRORS = 4;

  // m1(x) m3(x) m5(x) (x^2 + 1) over x^4 + x + 1
  localparam logic [PARITY_W:0] GENERATOR = 13'h11EB;

  // alpha^e of x^4 + x + 1, written out so that the harness shares no field
  // code with the decoder
  localparam logic [ORDER-1:0][M-1:0] EXP = {
    4'h9, 4'hD, 4'hF, 4'hE, 4'h7, 4'hA, 4'h5, 4'hB, 4'hC, 4'h6, 4'h3, 4'h8, 4'h4, 4'h2, 4'h1
  };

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
    return codeword;
  endfunction

  // bit k adds alpha^(power*(N-1-k))
  function automatic logic [M-1:0] syndrome(logic [N-1:0] word, int unsigned power);
    logic [M-1:0] sum = '0;
    for (int unsigned k = 0; k < N; k++) begin
      if (word[k]) begin
        sum ^= EXP[(power*(N-1-k))%ORDER];
      end
    end
    return sum;
  endfunction

  function automatic logic parity(logic [N-1:0] word, int unsigned first);
    logic sum = 1'b0;
    for (int unsigned k = first; k < N; k += 2) begin
      sum ^= word[k];
    end
    return sum;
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
  // cycles with the locators of its own error.
  logic             watched_r;
  logic [AGE_W-1:0] age_r;
  logic [  N-1:0]   watched_error_r;
  logic             take_watched;
  logic [  N-1:0]   word;

  assign take_watched = enable && valid && watch && !watched_r;
  assign word = take_watched ? codeword ^ error : other_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
    end else if (take_watched) begin
      watched_r       <= 1'b1;
      age_r           <= AGE_W'(1);
      watched_error_r <= error;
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
  // Solver under test
  // ===========================================================================
  logic                       out_valid;
  logic                       out_fail;
  logic [         1:0]        out_count;
  logic [LOCATORS-1:0]        out_loc_valid;
  logic [LOCATORS-1:0][M-1:0] out_locator;

  yf_bch_hd_t3 #(
      .M   (M),
      .POLY(POLY),
      .N   (N)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enable     (enable),
      .i_valid      (valid),
      .i_s1         (syndrome(word, 1)),
      .i_s3         (syndrome(word, 3)),
      .i_s5         (syndrome(word, 5)),
      .i_parity_even(parity(word, 0)),
      .i_parity_odd (parity(word, 1)),
      .o_valid      (out_valid),
      .o_fail       (out_fail),
      .o_count      (out_count),
      .o_loc_valid  (out_loc_valid),
      .o_locator    (out_locator)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // bits named by the locators
  logic [N-1:0] out_mask;

  always_comb begin
    out_mask = '0;
    for (int unsigned k = 0; k < N; k++) begin
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        if (out_loc_valid[i] && out_locator[i] == EXP[N-1-k]) begin
          out_mask[k] = 1'b1;
        end
      end
    end
  end

  logic        watched_out;
  logic [31:0] watched_weight;

  assign watched_out    = watched_r && age_r == AGE_W'(LATENCY);
  assign watched_weight = $countones(watched_error_r);

  a_valid_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history_r[LATENCY-1]);

  a_watched_located :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_out && watched_weight <= 3) || (out_valid && !out_fail &&
      out_mask == watched_error_r && 32'(out_count) == watched_weight));

  a_watched_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_out && watched_weight == 4) || (out_valid && out_fail && out_loc_valid == '0));

endmodule
