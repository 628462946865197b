// =============================================================================
// brd_win_rings.sv : proof harness for the braided window ring positions
// =============================================================================

module brd_win_rings
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input logic clk,
    input logic rst_n_in,
    input logic beat,
    input logic beat_first,
    input logic flush
);

  // ===========================================================================
  // Reset in the first cycle, then free
  // ===========================================================================
  // The proof starts from this value, so the flag keeps its initializer.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && rst_n_in;

  // ===========================================================================
  // Slot timing and rings under test
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                              slot_step;
  logic      [WIN_CHUNK_INDEX_W-1:0]                 fill;
  logic                                              buffer;
  win_time_t                                         timing;
  logic      [       WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip;
  logic      [       WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip_set;
  win_pos_t                                          pos;
  logic      [   WIN_SLOT_BEATS-1:0]                 phase_next;
  logic      [       WIN_STAGES-1:0]                 active_next;
  win_pos_t                                          pos_next;
  /* verilator lint_on UNUSEDSIGNAL */

  yf_brd_win_timing u_timing (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_beat       (beat),
      .i_beat_first (beat_first),
      .i_flush      (flush),
      .o_slot_step  (slot_step),
      .o_fill       (fill),
      .o_buffer     (buffer),
      .o_time       (timing),
      .o_phase_next (phase_next),
      .o_active_next(active_next),
      .o_trip       (trip),
      .o_trip_set   (trip_set)
  );

  yf_brd_win_rings u_rings (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_slot_step(slot_step),
      .o_pos      (pos),
      .o_pos_next (pos_next)
  );

  // The realignment sends no beat with a flush and starts a frame only at a
  // row boundary. Beats, gaps, flushes and frame starts are otherwise free.
  always_comb begin
    assume (!flush || !beat);
    assume (!(beat && beat_first) || fill == '0);
  end

endmodule
