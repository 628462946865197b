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
  logic                                            slot_step;
  logic      [WIN_CHUNK_INDEX_W-1:0]               fill;
  logic                                            buffer;
  win_time_t                                       timing;
  logic      [       WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip;
  logic      [       WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip_set;
  win_pos_t                                        pos;
  /* verilator lint_on UNUSEDSIGNAL */

  yf_brd_win_timing u_timing (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat      (beat),
      .i_beat_first(beat_first),
      .i_flush     (flush),
      .o_slot_step (slot_step),
      .o_fill      (fill),
      .o_buffer    (buffer),
      .o_time      (timing),
      .o_trip      (trip),
      .o_trip_set  (trip_set)
  );

  yf_brd_win_rings u_rings (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_slot_step(slot_step),
      .o_pos      (pos)
  );

  // The realignment sends no beat with a flush and starts a frame only at a
  // row boundary. Beats, gaps, flushes and frame starts are otherwise free.
  always_comb begin
    assume (!flush || !beat);
    assume (!(beat && beat_first) || fill == '0);
  end

  // ===========================================================================
  // Ring distances
  // ===========================================================================
  // Every agent of a ring keeps the distance of its row offset from the
  // reference agent of that ring, so no agent reaches a row before its turn.
  function automatic int unsigned place(ring_pos_t agent, bit paired, bit flip, int unsigned base);
    if (paired) begin
      return 2 * (int'(agent.addr) - int'(base)) + int'(agent.bank ^ flip);
    end
    return int'(agent.addr);
  endfunction

  // Both places lie in 0 to rows - 1, so their difference is the distance or
  // the distance less one ring, and no divider is built.
  function automatic logic apart(int unsigned first, int unsigned second, int unsigned rows,
                                 int unsigned first_offset, int unsigned second_offset);
    int distance;
    int step;
    distance = int'((second_offset + rows - first_offset % rows) % rows);
    step = int'(first) - int'(second);
    return step == distance || step == distance - int'(rows);
  endfunction

  localparam int unsigned BE3 = 2 * WIN_BACK_ROWS / WIN_PAIR;

  // L: arrival is the reference
  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      a_llr_front :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.front_llr[t-1][c], 1'b1, 1'b0, 0), place(pos.arrival, 1'b1, 1'b0, 0),
          WIN_LLR_ROWS, front_offset(t, c), 0));

      a_be_front :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.front_be[t-1][c], 1'b1, 1'(t % 2), (t - 1) * WIN_BACK_ROWS / WIN_PAIR),
          place(pos.be_write[t-1], 1'b1, 1'(t % 2), (t - 1) * WIN_BACK_ROWS / WIN_PAIR),
          WIN_BACK_ROWS, front_offset(t, c), back_offset(t) + WIN_SOFT_LANDING));
    end
  end

  for (genvar t = 2; t <= 4; t++) begin : g_back
    a_llr_back :
    assert property (@(posedge clk) disable iff (!rst_n) apart(
        place(pos.back_llr[t-1], 1'b1, 1'b0, 0), place(pos.arrival, 1'b1, 1'b0, 0),
        WIN_LLR_ROWS, back_offset(t), 0));

    a_fe_back :
    assert property (@(posedge clk) disable iff (!rst_n) apart(
        place(pos.back_fe[t-1], 1'b0, 1'b0, 0), place(pos.fe_write[0][0], 1'b0, 1'b0, 0),
        WIN_FRONT_ROWS, back_offset(t), front_offset(1, 0) + WIN_SOFT_LANDING));
  end

  a_be_stage4 :
  assert property (@(posedge clk) disable iff (!rst_n) apart(
      place(pos.back_be, 1'b1, 1'b1, BE3), place(pos.be_write[2], 1'b1, 1'b1, BE3),
      WIN_BACK_ROWS, back_offset(4), back_offset(3) + WIN_SOFT_LANDING));

  // FE, D, G and H writers against their readers
  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
    for (genvar t = 1; t < SOFT_STAGES; t++) begin : g_fe
      a_fe_write :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.fe_write[t-1][c], 1'b0, 1'b0, 0), place(pos.fe_write[0][0], 1'b0, 1'b0, 0),
          WIN_FRONT_ROWS, front_offset(t, c) + WIN_SOFT_LANDING,
          front_offset(1, 0) + WIN_SOFT_LANDING));
    end

    for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
      a_hard_front :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.front_hard[h][c], 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0),
          WIN_HARD_ROWS, front_offset(SOFT_STAGES + 1 + h, c), WIN_EGRESS_SLOTS));
    end

    a_hard_write4 :
    assert property (@(posedge clk) disable iff (!rst_n) apart(
        place(pos.hard_front_write4[c], 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0),
        WIN_HARD_ROWS, front_offset(4, c) + WIN_HARD_LANDING, WIN_EGRESS_SLOTS));

    a_hard_write5 :
    assert property (@(posedge clk) disable iff (!rst_n) apart(
        place(pos.hard_front_write5[c], 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0),
        WIN_HARD_ROWS, front_offset(5, c) + WIN_HARD_LANDING, WIN_EGRESS_SLOTS));

    if (c >= WIN_FIRST_H_COLUMN) begin : g_high
      a_sign_write :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.sign_front_write[c], 1'b0, 1'b0, 0), place(pos.egress_sign, 1'b0, 1'b0, 0),
          WIN_SIGN_ROWS, front_offset(3, c) + WIN_SIGN_LANDING, WIN_EGRESS_SLOTS));

      a_decision :
      assert property (@(posedge clk) disable iff (!rst_n) apart(
          place(pos.decision_write[c], 1'b0, 1'b0, 0), place(pos.decision_read[c], 1'b0, 1'b0, 0),
          decision_rows(c), front_offset(3, c), back_offset(4)));
    end
  end

  a_hard_back :
  assert property (@(posedge clk) disable iff (!rst_n) apart(
      place(pos.back_hard, 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0), WIN_HARD_ROWS,
      back_offset(5), WIN_EGRESS_SLOTS) && apart(
      place(pos.hard_back_write4, 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0),
      WIN_HARD_ROWS, back_offset(4) + WIN_HARD_LANDING, WIN_EGRESS_SLOTS) && apart(
      place(pos.hard_back_write5, 1'b1, 1'b0, 0), place(pos.egress_hard, 1'b1, 1'b0, 0),
      WIN_HARD_ROWS, back_offset(5) + WIN_HARD_LANDING, WIN_EGRESS_SLOTS));

  a_sign_back :
  assert property (@(posedge clk) disable iff (!rst_n) apart(
      place(pos.sign_back_write4, 1'b0, 1'b0, 0), place(pos.egress_sign, 1'b0, 1'b0, 0),
      WIN_SIGN_ROWS, back_offset(4) + WIN_SIGN_LANDING, WIN_EGRESS_SLOTS));

endmodule
