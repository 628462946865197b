// =============================================================================
// yf_gate_reset_check.sv : control outputs of the top known after reset
// =============================================================================

// A second top of gate-level runs of tb_top. The netlist starts from unknown
// values, so every control output must be 0 or 1 from the first cycle after
// reset is released.
module yf_gate_reset_check;

  longint unsigned checked_cycles;
  logic            released;

  initial begin
    checked_cycles = 0;
    released       = 1'b0;
  end

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n === 1'b1) begin
      released <= 1'b1;
    end
    if (released || tb_top.rst_n === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      a_controls_known :
      assert (!$isunknown(
          {
            tb_top.tx_tready,
            tb_top.rx_tvalid,
            tb_top.line_tx_valid,
            tb_top.apb_pready,
            tb_top.apb_pslverr,
            tb_top.irq
          }
      ))
      else
        $error(
            "yf_gate_reset_check: control output unknown in cycle %0d: tx_tready %b rx_tvalid %b line_tx_valid %b pready %b pslverr %b irq %b",
            tb_top.cycle,
            tb_top.tx_tready,
            tb_top.rx_tvalid,
            tb_top.line_tx_valid,
            tb_top.apb_pready,
            tb_top.apb_pslverr,
            tb_top.irq
        );
    end
  end

  final begin
    if (checked_cycles == 0) begin
      $error("yf_gate_reset_check: reset was never released");
    end else begin
      $display("yf_gate_reset_check: control outputs known in %0d cycles after reset",
               checked_cycles);
    end
  end

endmodule
