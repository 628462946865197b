// =============================================================================
// yf_ham_sd.sv : Chase decoder of eight inner codewords per cycle
// =============================================================================

module yf_ham_sd
  import yf_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_enable,
    input  logic [HAM_WORDS-1:0]                       i_valid,
    input  logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] i_llr,
    output logic [HAM_WORDS-1:0]                       o_valid,
    output logic [HAM_WORDS-1:0][HAM_N-1:0]            o_word,
    output logic [HAM_WORDS-1:0]                       o_fail
);

  localparam int unsigned LATENCY = 6;

  // ===========================================================================
  // Codeword decoders
  // ===========================================================================
  for (genvar w = 0; w < HAM_WORDS; w++) begin : g_word
    yf_ham_sd_word u_word (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_enable(i_enable),
        .i_valid (i_valid[w]),
        .i_llr   (i_llr[w]),
        .o_valid (o_valid[w]),
        .o_word  (o_word[w]),
        .o_fail  (o_fail[w])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // input valid delayed by LATENCY enabled cycles
  logic [LATENCY-1:0][HAM_WORDS-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else if (i_enable) begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("yf_ham_sd: output valid off the latency");

`ifndef FORMAL
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_enable, i_valid}))
  else $error("yf_ham_sd: unknown enable or valid");

  for (genvar w = 0; w < HAM_WORDS; w++) begin : g_check
    a_inputs_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enable && i_valid[w])
        || !$isunknown(
        i_llr[w]
    ))
    else $error("yf_ham_sd: unknown LLR of codeword %0d", w);
  end
`endif
`endif

endmodule
