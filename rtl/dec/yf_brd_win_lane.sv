// =============================================================================
// yf_brd_win_lane.sv : banks, captures and stages of one lane
// =============================================================================

module yf_brd_win_lane
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  win_time_t                                             i_time,
    input  win_pos_t                                              i_pos,
    input  win_next_t                                             i_next,
    input  logic           [     WIN_STAGES-1:0][ WIN_TRIP_W-1:0] i_trip,
    input  logic           [     WIN_STAGES-1:0][ WIN_TRIP_W-1:0] i_trip_set,
    input  llr_block_t     [    BRD_COLUMNS-1:0]                  i_arrival_row,
    // soft engines
    output logic           [    SOFT_STAGES-1:0]                  o_soft_valid,
    output llr_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_channel,
    output ext_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_extrinsic,
    output bit_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_history,
    input  logic           [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_valid,
    input  ext_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_extrinsic,
    // hard word decoders
    output logic           [WIN_HARD_STAGES-1:0]                  o_hard_valid,
    output bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] o_hard_word,
    input  logic           [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_valid,
    input  bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_word,
    input  bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_mask,
    input  logic           [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_fail,
    // egress
    output bit_block_t     [    BRD_COLUMNS-1:0]                  o_final,
    output bit_block_t     [    BRD_COLUMNS-1:0]                  o_sign,
    output logic                                                  o_stage5_fail
);

  localparam int unsigned S1 = 0;
  localparam int unsigned S2 = 1;
  localparam int unsigned S3 = 2;
  localparam int unsigned S4 = 3;
  localparam int unsigned S5 = 4;

  localparam llr_block_t HISTORY_BLOCK = {WIN_BLOCK{HISTORY_LLR}};

  logic beat;
  logic [WIN_SLOT_BEATS-1:0] phase;
  logic write_set;
  logic write_set_next;

  assign beat = i_time.beat;
  assign phase = i_time.phase;
  // every landing lag is odd, so writes take the set of the other parity
  assign write_set = !i_time.parity;

  // The set flips when the next cycle starts a slot, which only a change of
  // the phase to beat 0 shows, since a slot has at least four beats.
  assign write_set_next = (!i_rst_n || i_time.flush) ? 1'b0 :
                          (i_next.phase[0] && !phase[0]) ? !write_set : write_set;

  // ===========================================================================
  // Result words
  // ===========================================================================
  ext_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_back_word;
  ext_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_front_word;
  bit_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_sign_word;
  bit_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] hard_back_word;
  bit_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] hard_front_word;
  bit_block_t [    BRD_COLUMNS-1:0]                  stage4_sign_word;

  // ===========================================================================
  // Banks
  // ===========================================================================
  llr_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] llr_q;
  ext_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] back_ext_q;
  ext_block_t [    BRD_COLUMNS-1:0]                  front_ext_q;
  bit_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] hard_q;
  bit_block_t [    BRD_COLUMNS-1:0]                  sign_q;

  yf_brd_win_banks u_banks (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_next       (i_next),
      .i_arrival_row(i_arrival_row),
      .i_soft_back  (soft_back_word),
      .i_soft_front (soft_front_word),
      .i_soft_sign  (soft_sign_word),
      .i_hard_back  (hard_back_word),
      .i_hard_front (hard_front_word),
      .i_stage4_sign(stage4_sign_word),
      .o_llr        (llr_q),
      .o_back_ext   (back_ext_q),
      .o_front_ext  (front_ext_q),
      .o_hard       (hard_q),
      .o_sign       (sign_q)
  );
  // ===========================================================================
  // Bank selects of the reads
  // ===========================================================================
  // Each reader keeps the bank and history flag of its read for the capture
  // in the next beat, when the ring counters may already have moved.
  ring_row_t [WIN_STAGES-1:0] front_sel_r;
  ring_pos_t [WIN_STAGES-1:0] back_sel_r;
  logic                       back_be_bank_r;
  logic                       egress_bank_r;

  always_ff @(posedge i_clk) begin
    if (beat) begin
      for (int unsigned t = 1; t <= WIN_STAGES; t++) begin
        if (phase[read_beat(t)]) begin
          if (t <= SOFT_STAGES) begin
            front_sel_r[t-1] <= i_pos.front_llr[t-1];
          end else begin
            front_sel_r[t-1] <= i_pos.front_hard[t-1-SOFT_STAGES];
          end
          back_sel_r[t-1] <= (t == WIN_STAGES) ? i_pos.back_hard : i_pos.back_llr[t-1];
        end
      end
      if (phase[read_beat(4)]) begin
        back_be_bank_r <= i_pos.back_be.bank;
      end
      if (phase[WIN_EGRESS_BEAT]) begin
        egress_bank_r <= i_pos.egress_hard.bank;
      end
    end
  end

  // front BE banks follow the L banks of the same row with the owner's flip
  ring_row_t [SOFT_STAGES-1:0] front_be_sel_r;

  always_ff @(posedge i_clk) begin
    if (beat) begin
      for (int unsigned t = 1; t <= SOFT_STAGES; t++) begin
        if (phase[read_beat(t)]) begin
          front_be_sel_r[t-1] <= i_pos.front_be[t-1];
        end
      end
    end
  end

  // ===========================================================================
  // Soft stage inputs
  // ===========================================================================
  llr_block_t [SOFT_STAGES-1:0][BRD_COLUMNS-1:0] in_back_llr;
  ext_block_t [SOFT_STAGES-1:0][BRD_COLUMNS-1:0] in_back_ext;
  llr_block_t [SOFT_STAGES-1:0][BRD_COLUMNS-1:0] in_front_llr;
  ext_block_t [SOFT_STAGES-1:0][BRD_COLUMNS-1:0] in_front_ext;
  logic       [SOFT_STAGES-1:0][BRD_COLUMNS-1:0] in_front_history;

  always_comb begin
    for (int unsigned t = 0; t < SOFT_STAGES; t++) begin
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        in_front_history[t][c] = front_sel_r[t][c].history;
        in_front_llr[t][c] = front_sel_r[t][c].history ? HISTORY_BLOCK :
            llr_q[c][front_sel_r[t][c].bank];
        in_front_ext[t][c] = front_sel_r[t][c].history ? '0 :
            back_ext_q[c][front_be_sel_r[t][c].bank];
        in_back_llr[t][c] = (t == S1) ? i_arrival_row[c] : llr_q[c][back_sel_r[t].bank];
        in_back_ext[t][c] = front_ext_q[c];
      end
    end

    // back extrinsics that the slot rule makes zero, and the stage 3 bypass
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      in_back_ext[S1][c] = '0;
      if (c < WIN_FIRST_H_COLUMN) begin
        in_back_ext[S2][c] = '0;
      end
    end
    in_back_ext[S3][WIN_BYPASS_COLUMN] = soft_front_word[S2][WIN_BYPASS_COLUMN];
  end

  // ===========================================================================
  // Soft stages
  // ===========================================================================
  logic                         decision_valid;
  bit_block_t [BRD_COLUMNS-1:0] decision;

  for (genvar t = 0; t < SOFT_STAGES; t++) begin : g_soft
    localparam int unsigned STAGE = t + 1;
    localparam int unsigned LOAD = WIN_LOAD;
    localparam int unsigned BATCH = WIN_READ_TO_BATCH;
    localparam int unsigned CAPTURE = WIN_SOFT_CAPTURE;
    logic                         unused_decision_valid;
    bit_block_t [BRD_COLUMNS-1:0] unused_decision;

    yf_brd_win_soft #(
        .DECISIONS(STAGE == 3)
    ) u_stage (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_beat(beat),
        .i_flush(i_time.flush),
        .i_load(i_trip[t][LOAD]),
        .i_back_llr(in_back_llr[t]),
        .i_back_extrinsic(in_back_ext[t]),
        .i_front_llr(in_front_llr[t]),
        .i_front_extrinsic(in_front_ext[t]),
        .i_front_history(in_front_history[t]),
        .i_next_batch(i_trip[t][BATCH-1+:WIN_BATCHES]),
        .o_engine_valid(o_soft_valid[t]),
        .o_engine_channel(o_soft_channel[t]),
        .o_engine_extrinsic(o_soft_extrinsic[t]),
        .o_engine_history(o_soft_history[t]),
        .i_engine_valid(i_soft_valid[t]),
        .i_engine_extrinsic(i_soft_extrinsic[t]),
        .i_capture(i_trip[t][CAPTURE+WIN_BATCHES-1:CAPTURE]),
        .i_capture_set     (|(i_trip_set[t][CAPTURE+WIN_BATCHES-1:CAPTURE] &
                              i_trip[t][CAPTURE+WIN_BATCHES-1:CAPTURE])),
        .i_next_write_set(write_set_next),
        .o_back_write(soft_back_word[t]),
        .o_front_write(soft_front_word[t]),
        .o_sign_write(soft_sign_word[t]),
        .o_decision_valid(unused_decision_valid),
        .o_decision(unused_decision)
    );

    // stages 1 and 2 form no decisions
    if (STAGE == 3) begin : g_decision
      assign decision_valid = unused_decision_valid;
      assign decision       = unused_decision;
    end
  end

  // ===========================================================================
  // H
  // ===========================================================================
  // The entry addresses are taken with the read of the decode and follow it
  // beat by beat to the write, because the write falls in slot s + 4 or s + 5.
  localparam int unsigned DECISION_TAP = WIN_SOFT_CAPTURE + WIN_BATCHES - 1;

  typedef logic [BRD_COLUMNS-1:0][WIN_DECISION_ENTRY_W-1:0] entry_row_t;

  bit_block_t [WIN_DECISION_ENTRIES-1:0] decision_entries;
  entry_row_t [          DECISION_TAP:1] entry_r;
  entry_row_t                            entry_read;

  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      entry_read[c] = WIN_DECISION_ENTRY_W'(i_pos.decision_write[c].addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      entry_r <= {entry_r[DECISION_TAP-1:1], entry_read};
    end
  end

  // one entry per row of the column's ring
  for (genvar c = WIN_FIRST_H_COLUMN; c < BRD_COLUMNS; c++) begin : g_decision
    bit_block_t [decision_rows(c)-1:0] column_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_time.flush) begin
        column_r <= '0;
      end else if (beat && decision_valid) begin
        column_r[entry_r[DECISION_TAP][c]] <= decision[c];
      end
    end

    assign decision_entries[decision_base(c)+:decision_rows(c)] = column_r;
  end

  // stage 4 converts columns 0 to 2 itself
  logic unused_low_decisions;
  assign unused_low_decisions = ^decision[WIN_FIRST_H_COLUMN-1:0];

  // ===========================================================================
  // Hard stage inputs
  // ===========================================================================
  bit_block_t [BRD_COLUMNS-1:0] stage4_front;
  bit_block_t [BRD_COLUMNS-1:0] stage5_front;
  bit_block_t [BRD_COLUMNS-1:0] stage5_back;

  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      stage4_front[c] = front_sel_r[S4][c].history ? '0 : hard_q[c][front_sel_r[S4][c].bank];
      stage5_front[c] = front_sel_r[S5][c].history ? '0 : hard_q[c][front_sel_r[S5][c].bank];
      stage5_back[c]  = hard_q[c][back_sel_r[S5].bank];
    end
  end

  // stage 4 converts columns 0 to 2 from its captured L, BE and FE
  llr_block_t [WIN_FIRST_H_COLUMN-1:0] convert_llr;
  ext_block_t [WIN_FIRST_H_COLUMN-1:0] convert_back;
  ext_block_t [WIN_FIRST_H_COLUMN-1:0] convert_front;

  always_comb begin
    for (int unsigned c = 0; c < WIN_FIRST_H_COLUMN; c++) begin
      convert_llr[c]   = llr_q[c][back_sel_r[S4].bank];
      convert_back[c]  = back_ext_q[c][back_be_bank_r];
      convert_front[c] = front_ext_q[c];
    end
  end

  // ===========================================================================
  // Hard stages
  // ===========================================================================
  bit_block_t                                            stage5_merge;
  logic                                                  stage4_merge_load;
  logic       [WIN_HARD_STAGES-1:0][WIN_RESULT_SETS-1:0] hard_fail;

  yf_brd_win_stage4 u_stage4 (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat          (beat),
      .i_flush         (i_time.flush),
      .i_trip          (i_trip[S4]),
      .i_trip_set      (i_trip_set[S4]),
      .i_next_write_set(write_set_next),
      .i_llr           (convert_llr),
      .i_back_ext      (convert_back),
      .i_front_ext     (convert_front),
      .i_front         (stage4_front),
      .i_decision      (decision_entries),
      .i_decision_pos  (i_pos.decision_read),
      .i_merge         (hard_back_word[1][0]),
      .i_merge_load    (stage4_merge_load),
      .o_engine_valid  (o_hard_valid[0]),
      .o_engine_word   (o_hard_word[0]),
      .i_engine_valid  (i_hard_valid[0]),
      .i_engine_word   (i_hard_word[0]),
      .i_engine_mask   (i_hard_mask[0]),
      .i_engine_fail   (i_hard_fail[0]),
      .o_back_write    (hard_back_word[0]),
      .o_sign_write    (stage4_sign_word),
      .o_front_write   (hard_front_word[0]),
      .o_fail          (hard_fail[0])
  );

  yf_brd_win_hard #(
      .MERGE_FRONT (1'b0),
      .MERGE_COLUMN(1)
  ) u_stage5 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_beat(beat),
      .i_flush(i_time.flush),
      .i_load(i_trip[S5][1]),
      .i_back(stage5_back),
      .i_front(stage5_front),
      .i_next_batch(i_trip[S5][WIN_READ_TO_BATCH-1+:WIN_BATCHES]),
      .o_engine_valid(o_hard_valid[1]),
      .o_engine_word(o_hard_word[1]),
      .i_engine_valid(i_hard_valid[1]),
      .i_engine_word(i_hard_word[1]),
      .i_engine_mask(i_hard_mask[1]),
      .i_engine_fail(i_hard_fail[1]),
      .i_capture(i_trip[S5][WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE]),
      .i_capture_set    (|(i_trip_set[S5][WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE] &
                           i_trip[S5][WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE])),
      .i_next_write_set(write_set_next),
      .i_merge(stage5_merge),
      .o_back_write(hard_back_word[1]),
      .o_front_write(hard_front_word[1]),
      .o_fail(hard_fail[1])
  );

  // ===========================================================================
  // Merge registers
  // ===========================================================================
  // Stage 4 front of column 0 takes the stage 5 back word written in beat 3 of
  // the slot before its own write. Its register sits in stage 4, so that no
  // path passes that stage from port to port. Stage 5 back of column 1 takes
  // the stage 4 front word written two to three slots earlier, so it keeps
  // two, one per parity of the writer's slot.
  bit_block_t [WIN_RESULT_SETS-1:0] merge_front_r;

  assign stage4_merge_load = phase[3] && !i_pos.hard_back_write5.history;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_time.flush) begin
      merge_front_r <= '0;
    end else if (beat) begin
      if (phase[0] && !i_pos.hard_front_write4[1].history) begin
        merge_front_r[write_set] <= hard_front_word[0][1];
      end
    end
  end

  assign stage5_merge = merge_front_r[i_time.parity];

  // ===========================================================================
  // Egress
  // ===========================================================================
  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      o_final[c] = hard_q[c][egress_bank_r];
      o_sign[c]  = sign_q[c];
    end
  end

  assign o_stage5_fail = hard_fail[1][i_trip_set[S5][WIN_HARD_DONE]];

  // stage 4 failures change nothing
  logic unused_outcomes;
  assign unused_outcomes = ^hard_fail[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The bank registers load the requests of the next cycle, so that cycle
  // must bring exactly the beat, timing and positions they were found from.
  win_next_t next_r;

  always_ff @(posedge i_clk) begin
    next_r <= i_next;
  end

  a_next_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_r.beat == beat && next_r.phase == phase && next_r.active == i_time.active)
  else $error("yf_brd_win_lane: beat or slot timing differs from that of the cycle before");

  a_next_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_r.pos == i_pos)
  else $error("yf_brd_win_lane: ring positions differ from those of the cycle before");

  // The stages register the result set from the set of the next cycle.
  logic write_set_next_r;

  always_ff @(posedge i_clk) begin
    write_set_next_r <= write_set_next;
  end

  a_write_set_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_set_next_r == write_set)
  else $error("yf_brd_win_lane: result set of the next cycle off the slot parity");

  // Every stage registers its batch select from the trip bit before it, which
  // gives the same select only while the trip moves one bit a beat.
  logic [WIN_STAGES-1:0] stage_valid;

  assign stage_valid = {o_hard_valid, o_soft_valid};

  for (genvar t = 0; t < WIN_STAGES; t++) begin : g_trip_shift
    logic [WIN_BATCHES-1:0] trip_batch;
    logic [WIN_BATCHES-1:0] trip_next;

    assign trip_batch = i_trip[t][WIN_READ_TO_BATCH+:WIN_BATCHES];

    always_comb begin
      if (!i_rst_n || i_time.flush) begin
        trip_next = '0;
      end else if (beat) begin
        trip_next = i_trip[t][WIN_READ_TO_BATCH-1+:WIN_BATCHES];
      end else begin
        trip_next = trip_batch;
      end
    end

    // The expected batch is registered rather than taken with $past of the
    // combinational trip_next, which Verilator samples after the trip
    // registers have moved.
    logic [WIN_BATCHES-1:0] trip_next_r;

    always_ff @(posedge i_clk) begin
      trip_next_r <= trip_next;
    end

    a_batch_trip_shift :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) trip_next_r == trip_batch)
    else $error("yf_brd_win_lane: stage %0d trip off its one-beat shift", t + 1);

    a_batch_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid[t] == (trip_batch != '0))
    else $error("yf_brd_win_lane: stage %0d batch select copy off the trip", t + 1);
  end
`endif

endmodule
