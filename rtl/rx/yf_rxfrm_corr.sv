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
  // Window
  // ===========================================================================
  logic [WINDOW_W-1:0] window_sign;
  logic [WINDOW_W-1:0] window_nonpositive;

  assign window_sign        = {i_sign, prev_sign_r};
  assign window_nonpositive = {i_nonpositive, prev_nonpositive_r};

  // ===========================================================================
  // Start of a run
  // ===========================================================================
  logic       valid_1_r;
  logic       edge_1_r;
  logic [7:0] allowance_r;
  logic       valid_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
      edge_1_r  <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      edge_1_r  <= i_valid && !prev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    allowance_r <= ~{1'b0, i_tolerance};
  end

  // ===========================================================================
  // Correlators
  // ===========================================================================
  // Positions below FAW_REACH lie in the previous beat, which does not exist
  // for the first beat after a start.
  localparam int unsigned SLICE_POSITIONS = 128;
  localparam int unsigned SLICES = BEAT_W / SLICE_POSITIONS;

  logic [BEAT_W-1:0] in_reach;

  always_comb begin
    for (int p = 0; p < BEAT_W; p++) begin
      in_reach[p] = (p >= FAW_REACH) || !edge_1_r;
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    yf_rxfrm_corr_slice #(
        .POSITIONS(SLICE_POSITIONS)
    ) u_slice (
        .i_clk        (i_clk),
        .i_sign       (window_sign[s*SLICE_POSITIONS+:SLICE_POSITIONS+FAW_W-1]),
        .i_nonpositive(window_nonpositive[s*SLICE_POSITIONS+:SLICE_POSITIONS+FAW_W-1]),
        .i_allowance  (allowance_r),
        .i_enable     (in_reach[s*SLICE_POSITIONS+:SLICE_POSITIONS]),
        .o_match      (o_match[s*SLICE_POSITIONS+:SLICE_POSITIONS])
    );
  end

  assign o_valid = valid_2_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_edge_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_1_r |-> valid_1_r);
`endif

endmodule
