// =============================================================================
// yf_rxfrm_lock.sv : frame search, lock and frame beat grid
// =============================================================================

module yf_rxfrm_lock
  import yf_pkg::*;
#(
    localparam int unsigned POSITION_W = $clog2(BEAT_W)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_clear,
    input logic [LOCK_COUNT_W-1:0] i_lock_count,
    input logic [LOSS_COUNT_W-1:0] i_loss_count,
    input logic                    i_staircase,

    // FAW matches of one beat
    input  logic                  i_valid,
    input  logic                  i_any,
    input  logic [POSITION_W-1:0] i_first,
    input  logic                  i_any_above,
    input  logic [POSITION_W-1:0] i_first_above,
    input  logic                  i_search_match,
    input  logic                  i_lock_match,
    output logic [POSITION_W-1:0] o_search_position,
    output logic [POSITION_W-1:0] o_lock_position,

    // slot of the beat
    output logic                  o_beat,
    output logic                  o_beat_first,
    output logic                  o_window_start,
    output logic [POSITION_W-1:0] o_shift,
    output logic                  o_frame_event,
    output logic                  o_loss,

    // slot ahead of the beat
    output logic o_lock_ahead,
    output logic o_relock_ahead
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Position i stands for window index SEARCH_BASE + i of the previous and the
  // current beat. Frame beats end in the current beat, at shift i + 888, except
  // from positions past FAW_REACH, whose first frame beat ends in the next beat.
  localparam int unsigned FAW_REACH = SYMBOL_W + FAW_W - 1;  // 135
  localparam int unsigned SEARCH_BASE = BEAT_W - FAW_REACH;  // 889
  localparam int unsigned SHIFT_OFFSET = SEARCH_BASE - 1;  // 888
  localparam int unsigned TIMER_W = $clog2(STC_FRAME_BEATS);
  localparam int unsigned COUNT_W = LOCK_COUNT_W + 1;
  localparam int unsigned MISSES_W = LOSS_COUNT_W + 1;

  localparam logic [TIMER_W-1:0] BRD_FRAME_LAST = TIMER_W'(BRD_FRAME_BEATS - 1);
  localparam logic [TIMER_W-1:0] STC_FRAME_LAST = TIMER_W'(STC_FRAME_BEATS - 1);

  // ===========================================================================
  // State
  // ===========================================================================
  logic                    search_active_r;
  logic [  POSITION_W-1:0] search_position_r;
  logic [LOCK_COUNT_W-1:0] search_count_r;
  logic [     TIMER_W-1:0] search_timer_r;

  logic                    locked_r;
  logic [  POSITION_W-1:0] lock_position_r;
  logic [     TIMER_W-1:0] lock_timer_r;
  logic [LOSS_COUNT_W-1:0] lock_misses_r;
  logic                    lock_late_r;
  logic                    lock_fresh_r;

  // ===========================================================================
  // Checks of the beat
  // ===========================================================================
  logic [     TIMER_W-1:0] frame_last;

  assign frame_last = i_staircase ? STC_FRAME_LAST : BRD_FRAME_LAST;

  logic [ COUNT_W-1:0] lock_needed;
  logic [MISSES_W-1:0] loss_needed;

  assign lock_needed = (i_lock_count == '0) ? COUNT_W'(1) : COUNT_W'(i_lock_count);
  assign loss_needed = (i_loss_count == '0) ? MISSES_W'(1) : MISSES_W'(i_loss_count);

  logic lock_check;
  logic search_check;

  assign lock_check   = i_valid && locked_r && lock_timer_r == frame_last;
  assign search_check = i_valid && search_active_r && search_timer_r == frame_last;

  // The FAW at the locked position is no candidate for the search.
  logic                  exclude;
  logic                  candidate_any;
  logic [POSITION_W-1:0] candidate_position;

  assign exclude            = lock_check && i_first == lock_position_r;
  assign candidate_any      = exclude ? i_any_above : i_any;
  assign candidate_position = exclude ? i_first_above : i_first;

  // ===========================================================================
  // Search tracker
  // ===========================================================================
  logic [COUNT_W-1:0] search_count_next;
  logic               search_hit;
  logic               search_miss;
  logic               candidate_new;
  logic               confirmed;

  assign search_count_next = COUNT_W'(search_count_r) + COUNT_W'(1);
  assign search_hit        = search_check && i_search_match;
  assign search_miss       = search_check && !i_search_match;
  assign candidate_new     = i_valid && candidate_any && (!search_active_r || search_miss);
  assign confirmed         = search_hit && search_count_next >= lock_needed;

  logic                  lock_now;
  logic [POSITION_W-1:0] new_position;

  assign lock_now     = confirmed || (candidate_new && lock_needed == COUNT_W'(1));
  assign new_position = confirmed ? search_position_r : candidate_position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      search_active_r   <= 1'b0;
      search_position_r <= '0;
      search_count_r    <= '0;
      search_timer_r    <= '0;
    end else if (lock_now) begin
      search_active_r <= 1'b0;
    end else if (search_hit) begin
      search_count_r <= search_count_next[LOCK_COUNT_W-1:0];
      search_timer_r <= '0;
    end else if (candidate_new) begin
      search_active_r   <= 1'b1;
      search_position_r <= candidate_position;
      search_count_r    <= LOCK_COUNT_W'(1);
      search_timer_r    <= '0;
    end else if (search_miss) begin
      search_active_r <= 1'b0;
    end else if (i_valid && search_active_r) begin
      search_timer_r <= search_timer_r + TIMER_W'(1);
    end
  end

  // ===========================================================================
  // Lock tracker
  // ===========================================================================
  logic [MISSES_W-1:0] lock_misses_next;
  logic                lost;

  assign lock_misses_next = MISSES_W'(lock_misses_r) + MISSES_W'(1);
  assign lost             = lock_check && !i_lock_match && lock_misses_next >= loss_needed;

  logic               new_late;
  logic               late;
  logic [TIMER_W-1:0] timer_next;
  logic               beat;

  assign new_late   = new_position > POSITION_W'(FAW_REACH);
  assign late       = lock_now ? new_late : lock_late_r;
  assign timer_next = (lock_now || lock_check) ? '0 : lock_timer_r + TIMER_W'(1);
  assign beat       = i_valid && (lock_now ? !new_late : locked_r && !lost);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      locked_r        <= 1'b0;
      lock_position_r <= '0;
      lock_timer_r    <= '0;
      lock_misses_r   <= '0;
      lock_late_r     <= 1'b0;
      lock_fresh_r    <= 1'b0;
    end else if (lock_now) begin
      locked_r        <= 1'b1;
      lock_position_r <= new_position;
      lock_timer_r    <= '0;
      lock_misses_r   <= '0;
      lock_late_r     <= new_late;
      lock_fresh_r    <= new_late;
    end else if (lost) begin
      locked_r     <= 1'b0;
      lock_fresh_r <= 1'b0;
    end else if (i_valid && locked_r) begin
      lock_timer_r <= timer_next;
      lock_fresh_r <= 1'b0;
      if (lock_check) begin
        lock_misses_r <= i_lock_match ? '0 : lock_misses_next[LOSS_COUNT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Slot of the beat
  // ===========================================================================
  logic                  beat_r;
  logic                  beat_first_r;
  logic                  window_start_r;
  logic [POSITION_W-1:0] shift_r;
  logic                  frame_event_r;
  logic                  loss_r;
  logic                  lock_ahead_r;
  logic                  relock_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      beat_r         <= 1'b0;
      beat_first_r   <= 1'b0;
      window_start_r <= 1'b0;
      frame_event_r  <= 1'b0;
      loss_r         <= 1'b0;
      lock_ahead_r   <= 1'b0;
      relock_ahead_r <= 1'b0;
    end else begin
      beat_r         <= beat;
      beat_first_r   <= beat && timer_next == (late ? TIMER_W'(1) : TIMER_W'(0));
      window_start_r <= beat && (lock_now || lock_fresh_r);
      frame_event_r  <= lock_now || (lock_check && !lost);
      loss_r         <= lost && !lock_now;
      lock_ahead_r   <= lock_now;
      relock_ahead_r <= lock_now && locked_r;
    end
  end

  // Shifts of every source are formed beside the lock decision, which then
  // only selects one.
  logic [POSITION_W-1:0] search_shift;
  logic [POSITION_W-1:0] first_shift;
  logic [POSITION_W-1:0] first_above_shift;
  logic [POSITION_W-1:0] lock_shift;
  logic [POSITION_W-1:0] lock_shift_r;

  assign search_shift      = search_position_r + POSITION_W'(SHIFT_OFFSET);
  assign first_shift       = i_first + POSITION_W'(SHIFT_OFFSET);
  assign first_above_shift = i_first_above + POSITION_W'(SHIFT_OFFSET);

  always_comb begin
    if (!lock_now) begin
      lock_shift = lock_shift_r;
    end else if (confirmed) begin
      lock_shift = search_shift;
    end else if (exclude) begin
      lock_shift = first_above_shift;
    end else begin
      lock_shift = first_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lock_shift_r <= '0;
    end else begin
      lock_shift_r <= lock_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= lock_shift;
  end

  assign o_search_position = search_position_r;
  assign o_lock_position   = lock_position_r;
  assign o_beat            = beat_r;
  assign o_beat_first      = beat_first_r;
  assign o_window_start    = window_start_r;
  assign o_shift           = shift_r;
  assign o_frame_event     = frame_event_r;
  assign o_loss            = loss_r;
  assign o_lock_ahead      = lock_ahead_r;
  assign o_relock_ahead    = relock_ahead_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_search_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |-> search_timer_r <= frame_last);
  a_lock_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |-> lock_timer_r <= frame_last);
  a_search_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_active_r |-> search_count_r != '0);
  a_search_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_count_r != '1);
  a_misses_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_misses_r != '1);
  a_first_in_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_first_r |-> beat_r);
  a_relock_is_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) relock_ahead_r |-> lock_ahead_r);
  a_lock_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked_r |-> lock_shift_r == lock_position_r + POSITION_W'(SHIFT_OFFSET));
  a_loss_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss_r |-> !beat_r);
`endif

endmodule
