// =============================================================================
// yf_txfrm_lane.sv : coded bit ring and beat window of one lane
// =============================================================================

module yf_txfrm_lane
  import yf_pkg::*;
#(
    parameter  int unsigned SLOTS    = 4,
    parameter  int unsigned UNIT_W   = 16,
    parameter  int unsigned READ_W   = 496,
    localparam int unsigned SLOT_W   = $clog2(SLOTS),
    localparam int unsigned OFFSET_W = $clog2(BRD_GROUP_CODED_W / UNIT_W)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_write,
    input  logic [           SLOT_W-1:0] i_write_slot,
    input  logic [BRD_GROUP_CODED_W-1:0] i_write_data,
    input  logic [           SLOT_W-1:0] i_read_slot,
    input  logic [         OFFSET_W-1:0] i_read_offset,
    output logic [           READ_W-1:0] o_read_data
);

  localparam int unsigned GROUP_W = BRD_GROUP_CODED_W;

  // ===========================================================================
  // Ring
  // ===========================================================================
  logic [GROUP_W-1:0] ring_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      ring_r[i_write_slot] <= i_write_data;
    end
  end

  // ===========================================================================
  // Beat window
  // ===========================================================================
  logic [SLOT_W-1:0] next_slot;
  logic [2*GROUP_W-1:0] window;
  logic [2*GROUP_W-1:0] shifted;

  assign next_slot = (i_read_slot == SLOT_W'(SLOTS - 1)) ? '0 : i_read_slot + 1'b1;
  assign window    = {ring_r[next_slot], ring_r[i_read_slot]};

  always_comb begin
    shifted = window;

    for (int k = 0; k < OFFSET_W; k++) begin
      if (i_read_offset[k]) begin
        shifted = shifted >> (UNIT_W << k);
      end
    end
  end

  assign o_read_data = shifted[READ_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0) begin : g_slots
    $error("yf_txfrm_lane: SLOTS must be a power of two of at least 2");
  end

  if (GROUP_W % UNIT_W != 0 || READ_W + GROUP_W - UNIT_W > 2 * GROUP_W) begin : g_window
    $error("yf_txfrm_lane: window does not cover every read offset");
  end

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_write))
  else $error("yf_txfrm_lane: unknown write enable");

  a_write_slot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !$isunknown(i_write_slot))
  else $error("yf_txfrm_lane: unknown write slot");

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_read_slot, i_read_offset}
  ))
  else $error("yf_txfrm_lane: unknown read pointer");
`endif

endmodule
