// =============================================================================
// yf_cover.sv : test plan cover points bound into the design
// =============================================================================
// Every module prints one line per bin at the end of the run,
// "COVER <point> <bin> <hits>", and scripts/run_tests.py adds them up over
// the instances and runs. The covergroups sample the same bins. The counts
// are kept beside them because get_coverage() returns 0 in one of the two
// simulators.

// Testbench code, left out of the line and branch coverage of the design
// verilator coverage_off

// =============================================================================
// Top level
// =============================================================================
module yf_cover_top
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_rx_run,
    input mode_e                               i_mode,
    input logic                                i_locked,
    input logic                                i_lock_event,
    input logic                                i_flush,
    input logic            [WIN_SLOT_BEATS-1:0] i_brd_phase,
    input logic            [               2:0] i_stc_slot,
    input logic                                i_fifo_write,
    input logic                                i_fifo_drop,
    input logic                                i_tvalid,
    input logic                                i_tready,
    input inject_config_t                      i_inject,
    input logic                                i_line_valid,
    input logic                                i_psel,
    input logic                                i_penable,
    input logic                                i_pwrite,
    input logic            [    APB_ADDR_W-1:0] i_paddr,
    input logic            [    APB_DATA_W-1:0] i_prdata,
    input logic                                i_pready
);

  localparam int unsigned FIFO_BEATS = 64;
  localparam int unsigned DECADES    = 7;  // rates 1e-2 to 1e-8
  localparam int unsigned STC_SLOTS  = 6;

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned mode_hits  [2][2];  // direction, data in the window
  int unsigned brd_flush  [WIN_SLOT_BEATS];
  int unsigned stc_flush  [STC_SLOTS];
  int unsigned fifo_full;
  int unsigned fifo_drop;
  int unsigned fifo_drop_take;
  int unsigned alarm_hits [2][2];  // SD or SF, raised or cleared
  int unsigned cause_hits [INT_CAUSES][2];  // cause, set or cleared
  int unsigned rate_hits  [DECADES];
  int unsigned stc_slot_other;
  logic [7:0]  stc_slots_locked = '0;

  mode_e          mode_r;
  mode_e          lock_mode;
  logic           run_r;
  logic           locked_r;
  logic           flush_r;
  logic           injecting_r;
  inject_config_t inject_taken;
  bit             had_lock;
  int             fifo_level;
  bit             alarm_seen [2];
  bit             cause_seen [INT_CAUSES];

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  covergroup mode_cg with function sample (bit to_braided, bit with_data);
    direction: coverpoint to_braided {bins to_staircase = {0}; bins to_braided = {1};}
    window: coverpoint with_data {bins empty = {0}; bins data = {1};}
    direction_window: cross direction, window;
  endgroup

  covergroup flush_cg with function sample (bit staircase, int unsigned phase);
    window: coverpoint staircase {bins braided = {0}; bins staircase = {1};}
    slot: coverpoint phase {bins phase[] = {[0 : STC_SLOTS - 1]};}
    window_slot: cross window, slot;
  endgroup

  covergroup fifo_cg with function sample (bit full, bit drop, bit take);
    level: coverpoint full {bins full = {1};}
    dropped: coverpoint drop {bins drop = {1};}
    taken: coverpoint take {bins idle = {0}; bins take = {1};}
    drop_take: cross dropped, taken;
  endgroup

  covergroup alarm_cg with function sample (bit sf, bit cleared);
    alarm: coverpoint sf {bins sd = {0}; bins sf = {1};}
    change: coverpoint cleared {bins raised = {0}; bins cleared = {1};}
    alarm_change: cross alarm, change;
  endgroup

  covergroup cause_cg with function sample (int unsigned cause, bit cleared);
    bit_index: coverpoint cause {bins cause[] = {[0 : INT_CAUSES - 1]};}
    change: coverpoint cleared {bins set = {0}; bins cleared = {1};}
    cause_change: cross bit_index, change;
  endgroup

  covergroup rate_cg with function sample (int unsigned decade);
    rate: coverpoint decade {bins decade[] = {[0 : DECADES - 1]};}
  endgroup

  mode_cg  mode_cover  = new();
  flush_cg flush_cover = new();
  fifo_cg  fifo_cover  = new();
  alarm_cg alarm_cover = new();
  cause_cg cause_cover = new();
  rate_cg  rate_cover  = new();

  // ===========================================================================
  // Injector rate
  // ===========================================================================
  // Decade of the error rate 1/M on the FEC data, with M = B + (2^W - 1)/2
  // after the clamps of the injector. The bin of 1e-d holds the rates from
  // 1e-d up to 1e-(d-1), so the settings of interface section 7.7, which
  // lie just above a power of ten, fall in the bin that they are named by.
  // The bin of 1e-2 holds every rate from 1/32 down to 1e-2, and that of
  // 1e-8 the lowest settings, down to 1/20971518.5.
  function automatic int unsigned rate_decade(input inject_config_t inject);
    longint unsigned base;
    longint unsigned spread;
    longint unsigned twice_mean;
    longint unsigned bound;
    int unsigned     decade;
    base       = inject.base < INJECT_BASE_MIN ? INJECT_BASE_MIN : inject.base;
    spread     = inject.spread > INJECT_SPREAD_MAX ? INJECT_SPREAD_MAX : inject.spread;
    twice_mean = 2 * base + (64'd1 << spread) - 1;
    decade     = 0;
    bound      = 200;
    while (twice_mean > bound && decade < DECADES - 1) begin
      decade++;
      bound *= 10;
    end
    return decade;
  endfunction

  function automatic int unsigned one_hot_index(input logic [WIN_SLOT_BEATS-1:0] phase);
    for (int index = 0; index < WIN_SLOT_BEATS; index++) if (phase[index]) return index;
    return WIN_SLOT_BEATS;
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      locked_r    <= 1'b0;
      flush_r     <= 1'b0;
      injecting_r <= 1'b0;
      had_lock    <= 1'b0;
      fifo_level  <= 0;
    end else begin
      run_r       <= i_rx_run;
      mode_r      <= i_mode;
      locked_r    <= i_locked;
      flush_r     <= i_flush;
      injecting_r <= i_inject.enable && i_line_valid;

      // mode change
      if (run_r && i_rx_run && i_mode != mode_r) begin
        mode_hits[i_mode == MODE_BRAIDED][locked_r]++;
        mode_cover.sample(i_mode == MODE_BRAIDED, locked_r);
      end

      // Flush of a lock, at its first cycle, by the mode of the lock. A mode
      // change reaches the decoder two cycles after CTRL.MODE, so the mode
      // at the flush is already the new one.
      if (i_lock_event) begin
        had_lock  <= 1'b1;
        lock_mode <= i_mode;
      end
      if (i_flush && !flush_r && had_lock) begin
        had_lock <= 1'b0;
        if (lock_mode == MODE_STAIRCASE && i_stc_slot >= STC_SLOTS) begin
          stc_slot_other++;
        end else if (lock_mode == MODE_STAIRCASE) begin
          stc_flush[i_stc_slot]++;
          flush_cover.sample(1'b1, i_stc_slot);
        end else if (one_hot_index(i_brd_phase) < WIN_SLOT_BEATS) begin
          brd_flush[one_hot_index(i_brd_phase)]++;
          flush_cover.sample(1'b0, one_hot_index(i_brd_phase));
        end
      end

      // egress slots of staircase locks
      if (i_locked && lock_mode == MODE_STAIRCASE) stc_slots_locked[i_stc_slot] <= 1'b1;

      // output FIFO level, entries less drops less transfers
      if (!i_rx_run) begin
        fifo_level <= 0;
      end else begin
        fifo_level <= fifo_level + int'(i_fifo_write && !i_fifo_drop) - int'(i_tvalid && i_tready);
      end
      if (fifo_level >= FIFO_BEATS) fifo_full++;
      if (i_fifo_drop) begin
        fifo_drop++;
        if (i_tvalid && i_tready) fifo_drop_take++;
      end
      if (fifo_level >= FIFO_BEATS || i_fifo_drop) begin
        fifo_cover.sample(fifo_level >= FIFO_BEATS, i_fifo_drop, i_tvalid && i_tready);
      end

      // Injector start, sampled with the settings of its last restart. The
      // injector restarts while ENABLE is 0 or the transmit direction is
      // stopped, and the line valid stands in for the run.
      if (!(i_inject.enable && i_line_valid)) inject_taken <= i_inject;
      if (i_inject.enable && i_line_valid && !injecting_r) begin
        rate_hits[rate_decade(inject_taken)]++;
        rate_cover.sample(rate_decade(inject_taken));
      end

      // alarms and causes as software reads them
      if (i_psel && i_penable && i_pready && !i_pwrite) begin
        if (i_paddr == REG_STATUS) begin
          for (int alarm = 0; alarm < 2; alarm++) begin
            if (i_prdata[STATUS_SD+alarm] != alarm_seen[alarm]) begin
              alarm_hits[alarm][alarm_seen[alarm]]++;
              alarm_cover.sample(alarm[0], alarm_seen[alarm]);
              alarm_seen[alarm] = i_prdata[STATUS_SD+alarm];
            end
          end
        end
        if (i_paddr == REG_INT_STATUS) begin
          for (int cause = 0; cause < INT_CAUSES; cause++) begin
            if (i_prdata[cause] != cause_seen[cause]) begin
              cause_hits[cause][cause_seen[cause]]++;
              cause_cover.sample(cause, cause_seen[cause]);
              cause_seen[cause] = i_prdata[cause];
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================
  final begin
    string names[2];
    names = '{"to_staircase", "to_braided"};
    for (int to = 0; to < 2; to++) begin
      $display("COVER mode_change %s_unlocked %0d", names[to], mode_hits[to][0]);
      $display("COVER mode_change %s_with_data %0d", names[to], mode_hits[to][1]);
    end
    for (int phase = 0; phase < WIN_SLOT_BEATS; phase++) begin
      $display("COVER flush braided_phase_%0d %0d", phase, brd_flush[phase]);
    end
    for (int slot = 0; slot < STC_SLOTS; slot++) begin
      $display("COVER flush staircase_slot_%0d %0d", slot, stc_flush[slot]);
    end
    $display("cover: staircase egress slots seen while locked 0x%02h, flushes in slots above %0d: %0d",
             stc_slots_locked, STC_SLOTS - 1, stc_slot_other);
    $display("COVER output_fifo full %0d", fifo_full);
    $display("COVER output_fifo drop %0d", fifo_drop);
    $display("COVER output_fifo drop_with_take %0d", fifo_drop_take);
    names = '{"sd", "sf"};
    for (int alarm = 0; alarm < 2; alarm++) begin
      $display("COVER alarm %s_raised %0d", names[alarm], alarm_hits[alarm][0]);
      $display("COVER alarm %s_cleared %0d", names[alarm], alarm_hits[alarm][1]);
    end
    for (int cause = 0; cause < INT_CAUSES; cause++) begin
      $display("COVER interrupt cause_%0d_set %0d", cause, cause_hits[cause][0]);
      $display("COVER interrupt cause_%0d_cleared %0d", cause, cause_hits[cause][1]);
    end
    for (int decade = 0; decade < DECADES; decade++) begin
      $display("COVER injector rate_1e-%0d %0d", decade + 2, rate_hits[decade]);
    end
  end

endmodule

// =============================================================================
// Least reliable search
// =============================================================================
// The search keeps the POSITIONS smallest of SIZE reliabilities. A zero, two
// equal values among those kept and a value equal at the edge of the kept
// set are counted from a histogram of the inputs of each search.
module yf_cover_lrp #(
    parameter string       NAME      = "siso",
    parameter int unsigned SIZE      = 256,
    parameter int unsigned REL_W     = 5,
    parameter int unsigned POSITIONS = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_valid,
    input logic [SIZE-1:0][REL_W-1:0] i_rel
);

  int unsigned searches;
  int unsigned zero_hits;
  int unsigned tie_inside;
  int unsigned tie_edge;

  covergroup lrp_cg with function sample (bit zero, bit kept_tie, bit at_edge);
    zero_rel: coverpoint zero {bins zero = {1};}
    tie_kept: coverpoint kept_tie {bins tied = {1};}
    tie_edge: coverpoint at_edge {bins tied = {1};}
  endgroup

  lrp_cg lrp_cover = new();

  always @(posedge i_clk) begin
    int unsigned count [2**REL_W];
    int unsigned kept;
    bit          kept_tie;
    bit          edge_tie;
    if (i_rst_n && i_valid) begin
      foreach (count[value]) count[value] = 0;
      for (int position = 0; position < SIZE; position++) count[i_rel[position]]++;
      kept = 0;
      kept_tie = 1'b0;
      edge_tie = 1'b0;
      for (int value = 0; value < 2 ** REL_W && kept < POSITIONS; value++) begin
        if (count[value] > POSITIONS - kept) edge_tie = 1'b1;
        else if (count[value] > 1) kept_tie = 1'b1;
        kept += count[value];
      end
      searches++;
      if (count[0] > 0) zero_hits++;
      if (kept_tie) tie_inside++;
      if (edge_tie) tie_edge++;
      lrp_cover.sample(count[0] > 0, kept_tie, edge_tie);
    end
  end

  final begin
    $display("COVER %s_lrp searches %0d", NAME, searches);
    $display("COVER %s_lrp zero %0d", NAME, zero_hits);
    $display("COVER %s_lrp tie_kept %0d", NAME, tie_inside);
    $display("COVER %s_lrp tie_edge %0d", NAME, tie_edge);
  end

endmodule

// Reliability of the inner decoder, |LLR| limited to 15
module yf_cover_ham
  import yf_pkg::*;
  import yf_ham_sd_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input logic [HAM_N-1:0][LLR_W-1:0] i_llr
);

  logic [HAM_N-1:0][HAM_REL_W-1:0] rel;

  always_comb begin
    for (int position = 0; position < HAM_N; position++) begin
      if (i_llr[position][LLR_W-1]) begin
        rel[position] = i_llr[position] == {1'b1, {(LLR_W - 1) {1'b0}}} ? '1 :
            HAM_REL_W'(-i_llr[position]);
      end else begin
        rel[position] = HAM_REL_W'(i_llr[position]);
      end
    end
  end

  yf_cover_lrp #(
      .NAME     ("ham_sd"),
      .SIZE     (HAM_N),
      .REL_W    (HAM_REL_W),
      .POSITIONS(HAM_LRPS)
  ) u_lrp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_rel  (rel)
  );

endmodule

// =============================================================================
// Hard decoder outcomes
// =============================================================================
// With SPLIT_REFUSED a refused word is counted by the parity of its input.
// The double-error-correcting BCH codes of length 2^m - 1 have a covering
// radius of 3, so an extended word of odd weight lies 1 or 3 bits from the
// code, and a refused one exactly t+1 = 3. A refused word of even weight
// lies 4 bits from it. The t=3 staircase code has no such rule, so its
// refusals are counted together.
module yf_cover_hard #(
    parameter string       NAME          = "bch_hd",
    parameter int unsigned N             = 256,
    parameter int unsigned T             = 2,
    parameter bit          SPLIT_REFUSED = 1'b1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_valid,
    input logic         i_fail,
    input logic [  1:0] i_count,
    input logic [N-1:0] i_word,
    input logic [N-1:0] i_correct_mask
);

  localparam int unsigned REFUSED = T + 1;
  localparam int unsigned BEYOND  = T + 2;

  int unsigned outcome_hits[T+3];  // corrected 0 to T, refused at t+1, refused beyond

  covergroup hard_cg with function sample (int unsigned outcome);
    outcome_bin: coverpoint outcome {
      bins corrected[] = {[0 : T]}; bins refused = {REFUSED}; bins beyond = {BEYOND};
    }
  endgroup

  hard_cg hard_cover = new();

  function automatic int unsigned outcome(input logic fail, input logic [1:0] count,
                                          input logic [N-1:0] received);
    if (!fail) return int'(count);
    if (SPLIT_REFUSED && !(^received)) return BEYOND;
    return REFUSED;
  endfunction

  // A random start state can show any output before the first reset, so
  // the count is checked only once a reset has been seen.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen = 1'b1;
  end

  // input word from the output and the corrections
  always @(posedge i_clk) begin
    if (i_rst_n && i_valid) begin
      if (reset_seen && !i_fail && int'(i_count) > T) begin
        $error("%s: %0d corrections reported, t is %0d", NAME, i_count, T);
      end
      outcome_hits[outcome(i_fail, i_count, i_word ^ i_correct_mask)]++;
      hard_cover.sample(outcome(i_fail, i_count, i_word ^ i_correct_mask));
    end
  end

  final begin
    for (int count = 0; count <= T; count++) begin
      $display("COVER %s corrected_%0d %0d", NAME, count, outcome_hits[count]);
    end
    if (SPLIT_REFUSED) begin
      $display("COVER %s refused_t_plus_1 %0d", NAME, outcome_hits[REFUSED]);
      $display("COVER %s refused_beyond %0d", NAME, outcome_hits[BEYOND]);
    end else begin
      $display("COVER %s refused %0d", NAME, outcome_hits[REFUSED]);
    end
  end

endmodule

// =============================================================================
// Binds
// =============================================================================
bind yf_top yf_cover_top u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rx_run    (rx_run),
    .i_mode      (config_q.mode),
    .i_locked    (rx_locked),
    .i_lock_event(rx_lock_event),
    .i_flush     (rx_flush),
    .i_brd_phase (u_brd_dec.u_win.u_timing.o_time.phase),
    .i_stc_slot  (u_stc_dec.u_win.u_timing.o_egress_slot),
    .i_fifo_write(u_egress.u_fifo.i_beat_valid),
    .i_fifo_drop (fifo_drop_event),
    .i_tvalid    (o_rx_tvalid),
    .i_tready    (i_rx_tready),
    .i_inject    (inject_config),
    .i_line_valid(o_line_tx_valid),
    .i_psel      (i_apb_psel),
    .i_penable   (i_apb_penable),
    .i_pwrite    (i_apb_pwrite),
    .i_paddr     (i_apb_paddr),
    .i_prdata    (o_apb_prdata),
    .i_pready    (o_apb_pready)
);

bind yf_siso_lrp yf_cover_lrp #(
    .NAME     ("siso"),
    .SIZE     (yf_siso_pkg::POSITIONS),
    .REL_W    (yf_siso_pkg::RHO_W),
    .POSITIONS(yf_siso_pkg::LRPS)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_enable && i_valid),
    .i_rel  (i_rho)
);

bind yf_ham_sd_word yf_cover_ham u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_enable && i_valid),
    .i_llr  (i_llr)
);

bind yf_bch_hd_word yf_cover_hard #(
    .NAME         ("bch_hd"),
    .N            (N),
    .T            (2),
    .SPLIT_REFUSED(1'b1)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (o_valid),
    .i_fail        (o_fail),
    .i_count       (o_count),
    .i_word        (o_word),
    .i_correct_mask(o_correct_mask)
);

bind yf_bch_hd_stc yf_cover_hard #(
    .NAME         ("bch_hd_stc"),
    .N            (N),
    .T            (3),
    .SPLIT_REFUSED(1'b0)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (o_valid),
    .i_fail        (o_fail),
    .i_count       (o_count),
    .i_word        (o_word),
    .i_correct_mask(o_correct_mask)
);
