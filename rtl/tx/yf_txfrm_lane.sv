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
    input  logic [           SLOT_W-1:0] i_read_slot_nxt,
    input  logic [         OFFSET_W-1:0] i_read_offset_nxt,
    output logic [           READ_W-1:0] o_read_data_nxt
);

  localparam int unsigned GROUP_W = BRD_GROUP_CODED_W;
  localparam int unsigned WINDOW_W = 2 * GROUP_W;
  localparam int unsigned FINE_W = OFFSET_W / 2;
  localparam int unsigned COARSE_W = OFFSET_W - FINE_W;
  localparam int unsigned FINE_STEPS = 2 ** FINE_W;
  localparam int unsigned COARSE_STEPS = 2 ** COARSE_W;
  localparam int unsigned COARSE_UNIT_W = UNIT_W * FINE_STEPS;

  // ===========================================================================
  // Ring
  // ===========================================================================
  // The window is read from the ring as it stands after this cycle's write,
  // so that a group written now can leave in the next beat.
  logic [GROUP_W-1:0] ring_r  [SLOTS];
  logic [GROUP_W-1:0] ring_nxt[SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ring_nxt[slot] = ring_r[slot];
      if (i_write && i_write_slot == SLOT_W'(slot)) begin
        ring_nxt[slot] = i_write_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ring_r <= ring_nxt;
  end

  // ===========================================================================
  // Read pointer
  // ===========================================================================
  // The slot and the two digits of the offset are decoded one-hot, and each
  // selects its own stage of the window.
  logic [       SLOTS-1:0] read_select;
  logic [COARSE_STEPS-1:0] coarse_select;
  logic [  FINE_STEPS-1:0] fine_select;
  logic [      FINE_W-1:0] fine_offset;
  logic [    COARSE_W-1:0] coarse_offset;

  assign {coarse_offset, fine_offset} = i_read_offset_nxt;

  assign read_select   = SLOTS'(1) << i_read_slot_nxt;
  assign coarse_select = COARSE_STEPS'(1) << coarse_offset;
  assign fine_select   = FINE_STEPS'(1) << fine_offset;

  // ===========================================================================
  // Beat window
  // ===========================================================================
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] coarse;
  logic [WINDOW_W-1:0] shifted;

  // the selected slot and the one after it
  always_comb begin
    window = '0;
    for (int b = 0; b < WINDOW_W; b++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        window[b] |= read_select[slot] & ring_nxt[(slot+b/GROUP_W)%SLOTS][b%GROUP_W];
      end
    end
  end

  // coarse shift first, which leaves the fewest bits to shift
  always_comb begin
    coarse = '0;
    for (int b = 0; b < WINDOW_W; b++) begin
      for (int step = 0; step < COARSE_STEPS; step++) begin
        if (b + step * COARSE_UNIT_W < WINDOW_W) begin
          coarse[b] |= coarse_select[step] & window[b+step*COARSE_UNIT_W];
        end
      end
    end
  end

  always_comb begin
    shifted = '0;
    for (int b = 0; b < WINDOW_W; b++) begin
      for (int step = 0; step < FINE_STEPS; step++) begin
        if (b + step * UNIT_W < WINDOW_W) begin
          shifted[b] |= fine_select[step] & coarse[b+step*UNIT_W];
        end
      end
    end
  end

  assign o_read_data_nxt = shifted[READ_W-1:0];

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
      {i_read_slot_nxt, i_read_offset_nxt}
  ))
  else $error("yf_txfrm_lane: unknown read pointer");

`endif

endmodule
