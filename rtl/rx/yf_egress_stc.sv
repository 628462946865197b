// =============================================================================
// yf_egress_stc.sv : staircase tile rows to scrambled host beats
// =============================================================================

module yf_egress_stc
  import yf_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_run,
    input  logic                i_flush,
    input  logic                i_frame_beat,
    input  logic                i_tile_valid,
    input  logic                i_tile_first,
    input  stc_tile_info_t      i_tile_info,
    input  logic [STC_TILE-1:0] i_tile_row_fail,
    input  logic                i_tile_block_fail,
    output logic                o_beat_valid,
    output logic                o_beat_first,
    output beat_t               o_beat_data,
    output logic                o_beat_fail
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Tile rows and host beats are both whole numbers of 32-bit words, the
  // greatest common divisor of 7648 and 1024. Every word carries the flag of
  // the block rows it touches, so a host beat is flagged by the OR of its
  // 32 word flags.
  localparam int unsigned WORD_W = 32;
  localparam int unsigned TILE_WORDS = STC_TILE_INFO_W / WORD_W;  // 239
  localparam int unsigned BEAT_WORDS = BEAT_W / WORD_W;  // 32
  localparam int unsigned TAIL_WORDS = BEAT_WORDS - 1;  // 31
  localparam int unsigned STREAM_WORDS = TAIL_WORDS + TILE_WORDS;  // 270
  localparam int unsigned WINDOW_WORDS = 2 * BEAT_WORDS - 1;  // 63
  localparam int unsigned FILL_W = $clog2(BEAT_WORDS);  // 5
  localparam int unsigned SHIFT_STAGES = FILL_W;
  localparam int unsigned BEATS_W = 4;
  localparam int unsigned INDEX_W = $clog2(STC_FRAME_HOST_BEATS);

  // one tile row in the stream and two waiting
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // words a tile row adds to the fill, and the fill from which it completes
  // eight host beats instead of seven
  localparam logic [FILL_W-1:0] TILE_STEP = FILL_W'(TILE_WORDS % BEAT_WORDS);  // 15
  localparam logic [FILL_W-1:0] EIGHT_BEAT_FILL = FILL_W'(BEAT_WORDS - TILE_STEP);  // 17
  localparam logic [BEATS_W-1:0] BEATS_LOW = BEATS_W'(TILE_WORDS / BEAT_WORDS);  // 7
  localparam logic [BEATS_W-1:0] BEATS_HIGH = BEATS_LOW + 1'b1;

  localparam logic [INDEX_W:0] LAST_BEAT = (INDEX_W + 1)'(STC_FRAME_HOST_BEATS - 1);

  // bit WORD_W is the flag
  typedef logic [WORD_W:0] word_t;

  // fill of the host beat ahead of the tile row and the host beats that it
  // completes, both taken at its acceptance
  typedef struct packed {
    logic                   first;
    logic  [    FILL_W-1:0] fill;
    logic  [   BEATS_W-1:0] beats;
    word_t [TILE_WORDS-1:0] words;
  } tile_t;

  // ===========================================================================
  // Word flags
  // ===========================================================================
  // A word lies in one or two block rows of 478 bits.
  tile_t arrival;

  for (genvar w = 0; w < TILE_WORDS; w++) begin : g_word
    localparam int unsigned LOW_ROW = (WORD_W * w) / STC_INFO_W;
    localparam int unsigned HIGH_ROW = (WORD_W * w + WORD_W - 1) / STC_INFO_W;

    assign arrival.words[w] = {
      i_tile_block_fail || i_tile_row_fail[LOW_ROW] || i_tile_row_fail[HIGH_ROW],
      i_tile_info[WORD_W*w+:WORD_W]
    };
  end

  assign arrival.first = i_tile_first;

  // ===========================================================================
  // Acceptance
  // ===========================================================================
  // A tile row is taken when it continues the frames under way or starts a
  // frame. The window hands over the tile rows read before a flush a few
  // cycles after it, and they complete host beats of the old lock, so a
  // flush stops acceptance only after FLUSH_DRAIN cycles. The host beat being
  // assembled then stays incomplete and the next first tile row discards it.
  // A stop resets the egress, and the window can still hand over a tile row
  // read before a short stop, so none is taken in the first cycles after a
  // start.
  localparam int unsigned FLUSH_DRAIN = 16;
  localparam int unsigned START_GUARD = 8;
  localparam int unsigned DRAIN_W = $clog2(FLUSH_DRAIN + 1);
  localparam int unsigned GUARD_W = $clog2(START_GUARD + 1);

  logic [GUARD_W-1:0] guard_r;
  logic [DRAIN_W-1:0] drain_r;
  logic               synced_r;
  logic               accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      guard_r <= GUARD_W'(START_GUARD);
    end else if (guard_r != '0) begin
      guard_r <= guard_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      drain_r <= '0;
    end else if (i_flush) begin
      drain_r <= DRAIN_W'(FLUSH_DRAIN);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  assign accept = i_tile_valid && (synced_r || i_tile_first) && (guard_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      synced_r <= 1'b0;
    end else if (drain_r == DRAIN_W'(1)) begin
      synced_r <= accept && i_tile_first;
    end else if (accept) begin
      synced_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Pacing
  // ===========================================================================
  // A tile row is handed over 5 cycles after its frame beat at i_frame_beat.
  // Its host beats leave as one burst, 2 + wait cycles later, where the wait
  // is the backlog that one host beat per frame beat would hold at that beat.
  // The backlog counts frame beats, so the wait of a tile row depends only on
  // its place in the frame, and line gaps only move bursts apart. After a
  // flush, and before the first tile row of a lock, every cycle is a send
  // slot.
  localparam int unsigned TILE_BEAT_DELAY = 5;
  localparam int unsigned BACKLOG_W = 6;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = BACKLOG_W'((QUEUE_DEPTH + 1) * BEATS_HIGH);

  logic [TILE_BEAT_DELAY-1:0] beat_line_r;
  logic                       handover_slot;
  logic                       paced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      beat_line_r <= '0;
    end else begin
      beat_line_r <= {beat_line_r[TILE_BEAT_DELAY-2:0], i_frame_beat};
    end
  end

  assign handover_slot = beat_line_r[TILE_BEAT_DELAY-1];
  assign paced         = synced_r && (drain_r == '0);

  // host beats completed by an accepted tile row
  logic [ FILL_W-1:0] accept_fill_r;
  logic [ FILL_W-1:0] fill_ahead;
  logic [BEATS_W-1:0] accept_beats;

  assign fill_ahead    = i_tile_first ? '0 : accept_fill_r;
  assign accept_beats  = (fill_ahead >= EIGHT_BEAT_FILL) ? BEATS_HIGH : BEATS_LOW;
  assign arrival.fill  = fill_ahead;
  assign arrival.beats = accept_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      accept_fill_r <= '0;
    end else if (accept) begin
      accept_fill_r <= fill_ahead + TILE_STEP;
    end
  end

  // backlog in frame beats
  logic [BACKLOG_W-1:0] backlog_r;
  logic [BACKLOG_W-1:0] backlog_held;
  logic [BACKLOG_W-1:0] backlog_sum;

  assign backlog_held = paced ? backlog_r : '0;
  assign backlog_sum  = backlog_held + (accept ? BACKLOG_W'(accept_beats) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      backlog_r <= '0;
    end else if (handover_slot && backlog_sum != '0) begin
      backlog_r <= backlog_sum - 1'b1;
    end else begin
      backlog_r <= backlog_sum;
    end
  end

  // ===========================================================================
  // Tile row queue
  // ===========================================================================
  // Two slots written and read in turn. Only the control is reset. The wait
  // of a slot counts down to the cycle before its first send slot.
  tile_t [QUEUE_DEPTH-1:0]                slot_r;
  logic  [QUEUE_DEPTH-1:0][BACKLOG_W-1:0] slot_wait_r;
  logic  [QUEUE_DEPTH-1:0]                slot_timed_r;
  logic                                   write_slot_r;
  logic                                   read_slot_r;
  logic  [    QUEUE_W-1:0]                queued_r;
  logic                                   load;
  tile_t                                  head;
  logic  [  BACKLOG_W-1:0]                head_wait;
  logic                                   head_timed;

  assign head       = slot_r[read_slot_r];
  assign head_wait  = slot_wait_r[read_slot_r];
  assign head_timed = slot_timed_r[read_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      write_slot_r <= 1'b0;
      read_slot_r  <= 1'b0;
      queued_r     <= '0;
    end else begin
      if (accept) begin
        write_slot_r <= !write_slot_r;
      end
      if (load) begin
        read_slot_r <= !read_slot_r;
      end
      queued_r <= queued_r + QUEUE_W'(accept) - QUEUE_W'(load);
    end
  end

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (accept && (write_slot_r == k)) begin
        slot_r[k] <= arrival;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_run) begin
        slot_wait_r[k]  <= '0;
        slot_timed_r[k] <= 1'b0;
      end else if (accept && (write_slot_r == k)) begin
        slot_wait_r[k]  <= backlog_held + 1'b1;
        slot_timed_r[k] <= drain_r == '0;
      end else if (slot_wait_r[k] != '0) begin
        slot_wait_r[k] <= slot_wait_r[k] - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================
  // offset_r places the words of the incomplete host beat in the window, and
  // beats_left_r counts the complete host beats of the stream still to be
  // sent. Both come from the fill taken at acceptance. The next tile row is
  // loaded in the cycle that sends the last of them, so bursts can follow
  // back to back.
  logic [   FILL_W-1:0] offset_r;
  logic [  BEATS_W-1:0] beats_left_r;
  logic                 tile_start_r;
  logic                 frame_start_r;
  logic [BACKLOG_W-1:0] wait_r;
  logic                 send_slot;
  logic                 send;

  assign send_slot = !paced || (wait_r == '0);
  assign send = (beats_left_r != '0) && send_slot;
  assign load = (queued_r != '0)
      && (beats_left_r == '0 || (beats_left_r == BEATS_W'(1) && send_slot));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      offset_r      <= '0;
      beats_left_r  <= '0;
      tile_start_r  <= 1'b0;
      frame_start_r <= 1'b0;
      wait_r        <= '0;
    end else if (load) begin
      offset_r      <= ~head.fill;
      beats_left_r  <= head.beats;
      tile_start_r  <= 1'b1;
      frame_start_r <= head.first;
      wait_r        <= (head_wait != '0) ? head_wait - 1'b1 : '0;
    end else begin
      if (send) begin
        beats_left_r <= beats_left_r - 1'b1;
        tile_start_r <= 1'b0;
      end
      if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Word stream
  // ===========================================================================
  // The stream holds the last words of the previous tile row ahead of the new
  // one and moves down by one host beat with every beat sent.
  word_t [  TAIL_WORDS-1:0] tail_r;
  word_t [STREAM_WORDS-1:0] stream_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      tail_r   <= head.words[TILE_WORDS-1-:TAIL_WORDS];
      stream_r <= {head.words, tail_r};
    end else if (send) begin
      stream_r <= stream_r >> (BEAT_WORDS * $bits(word_t));
    end
  end

  // ===========================================================================
  // Beat select
  // ===========================================================================
  // Host beat word j is stream word offset_r + j, taken by a shifter of five
  // stages, 16 words first.
  word_t [WINDOW_WORDS-1:0] shift_stage[SHIFT_STAGES+1];
  word_t [  BEAT_WORDS-1:0] beat_words;
  beat_t                    beat_data;
  logic  [  BEAT_WORDS-1:0] beat_flags;

  assign shift_stage[0] = stream_r[WINDOW_WORDS-1:0];

  for (genvar stage = 0; stage < SHIFT_STAGES; stage++) begin : g_shift
    localparam int unsigned STEP = 2 ** (SHIFT_STAGES - 1 - stage);

    assign shift_stage[stage+1] = offset_r[SHIFT_STAGES-1-stage]
        ? shift_stage[stage] >> (STEP * $bits(word_t))
        : shift_stage[stage];
  end

  assign beat_words = shift_stage[SHIFT_STAGES][BEAT_WORDS-1:0];

  for (genvar j = 0; j < BEAT_WORDS; j++) begin : g_beat_word
    assign beat_data[WORD_W*j+:WORD_W] = beat_words[j][WORD_W-1:0];
    assign beat_flags[j]               = beat_words[j][WORD_W];
  end

  // ===========================================================================
  // Beat outputs
  // ===========================================================================
  // The host beat is registered at the input of the output FIFO.
  assign o_beat_valid = send;
  assign o_beat_first = send && tile_start_r && frame_start_r;
  assign o_beat_fail  = send && (|beat_flags);
  assign o_beat_data  = beat_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // index of the next host beat sent
  logic [ INDEX_W:0] check_next_r;
  logic [ INDEX_W:0] check_index;
  logic [FILL_W-1:0] check_fill;

  // fill after the tile row in the stream
  assign check_fill = ~offset_r + TILE_STEP;

  assign check_index = (tile_start_r && frame_start_r) ? '0 : check_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      check_next_r <= '0;
    end else if (send) begin
      check_next_r <= check_index + 1'b1;
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_flush, i_frame_beat, i_tile_valid}
  ))
  else $error("yf_egress_stc: unknown run, flush, frame beat or tile valid");

  a_tile_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> !$isunknown(
      {i_tile_first, i_tile_row_fail, i_tile_block_fail}
  ))
  else $error("yf_egress_stc: unknown tile row flags");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> queued_r < QUEUE_W'(QUEUE_DEPTH) || load)
  else $error("yf_egress_stc: tile row arrived with three tile rows held");

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r <= QUEUE_W'(QUEUE_DEPTH))
  else $error("yf_egress_stc: queue count out of range");

  // A tile row of a running lock arrives only in the hand-over slot of a beat.
  a_tile_in_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && paced |-> handover_slot)
  else $error("yf_egress_stc: tile row handed over outside the slot of a frame beat");

  a_backlog_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) backlog_r <= BACKLOG_MAX)
  else $error("yf_egress_stc: backlog past the tile rows held");

  // A tile row of a running lock enters the stream before its first send
  // slot, and its host beats then leave in consecutive cycles.
  a_burst_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && paced && head_timed |-> head_wait != '0)
  else $error("yf_egress_stc: tile row reached its send slot behind the burst before it");

  a_burst_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_rst_n && i_run && send && paced && beats_left_r > BEATS_W'(1) ##1 paced |-> send)
  else $error("yf_egress_stc: burst of host beats interrupted");

  a_beats_left_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_left_r <= BEATS_HIGH)
  else $error("yf_egress_stc: more than eight host beats pending");

  a_beat_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> check_index <= LAST_BEAT)
  else $error("yf_egress_stc: host beat index past the frame");

  // A block is 239 host beats, so every block ends on a host beat boundary.
  a_block_ends_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && (int'(check_index) + 1) % (STC_BLOCK_INFO_W / BEAT_W) == 0
      |-> check_fill == '0 && beats_left_r == 1)
  else $error("yf_egress_stc: block did not end on a host beat");
`endif

endmodule
