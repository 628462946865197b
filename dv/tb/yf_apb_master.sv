// =============================================================================
// yf_apb_master.sv : APB4 master with read and write tasks
// =============================================================================

module yf_apb_master
  import yf_pkg::*;
  import yf_tb_pkg::*;
#(
    parameter int unsigned INSTANCE = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  longint                  i_cycle,
    output logic                    o_psel,
    output logic                    o_penable,
    output logic                    o_pwrite,
    output logic   [APB_ADDR_W-1:0] o_paddr,
    output logic   [APB_DATA_W-1:0] o_pwdata,
    output logic   [           3:0] o_pstrb,
    output logic   [           2:0] o_pprot,
    input  logic   [APB_DATA_W-1:0] i_prdata,
    input  logic                    i_pready,
    input  logic                    i_pslverr
);

  // cycle of the access phase of the last transfer
  longint access_cycle;
  bit     armed;
  logic   rst_n_q;
  bit     busy;
  int unsigned random_state = bfm_seed(INSTANCE);

  initial begin
    access_cycle = -1;
    armed        = 1'b0;
    rst_n_q      = 1'b0;
    busy         = 1'b0;
    o_psel       = 1'b0;
    o_penable    = 1'b0;
    o_pwrite     = 1'b0;
    o_paddr      = '0;
    o_pwdata     = '0;
    o_pstrb      = '0;
    o_pprot      = '0;
  end

  function automatic int unsigned draw();
    random_state = bfm_next(random_state);
    return random_state;
  endfunction

  always @(posedge i_clk) begin
    armed   <= 1'b1;
    rst_n_q <= i_rst_n;
  end

  // ===========================================================================
  // Transfers
  // ===========================================================================
  // Requests change on the falling edge, so the DUT samples them a half
  // cycle later without a race. The bus returns to idle on the falling edge
  // after an access unless the next transfer has already begun.
  always @(negedge i_clk) begin
    if (!busy) begin
      o_psel    <= 1'b0;
      o_penable <= 1'b0;
    end
  end

  // Both tasks start right after a rising edge and return right after the edge
  // that ends the access phase, so two calls in a row run back to back.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    busy = 1'b1;
    @(negedge i_clk);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : draw();
    o_pstrb   = write ? strb : 4'h0;
    o_pprot   = 3'(draw());
    @(posedge i_clk);

    @(negedge i_clk);
    o_penable = 1'b1;
    do @(posedge i_clk); while (i_pready !== 1'b1);

    access_cycle = i_cycle;
    rdata        = i_prdata;
    slverr       = i_pslverr;
    busy         = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    logic                  slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
    check(slverr === expect_error, $sformatf(
          "write 0x%03h: PSLVERR %b, expected %b", addr, slverr, expect_error));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    logic slverr;
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
    check(slverr === expect_error, $sformatf(
          "read 0x%03h: PSLVERR %b, expected %b", addr, slverr, expect_error));
    check(!$isunknown(data), $sformatf("read 0x%03h: PRDATA has unknown bits", addr));
  endtask

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_psel && !o_penable |=> o_psel && o_penable)
  else
    check(1'b0, $sformatf("APB setup phase not followed by the access phase in cycle %0d", i_cycle
          ));

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_psel && o_penable && !i_pready |=> $stable(
      {o_paddr, o_pwrite, o_pwdata, o_pstrb}
  ))
  else
    check(1'b0, $sformatf("APB request changed during a waited access phase in cycle %0d", i_cycle
          ));

  a_ready_known :
  assert property (@(posedge i_clk) armed |-> !$isunknown(i_pready))
  else check(1'b0, $sformatf("o_apb_pready is unknown in cycle %0d", i_cycle));

  a_ready_in_reset :
  assert property (@(posedge i_clk) armed && !i_rst_n |-> !i_pready)
  else check(1'b0, $sformatf("o_apb_pready high while i_rst_n is low in cycle %0d", i_cycle));

  // The first cycle after the reset is checked by the reset_rst_n test.
  a_ready_after_reset :
  assert property (@(posedge i_clk) armed && i_rst_n && rst_n_q |-> i_pready)
  else check(1'b0, $sformatf("o_apb_pready low after the reset has ended in cycle %0d", i_cycle));

  a_error_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_psel && o_penable && i_pready |-> !$isunknown(
      i_pslverr
  ))
  else
    check(1'b0, $sformatf("o_apb_pslverr is unknown at the end of an access in cycle %0d", i_cycle
          ));

endmodule
