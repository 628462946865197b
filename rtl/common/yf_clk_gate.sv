// =============================================================================
// yf_clk_gate.sv : clock gate wrapper
// =============================================================================

module yf_clk_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

  // Synthesis places the integrated clock gate of the library, so that layout
  // builds and times the clock tree behind a clock-gate cell. Simulation runs
  // the latch and AND model of that cell.
`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .GCLK(o_clk)
  );
`else
  logic enable_latch;

  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable | i_test_enable;
    end
  end

  assign o_clk = i_clk & enable_latch;
`endif

endmodule
