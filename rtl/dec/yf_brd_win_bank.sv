// =============================================================================
// yf_brd_win_bank.sv : one window bank with its agent ports
// =============================================================================

module yf_brd_win_bank
  import yf_ram_pkg::*;
#(
    parameter  int unsigned             WIDTH       = 1280,
    parameter  ram_shape_e              SHAPE       = FAKERAM7_64X256,
    parameter  int unsigned             DEPTH       = 11,
    parameter  int unsigned             PORTS       = 2,
    parameter  logic        [PORTS-1:0] WRITE_PORTS = '0,
    localparam int unsigned             ADDR_W      = $clog2(DEPTH)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_beat,
    input  logic [PORTS-1:0]             i_request,
    input  logic [PORTS-1:0][ADDR_W-1:0] i_addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] i_write_data,
    output logic [WIDTH-1:0]             o_read_data
);

  // ===========================================================================
  // Port select
  // ===========================================================================
  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;

  always_comb begin
    addr       = '0;
    write_data = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      addr |= i_request[p] ? i_addr[p] : '0;
      if (WRITE_PORTS[p]) begin
        write_data |= i_request[p] ? i_write_data[p] : '0;
      end
    end
  end

  assign enable = i_beat && (i_request != '0);
  assign write  = (i_request & WRITE_PORTS) != '0;

  yf_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SHAPE(SHAPE)
  ) u_ram (
      .i_clk       (i_clk),
      .i_enable    (enable),
      .i_write     (write),
      .i_addr      (addr),
      .i_write_data(write_data),
      .o_read_data (o_read_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> $onehot0(i_request))
  else $error("yf_brd_win_bank: %m has accesses %b in one beat", i_request);
`endif

endmodule
