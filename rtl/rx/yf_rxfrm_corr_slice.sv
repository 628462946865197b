// =============================================================================
// yf_rxfrm_corr_slice.sv : FAW correlator of one beat position
// =============================================================================

module yf_rxfrm_corr_slice
  import yf_pkg::*;
(
    input  logic             i_clk,
    input  logic [FAW_W-1:0] i_sign,
    input  logic [FAW_W-1:0] i_nonpositive,
    input  logic [      7:0] i_allowance,
    input  logic             i_enable,
    output logic             o_match
);

  // Kept out of line in the Verilator build, so that the count is compiled
  // once rather than inlined at each of the 4096 places.
  /* verilator no_inline_module */

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = FAW_W / QUARTERS;  // 32
  localparam int unsigned QCOUNT_W = $clog2(QUARTER_W + 1);  // 6
  localparam int unsigned EXCESS_W = 9;

  function automatic logic [QCOUNT_W-1:0] count_ones(input logic [QUARTER_W-1:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] fours;
    logic [ 3:0][3:0] eights;
    logic [ 1:0][4:0] sixteens;
    for (int i = 0; i < 16; i++) begin
      pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 8; i++) begin
      fours[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      eights[i] = {1'b0, fours[2*i]} + {1'b0, fours[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      sixteens[i] = {1'b0, eights[2*i]} + {1'b0, eights[2*i+1]};
    end
    return {1'b0, sixteens[0]} + {1'b0, sixteens[1]};
  endfunction

  // ===========================================================================
  // Quarter counts
  // ===========================================================================
  // A zero LLR is non-positive and has a clear sign bit, so it mismatches
  // either FAW value.
  logic [QUARTERS-1:0][QCOUNT_W-1:0] quarter_nxt;
  logic [QUARTERS-1:0][QCOUNT_W-1:0] quarter_r;

  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      logic [QUARTER_W-1:0] pattern;
      logic [QUARTER_W-1:0] mismatch;

      pattern  = FAW[q*QUARTER_W+:QUARTER_W];
      mismatch = (pattern & ~i_sign[q*QUARTER_W+:QUARTER_W]) |
          (~pattern & i_nonpositive[q*QUARTER_W+:QUARTER_W]);
      quarter_nxt[q] = count_ones(mismatch);
    end
  end

  always_ff @(posedge i_clk) begin
    quarter_r <= quarter_nxt;
  end

  // ===========================================================================
  // Tolerance compare
  // ===========================================================================
  // The sum of the four counts and 255 - tolerance carries into bit 8
  // exactly when the count exceeds the tolerance.
  logic [EXCESS_W-1:0] excess;
  logic                match_r;

  assign excess = EXCESS_W'(quarter_r[0]) + EXCESS_W'(quarter_r[1]) +
      EXCESS_W'(quarter_r[2]) + EXCESS_W'(quarter_r[3]) + EXCESS_W'(i_allowance);

  always_ff @(posedge i_clk) begin
    match_r <= !excess[EXCESS_W-1] && i_enable;
  end

  assign o_match = match_r;

endmodule
