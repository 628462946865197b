// =============================================================================
// stc_win.sv : proof harness for the staircase window pointers
// =============================================================================

module stc_win
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input logic clk,
    input logic rst_n_in,
    input logic beat,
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
  // Tile row completions
  // ===========================================================================
  // The arrival completes tile row r of a frame in a fixed frame beat, 7
  // beats after the beat that brings the codeword holding its last bit.
  // Tile row 255 completes in beat 4 of the next frame.
  localparam int unsigned FRAME_BEATS = STC_FRAME_BEATS;
  localparam int unsigned LAG = 7;

  typedef logic [STW_FRAME_ROWS-1:0][11:0] completion_table_t;

  function automatic completion_table_t completion_beats();
    completion_table_t beats;
    for (int unsigned row = 0; row < STW_FRAME_ROWS; row++) begin
      int unsigned word;
      int unsigned done;
      word = (STW_ROW_W * (row + 1) - 1) / HAM_K;
      done = (FAW_W + HAM_N * word + HAM_N - 1) / DATA_PER_BEAT + LAG;
      beats[row] = 12'((done >= FRAME_BEATS) ? done - FRAME_BEATS : done);
    end
    return beats;
  endfunction

  localparam completion_table_t COMPLETION = completion_beats();

  logic [11:0] frame_beat_r;
  logic [ 7:0] row_r;
  logic        complete;

  assign complete = beat && frame_beat_r == COMPLETION[row_r];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      frame_beat_r <= '0;
      row_r        <= '0;
    end else if (beat) begin
      frame_beat_r <= (frame_beat_r == 12'(FRAME_BEATS - 1)) ? '0 : frame_beat_r + 1'b1;
      if (complete) begin
        row_r <= row_r + 1'b1;
      end
    end
  end

  // Every cycle but a flush carries a beat. The timing state changes only
  // in beats, and a property that holds in the next beat holds in the gap
  // before it, so gaps add no state and need not be driven.
  always_comb begin
    assume (beat == !flush);
  end

  // completions and blocks of the lock so far, saturating
  logic       seen_r;
  logic [3:0] blocks_r;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seen_r   <= 1'b0;
      blocks_r <= '0;
    end else if (complete) begin
      seen_r <= 1'b1;
      if (row_r[4:0] == 5'd31 && blocks_r != 4'd9) begin
        blocks_r <= blocks_r + 4'd1;
      end
    end
  end

  // ===========================================================================
  // Timing and pointers under test
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        hard_half;
  logic                        sign_half;
  stw_issue_t  [STW_TRIP-1:0]  issue;
  stw_beat_t                   next;
  stw_access_t                 egress_read;
  logic                        egress_first;
  logic        [2:0]           egress_slot;
  logic        [2:0]           egress_next_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  yf_stc_win_timing u_timing (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_beat            (beat),
      .i_flush           (flush),
      .i_complete        (complete),
      .i_complete_row    (row_r),
      .o_hard_half       (hard_half),
      .o_sign_half       (sign_half),
      .o_issue           (issue),
      .o_next            (next),
      .o_egress_read     (egress_read),
      .o_egress_first    (egress_first),
      .o_egress_slot     (egress_slot),
      .o_egress_next_slot(egress_next_slot)
  );

  // ===========================================================================
  // Invariants of the schedule
  // ===========================================================================
  // The timing state is a function of the frame beat and the blocks of the
  // lock. These assertions state it, so that the proof by induction needs no
  // deeper unrolling than the issue pipeline.
  typedef logic [STC_BLOCKS_PER_FRAME-1:0][11:0] block_table_t;

  function automatic block_table_t period_starts();
    block_table_t starts;
    for (int unsigned b = 0; b < STC_BLOCKS_PER_FRAME; b++) begin
      int unsigned start;
      start = int'(COMPLETION[STW_TILES*b+STW_TILES-1]) + 2;
      starts[b] = 12'((start >= FRAME_BEATS) ? start - FRAME_BEATS : start);
    end
    return starts;
  endfunction

  localparam block_table_t PERIOD_START = period_starts();

  `include "stc_win_egress.svh"

  // tile rows that egress has read before the given beat of its period
  function automatic logic [5:0] rows_read(logic [2:0] position, logic [9:0] period_beat);
    logic [5:0] count = '0;
    for (int unsigned t = 0; t < STW_TILES; t++) begin
      if (10'(EGRESS_READ[position][t]) < period_beat) begin
        count = count + 6'd1;
      end
    end
    return count;
  endfunction

  function automatic logic [11:0] frame_distance(logic [11:0] later, logic [11:0] earlier);
    return (later >= earlier) ? later - earlier : later + 12'(FRAME_BEATS) - earlier;
  endfunction

  logic [ 7:0] last_row;
  logic [11:0] period_position;
  logic [11:0] previous_length;
  logic [11:0] egress_beats;
  logic [ 2:0] lag;
  logic [ 8:0] pb;

  assign last_row        = row_r - 8'd1;
  assign pb              = u_timing.period_beat_r;
  assign lag             = u_timing.period_block_r - u_timing.egress_block_r;
  assign period_position = frame_distance(frame_beat_r, PERIOD_START[u_timing.period_block_r]);
  assign previous_length = frame_distance(PERIOD_START[u_timing.period_block_r],
                                          PERIOD_START[u_timing.period_block_r-3'd1]);
  assign egress_beats    = (lag == 3'(STW_EGRESS_PERIODS)) ?
      12'(pb) - 12'(STW_EGRESS_START) : 12'(pb) + previous_length - 12'(STW_EGRESS_START);

  always_comb begin
    if (rst_n) begin
      // periods follow the frame positions
      assert (u_timing.running_r == (blocks_r != '0 && !(blocks_r == 4'd1 && u_timing.arm_r)));
      assert (!u_timing.running_r || 12'(pb) == period_position);
      assert (!u_timing.running_r || u_timing.period_count_r ==
              ((blocks_r == 4'd9) ? 3'd7 : 3'(blocks_r - 4'd1 - 4'(u_timing.arm_r))));
      assert (u_timing.seen_r == u_timing.running_r);
      assert (u_timing.arm_r == (seen_r && last_row[4:0] == 5'd31 &&
                                 frame_beat_r == frame_distance(COMPLETION[last_row], 12'(FRAME_BEATS - 1))));
      assert (!u_timing.arm_r || u_timing.arm_block_r == last_row[7:5]);
      assert (!u_timing.running_r || row_r[7:5] == u_timing.period_block_r + 3'd1 ||
              (u_timing.arm_r && row_r[7:5] == u_timing.period_block_r + 3'd2));
      assert (frame_beat_r < 12'(FRAME_BEATS));

      // tile rows complete at their frame beats
      assert (seen_r || (row_r == '0 && frame_beat_r <= COMPLETION[0]));
      assert (!seen_r || (frame_distance(frame_beat_r, COMPLETION[last_row]) >= 12'd1 &&
              frame_distance(frame_beat_r, COMPLETION[last_row]) <=
              frame_distance(COMPLETION[row_r], COMPLETION[last_row])));
      assert (blocks_r <= 4'd9);
      assert (blocks_r >= 4'd8 || blocks_r == 4'(row_r[7:5]));

      // window counters
      assert (u_timing.window_r <= 3'(STW_PAIRS));
      assert (!u_timing.running_r || u_timing.window_r == 3'(STW_PAIRS) ||
              9'(u_timing.window_r) * 9'(STW_WINDOW) + 9'(u_timing.window_beat_r) == pb);
      assert (!u_timing.running_r || u_timing.window_r != 3'(STW_PAIRS) ||
              pb >= 9'(STW_PAIRS * STW_WINDOW));
      assert (u_timing.window_beat_r ==
              6'(u_timing.group_r) * 6'(STW_GROUP + STW_GAP) + 6'(u_timing.group_beat_r));
      assert (u_timing.group_beat_r < 4'(STW_GROUP + STW_GAP));
      assert (u_timing.window_beat_r < 6'(STW_WINDOW));
      assert (u_timing.running_r || u_timing.window_r == 3'(STW_PAIRS));
      for (int unsigned k = 1; k < STW_TRIP; k++) begin
        assert (u_timing.running_r || !u_timing.issue_r[k].issue);
      end

      // waiting tile rows
      assert (seen_r || (u_timing.hard_row_r == '0 && u_timing.sign_row_r == '0 &&
                         !u_timing.hard_pending_r && !u_timing.sign_pending_r));
      assert (!seen_r || (u_timing.hard_row_r == last_row && u_timing.sign_row_r == last_row));
      assert (!u_timing.hard_pending_r ||
              frame_distance(frame_beat_r, COMPLETION[last_row]) <= 12'(STW_ROW_WRITE));

      // egress reads at the beats of the schedule
      assert (!u_timing.sign_pending_r ||
              frame_distance(frame_beat_r, COMPLETION[last_row]) <= 12'(STW_ROW_WRITE));
      assert (u_timing.running_r || !u_timing.egress_active_r);
      if (u_timing.running_r && u_timing.period_count_r >= 3'(STW_EGRESS_PERIODS) &&
          pb >= 9'(STW_EGRESS_START)) begin
        assert (lag == 3'(STW_EGRESS_PERIODS));
        assert (u_timing.egress_active_r == (rows_read(u_timing.period_block_r, 10'(pb)) < 6'(STW_TILES)));
        assert (!u_timing.egress_active_r ||
                6'(u_timing.egress_row_r) == rows_read(u_timing.period_block_r, 10'(pb)));
      end
      if (u_timing.running_r && u_timing.period_count_r > 3'(STW_EGRESS_PERIODS) &&
          pb < 9'(STW_EGRESS_START)) begin
        assert (lag == 3'(STW_EGRESS_PERIODS + 1));
        assert (u_timing.egress_active_r ==
                (rows_read(u_timing.period_block_r - 3'd1, 10'(pb) + 10'(previous_length)) < 6'(STW_TILES)));
        assert (!u_timing.egress_active_r || 6'(u_timing.egress_row_r) ==
                rows_read(u_timing.period_block_r - 3'd1, 10'(pb) + 10'(previous_length)));
      end
      if (u_timing.running_r && (u_timing.period_count_r < 3'(STW_EGRESS_PERIODS) ||
          (u_timing.period_count_r == 3'(STW_EGRESS_PERIODS) && pb < 9'(STW_EGRESS_START)))) begin
        assert (!u_timing.egress_active_r);
      end
      assert (!u_timing.egress_active_r || u_timing.egress_pitch_r == egress_beats[2:0]);
      assert (!u_timing.egress_active_r || u_timing.egress_released_r ==
              ((egress_beats[11:3] >= 9'(STW_TILES - 1)) ? 6'(STW_TILES) : 6'(egress_beats[11:3]) + 6'd1));
    end
  end

endmodule
