// =============================================================================
// yf_brd_win_convert.sv : stage 4 conversion to hard decisions
// =============================================================================

module yf_brd_win_convert
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  llr_block_t  [BRD_COLUMNS-1:0] i_llr,
    input  ext_block_t  [BRD_COLUMNS-1:0] i_back_ext,
    input  ext_block_t  [BRD_COLUMNS-1:0] i_front_ext,
    output hard_block_t [BRD_COLUMNS-1:0] o_block
);

  localparam int unsigned SUM_W = LLR_W + 2;

  // ===========================================================================
  // Decision and channel sign
  // ===========================================================================
  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned p = 0; p < WIN_BLOCK; p++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(signed'(i_llr[c][p])) + SUM_W'(signed'(i_back_ext[c][p])) +
              SUM_W'(signed'(i_front_ext[c][p]));
        o_block[c].decision[p] = sum[SUM_W-1];
        o_block[c].sign[p] = i_llr[c][p][LLR_W-1];
      end
    end
  end

endmodule
