// =============================================================================
// yf_rxfrm_corr.sv : FAW correlators at every position of a beat
// =============================================================================

module yf_rxfrm_corr
  import yf_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_valid,
    input  logic [         BEAT_W-1:0] i_sign,
    input  logic [         BEAT_W-1:0] i_nonpositive,
    input  logic [FAW_TOLERANCE_W-1:0] i_tolerance,
    output logic                       o_valid,
    output logic [         BEAT_W-1:0] o_match
);

  // ===========================================================================
  // Positions
  // ===========================================================================
  // Position i of a beat starts the frame at window index SEARCH_BASE + i of
  // the previous and the current beat, so its FAW ends in the current beat.
  localparam int unsigned FAW_REACH = SYMBOL_W + FAW_W - 1;  // 135
  localparam int unsigned SEARCH_BASE = BEAT_W - FAW_REACH;  // 889
  localparam int unsigned FIRST_LLR = SEARCH_BASE + SYMBOL_W;  // 897
  localparam int unsigned PREV_W = BEAT_W - FIRST_LLR;  // 127
  localparam int unsigned WINDOW_W = PREV_W + BEAT_W;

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
  // Previous beat
  // ===========================================================================
  logic [PREV_W-1:0] prev_sign_r;
  logic [PREV_W-1:0] prev_nonpositive_r;
  logic              prev_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_sign_r        <= i_sign[BEAT_W-1:FIRST_LLR];
      prev_nonpositive_r <= i_nonpositive[BEAT_W-1:FIRST_LLR];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prev_valid_r <= 1'b0;
    end else if (i_valid) begin
      prev_valid_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Mismatch bits
  // ===========================================================================
  // A zero LLR is non-positive and has a clear sign bit, so it mismatches
  // either FAW value.
  logic [WINDOW_W-1:0] window_sign;
  logic [WINDOW_W-1:0] window_nonpositive;

  assign window_sign        = {i_sign, prev_sign_r};
  assign window_nonpositive = {i_nonpositive, prev_nonpositive_r};

  // ===========================================================================
  // Quarter counts
  // ===========================================================================
  // The counts of all positions are loops in one block rather than generate
  // instances, so that Verilator builds one loop instead of inlining the
  // count 4096 times. The logic per position is the same.
  quarter_counts_t quarter_nxt[BEAT_W];
  quarter_counts_t quarter_r  [BEAT_W];
  logic            valid_1_r;
  logic            edge_1_r;

  always_comb begin
    for (int p = 0; p < BEAT_W; p++) begin
      for (int q = 0; q < QUARTERS; q++) begin
        logic [QUARTER_W-1:0] pattern;
        logic [QUARTER_W-1:0] mismatch;

        pattern  = FAW[q*QUARTER_W+:QUARTER_W];
        mismatch = (pattern & ~window_sign[p+q*QUARTER_W+:QUARTER_W]) |
            (~pattern & window_nonpositive[p+q*QUARTER_W+:QUARTER_W]);
        quarter_nxt[p][q] = count_ones(mismatch);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quarter_r <= quarter_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
      edge_1_r  <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      edge_1_r  <= i_valid && !prev_valid_r;
    end
  end

  // ===========================================================================
  // Tolerance compare
  // ===========================================================================
  // The sum of the four counts and 255 - tolerance carries into bit 8
  // exactly when the count exceeds the tolerance.
  logic [       7:0] allowance_r;
  logic [BEAT_W-1:0] match_nxt;
  logic [BEAT_W-1:0] match_r;
  logic              valid_2_r;

  always_ff @(posedge i_clk) begin
    allowance_r <= ~{1'b0, i_tolerance};
  end

  // Positions below FAW_REACH lie in the previous beat, which does not exist
  // for the first beat after a start.
  always_comb begin
    for (int p = 0; p < BEAT_W; p++) begin
      logic [EXCESS_W-1:0] excess;

      excess = EXCESS_W'(quarter_r[p][0]) + EXCESS_W'(quarter_r[p][1]) +
          EXCESS_W'(quarter_r[p][2]) + EXCESS_W'(quarter_r[p][3]) + EXCESS_W'(allowance_r);
      match_nxt[p] = !excess[EXCESS_W-1] && (p >= FAW_REACH || !edge_1_r);
    end
  end

  always_ff @(posedge i_clk) begin
    match_r <= match_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  assign o_valid = valid_2_r;
  assign o_match = match_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_edge_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_1_r |-> valid_1_r);
`endif

endmodule
