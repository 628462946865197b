// =============================================================================
// yf_rxfrm_corr_slice.sv : FAW correlators of a run of beat positions
// =============================================================================

module yf_rxfrm_corr_slice
  import yf_pkg::*;
#(
    parameter int unsigned POSITIONS = 128
) (
    input  logic                       i_clk,
    input  logic [POSITIONS+FAW_W-2:0] i_sign,
    input  logic [POSITIONS+FAW_W-2:0] i_nonpositive,
    input  logic [                7:0] i_allowance,
    input  logic [      POSITIONS-1:0] i_enable,
    output logic [      POSITIONS-1:0] o_match
);

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = FAW_W / QUARTERS;  // 32
  localparam int unsigned QCOUNT_W = $clog2(QUARTER_W + 1);  // 6
  localparam int unsigned EXCESS_W = 9;

  typedef logic [QUARTERS-1:0][QCOUNT_W-1:0] quarter_counts_t;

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
  // The positions are a loop of more iterations than Verilator unrolls, so
  // that it builds the count once per slice instead of once per position. A
  // zero LLR is non-positive and has a clear sign bit, so it mismatches
  // either FAW value.
  quarter_counts_t quarter_nxt[POSITIONS];
  quarter_counts_t quarter_r  [POSITIONS];

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      for (int q = 0; q < QUARTERS; q++) begin
        logic [QUARTER_W-1:0] pattern;
        logic [QUARTER_W-1:0] mismatch;

        pattern  = FAW[q*QUARTER_W+:QUARTER_W];
        mismatch = (pattern & ~i_sign[p+q*QUARTER_W+:QUARTER_W]) |
            (~pattern & i_nonpositive[p+q*QUARTER_W+:QUARTER_W]);
        quarter_nxt[p][q] = count_ones(mismatch);
      end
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
  logic [POSITIONS-1:0] match_nxt;
  logic [POSITIONS-1:0] match_r;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      logic [EXCESS_W-1:0] excess;

      excess = EXCESS_W'(quarter_r[p][0]) + EXCESS_W'(quarter_r[p][1]) +
          EXCESS_W'(quarter_r[p][2]) + EXCESS_W'(quarter_r[p][3]) + EXCESS_W'(i_allowance);
      match_nxt[p] = !excess[EXCESS_W-1] && i_enable[p];
    end
  end

  always_ff @(posedge i_clk) begin
    match_r <= match_nxt;
  end

  assign o_match = match_r;

endmodule
