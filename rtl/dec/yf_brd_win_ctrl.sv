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
  // The proofs read every property outside the FORMAL guard, so each is one
  // expression. Agents are compared by ring index (address times classes plus
  // class), by the slots begun since the last flush, and by the slots still
  // between two time bases.
  localparam int unsigned INDEX_W = $clog2(BRD_ROWS_PER_FRAME);
  localparam int unsigned SLOTS_W = 8;
  localparam int unsigned LAG_W = $clog2(WIN_TAPS + 1);
  localparam logic [SLOTS_W-1:0] SLOTS_MAX = '1;

  // most slot starts in a window of beats, with slots of at least WIN_BATCHES beats
  localparam int unsigned SOFT_LAG_MAX = (WIN_SOFT_ROUND_TRIP + WIN_BATCHES - 1) / WIN_BATCHES;
  localparam int unsigned HARD_LAG_MAX = (WIN_HARD_ROUND_TRIP + WIN_BATCHES - 1) / WIN_BATCHES;
  localparam int unsigned EGRESS_LAG_MAX = (WIN_EGRESS_BEAT + WIN_BATCHES - 1) / WIN_BATCHES;

  function automatic logic [INDEX_W-1:0] ring_index(logic [WIN_CLASSES-1:0] class_sel,
                                                    logic [WIN_ADDR_W-1:0] addr);
    logic [INDEX_W-1:0] index;
    index = INDEX_W'(addr) * INDEX_W'(WIN_CLASSES);
    for (int unsigned k = 0; k < WIN_CLASSES; k++) begin
      if (class_sel[k]) begin
        index = index + INDEX_W'(k);
      end
    end
    return index;
  endfunction

  // rows from a reference agent back to another, within one ring
  function automatic int unsigned rows_behind(int unsigned offset, int unsigned reference,
                                              int unsigned rows);
    return ((offset % rows) + rows - (reference % rows)) % rows;
  endfunction

  // index moved back by fewer rows than the ring holds
  function automatic logic [INDEX_W-1:0] ring_back(
      logic [INDEX_W-1:0] index, logic [INDEX_W-1:0] back, logic [INDEX_W:0] rows);
    logic [INDEX_W:0] sum;
    sum = (INDEX_W + 1)'(index) + rows - (INDEX_W + 1)'(back);
    return (sum >= rows) ? INDEX_W'(sum - rows) : INDEX_W'(sum);
  endfunction

  // ===========================================================================
  // Slots per time base and lags between them
  // ===========================================================================
  logic [SLOTS_W-1:0] read_slots_r;
  logic [SLOTS_W-1:0] soft_slots_r;
  logic [SLOTS_W-1:0] hard_slots_r;
  logic [SLOTS_W-1:0] egress_slots_r;
  logic [  LAG_W-1:0] soft_lag;
  logic [  LAG_W-1:0] hard_lag;
  logic [  LAG_W-1:0] egress_lag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_slots_r   <= '0;
      soft_slots_r   <= '0;
      hard_slots_r   <= '0;
      egress_slots_r <= '0;
    end else begin
      if (slot_step && read_slots_r != SLOTS_MAX) read_slots_r <= read_slots_r + 1'b1;
      if (soft_step && soft_slots_r != SLOTS_MAX) soft_slots_r <= soft_slots_r + 1'b1;
      if (hard_step && hard_slots_r != SLOTS_MAX) hard_slots_r <= hard_slots_r + 1'b1;
      if (egress_step && egress_slots_r != SLOTS_MAX) egress_slots_r <= egress_slots_r + 1'b1;
    end
  end

  assign soft_lag   = LAG_W'($countones(slot_event[WIN_SOFT_ROUND_TRIP-1:0]));
  assign hard_lag   = LAG_W'($countones(slot_event[WIN_HARD_ROUND_TRIP-1:0]));
  assign egress_lag = LAG_W'($countones(slot_event[WIN_EGRESS_BEAT-1:0]));

  // A saturated count only bounds the later base from below.
  function automatic logic base_follows(logic [SLOTS_W-1:0] lead_slots, logic [SLOTS_W-1:0] slots,
                                        logic [LAG_W-1:0] lag);
    logic [SLOTS_W:0] sum;
    sum = (SLOTS_W + 1)'(slots) + (SLOTS_W + 1)'(lag);
    return (lead_slots == SLOTS_MAX) ? (sum >= (SLOTS_W + 1)'(lead_slots)) :
        (sum == (SLOTS_W + 1)'(lead_slots));
  endfunction

  // ===========================================================================
  // Input rules
  // ===========================================================================
  a_first_at_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_beat && i_beat_first) || fill_r == '0)
  else $error("yf_brd_win_ctrl: frame start in the middle of a row");

  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush || !i_beat)
  else $error("yf_brd_win_ctrl: flush and beat in one cycle");

  // ===========================================================================
  // Slot events
  // ===========================================================================
  a_slot_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_beat && row_complete) || slot_event[WIN_BATCHES-2:0] == '0)
  else $error("yf_brd_win_ctrl: slot shorter than %0d beats", WIN_BATCHES);

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_flush
  ) || (slot_event_r == '0 && stage_event_r == '0 && egress_event[0] == 1'b0))
  else $error("yf_brd_win_ctrl: valid bits left after flush");

  // slots of at least WIN_BATCHES beats bound the slot starts in flight
  a_slot_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soft_lag <= LAG_W'(SOFT_LAG_MAX) && hard_lag <= LAG_W'(HARD_LAG_MAX) &&
      egress_lag <= LAG_W'(EGRESS_LAG_MAX))
  else
    $error(
        "yf_brd_win_ctrl: %0d, %0d and %0d slot starts in flight", soft_lag, hard_lag, egress_lag
    );

  a_soft_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_follows(
      read_slots_r, soft_slots_r, soft_lag
  ))
  else
    $error(
        "yf_brd_win_ctrl: soft slots %0d, %0d behind slot %0d", soft_slots_r, soft_lag, read_slots_r
    );

  a_hard_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_follows(
      read_slots_r, hard_slots_r, hard_lag
  ))
  else
    $error(
        "yf_brd_win_ctrl: hard slots %0d, %0d behind slot %0d", hard_slots_r, hard_lag, read_slots_r
    );

  a_egress_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_follows(
      read_slots_r, egress_slots_r, egress_lag
  ))
  else
    $error(
        "yf_brd_win_ctrl: egress slots %0d, %0d behind slot %0d",
        egress_slots_r,
        egress_lag,
        read_slots_r
    );

  // soft writes land 19 beats after the read, in the fourth slot after it
  a_soft_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_beat && slot_event[WIN_SOFT_ROUND_TRIP]) || soft_lag == LAG_W'(WIN_SOFT_VISIBLE))
  else $error("yf_brd_win_ctrl: soft write lands %0d slots after its read", soft_lag);

  a_hard_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_beat && slot_event[WIN_HARD_ROUND_TRIP]) || hard_lag == LAG_W'(WIN_HARD_VISIBLE))
  else $error("yf_brd_win_ctrl: hard write lands %0d slots after its read", hard_lag);

  // ===========================================================================
  // Ring positions and history of every agent
  // ===========================================================================
  // Each agent keeps a fixed distance in rows from the reference agent of its
  // ring and time base, and holds history exactly while its row is below 0.
  localparam int unsigned READ_SOFT_REFERENCE = back_offset(1);
  localparam int unsigned READ_HARD_REFERENCE = back_offset(WIN_STAGES);
  localparam int unsigned SOFT_REFERENCE = back_offset(1);
  localparam int unsigned HARD_REFERENCE = back_offset(SOFT_STAGES + 1);
  localparam int unsigned FINAL_REFERENCE = front_offset(WIN_STAGES, 0);

  logic [INDEX_W-1:0] read_soft_index;
  logic [INDEX_W-1:0] read_hard_index;
  logic [INDEX_W-1:0] soft_index;
  logic [INDEX_W-1:0] hard_index;
  logic [INDEX_W-1:0] final_index;

  assign read_soft_index = ring_index(read_back[0].class_sel, read_back[0].addr);
  assign read_hard_index = ring_index(
      read_back[WIN_STAGES-1].class_sel, read_back[WIN_STAGES-1].addr
  );
  assign soft_index = ring_index(soft_back[0].class_sel, soft_back[0].addr);
  assign hard_index = ring_index(hard_back[0].class_sel, hard_back[0].addr);
  assign final_index = INDEX_W'(hard_front[WIN_HARD_STAGES-1][0].addr);

  for (genvar t = 1; t <= WIN_STAGES; t++) begin : g_read_check
    localparam bit BACK_SOFT = (t <= SOFT_STAGES + 1);
    localparam bit FRONT_SOFT = (t <= SOFT_STAGES);
    localparam int unsigned BACK_ROWS = BACK_SOFT ? WIN_SOFT_ROWS : WIN_HARD_ROWS;
    localparam int unsigned FRONT_ROWS = FRONT_SOFT ? WIN_SOFT_ROWS : WIN_HARD_ROWS;
    localparam int unsigned BACK_REFERENCE = BACK_SOFT ? READ_SOFT_REFERENCE : READ_HARD_REFERENCE;
    localparam int unsigned FRONT_REFERENCE =
        FRONT_SOFT ? READ_SOFT_REFERENCE : READ_HARD_REFERENCE;

    a_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
        read_back[t-1].class_sel, read_back[t-1].addr
    ) == ring_back(
        BACK_SOFT ? read_soft_index : read_hard_index,
        INDEX_W'(rows_behind(
            back_offset(t), BACK_REFERENCE, BACK_ROWS
        )),
        (INDEX_W + 1)'(BACK_ROWS)
    ) && read_back[t-1].history == (read_slots_r <= SLOTS_W'(back_offset(
        t
    ))))
    else $error("yf_brd_win_ctrl: stage %0d read back agent off its row", t);

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      a_front :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
          read_front[t-1][c].class_sel, read_front[t-1][c].addr
      ) == ring_back(
          FRONT_SOFT ? read_soft_index : read_hard_index,
          INDEX_W'(rows_behind(
              front_offset(t, c), FRONT_REFERENCE, FRONT_ROWS
          )),
          (INDEX_W + 1)'(FRONT_ROWS)
      ) && read_front[t-1][c].history == (read_slots_r <= SLOTS_W'(front_offset(
          t, c
      ))))
      else $error("yf_brd_win_ctrl: stage %0d column %0d read front agent off its row", t, c);
    end
  end

  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft_check
    a_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
        soft_back[t-1].class_sel, soft_back[t-1].addr
    ) == ring_back(
        soft_index,
        INDEX_W'(rows_behind(
            back_offset(t), SOFT_REFERENCE, WIN_SOFT_ROWS
        )),
        (INDEX_W + 1)'(WIN_SOFT_ROWS)
    ) && soft_back[t-1].history == (soft_slots_r <= SLOTS_W'(back_offset(
        t
    ))))
    else $error("yf_brd_win_ctrl: stage %0d soft back writer off its row", t);

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      a_front :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
          soft_front[t-1][c].class_sel, soft_front[t-1][c].addr
      ) == ring_back(
          soft_index,
          INDEX_W'(rows_behind(
              front_offset(t, c), SOFT_REFERENCE, WIN_SOFT_ROWS
          )),
          (INDEX_W + 1)'(WIN_SOFT_ROWS)
      ) && soft_front[t-1][c].history == (soft_slots_r <= SLOTS_W'(front_offset(
          t, c
      ))))
      else $error("yf_brd_win_ctrl: stage %0d column %0d soft front writer off its row", t, c);
    end
  end

  for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard_check
    localparam int unsigned STAGE = SOFT_STAGES + 1 + h;
    localparam bit FINAL = (STAGE == WIN_STAGES);

    a_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
        hard_back[h].class_sel, hard_back[h].addr
    ) == ring_back(
        hard_index,
        INDEX_W'(rows_behind(
            back_offset(STAGE), HARD_REFERENCE, WIN_HARD_ROWS
        )),
        (INDEX_W + 1)'(WIN_HARD_ROWS)
    ) && hard_back[h].history == (hard_slots_r <= SLOTS_W'(back_offset(
        STAGE
    ))))
    else $error("yf_brd_win_ctrl: stage %0d hard back writer off its row", STAGE);

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      if (FINAL) begin : g_final
        a_front :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            INDEX_W'(hard_front[h][c].addr) == ring_back(
            final_index,
            INDEX_W'(rows_behind(
                front_offset(STAGE, c), FINAL_REFERENCE, WIN_FINAL_ROWS
            )),
            (INDEX_W + 1)'(WIN_FINAL_ROWS)
        ) && hard_front[h][c].history == (hard_slots_r <= SLOTS_W'(front_offset(
            STAGE, c
        ))))
        else $error("yf_brd_win_ctrl: column %0d final writer off its row", c);
      end else begin : g_hard_ring
        a_front :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_index(
            hard_front[h][c].class_sel, hard_front[h][c].addr
        ) == ring_back(
            hard_index,
            INDEX_W'(rows_behind(
                front_offset(STAGE, c), HARD_REFERENCE, WIN_HARD_ROWS
            )),
            (INDEX_W + 1)'(WIN_HARD_ROWS)
        ) && hard_front[h][c].history == (hard_slots_r <= SLOTS_W'(front_offset(
            STAGE, c
        ))))
        else
          $error("yf_brd_win_ctrl: stage %0d column %0d hard front writer off its row", STAGE, c);
      end
    end
  end

  a_egress_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      egress_history == (egress_slots_r <= SLOTS_W'(WIN_EGRESS_LAG)) &&
      egress_early == (egress_slots_r <= SLOTS_W'(WIN_EGRESS_LAG + BRD_HISTORY_ROWS)))
  else $error("yf_brd_win_ctrl: egress history off its row");

  // ===========================================================================
  // Time bases against each other
  // ===========================================================================
  a_soft_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_index == ring_back(
      ring_back(
          read_soft_index,
          INDEX_W'(rows_behind(
              SOFT_REFERENCE, READ_SOFT_REFERENCE, WIN_SOFT_ROWS
          )),
          (INDEX_W + 1)'(WIN_SOFT_ROWS)
      ),
      INDEX_W'(soft_lag),
      (INDEX_W + 1)'(WIN_SOFT_ROWS)
  ))
  else $error("yf_brd_win_ctrl: soft writers off the read agents");

  a_hard_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hard_index == ring_back(
      ring_back(
          read_hard_index,
          INDEX_W'(rows_behind(
              HARD_REFERENCE, READ_HARD_REFERENCE, WIN_HARD_ROWS
          )),
          (INDEX_W + 1)'(WIN_HARD_ROWS)
      ),
      INDEX_W'(hard_lag),
      (INDEX_W + 1)'(WIN_HARD_ROWS)
  ))
  else $error("yf_brd_win_ctrl: hard writers off the read agents");

  // The frame row ring holds a whole number of final rings, so its low
  // address bits give the final ring index.
  a_egress_follows_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      INDEX_W'(egress_frame_row[WIN_ADDR_W-1:0]) == ring_back(
      ring_back(
          final_index,
          INDEX_W'(rows_behind(
              WIN_EGRESS_LAG, FINAL_REFERENCE, WIN_FINAL_ROWS
          )),
          (INDEX_W + 1)'(WIN_FINAL_ROWS)
      ),
      INDEX_W'(egress_lag - hard_lag),
      (INDEX_W + 1)'(WIN_FINAL_ROWS)
  ))
  else $error("yf_brd_win_ctrl: egress reader off the final writers");

  // ===========================================================================
  // No agent overtakes
  // ===========================================================================
  // The newest row written to a ring must not reuse the entry of the oldest
  // row that is still read, and every row is written before it is read.
  if (front_offset(SOFT_STAGES, 0) >= WIN_SOFT_ROWS) begin : g_llr_ring
    $error("yf_brd_win_ctrl: arrival overtakes the oldest LLR read");
  end

  if (BRD_ROWS_PER_FRAME % WIN_FINAL_ROWS != 0 || WIN_FINAL_ROWS != 2 ** WIN_ADDR_W) begin : g_frame_ring
    $error("yf_brd_win_ctrl: frame rows not a multiple of the final ring");
  end

  a_soft_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_beat && slot_event[WIN_SOFT_ROUND_TRIP]) ||
      32'(soft_lag) + front_offset(
      SOFT_STAGES, 0
  ) < WIN_SOFT_ROWS)
  else $error("yf_brd_win_ctrl: soft ring overtaken");

  a_hard_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_beat && slot_event[WIN_HARD_ROUND_TRIP]) ||
      front_offset(
      WIN_STAGES, 0
  ) < WIN_HARD_ROWS + back_offset(
      SOFT_STAGES + 1
  ) + 32'(hard_lag))
  else $error("yf_brd_win_ctrl: hard ring overtaken");

  a_final_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      WIN_EGRESS_LAG + 32'(egress_lag) <
      WIN_FINAL_ROWS + front_offset(
      WIN_STAGES, BRD_COLUMNS - 1
  ) + 32'(hard_lag))
  else $error("yf_brd_win_ctrl: final ring overtaken");
`endif

endmodule
