// =============================================================================
// yf_clk_gate.sv : latch-based clock gate model
// =============================================================================

module yf_clk_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

  // ===========================================================================
  // Enable latch
  // ===========================================================================
  logic enable_latch;

  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable | i_test_enable;
    end
  end

  assign o_clk = i_clk & enable_latch;

endmodule
