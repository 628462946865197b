// =============================================================================
// yf_egress.sv : receive egress, row pairs and tile rows to host beats
// =============================================================================

module yf_egress
  import yf_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_run,
    input  logic                 i_flush,
    input  logic                 i_count_clear,
    input  logic                 i_row_valid,
    input  logic                 i_row_first,
    input  brd_row_info_t        i_row_info,
    input  logic                 i_row_fail,
    input  logic [HAM_WORDS-1:0] i_words_valid,
    input  logic                 i_tile_valid,
    input  logic                 i_tile_first,
    input  stc_tile_info_t       i_tile_info,
    input  logic [STC_TILE-1:0]  i_tile_row_fail,
    input  logic                 i_tile_block_fail,
    output logic                 o_rx_tvalid,
    input  logic                 i_rx_tready,
    output beat_t                o_rx_tdata,
    output logic                 o_rx_tuser,
    output logic                 o_drop_event,
    output logic                 o_failed_beat_event
);

  // ===========================================================================
  // Braided gearbox
  // ===========================================================================
  logic  brd_valid;
  logic  brd_first;
  beat_t brd_data;
  logic  brd_fail;

  yf_egress_gearbox u_gearbox (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_flush     (i_flush),
      .i_row_valid (i_row_valid),
      .i_row_first (i_row_first),
      .i_row_info  (i_row_info),
      .i_row_fail  (i_row_fail),
      .o_beat_valid(brd_valid),
      .o_beat_first(brd_first),
      .o_beat_data (brd_data),
      .o_beat_fail (brd_fail)
  );

  // ===========================================================================
  // Staircase gearbox
  // ===========================================================================
  // Any codeword valid of the staircase decoder inputs marks a frame beat
  logic  frame_beat;
  logic  stc_valid;
  logic  stc_first;
  beat_t stc_data;
  logic  stc_fail;

  assign frame_beat = (i_words_valid != '0);

  yf_egress_stc u_stc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (i_run),
      .i_flush          (i_flush),
      .i_frame_beat     (frame_beat),
      .i_tile_valid     (i_tile_valid),
      .i_tile_first     (i_tile_first),
      .i_tile_info      (i_tile_info),
      .i_tile_row_fail  (i_tile_row_fail),
      .i_tile_block_fail(i_tile_block_fail),
      .o_beat_valid     (stc_valid),
      .o_beat_first     (stc_first),
      .o_beat_data      (stc_data),
      .o_beat_fail      (stc_fail)
  );

  // ===========================================================================
  // Mode select
  // ===========================================================================
  // Each decoder hands over only in its own mode, but the row pairs or tile
  // rows read before a mode change still arrive after it. The path that
  // offers a host beat is therefore taken, not the path of CTRL.MODE. The
  // other decoder needs at least a frame to hand over its first row, so the
  // two never offer in one cycle.
  logic  beat_valid;
  logic  beat_first;
  beat_t beat_data;
  logic  beat_fail;

  assign beat_valid = brd_valid || stc_valid;
  assign beat_first = brd_valid ? brd_first : stc_first;
  assign beat_data  = brd_valid ? brd_data : stc_data;
  assign beat_fail  = brd_valid ? brd_fail : stc_fail;

  // ===========================================================================
  // Descrambler
  // ===========================================================================
  beat_t host_data;

  yf_egress_descrambler u_descrambler (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .i_beat_first(beat_first),
      .i_beat_data (beat_data),
      .o_host_data (host_data)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned HELD_W = $clog2(FIFO_DEPTH + 1);

  logic              fifo_drop_event;
  logic [HELD_W-1:0] fifo_held;

  yf_egress_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_beat_valid       (beat_valid),
      .i_beat_data        (host_data),
      .i_beat_fail        (beat_fail),
      .o_rx_tvalid        (o_rx_tvalid),
      .i_rx_tready        (i_rx_tready),
      .o_rx_tdata         (o_rx_tdata),
      .o_rx_tuser         (o_rx_tuser),
      .o_drop_event       (fifo_drop_event),
      .o_failed_beat_event(o_failed_beat_event),
      .o_held             (fifo_held)
  );

  // ===========================================================================
  // Drops of a stop
  // ===========================================================================
  // With i_count_clear the beats that a stop empties from the FIFO are counted
  // as drops, one per cycle from the cycle after the stop. The FIFO holds no
  // beat in the later cycles of a stop, so its level is added in every
  // stopped cycle and no edge of i_run is needed. A drop of a full FIFO in the
  // same cycle holds the count back by one cycle.
  logic [HELD_W:0] stop_drops_r;
  logic            stop_drop;

  assign stop_drop = (stop_drops_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_drops_r <= '0;
    end else begin
      stop_drops_r <= stop_drops_r - (HELD_W + 1)'(stop_drop && !fifo_drop_event)
          + ((!i_run && i_count_clear) ? (HELD_W + 1)'(fifo_held) : '0);
    end
  end

  assign o_drop_event = fifo_drop_event || stop_drop;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_stopped_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_rx_tvalid)
  else $error("yf_egress: host beat offered while stopped");

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rx_tvalid && !o_drop_event)
  else $error("yf_egress: host beat or event after reset");

  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_rx_tvalid, o_drop_event, o_failed_beat_event}
  ))
  else $error("yf_egress: unknown valid or event");

  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(brd_valid && stc_valid))
  else $error("yf_egress: braided and staircase host beats in one cycle");

  a_stop_drops_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_drops_r <= (HELD_W + 1)'(2 * FIFO_DEPTH))
  else $error("yf_egress: drops of a stop past their count");

  a_tuser_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tvalid |-> !$isunknown(o_rx_tuser))
  else $error("yf_egress: unknown tuser");
`endif

endmodule
