// =============================================================================
// yf_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module yf_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_write_data,
    input  logic [        WIDTH-1:0] i_write_mask,
    output logic [        WIDTH-1:0] o_read_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ===========================================================================
  // Behavioural array
  // ===========================================================================
  logic [WIDTH-1:0] word_r[DEPTH];

  // Read data holds its last value through a write, as the macros do.
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (i_write) begin
        word_r[i_addr] <= (word_r[i_addr] & ~i_write_mask) | (i_write_data & i_write_mask);
      end else begin
        o_read_data <= word_r[i_addr];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DEPTH < 2) begin : g_depth
    $error("yf_ram_1p: DEPTH must be at least 2");
  end


  a_write_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown(i_write))
  else $error("yf_ram_1p: unknown write with enable");

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_in_range :
    assert property (@(posedge i_clk) i_enable |-> (i_addr < ADDR_W'(DEPTH)))
    else $error("yf_ram_1p: address past depth");
  end
`endif

endmodule
