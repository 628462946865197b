// =============================================================================
// yf_ram_1r1w_macro.sv : one register file macro by shape
// =============================================================================

module yf_ram_1r1w_macro
  import yf_ram_pkg::*;
#(
    parameter  ram_shape_e  SHAPE  = FAKEREGFILE_64X64,
    localparam int unsigned WORDS  = shape_words(SHAPE),
    localparam int unsigned BITS   = shape_bits(SHAPE),
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [  BITS-1:0] o_read_data,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [  BITS-1:0] i_write_data
);

  // Every write stores the whole word, so the bit mask of the macros is held at ones.
  if (SHAPE == FAKEREGFILE_32X46) begin : g_fakeregfile_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_read),
        .raddr_in (i_read_addr),
        .rdata_out(o_read_data),
        .wen_in   (i_write),
        .waddr_in (i_write_addr),
        .wdata_in (i_write_data),
        .wmask_in ('1)
    );
  end else if (SHAPE == FAKEREGFILE_64X64) begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_read),
        .raddr_in (i_read_addr),
        .rdata_out(o_read_data),
        .wen_in   (i_write),
        .waddr_in (i_write_addr),
        .wdata_in (i_write_data),
        .wmask_in ('1)
    );
  end else if (SHAPE == FAKEREGFILE_128X64) begin : g_fakeregfile_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_read),
        .raddr_in (i_read_addr),
        .rdata_out(o_read_data),
        .wen_in   (i_write),
        .waddr_in (i_write_addr),
        .wdata_in (i_write_data),
        .wmask_in ('1)
    );
  end else begin : g_no_macro
    $error("yf_ram_1r1w_macro: SHAPE is not a register file macro");
  end

endmodule
