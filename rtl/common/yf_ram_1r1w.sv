// =============================================================================
// yf_ram_1r1w.sv : one read and one write port RAM wrapper
// =============================================================================

module yf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_read,
    input  logic [$clog2(DEPTH)-1:0] i_read_addr,
    output logic [        WIDTH-1:0] o_read_data,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_write_addr,
    input  logic [        WIDTH-1:0] i_write_data,
    input  logic [        WIDTH-1:0] i_write_mask
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ===========================================================================
  // Behavioural array
  // ===========================================================================
  logic [WIDTH-1:0] word_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      word_r[i_write_addr] <= (word_r[i_write_addr] & ~i_write_mask) | (i_write_data & i_write_mask);
    end
  end

  // A read of the address being written returns the old word.
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      o_read_data <= word_r[i_read_addr];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DEPTH < 2) begin : g_depth
    $error("yf_ram_1r1w: DEPTH must be at least 2");
  end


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
