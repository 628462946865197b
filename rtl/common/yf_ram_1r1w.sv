// =============================================================================
// yf_ram_1r1w.sv : one read and one write port RAM wrapper on macros
// =============================================================================

module yf_ram_1r1w
  import yf_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter ram_shape_e  SHAPE = RAM_AUTO
) (
    input  logic                     i_clk,
    input  logic                     i_read,
    input  logic [$clog2(DEPTH)-1:0] i_read_addr,
    output logic [        WIDTH-1:0] o_read_data,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_write_addr,
    input  logic [        WIDTH-1:0] i_write_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam ram_shape_e BUILD = (SHAPE == RAM_AUTO) ? choose_shape(1'b0, WIDTH, DEPTH) : SHAPE;

  // A read of the address being written returns the old word, and read data
  // holds its last value while no read is issued.
  if (BUILD == RAM_REGISTERS) begin : g_registers
    logic [WIDTH-1:0] word_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_write) begin
        word_r[i_write_addr] <= i_write_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_read) begin
        o_read_data <= word_r[i_read_addr];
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

    logic [WORD_ADDR_W-1:0] read_word_addr;
    logic [WORD_ADDR_W-1:0] write_word_addr;
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;
    logic [    TILED_W-1:0] write_data;
    logic [    TILED_W-1:0] row_data        [ROWS];
    logic [    TILED_W-1:0] read_data;

    // Address split
    assign read_word_addr  = WORD_ADDR_W'(i_read_addr);
    assign write_word_addr = WORD_ADDR_W'(i_write_addr);
    assign write_data      = TILED_W'(i_write_data);

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] read_row_r;

      assign read_row  = ROW_W'(i_read_addr >> WORD_ADDR_W);
      assign write_row = ROW_W'(i_write_addr >> WORD_ADDR_W);

      // The select of the last read holds with the macro outputs.
      always_ff @(posedge i_clk) begin
        if (i_read) begin
          read_row_r <= read_row;
        end
      end

      assign read_data = row_data[read_row_r];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
      assign read_data = row_data[0];
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        yf_ram_1r1w_macro #(
            .SHAPE(BUILD)
        ) u_tile (
            .i_clk       (i_clk),
            .i_read      (i_read && (read_row == ROW_W'(r))),
            .i_read_addr (read_word_addr),
            .o_read_data (row_data[r][c*BITS+:BITS]),
            .i_write     (i_write && (write_row == ROW_W'(r))),
            .i_write_addr(write_word_addr),
            .i_write_data(write_data[c*BITS+:BITS])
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
    $error("yf_ram_1r1w: DEPTH must be at least 2");
  end

  if (SHAPE == RAM_REGISTERS && WIDTH * DEPTH > REGISTER_BITS_MAX) begin : g_register_limit
    $error("yf_ram_1r1w: arrays over REGISTER_BITS_MAX bits must use macros");
  end

  a_read_addr_known :
  assert property (@(posedge i_clk) i_read |-> !$isunknown(i_read_addr))
  else $error("yf_ram_1r1w: unknown read address");

  a_write_addr_known :
  assert property (@(posedge i_clk) i_write |-> !$isunknown(i_write_addr))
  else $error("yf_ram_1r1w: unknown write address");

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_read_addr_in_range :
    assert property (@(posedge i_clk) i_read |-> (i_read_addr < ADDR_W'(DEPTH)))
    else $error("yf_ram_1r1w: read address past depth");

    a_write_addr_in_range :
    assert property (@(posedge i_clk) i_write |-> (i_write_addr < ADDR_W'(DEPTH)))
    else $error("yf_ram_1r1w: write address past depth");
  end
`endif

endmodule
