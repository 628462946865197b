// =============================================================================
// yf_brd_win_ctrl.sv : braided window slot timing and agent counters
// =============================================================================

module yf_brd_win_ctrl
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_beat,
    input  logic      i_beat_first,
    input  logic      i_flush,
    output win_ctrl_t o_ctrl,
    output logic      o_egress_first,
    output logic      o_egress_early
);

  localparam int unsigned FILL_SUM_W = WIN_CHUNK_INDEX_W + 1;
  localparam int unsigned FRAME_ROW_W = $clog2(BRD_ROWS_PER_FRAME);

  // ===========================================================================
  // Row fill
  // ===========================================================================
  logic [WIN_CHUNK_INDEX_W-1:0] fill_r;
  logic [WIN_CHUNK_INDEX_W-1:0] fill_base;
  logic [       FILL_SUM_W-1:0] fill_end;
  logic                         row_complete;
  logic                         buffer_r;
  logic                         slot_step;

  assign fill_base = i_beat_first ? '0 : fill_r;
  assign fill_end     = FILL_SUM_W'(fill_base) +
                        FILL_SUM_W'(i_beat_first ? WIN_FIRST_CHUNKS : WIN_BEAT_CHUNKS);
  assign row_complete = fill_end[FILL_SUM_W-1];
  assign slot_step = i_beat && row_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r   <= '0;
      buffer_r <= 1'b0;
    end else if (i_beat) begin
      fill_r <= fill_end[WIN_CHUNK_INDEX_W-1:0];
      if (row_complete) begin
        buffer_r <= !buffer_r;
      end
    end
  end

  // chunk masks of the row being filled and of the next row
  logic [WIN_ROW_CHUNKS-1:0] chunk_current;
  logic [WIN_ROW_CHUNKS-1:0] chunk_next;

  always_comb begin
    for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
      chunk_current[p] = (FILL_SUM_W'(p) >= FILL_SUM_W'(fill_base)) && (FILL_SUM_W'(p) < fill_end);
      chunk_next[p]    = (FILL_SUM_W'(p + WIN_ROW_CHUNKS) < fill_end);
    end
  end

  // ===========================================================================
  // Slot events
  // ===========================================================================
  // Bit k is set while the coming beat is beat k of a slot.
  logic [WIN_TAPS-1:0] slot_event_r;
  logic [WIN_TAPS-1:0] slot_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_event_r <= '0;
    end else if (i_beat) begin
      slot_event_r <= {slot_event_r[WIN_TAPS-2:0], row_complete};
    end
  end

  assign slot_event = slot_event_r;

  // ===========================================================================
  // Agent counters
  // ===========================================================================
  logic                            soft_step;
  logic                            hard_step;
  logic                            egress_step;

  ring_pos_t [     WIN_STAGES-1:0] read_back;
  ring_row_t [     WIN_STAGES-1:0] read_front;
  ring_pos_t [    SOFT_STAGES-1:0] soft_back;
  ring_row_t [    SOFT_STAGES-1:0] soft_front;
  ring_pos_t [WIN_HARD_STAGES-1:0] hard_back;
  ring_row_t [WIN_HARD_STAGES-1:0] hard_front;

  assign soft_step   = i_beat && slot_event[WIN_SOFT_ROUND_TRIP-1];
  assign hard_step   = i_beat && slot_event[WIN_HARD_ROUND_TRIP-1];
  assign egress_step = i_beat && slot_event[WIN_EGRESS_BEAT-1];

  for (genvar t = 1; t <= WIN_STAGES; t++) begin : g_read
    localparam int unsigned BACK_ROWS = (t <= SOFT_STAGES + 1) ? WIN_SOFT_ROWS : WIN_HARD_ROWS;
    localparam int unsigned FRONT_ROWS = (t <= SOFT_STAGES) ? WIN_SOFT_ROWS : WIN_HARD_ROWS;

    yf_brd_win_ring #(
        .ROWS   (BACK_ROWS),
        .CLASSES(WIN_CLASSES),
        .OFFSET (back_offset(t))
    ) u_back (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (i_flush),
        .i_step   (slot_step),
        .o_class  (read_back[t-1].class_sel),
        .o_addr   (read_back[t-1].addr),
        .o_history(read_back[t-1].history)
    );

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      yf_brd_win_ring #(
          .ROWS   (FRONT_ROWS),
          .CLASSES(WIN_CLASSES),
          .OFFSET (front_offset(t, c))
      ) u_front (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_clear  (i_flush),
          .i_step   (slot_step),
          .o_class  (read_front[t-1][c].class_sel),
          .o_addr   (read_front[t-1][c].addr),
          .o_history(read_front[t-1][c].history)
      );
    end
  end

  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft
    yf_brd_win_ring #(
        .ROWS   (WIN_SOFT_ROWS),
        .CLASSES(WIN_CLASSES),
        .OFFSET (back_offset(t))
    ) u_back (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (i_flush),
        .i_step   (soft_step),
        .o_class  (soft_back[t-1].class_sel),
        .o_addr   (soft_back[t-1].addr),
        .o_history(soft_back[t-1].history)
    );

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      yf_brd_win_ring #(
          .ROWS   (WIN_SOFT_ROWS),
          .CLASSES(WIN_CLASSES),
          .OFFSET (front_offset(t, c))
      ) u_front (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_clear  (i_flush),
          .i_step   (soft_step),
          .o_class  (soft_front[t-1][c].class_sel),
          .o_addr   (soft_front[t-1][c].addr),
          .o_history(soft_front[t-1][c].history)
      );
    end
  end

  for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
    localparam int unsigned STAGE = SOFT_STAGES + 1 + h;
    localparam bit FINAL = (STAGE == WIN_STAGES);

    yf_brd_win_ring #(
        .ROWS   (WIN_HARD_ROWS),
        .CLASSES(WIN_CLASSES),
        .OFFSET (back_offset(STAGE))
    ) u_back (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (i_flush),
        .i_step   (hard_step),
        .o_class  (hard_back[h].class_sel),
        .o_addr   (hard_back[h].addr),
        .o_history(hard_back[h].history)
    );

    // stage 5 front blocks go to the final ring, one bank per column
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      if (FINAL) begin : g_final
        logic [0:0] unused_class;

        yf_brd_win_ring #(
            .ROWS   (WIN_FINAL_ROWS),
            .CLASSES(1),
            .OFFSET (front_offset(STAGE, c))
        ) u_front (
            .i_clk    (i_clk),
            .i_rst_n  (i_rst_n),
            .i_clear  (i_flush),
            .i_step   (hard_step),
            .o_class  (unused_class),
            .o_addr   (hard_front[h][c].addr),
            .o_history(hard_front[h][c].history)
        );

        assign hard_front[h][c].class_sel = '0;
      end else begin : g_hard_ring
        yf_brd_win_ring #(
            .ROWS   (WIN_HARD_ROWS),
            .CLASSES(WIN_CLASSES),
            .OFFSET (front_offset(STAGE, c))
        ) u_front (
            .i_clk    (i_clk),
            .i_rst_n  (i_rst_n),
            .i_clear  (i_flush),
            .i_step   (hard_step),
            .o_class  (hard_front[h][c].class_sel),
            .o_addr   (hard_front[h][c].addr),
            .o_history(hard_front[h][c].history)
        );
      end
    end
  end

  // ===========================================================================
  // Egress row
  // ===========================================================================
  // The frame row ring also gives the FIN address, because 288 is a multiple of 16.
  logic [            0:0] unused_egress_class;
  logic [            0:0] unused_early_class;
  logic [FRAME_ROW_W-1:0] egress_frame_row;
  logic [ WIN_ADDR_W-1:0] unused_early_addr;
  logic                   egress_history;
  logic                   egress_early;

  yf_brd_win_ring #(
      .ROWS   (BRD_ROWS_PER_FRAME),
      .CLASSES(1),
      .OFFSET (WIN_EGRESS_LAG),
      .ADDR_W (FRAME_ROW_W)
  ) u_egress (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_flush),
      .i_step   (egress_step),
      .o_class  (unused_egress_class),
      .o_addr   (egress_frame_row),
      .o_history(egress_history)
  );

  yf_brd_win_ring #(
      .ROWS   (WIN_FINAL_ROWS),
      .CLASSES(1),
      .OFFSET (WIN_EGRESS_LAG + BRD_HISTORY_ROWS)
  ) u_early (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_flush),
      .i_step   (egress_step),
      .o_class  (unused_early_class),
      .o_addr   (unused_early_addr),
      .o_history(egress_early)
  );

  // ===========================================================================
  // Stage and egress valid pipelines
  // ===========================================================================
  logic [      WIN_STAGES-1:0][WIN_TAPS-1:0] stage_event_r;
  logic [      WIN_STAGES-1:0][WIN_TAPS-1:0] stage_event;
  logic [WIN_EGRESS_STEPS-1:1]               egress_event_r;
  logic [WIN_EGRESS_STEPS-1:0]               egress_event;
  logic [WIN_EGRESS_STEPS-1:1]               egress_first_r;
  logic [WIN_EGRESS_STEPS-1:1]               egress_early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_event_r <= '0;
    end else if (i_beat) begin
      for (int unsigned t = 0; t < WIN_STAGES; t++) begin
        stage_event_r[t] <= {stage_event[t][WIN_TAPS-2:0], 1'b0};
      end
    end
  end

  // A row read from FIN has left the window. Its checks run on cycles, so a
  // flush or the end of the beats does not hold it back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_event_r <= '0;
    end else begin
      egress_event_r <= {egress_event[WIN_EGRESS_STEPS-2:1], i_beat && egress_event[0]};
    end
  end

  // stage t decodes in the slot when its own row is not history
  always_comb begin
    for (int unsigned t = 0; t < WIN_STAGES; t++) begin
      stage_event[t]    = stage_event_r[t];
      stage_event[t][0] = slot_event[0] && !read_back[t].history;
    end
    egress_event = {egress_event_r, slot_event[WIN_EGRESS_BEAT] && !egress_history};
  end

  always_ff @(posedge i_clk) begin
    egress_first_r <= {egress_first_r[WIN_EGRESS_STEPS-2:1], egress_frame_row == '0};
    egress_early_r <= {egress_early_r[WIN_EGRESS_STEPS-2:1], egress_early};
  end

  assign o_egress_first = egress_first_r[WIN_EGRESS_STEPS-1];
  assign o_egress_early = egress_early_r[WIN_EGRESS_STEPS-1];

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_ctrl                = '0;
    o_ctrl.beat           = i_beat;
    o_ctrl.flush          = i_flush;
    o_ctrl.fill           = fill_base;
    o_ctrl.buffer         = buffer_r;
    o_ctrl.chunk_current  = chunk_current;
    o_ctrl.chunk_next     = chunk_next;
    o_ctrl.slot_event     = slot_event;
    o_ctrl.stage_event    = stage_event;
    o_ctrl.egress_event   = egress_event;
    o_ctrl.read_back      = read_back;
    o_ctrl.read_front     = read_front;
    o_ctrl.soft_back      = soft_back;
    o_ctrl.soft_front     = soft_front;
    o_ctrl.hard_back      = hard_back;
    o_ctrl.hard_front     = hard_front;
    o_ctrl.egress.addr    = egress_frame_row[WIN_ADDR_W-1:0];
    o_ctrl.egress.history = egress_history;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // slot numbers of the four time bases
  int read_slot;
  int soft_slot;
  int hard_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_slot <= -1;
      soft_slot <= -1;
      hard_slot <= -1;
    end else begin
      if (slot_step) read_slot <= read_slot + 1;
      if (soft_step) soft_slot <= soft_slot + 1;
      if (hard_step) hard_slot <= hard_slot + 1;
    end
  end

  a_first_at_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat && i_beat_first |-> fill_r == '0)
  else $error("yf_brd_win_ctrl: frame start in the middle of a row");

  a_slot_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && row_complete |-> slot_event[WIN_BATCHES-2:0] == '0)
  else $error("yf_brd_win_ctrl: slot shorter than %0d beats", WIN_BATCHES);

  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_beat)
  else $error("yf_brd_win_ctrl: flush and beat in one cycle");

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_flush
  ) |-> slot_event_r == '0 && stage_event_r == '0 && egress_event[0] == 1'b0)
  else $error("yf_brd_win_ctrl: valid bits left after flush");

  // soft writes land 19 beats after the read, in the fourth slot after it
  a_soft_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && slot_event[WIN_SOFT_ROUND_TRIP] |-> soft_slot == read_slot - int'(WIN_SOFT_VISIBLE))
  else $error("yf_brd_win_ctrl: soft write of slot %0d lands in slot %0d", soft_slot, read_slot);

  a_hard_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && slot_event[WIN_HARD_ROUND_TRIP] |-> hard_slot == read_slot - int'(WIN_HARD_VISIBLE))
  else $error("yf_brd_win_ctrl: hard write of slot %0d lands in slot %0d", hard_slot, read_slot);

  // The oldest row touched must not have been recycled by the newest allocation of its ring.
  a_soft_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && slot_event[WIN_SOFT_ROUND_TRIP] |->
      read_slot - (soft_slot - int'(front_offset(
      SOFT_STAGES, 0
  ))) < int'(WIN_SOFT_ROWS))
  else $error("yf_brd_win_ctrl: soft ring overtaken");

  a_hard_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && slot_event[WIN_HARD_ROUND_TRIP] |->
      (hard_slot - int'(back_offset(
      SOFT_STAGES + 1
  ))) - (read_slot - int'(front_offset(
      WIN_STAGES, 0
  ))) < int'(WIN_HARD_ROWS))
  else $error("yf_brd_win_ctrl: hard ring overtaken");

  a_final_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat && slot_event[WIN_EGRESS_BEAT] |->
      (hard_slot - int'(front_offset(
      WIN_STAGES, BRD_COLUMNS - 1
  ))) - (hard_slot - int'(WIN_EGRESS_LAG)) < int'(WIN_FINAL_ROWS))
  else $error("yf_brd_win_ctrl: final ring overtaken");
`endif

endmodule
