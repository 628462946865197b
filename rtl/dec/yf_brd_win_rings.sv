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
    output win_pos_t o_pos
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
          .o_pos      (o_pos.front_llr[t-1][c])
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
          .o_pos      (o_pos.front_be[t-1][c])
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
          .o_pos      (o_pos.back_llr[t-1])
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
          .o_pos      (o_pos.back_fe[t-1])
      );
    end else begin : g_none
      assign o_pos.back_llr[t-1] = '0;
      assign o_pos.back_fe[t-1]  = '0;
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
      .o_pos      (o_pos.back_be)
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
          .o_pos      (o_pos.front_hard[h][c])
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
      .o_pos      (o_pos.back_hard)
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
      .o_pos      (o_pos.egress_hard)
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
      .o_pos      (o_pos.egress_sign)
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
          .o_pos      (o_pos.decision_read[c])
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
          .o_pos      (o_pos.decision_write[c])
      );
    end else begin : g_none
      assign o_pos.decision_read[c]  = '0;
      assign o_pos.decision_write[c] = '0;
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
      .o_pos      (o_pos.arrival)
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
        .o_pos      (o_pos.be_write[t-1])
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
          .o_pos      (o_pos.fe_write[t-1][c])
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
          .o_pos      (o_pos.sign_front_write[c])
      );
    end else begin : g_none
      assign o_pos.sign_front_write[c] = '0;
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
        .o_pos      (o_pos.hard_front_write4[c])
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
        .o_pos      (o_pos.hard_front_write5[c])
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
      .o_pos      (o_pos.hard_back_write4)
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
      .o_pos      (o_pos.sign_back_write4)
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
      .o_pos      (o_pos.hard_back_write5)
  );

endmodule
