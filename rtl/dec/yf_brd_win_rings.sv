// =============================================================================
// yf_brd_win_rings.sv : ring positions of every window agent
// =============================================================================

module yf_brd_win_rings
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_slot_step,
    output win_pos_t o_pos,
    output win_pos_t o_pos_next
);

  // ===========================================================================
  // Soft stage reads
  // ===========================================================================
  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      yf_brd_win_agent #(
          .ROWS  (WIN_LLR_ROWS),
          .PAIRED(1'b1),
          .OFFSET(front_offset(t, c)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_llr (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.front_llr[t-1][c]),
          .o_pos_next (o_pos_next.front_llr[t-1][c])
      );

      yf_brd_win_agent #(
          .ROWS  (WIN_BACK_ROWS),
          .PAIRED(1'b1),
          .OFFSET(front_offset(t, c)),
          .FLIP  (1'(t % 2)),
          .BASE  ((t - 1) * WIN_BACK_ROWS / WIN_PAIR)
      ) u_be (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.front_be[t-1][c]),
          .o_pos_next (o_pos_next.front_be[t-1][c])
      );
    end
  end

  for (genvar t = 1; t <= WIN_STAGES; t++) begin : g_back
    if (t >= 2 && t <= 4) begin : g_read
      yf_brd_win_agent #(
          .ROWS  (WIN_LLR_ROWS),
          .PAIRED(1'b1),
          .OFFSET(back_offset(t)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_llr (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.back_llr[t-1]),
          .o_pos_next (o_pos_next.back_llr[t-1])
      );

      yf_brd_win_agent #(
          .ROWS  (WIN_FRONT_ROWS),
          .PAIRED(1'b0),
          .OFFSET(back_offset(t)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_fe (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.back_fe[t-1]),
          .o_pos_next (o_pos_next.back_fe[t-1])
      );
    end else begin : g_none
      assign o_pos.back_llr[t-1] = '0;
      assign o_pos_next.back_llr[t-1] = '0;
      assign o_pos.back_fe[t-1] = '0;
      assign o_pos_next.back_fe[t-1] = '0;
    end
  end

  // stage 4 reads the region of stage 3
  yf_brd_win_agent #(
      .ROWS  (WIN_BACK_ROWS),
      .PAIRED(1'b1),
      .OFFSET(back_offset(4)),
      .FLIP  (1'b1),
      .BASE  (2 * WIN_BACK_ROWS / WIN_PAIR)
  ) u_back_be (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.back_be),
      .o_pos_next (o_pos_next.back_be)
  );

  // ===========================================================================
  // Hard stage and egress reads
  // ===========================================================================
  for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      yf_brd_win_agent #(
          .ROWS  (WIN_HARD_ROWS),
          .PAIRED(1'b1),
          .OFFSET(front_offset(SOFT_STAGES + 1 + h, c)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_hard (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.front_hard[h][c]),
          .o_pos_next (o_pos_next.front_hard[h][c])
      );
    end
  end

  yf_brd_win_agent #(
      .ROWS  (WIN_HARD_ROWS),
      .PAIRED(1'b1),
      .OFFSET(back_offset(5)),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_back_hard (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.back_hard),
      .o_pos_next (o_pos_next.back_hard)
  );

  yf_brd_win_agent #(
      .ROWS  (WIN_HARD_ROWS),
      .PAIRED(1'b1),
      .OFFSET(WIN_EGRESS_SLOTS),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_egress_hard (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.egress_hard),
      .o_pos_next (o_pos_next.egress_hard)
  );

  yf_brd_win_agent #(
      .ROWS  (WIN_SIGN_ROWS),
      .PAIRED(1'b0),
      .OFFSET(WIN_EGRESS_SLOTS),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_egress_sign (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.egress_sign),
      .o_pos_next (o_pos_next.egress_sign)
  );

  // H entries, at the row of their decode slot
  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_decision
    if (c >= WIN_FIRST_H_COLUMN) begin : g_entry
      yf_brd_win_agent #(
          .ROWS  (decision_rows(c)),
          .PAIRED(1'b0),
          .OFFSET(back_offset(4)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_read (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.decision_read[c]),
          .o_pos_next (o_pos_next.decision_read[c])
      );

      yf_brd_win_agent #(
          .ROWS  (decision_rows(c)),
          .PAIRED(1'b0),
          .OFFSET(front_offset(3, c)),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_write (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.decision_write[c]),
          .o_pos_next (o_pos_next.decision_write[c])
      );
    end else begin : g_none
      assign o_pos.decision_read[c] = '0;
      assign o_pos_next.decision_read[c] = '0;
      assign o_pos.decision_write[c] = '0;
      assign o_pos_next.decision_write[c] = '0;
    end
  end

  // ===========================================================================
  // Writes, at the row of their landing slot
  // ===========================================================================
  yf_brd_win_agent #(
      .ROWS  (WIN_LLR_ROWS),
      .PAIRED(1'b1),
      .OFFSET(0),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_arrival (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.arrival),
      .o_pos_next (o_pos_next.arrival)
  );

  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft_write
    yf_brd_win_agent #(
        .ROWS  (WIN_BACK_ROWS),
        .PAIRED(1'b1),
        .OFFSET(back_offset(t) + WIN_SOFT_LANDING),
        .FLIP  (1'(t % 2)),
        .BASE  ((t - 1) * WIN_BACK_ROWS / WIN_PAIR)
    ) u_be (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_slot_step(i_slot_step),
        .o_pos      (o_pos.be_write[t-1]),
        .o_pos_next (o_pos_next.be_write[t-1])
    );
  end

  for (genvar t = 1; t < SOFT_STAGES; t++) begin : g_front_write
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      yf_brd_win_agent #(
          .ROWS  (WIN_FRONT_ROWS),
          .PAIRED(1'b0),
          .OFFSET(front_offset(t, c) + WIN_SOFT_LANDING),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_fe (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.fe_write[t-1][c]),
          .o_pos_next (o_pos_next.fe_write[t-1][c])
      );
    end
  end

  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column_write
    if (c >= WIN_FIRST_H_COLUMN) begin : g_sign
      yf_brd_win_agent #(
          .ROWS  (WIN_SIGN_ROWS),
          .PAIRED(1'b0),
          .OFFSET(front_offset(3, c) + WIN_SIGN_LANDING),
          .FLIP  (1'b0),
          .BASE  (0)
      ) u_sign (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_flush    (i_flush),
          .i_slot_step(i_slot_step),
          .o_pos      (o_pos.sign_front_write[c]),
          .o_pos_next (o_pos_next.sign_front_write[c])
      );
    end else begin : g_none
      assign o_pos.sign_front_write[c] = '0;
      assign o_pos_next.sign_front_write[c] = '0;
    end

    yf_brd_win_agent #(
        .ROWS  (WIN_HARD_ROWS),
        .PAIRED(1'b1),
        .OFFSET(front_offset(4, c) + WIN_HARD_LANDING),
        .FLIP  (1'b0),
        .BASE  (0)
    ) u_hard4 (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_slot_step(i_slot_step),
        .o_pos      (o_pos.hard_front_write4[c]),
        .o_pos_next (o_pos_next.hard_front_write4[c])
    );

    yf_brd_win_agent #(
        .ROWS  (WIN_HARD_ROWS),
        .PAIRED(1'b1),
        .OFFSET(front_offset(5, c) + WIN_HARD_LANDING),
        .FLIP  (1'b0),
        .BASE  (0)
    ) u_hard5 (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_slot_step(i_slot_step),
        .o_pos      (o_pos.hard_front_write5[c]),
        .o_pos_next (o_pos_next.hard_front_write5[c])
    );
  end

  yf_brd_win_agent #(
      .ROWS  (WIN_HARD_ROWS),
      .PAIRED(1'b1),
      .OFFSET(back_offset(4) + WIN_HARD_LANDING),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_hard4_back (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.hard_back_write4),
      .o_pos_next (o_pos_next.hard_back_write4)
  );

  yf_brd_win_agent #(
      .ROWS  (WIN_SIGN_ROWS),
      .PAIRED(1'b0),
      .OFFSET(back_offset(4) + WIN_SIGN_LANDING),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_sign4_back (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.sign_back_write4),
      .o_pos_next (o_pos_next.sign_back_write4)
  );

  yf_brd_win_agent #(
      .ROWS  (WIN_HARD_ROWS),
      .PAIRED(1'b1),
      .OFFSET(back_offset(5) + WIN_HARD_LANDING),
      .FLIP  (1'b0),
      .BASE  (0)
  ) u_hard5_back (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_slot_step(i_slot_step),
      .o_pos      (o_pos.hard_back_write5),
      .o_pos_next (o_pos_next.hard_back_write5)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Every agent of a ring keeps the distance of its row offset from the
  // reference agent of that ring, so no agent reaches a row before its turn.
  // The proofs read every property outside the FORMAL guard, so each is one
  // expression.
  localparam bit PAIRED = 1'b1;
  localparam bit SINGLE = 1'b0;

  // A position is placed by its bank and address, not by its history flag.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int place(ring_pos_t agent, bit paired, bit flip, int unsigned base);
    if (paired) begin
      return 2 * (int'(agent.addr) - int'(base)) + (int'(agent.bank) ^ int'(flip));
    end
    return int'(agent.addr);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Both places lie in 0 to rows - 1, so their difference is the distance or
  // the distance less one ring, and no divider is built.
  function automatic logic apart(ring_pos_t first, ring_pos_t second, bit paired, bit flip,
                                 int unsigned base, int unsigned rows, int unsigned first_offset,
                                 int unsigned second_offset);
    int distance;
    int step;
    distance = int'((second_offset + rows - first_offset % rows) % rows);
    step = place(first, paired, flip, base) - place(second, paired, flip, base);
    return step == distance || step == distance - int'(rows);
  endfunction

  localparam int unsigned BE3 = 2 * WIN_BACK_ROWS / WIN_PAIR;
  localparam int unsigned BE3_WRITE = back_offset(3) + WIN_SOFT_LANDING;
  localparam int unsigned FE_WRITE = front_offset(1, 0) + WIN_SOFT_LANDING;
  localparam int unsigned BACK4 = back_offset(4);
  localparam int unsigned BACK5 = back_offset(5);
  localparam int unsigned HARD_BACK4 = back_offset(4) + WIN_HARD_LANDING;
  localparam int unsigned HARD_BACK5 = back_offset(5) + WIN_HARD_LANDING;
  localparam int unsigned SIGN_BACK4 = back_offset(4) + WIN_SIGN_LANDING;

  // L and BE of the soft front reads
  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft_apart
    localparam int unsigned BASE = (t - 1) * WIN_BACK_ROWS / WIN_PAIR;
    localparam int unsigned BE_WRITE = back_offset(t) + WIN_SOFT_LANDING;

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      localparam int unsigned FRONT = front_offset(t, c);

      a_llr_front :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.front_llr[t-1][c], o_pos.arrival, PAIRED, 1'b0, 0, WIN_LLR_ROWS, FRONT, 0
      ))
      else $error("yf_brd_win_rings: stage %0d front L of column %0d off its distance", t, c);

      a_be_front :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.front_be[t-1][c],
          o_pos.be_write[t-1],
          PAIRED,
          1'(t % 2),
          BASE,
          WIN_BACK_ROWS,
          FRONT,
          BE_WRITE
      ))
      else $error("yf_brd_win_rings: stage %0d front BE of column %0d off its distance", t, c);
    end
  end

  // L and FE of the back reads
  for (genvar t = 2; t <= 4; t++) begin : g_back_apart
    localparam int unsigned BACK = back_offset(t);

    a_llr_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
        o_pos.back_llr[t-1], o_pos.arrival, PAIRED, 1'b0, 0, WIN_LLR_ROWS, BACK, 0
    ))
    else $error("yf_brd_win_rings: stage %0d back L off its distance", t);

    a_fe_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
        o_pos.back_fe[t-1], o_pos.fe_write[0][0], SINGLE, 1'b0, 0, WIN_FRONT_ROWS, BACK, FE_WRITE
    ))
    else $error("yf_brd_win_rings: stage %0d back FE off its distance", t);
  end

  a_be_stage4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
      o_pos.back_be, o_pos.be_write[2], PAIRED, 1'b1, BE3, WIN_BACK_ROWS, BACK4, BE3_WRITE
  ))
  else $error("yf_brd_win_rings: stage 4 BE off its distance");

  // FE, D, G and H writers against their readers
  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column_apart
    localparam int unsigned HARD_FRONT4 = front_offset(4, c) + WIN_HARD_LANDING;
    localparam int unsigned HARD_FRONT5 = front_offset(5, c) + WIN_HARD_LANDING;

    for (genvar t = 1; t < SOFT_STAGES; t++) begin : g_fe
      localparam int unsigned WRITE = front_offset(t, c) + WIN_SOFT_LANDING;

      a_fe_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.fe_write[t-1][c],
          o_pos.fe_write[0][0],
          SINGLE,
          1'b0,
          0,
          WIN_FRONT_ROWS,
          WRITE,
          FE_WRITE
      ))
      else $error("yf_brd_win_rings: stage %0d FE write of column %0d off its distance", t, c);
    end

    for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
      localparam int unsigned FRONT = front_offset(SOFT_STAGES + 1 + h, c);

      a_hard_front :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.front_hard[h][c],
          o_pos.egress_hard,
          PAIRED,
          1'b0,
          0,
          WIN_HARD_ROWS,
          FRONT,
          WIN_EGRESS_SLOTS
      ))
      else $error("yf_brd_win_rings: hard front D of column %0d off its distance", c);
    end

    a_hard_write4 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
        o_pos.hard_front_write4[c],
        o_pos.egress_hard,
        PAIRED,
        1'b0,
        0,
        WIN_HARD_ROWS,
        HARD_FRONT4,
        WIN_EGRESS_SLOTS
    ))
    else $error("yf_brd_win_rings: stage 4 front D write of column %0d off its distance", c);

    a_hard_write5 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
        o_pos.hard_front_write5[c],
        o_pos.egress_hard,
        PAIRED,
        1'b0,
        0,
        WIN_HARD_ROWS,
        HARD_FRONT5,
        WIN_EGRESS_SLOTS
    ))
    else $error("yf_brd_win_rings: stage 5 front D write of column %0d off its distance", c);

    if (c >= WIN_FIRST_H_COLUMN) begin : g_high
      localparam int unsigned SIGN_FRONT = front_offset(3, c) + WIN_SIGN_LANDING;
      localparam int unsigned FRONT3 = front_offset(3, c);
      localparam int unsigned ROWS = decision_rows(c);

      a_sign_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.sign_front_write[c],
          o_pos.egress_sign,
          SINGLE,
          1'b0,
          0,
          WIN_SIGN_ROWS,
          SIGN_FRONT,
          WIN_EGRESS_SLOTS
      ))
      else $error("yf_brd_win_rings: G write of column %0d off its distance", c);

      a_decision :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
          o_pos.decision_write[c], o_pos.decision_read[c], SINGLE, 1'b0, 0, ROWS, FRONT3, BACK4
      ))
      else $error("yf_brd_win_rings: H write of column %0d off its distance", c);
    end
  end

  a_hard_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
      o_pos.back_hard, o_pos.egress_hard, PAIRED, 1'b0, 0, WIN_HARD_ROWS, BACK5, WIN_EGRESS_SLOTS
  ))
  else $error("yf_brd_win_rings: stage 5 back D read off its distance");

  a_hard_back_write4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
      o_pos.hard_back_write4,
      o_pos.egress_hard,
      PAIRED,
      1'b0,
      0,
      WIN_HARD_ROWS,
      HARD_BACK4,
      WIN_EGRESS_SLOTS
  ))
  else $error("yf_brd_win_rings: stage 4 back D write off its distance");

  a_hard_back_write5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
      o_pos.hard_back_write5,
      o_pos.egress_hard,
      PAIRED,
      1'b0,
      0,
      WIN_HARD_ROWS,
      HARD_BACK5,
      WIN_EGRESS_SLOTS
  ))
  else $error("yf_brd_win_rings: stage 5 back D write off its distance");

  a_sign_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apart(
      o_pos.sign_back_write4,
      o_pos.egress_sign,
      SINGLE,
      1'b0,
      0,
      WIN_SIGN_ROWS,
      SIGN_BACK4,
      WIN_EGRESS_SLOTS
  ))
  else $error("yf_brd_win_rings: stage 4 G write off its distance");
`endif

endmodule
