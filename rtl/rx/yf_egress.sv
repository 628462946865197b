// =============================================================================
// yf_egress.sv : receive egress, row pairs to host beats
// =============================================================================

module yf_egress
  import yf_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_run,
    input  logic          i_flush,
    input  logic          i_row_valid,
    input  logic          i_row_first,
    input  brd_row_info_t i_row_info,
    input  logic          i_row_fail,
    output logic          o_rx_tvalid,
    input  logic          i_rx_tready,
    output beat_t         o_rx_tdata,
    output logic          o_rx_tuser,
    output logic          o_drop_event,
    output logic          o_failed_beat_event
);

  // ===========================================================================
  // Gearbox
  // ===========================================================================
  logic  beat_valid;
  logic  beat_first;
  beat_t beat_data;
  logic  beat_fail;

  yf_egress_gearbox u_gearbox (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_flush     (i_flush),
      .i_row_valid (i_row_valid),
      .i_row_first (i_row_first),
      .i_row_info  (i_row_info),
      .i_row_fail  (i_row_fail),
      .o_beat_valid(beat_valid),
      .o_beat_first(beat_first),
      .o_beat_data (beat_data),
      .o_beat_fail (beat_fail)
  );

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
  yf_egress_fifo u_fifo (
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
      .o_drop_event       (o_drop_event),
      .o_failed_beat_event(o_failed_beat_event)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_stopped_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> !o_rx_tvalid)
  else $error("yf_egress: host beat offered while stopped");

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rx_tvalid && !o_drop_event)
  else $error("yf_egress: host beat or event after reset");

  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_rx_tvalid, o_drop_event, o_failed_beat_event}
  ))
  else $error("yf_egress: unknown valid or event");

  a_tuser_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tvalid |-> !$isunknown(o_rx_tuser))
  else $error("yf_egress: unknown tuser");
`endif

endmodule
