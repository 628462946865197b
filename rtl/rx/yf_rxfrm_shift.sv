// =============================================================================
// yf_rxfrm_shift.sv : realignment of two line beats to the frame grid
// =============================================================================

module yf_rxfrm_shift
  import yf_pkg::*;
#(
    localparam int unsigned SHIFT_W = $clog2(BEAT_W)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic [ BEAT_W-1:0][LLR_W-1:0] i_llr,
    input  logic [SHIFT_W-1:0]            i_shift,
    output logic [ BEAT_W-1:0][LLR_W-1:0] o_aligned
);

  // ===========================================================================
  // Stages
  // ===========================================================================
  // Output LLR i is window LLR shift + 1 + i, with the previous beat at window
  // LLRs 0 to 1023, so a shift of 1023 returns the current beat.
  localparam int unsigned WINDOW_W = 2 * BEAT_W - 1;
  localparam int unsigned STAGE_1_W = BEAT_W + 63;
  localparam int unsigned STAGE_2_W = BEAT_W + 7;

  typedef logic [WINDOW_W-1:0][LLR_W-1:0] window_t;
  typedef logic [STAGE_1_W-1:0][LLR_W-1:0] stage_1_t;
  typedef logic [STAGE_2_W-1:0][LLR_W-1:0] stage_2_t;

  // ===========================================================================
  // Previous beat
  // ===========================================================================
  logic [BEAT_W-1:1][LLR_W-1:0] prev_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_r <= i_llr[BEAT_W-1:1];
    end
  end

  window_t window;

  assign window = {i_llr, prev_r};

  // ===========================================================================
  // Shift bits 9 to 6
  // ===========================================================================
  stage_1_t stage_1;
  stage_1_t stage_1_r;
  logic [5:0] shift_1_r;

  always_comb begin
    window_t layer;
    layer = window;
    for (int bit_index = SHIFT_W - 1; bit_index >= 6; bit_index--) begin
      if (i_shift[bit_index]) begin
        layer = layer >> (LLR_W * (1 << bit_index));
      end
    end
    stage_1 = layer[STAGE_1_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    stage_1_r <= stage_1;
    shift_1_r <= i_shift[5:0];
  end

  // ===========================================================================
  // Shift bits 5 to 3
  // ===========================================================================
  stage_2_t stage_2;
  stage_2_t stage_2_r;
  logic [2:0] shift_2_r;

  always_comb begin
    stage_1_t layer;
    layer = stage_1_r;
    for (int bit_index = 5; bit_index >= 3; bit_index--) begin
      if (shift_1_r[bit_index]) begin
        layer = layer >> (LLR_W * (1 << bit_index));
      end
    end
    stage_2 = layer[STAGE_2_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    stage_2_r <= stage_2;
    shift_2_r <= shift_1_r[2:0];
  end

  // ===========================================================================
  // Shift bits 2 to 0
  // ===========================================================================
  logic [BEAT_W-1:0][LLR_W-1:0] aligned;
  logic [BEAT_W-1:0][LLR_W-1:0] aligned_r;

  always_comb begin
    stage_2_t layer;
    layer = stage_2_r;
    for (int bit_index = 2; bit_index >= 0; bit_index--) begin
      if (shift_2_r[bit_index]) begin
        layer = layer >> (LLR_W * (1 << bit_index));
      end
    end
    aligned = layer[BEAT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    aligned_r <= aligned;
  end

  assign o_aligned = aligned_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_shift_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_shift));
`endif

endmodule
