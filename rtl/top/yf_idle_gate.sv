// =============================================================================
// yf_idle_gate.sv : clock gate of a coder whose mode is idle
// =============================================================================

module yf_idle_gate #(
    parameter int unsigned HOLD_CYCLES = 64
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_reset,
    input  logic i_active,
    output logic o_enable,
    output logic o_clk
);

  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  // ===========================================================================
  // Hold counter
  // ===========================================================================
  // The gate stays open for HOLD_CYCLES after the coder leaves its mode or
  // its reset, so that the flush drains it and every registered copy of the
  // reset inside it has been taken before the clock stops.
  logic              open_now;
  logic [HOLD_W-1:0] hold_r;

  assign open_now = !i_rst_n || i_reset || i_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= HOLD_W'(HOLD_CYCLES);
    end else if (open_now) begin
      hold_r <= HOLD_W'(HOLD_CYCLES);
    end else if (hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  assign o_enable = open_now || hold_r != '0;

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  yf_clk_gate u_clk_gate (
      .i_clk        (i_clk),
      .i_enable     (o_enable),
      .i_test_enable(1'b0),
      .o_clk        (o_clk)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (HOLD_CYCLES < 2) begin : g_hold_cycles
    $error("yf_idle_gate: HOLD_CYCLES must cover the registered resets");
  end

  a_open_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(!i_rst_n || i_reset) |-> o_enable)
  else $error("yf_idle_gate: gate closed in the cycle after a reset");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_reset, i_active}))
  else $error("yf_idle_gate: unknown reset or mode");
`endif

endmodule
