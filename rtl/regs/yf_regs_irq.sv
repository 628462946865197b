// =============================================================================
// yf_regs_irq.sv : sticky interrupt causes, enables and o_irq
// =============================================================================

module yf_regs_irq
  import yf_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [INT_CAUSES-1:0] i_event,
    input  logic [INT_CAUSES-1:0] i_clear,
    input  logic                  i_enable_write,
    input  logic [INT_CAUSES-1:0] i_enable,
    output logic [INT_CAUSES-1:0] o_status,
    output logic [INT_CAUSES-1:0] o_enable,
    output logic                  o_irq
);

  logic [INT_CAUSES-1:0] int_status_r;
  logic [INT_CAUSES-1:0] int_status_nxt;
  logic [INT_CAUSES-1:0] int_enable_r;
  logic [INT_CAUSES-1:0] int_enable_nxt;
  logic                  irq_r;
  logic                  irq_nxt;

  always_comb begin
    int_enable_nxt = int_enable_r;
    if (i_enable_write) begin
      int_enable_nxt = i_enable;
      int_enable_nxt = int_enable_nxt & INT_IMPLEMENTED;
    end
  end

  // An event wins over a clear of the same cycle.
  assign int_status_nxt = ((int_status_r & ~i_clear) | i_event) & INT_IMPLEMENTED;
  assign irq_nxt        = |(int_status_nxt & int_enable_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      int_status_r <= int_status_nxt;
      int_enable_r <= int_enable_nxt;
      irq_r        <= irq_nxt;
    end
  end

  assign o_status = int_status_r;
  assign o_enable = int_enable_r;
  assign o_irq    = irq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_event, i_clear, i_enable_write}
  ))
  else $error("yf_regs_irq: unknown event, clear or enable write");

  a_irq_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("yf_regs_irq: irq differs from status and enable");

  a_causes_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((int_status_r | int_enable_r) & ~INT_IMPLEMENTED) == '0)
  else $error("yf_regs_irq: cause without a source is set");

  a_event_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && (i_event & INT_IMPLEMENTED) != '0 |=>
      (o_status & $past(
      i_event & INT_IMPLEMENTED
  )) == $past(
      i_event & INT_IMPLEMENTED
  ))
  else $error("yf_regs_irq: an event did not set its cause");
`endif

endmodule
