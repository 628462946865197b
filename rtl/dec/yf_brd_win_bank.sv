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
    // accesses of the next cycle
    input  logic                         i_next_beat,
    input  logic [PORTS-1:0]             i_next_request,
    input  logic [PORTS-1:0][ADDR_W-1:0] i_next_addr,
    // write data of this cycle
    input  logic [PORTS-1:0][ WIDTH-1:0] i_write_data,
    output logic [WIDTH-1:0]             o_read_data
);

  localparam int unsigned TILE_W = shape_bits(SHAPE);
  localparam int unsigned TILES = WIDTH / TILE_W;

  // ===========================================================================
  // Port select of the next cycle
  // ===========================================================================
  logic              enable_nxt;
  logic              write_nxt;
  logic [ADDR_W-1:0] addr_nxt;

  always_comb begin
    addr_nxt = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      addr_nxt |= i_next_request[p] ? i_next_addr[p] : '0;
    end
  end

  assign enable_nxt = i_next_beat && (i_next_request != '0);
  assign write_nxt  = (i_next_request & WRITE_PORTS) != '0;

  // ===========================================================================
  // Macros
  // ===========================================================================
  // Every macro has its own enable, write, address and write source
  // registers, so that no gate drives the pins of several macros. The copies
  // carry keep, because synthesis would otherwise join them into one.
  for (genvar u = 0; u < TILES; u++) begin : g_tile
    (* keep *)logic              enable_r;
    (* keep *)logic              write_r;
    (* keep *)logic [ADDR_W-1:0] addr_r;
    logic [ PORTS-1:0] source;
    logic [TILE_W-1:0] write_data;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_r <= 1'b0;
      end else begin
        enable_r <= enable_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_next_beat) begin
        write_r <= write_nxt;
        addr_r  <= addr_nxt;
      end
    end

    // write source, one register per write port
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      if (WRITE_PORTS[p]) begin : g_write
        (* keep *) logic source_r;

        always_ff @(posedge i_clk) begin
          if (i_next_beat) begin
            source_r <= i_next_request[p];
          end
        end

        assign source[p] = source_r;
      end else begin : g_read
        assign source[p] = 1'b0;
      end
    end

    always_comb begin
      write_data = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        write_data |= source[p] ? i_write_data[p][u*TILE_W+:TILE_W] : '0;
      end
    end

    // Reset gates the macro enable, because the first clock edge of reset
    // samples the enable register before it is reset.
    yf_ram_1p #(
        .WIDTH(TILE_W),
        .DEPTH(DEPTH),
        .SHAPE(SHAPE)
    ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (i_rst_n && enable_r),
        .i_write     (write_r),
        .i_addr      (addr_r),
        .i_write_data(write_data),
        .o_read_data (o_read_data[u*TILE_W+:TILE_W])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (WIDTH != TILES * TILE_W) begin : g_width
    $error("yf_brd_win_bank: WIDTH must be a multiple of the macro width");
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next_beat |-> $onehot0(i_next_request))
  else $error("yf_brd_win_bank: %m has accesses %b in one beat", i_next_request);

`endif

endmodule
