// =============================================================================
// bch_t3_gf16_clock.sv : solver-step clock of the t=3 proof harness
// =============================================================================

// The clock gates of the decoder hold a latch, so the proof runs with both
// clock phases as solver steps and the clock toggles in every step.
module bch_t3_gf16_clock;

  reg clk = 1'b0;

  always @($global_clock) begin
    clk <= !clk;
  end

  bch_t3_gf16 u_harness (.clk(clk));

endmodule
