// =============================================================================
// yf_ram_1p_macro.sv : one one-port platform macro by shape
// =============================================================================

module yf_ram_1p_macro
  import yf_ram_pkg::*;
#(
    parameter  ram_shape_e  SHAPE  = FAKERAM7_64X256,
    localparam int unsigned WORDS  = shape_words(SHAPE),
    localparam int unsigned BITS   = shape_bits(SHAPE),
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [  BITS-1:0] i_write_data,
    output logic [  BITS-1:0] o_read_data
);

  if (SHAPE == FAKERAM7_64X21) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_64X25) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_64X28) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_64X256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_128X64) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_256X32) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_256X34) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_256X256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM7_2048X39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_32X46) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_64X20) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_64X22) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_256X64) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_256X128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else if (SHAPE == FAKERAM_512X8) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_write_data),
        .rd_out (o_read_data)
    );
  end else begin : g_no_macro
    $error("yf_ram_1p_macro: SHAPE is not a one-port macro");
  end

endmodule
