// =============================================================================
// yf_egress_gearbox.sv : row pairs to scrambled host beats
// =============================================================================

module yf_egress_gearbox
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
    output logic          o_beat_valid,
    output logic          o_beat_first,
    output beat_t         o_beat_data,
    output logic          o_beat_fail
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Row pairs and host beats are both whole numbers of 32-bit words, the
  // greatest common divisor of 3552 and 1024.
  localparam int unsigned WORD_W = 32;
  localparam int unsigned ROW_W = BRD_LANES * BRD_ROW_INFO_W;  // 3552
  localparam int unsigned ROW_WORDS = ROW_W / WORD_W;  // 111
  localparam int unsigned BEAT_WORDS = BEAT_W / WORD_W;  // 32
  localparam int unsigned TAIL_WORDS = BEAT_WORDS - 1;  // 31
  localparam int unsigned STREAM_WORDS = TAIL_WORDS + ROW_WORDS;  // 142
  localparam int unsigned WINDOW_WORDS = 2 * BEAT_WORDS - 1;  // 63
  localparam int unsigned FILL_W = $clog2(BEAT_WORDS);  // 5
  localparam int unsigned SHIFT_STAGES = FILL_W;
  localparam int unsigned BEATS_W = 3;
  localparam int unsigned INDEX_W = $clog2(BRD_FRAME_HOST_BEATS);

  // words a row pair adds to the fill, and the fill from which it completes
  // four host beats instead of three
  localparam logic [FILL_W-1:0] ROW_STEP = FILL_W'(ROW_WORDS % BEAT_WORDS);  // 15
  localparam logic [FILL_W-1:0] FOUR_BEAT_FILL = FILL_W'(BEAT_WORDS - ROW_STEP);  // 17
  localparam logic [BEATS_W-1:0] BEATS_LOW = BEATS_W'(ROW_WORDS / BEAT_WORDS);  // 3
  localparam logic [BEATS_W-1:0] BEATS_HIGH = BEATS_LOW + 1'b1;

  localparam logic [INDEX_W:0] LAST_BEAT = (INDEX_W + 1)'(BRD_FRAME_HOST_BEATS - 1);

  typedef logic [WORD_W-1:0] word_t;

  // ===========================================================================
  // Lane merge
  // ===========================================================================
  logic  [    ROW_W-1:0] row_bits;
  word_t [ROW_WORDS-1:0] row_words;

  always_comb begin
    for (int m = 0; m < BRD_ROW_INFO_W; m++) begin
      for (int l = 0; l < BRD_LANES; l++) begin
        row_bits[BRD_LANES*m+l] = i_row_info[l][m];
      end
    end
  end

  assign row_words = row_bits;

  // ===========================================================================
  // Control
  // ===========================================================================
  // fill_r counts the words of the incomplete host beat, offset_r places the
  // first of them in the window and beats_left_r counts the complete host
  // beats of the last row pair still to be sent.
  logic               synced_r;
  logic               synced_nxt;
  logic [ FILL_W-1:0] fill_r;
  logic [ FILL_W-1:0] fill_nxt;
  logic [ FILL_W-1:0] offset_r;
  logic [ FILL_W-1:0] offset_nxt;
  logic [BEATS_W-1:0] beats_left_r;
  logic [BEATS_W-1:0] beats_left_nxt;
  logic               row_start_r;
  logic               row_start_nxt;
  logic               frame_start_r;
  logic               frame_start_nxt;
  logic               start_fail_r;
  logic               start_fail_nxt;
  logic               row_fail_r;
  logic               row_fail_nxt;
  logic               send;

  assign send = (beats_left_r != '0);

  // Row acceptance. The fill sums come from registers alone, so that the
  // late row inputs only steer multiplexers.
  //
  // A flush leaves acceptance alone, because the decoder hands over the row
  // pairs that left its window before the flush up to four cycles after it.
  // The first row pair of the next lock restarts the fill, which discards the
  // incomplete host beat. A stop resets the gearbox, and the decoder can still
  // hand over such row pairs after a short stop, so none is taken in the
  // first cycles after a start.
  localparam int unsigned START_GUARD = 8;
  localparam int unsigned GUARD_W = $clog2(START_GUARD + 1);

  logic [GUARD_W-1:0] guard_r;
  logic               accept;
  logic [ FILL_W-1:0] fill_step;
  logic               fill_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      guard_r <= GUARD_W'(START_GUARD);
    end else if (guard_r != '0) begin
      guard_r <= guard_r - 1'b1;
    end
  end

  assign accept    = i_row_valid && (synced_r || i_row_first) && (guard_r == '0);
  assign fill_step = fill_r + ROW_STEP;
  assign fill_high = (fill_r >= FOUR_BEAT_FILL);

  always_comb begin
    synced_nxt      = synced_r;
    fill_nxt        = fill_r;
    offset_nxt      = offset_r;
    beats_left_nxt  = beats_left_r;
    row_start_nxt   = row_start_r;
    frame_start_nxt = frame_start_r;
    start_fail_nxt  = start_fail_r;
    row_fail_nxt    = row_fail_r;

    if (send) begin
      beats_left_nxt = beats_left_r - 1'b1;
      row_start_nxt  = 1'b0;
    end

    // The first host beat of a row pair also holds the words of the previous
    // row pair that were left over.
    if (accept) begin
      synced_nxt      = 1'b1;
      fill_nxt        = i_row_first ? ROW_STEP : fill_step;
      offset_nxt      = i_row_first ? '1 : ~fill_r;
      beats_left_nxt  = (fill_high && !i_row_first) ? BEATS_HIGH : BEATS_LOW;
      row_start_nxt   = 1'b1;
      frame_start_nxt = i_row_first;
      start_fail_nxt  = i_row_fail || (row_fail_r && (fill_r != '0) && !i_row_first);
      row_fail_nxt    = i_row_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      synced_r      <= 1'b0;
      fill_r        <= '0;
      offset_r      <= '0;
      beats_left_r  <= '0;
      row_start_r   <= 1'b0;
      frame_start_r <= 1'b0;
      start_fail_r  <= 1'b0;
      row_fail_r    <= 1'b0;
    end else begin
      synced_r      <= synced_nxt;
      fill_r        <= fill_nxt;
      offset_r      <= offset_nxt;
      beats_left_r  <= beats_left_nxt;
      row_start_r   <= row_start_nxt;
      frame_start_r <= frame_start_nxt;
      start_fail_r  <= start_fail_nxt;
      row_fail_r    <= row_fail_nxt;
    end
  end

  // ===========================================================================
  // Word stream
  // ===========================================================================
  // The stream holds the last words of the previous row pair ahead of the new
  // one and moves down by one host beat every cycle. Every row pair is loaded,
  // accepted or not, because only an accepted one is ever sent.
  word_t [  TAIL_WORDS-1:0] tail_r;
  word_t [STREAM_WORDS-1:0] stream_r;

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      tail_r   <= row_words[ROW_WORDS-1-:TAIL_WORDS];
      stream_r <= {row_words, tail_r};
    end else begin
      stream_r <= stream_r >> BEAT_W;
    end
  end

  // ===========================================================================
  // Beat select
  // ===========================================================================
  // Host beat word j is stream word offset_r + j, taken by a shifter of five
  // stages, 16 words first.
  word_t [WINDOW_WORDS-1:0] shift_stage[SHIFT_STAGES+1];
  beat_t                    beat_data;

  assign shift_stage[0] = stream_r[WINDOW_WORDS-1:0];

  for (genvar stage = 0; stage < SHIFT_STAGES; stage++) begin : g_shift
    localparam int unsigned STEP = 2 ** (SHIFT_STAGES - 1 - stage);

    assign shift_stage[stage+1] = offset_r[SHIFT_STAGES-1-stage]
        ? shift_stage[stage] >> (STEP * WORD_W)
        : shift_stage[stage];
  end

  assign beat_data = shift_stage[SHIFT_STAGES][BEAT_WORDS-1:0];

  // ===========================================================================
  // Beat outputs
  // ===========================================================================
  // The host beat is registered at the input of the output FIFO.
  assign o_beat_valid = send;
  assign o_beat_first = send && row_start_r && frame_start_r;
  assign o_beat_fail = send && (row_start_r ? start_fail_r : row_fail_r);
  assign o_beat_data = beat_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The decoder hands over its last row pair of a lock at most five cycles
  // after the flush, and the check allows eight. Only those row pairs may
  // join the incomplete host beat, and the next lock begins with a first row
  // pair, which empties it.
  localparam int unsigned FLUSH_DRAIN = 8;
  localparam int unsigned FLUSH_AGE_W = $clog2(FLUSH_DRAIN + 1);

  logic [FLUSH_AGE_W-1:0] check_flush_age_r;
  logic                   check_flushed_r;
  logic                   check_drained;
  logic                   check_late_r;

  assign check_drained = (check_flush_age_r == FLUSH_AGE_W'(FLUSH_DRAIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      check_flush_age_r <= '0;
      check_flushed_r   <= 1'b0;
    end else if (i_flush) begin
      check_flush_age_r <= '0;
      check_flushed_r   <= 1'b1;
    end else begin
      if (!check_drained) begin
        check_flush_age_r <= check_flush_age_r + 1'b1;
      end
      if (accept && i_row_first && check_drained) begin
        check_flushed_r <= 1'b0;
      end
    end
  end

  // row pair being sent came from the old lock after its flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      check_late_r <= 1'b0;
    end else if (accept) begin
      check_late_r <= i_flush || (check_flushed_r && !check_drained);
    end
  end

  // index of the next host beat sent, and whether a frame is under way
  logic [INDEX_W:0] check_next_r;
  logic [INDEX_W:0] check_index;
  logic             check_open_r;

  assign check_index = (row_start_r && frame_start_r) ? '0 : check_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      check_next_r <= '0;
      check_open_r <= 1'b0;
    end else begin
      if (send) begin
        check_next_r <= check_index + 1'b1;
      end

      if (send && row_start_r && frame_start_r && !check_late_r) begin
        check_open_r <= 1'b1;
      end else if (i_flush || (send && check_index == LAST_BEAT)) begin
        check_open_r <= 1'b0;
      end
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_flush, i_row_valid}
  ))
  else $error("yf_egress_gearbox: unknown run, flush or row valid");

  a_row_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> !$isunknown(
      {i_row_first, i_row_fail}
  ))
  else $error("yf_egress_gearbox: unknown row flags");

  a_row_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> beats_left_r <= 1)
  else $error("yf_egress_gearbox: row pair before the last one was sent");

  a_beats_left_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_left_r <= BEATS_HIGH)
  else $error("yf_egress_gearbox: more than four host beats pending");

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_row_first && !i_flush && check_flushed_r |-> !check_drained)
  else $error("yf_egress_gearbox: row pair of the old lock taken after the flush drained");

  a_beat_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> check_index <= LAST_BEAT)
  else $error("yf_egress_gearbox: host beat index past the frame");

  a_frame_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && row_start_r && frame_start_r && !check_late_r |-> !check_open_r)
  else $error("yf_egress_gearbox: frame restarted before host beat 998");

  a_frame_ends_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && check_index == LAST_BEAT |-> fill_r == '0 && beats_left_r == 1)
  else $error("yf_egress_gearbox: frame did not end on a host beat");
`endif

endmodule
