// =============================================================================
// yf_ram_1p.sv : one-port RAM wrapper on platform macros
// =============================================================================

module yf_ram_1p
  import yf_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter ram_shape_e  SHAPE = RAM_AUTO
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_write_data,
    output logic [        WIDTH-1:0] o_read_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam ram_shape_e BUILD = (SHAPE == RAM_AUTO) ? choose_shape(1'b1, WIDTH, DEPTH) : SHAPE;

  // Read data holds its last value through writes and idle cycles, as the
  // macros do.
  if (BUILD == RAM_REGISTERS) begin : g_registers
    logic [WIDTH-1:0] word_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        if (i_write) begin
          word_r[i_addr] <= i_write_data;
        end else begin
          o_read_data <= word_r[i_addr];
        end
      end
    end
  end else begin : g_macros
    localparam int unsigned WORDS = shape_words(BUILD);
    localparam int unsigned BITS = shape_bits(BUILD);
    localparam int unsigned ROWS = shape_rows(BUILD, DEPTH);
    localparam int unsigned COLUMNS = shape_columns(BUILD, WIDTH);
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILED_W = COLUMNS * BITS;

    logic [WORD_ADDR_W-1:0] word_addr;
    logic [      ROW_W-1:0] row;
    logic [    TILED_W-1:0] write_data;
    logic [    TILED_W-1:0] row_data   [ROWS];
    logic [    TILED_W-1:0] read_data;

    // Address split
    assign word_addr  = WORD_ADDR_W'(i_addr);
    assign write_data = TILED_W'(i_write_data);

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] read_row_r;

      assign row = ROW_W'(i_addr >> WORD_ADDR_W);

      // The select of the last read holds with the macro outputs.
      always_ff @(posedge i_clk) begin
        if (i_enable && !i_write) begin
          read_row_r <= row;
        end
      end

      assign read_data = row_data[read_row_r];
    end else begin : g_one_row
      assign row       = '0;
      assign read_data = row_data[0];
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        yf_ram_1p_macro #(
            .SHAPE(BUILD)
        ) u_tile (
            .i_clk       (i_clk),
            .i_enable    (i_enable && (row == ROW_W'(r))),
            .i_write     (i_write),
            .i_addr      (word_addr),
            .i_write_data(write_data[c*BITS+:BITS]),
            .o_read_data (row_data[r][c*BITS+:BITS])
        );
      end
    end

    assign o_read_data = read_data[WIDTH-1:0];

    // Pad bits of the last column
    if (TILED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_data[TILED_W-1:WIDTH];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DEPTH < 2) begin : g_depth
    $error("yf_ram_1p: DEPTH must be at least 2");
  end

  if (SHAPE == RAM_REGISTERS && WIDTH * DEPTH > REGISTER_BITS_MAX) begin : g_register_limit
    $error("yf_ram_1p: arrays over REGISTER_BITS_MAX bits must use macros");
  end

  a_access_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown({i_write, i_addr}))
  else $error("yf_ram_1p: unknown write or address with enable");

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_in_range :
    assert property (@(posedge i_clk) i_enable |-> (i_addr < ADDR_W'(DEPTH)))
    else $error("yf_ram_1p: address past depth");
  end
`endif

endmodule
