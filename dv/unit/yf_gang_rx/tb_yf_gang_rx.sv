// =============================================================================
// tb_yf_gang_rx.sv : two gang receive units joined back to back
// =============================================================================

module tb_yf_gang_rx;
  import yf_pkg::*;
  import yf_tb_pkg::*;

  localparam int unsigned LINES = 2;
  localparam int unsigned FRAME = BRD_FRAME_BEATS;
  localparam int unsigned LANE_UNITS = BRD_LANE_BEAT_W / GANG_UNIT_W;
  localparam int unsigned FIRST_UNITS = BRD_LANE_FIRST_W / GANG_UNIT_W;
  localparam int unsigned UNIT_BITS = GANG_UNIT_W * LLR_W;
  localparam int unsigned RING = 4096;
  localparam int unsigned LATENCY_MAX = 6;
  localparam int unsigned EVENT_WINDOW = 5;
  localparam int unsigned LEAD_LIMIT = GANG_LEAD_MAX;
  // The lead leaves three cycles after the pair view that it describes. The
  // interface leaves this delay open, so it is the one of the design.
  localparam int unsigned LEAD_DELAY = 3;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned WATCHDOG_CYCLES = 40_000;

  typedef struct packed {
    logic                    beat;
    logic                    first;
    logic [GANG_COUNT_W-1:0] count;
    logic                    locked;
    logic                    flush;
    logic [31:0]             index;
  } line_fields_t;

  // ===========================================================================
  // Clock, reset and settings
  // ===========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  string       test_name;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Line models
  // ===========================================================================
  // The transmitter makes one beat index after another, and each line carries
  // index n once the source is skew beats past it, with its own valid gaps.
  // A line locks at the first frame start from lock_frame on. A loss drops
  // the lock, and a slip keeps it but delivers again only from the next frame
  // start, as a relock at another position does.
  int unsigned                      source_count = 0;
  int unsigned                      source_percent = 100;
  bit                               source_run = 1'b0;
  int unsigned                      source_state;

  int unsigned                      skew                   [LINES];
  int unsigned                      valid_percent          [LINES];
  int unsigned                      lock_frame             [LINES];
  bit                               hold                   [LINES];
  bit                               loss_request           [LINES];
  bit                               slip_request           [LINES];
  bit                               need_first             [LINES];
  int unsigned                      line_index             [LINES];
  bit                               line_locked            [LINES];
  int unsigned                      line_state             [LINES];
  int unsigned                      delivered              [LINES];
  // counters start next to the wrap
  logic          [GANG_COUNT_W-1:0] count_start = 16'hFFFE;

  line_fields_t                     line_q                 [LINES];
  brd_lane_llr_t                    line_llr_q             [LINES];
  line_fields_t                     view_1_r               [LINES];
  line_fields_t                     view_r                 [LINES];
  logic                             pair_run = 1'b0;

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] state;
    state = value;
    state ^= state >> 16;
    state *= 32'h7FEB_352D;
    state ^= state >> 15;
    state *= 32'h846C_A68B;
    state ^= state >> 16;
    return state;
  endfunction

  function automatic logic [UNIT_BITS-1:0] unit_llr(
      input int unsigned line, input int unsigned index, input int unsigned lane,
      input int unsigned unit);
    logic [31:0] tag;
    if (index % FRAME == 0 && unit >= FIRST_UNITS) return '0;
    tag = mix(
        line * 32'h9E37_79B9 ^ index * 32'h85EB_CA6B ^ (lane * LANE_UNITS + unit) * 32'hC2B2_AE35);
    return {tag[15:0], tag, tag};
  endfunction

  function automatic brd_lane_llr_t line_beat(input int unsigned line, input int unsigned index);
    brd_lane_llr_t beat;
    for (int unsigned l = 0; l < BRD_LANES; l++) begin
      for (int unsigned u = 0; u < LANE_UNITS; u++) begin
        beat[l][u*GANG_UNIT_W+:GANG_UNIT_W] = unit_llr(line, index, l, u);
      end
    end
    return beat;
  endfunction

  // unit u of frame beat k comes from the partner when u + k is odd
  function automatic brd_lane_llr_t decoder_beat(input int unsigned own, input int unsigned index);
    brd_lane_llr_t beat;
    int unsigned   source;
    for (int unsigned l = 0; l < BRD_LANES; l++) begin
      for (int unsigned u = 0; u < LANE_UNITS; u++) begin
        source = ((u + index % FRAME) % 2 == 1) ? 1 - own : own;
        beat[l][u*GANG_UNIT_W+:GANG_UNIT_W] = unit_llr(source, index, l, u);
      end
    end
    return beat;
  endfunction

  initial begin
    source_state = bfm_seed(0);
    for (int x = 0; x < LINES; x++) begin
      skew[x]          = 0;
      valid_percent[x] = 100;
      lock_frame[x]    = 1;
      hold[x]          = 1'b0;
      loss_request[x]  = 1'b0;
      slip_request[x]  = 1'b0;
      need_first[x]    = 1'b0;
      line_index[x]    = 0;
      line_locked[x]   = 1'b0;
      line_state[x]    = bfm_seed(1 + x);
      delivered[x]     = 0;
      line_q[x]        = '0;
      view_1_r[x]      = '0;
      view_r[x]        = '0;
    end
  end

  // one draw of the valid pattern of line x
  function automatic bit line_draw(input int x);
    line_state[x] = bfm_next(line_state[x]);
    return line_state[x] % 100 < valid_percent[x];
  endfunction

  always @(posedge clk) begin
    line_fields_t fields;
    int unsigned  index;

    if (source_run) begin
      source_state = bfm_next(source_state);
      if (source_state % 100 < source_percent) begin
        source_count++;
      end
    end

    for (int x = 0; x < LINES; x++) begin
      fields = '0;
      if (loss_request[x]) begin
        loss_request[x] = 1'b0;
        line_locked[x]  = 1'b0;
        fields.flush    = 1'b1;
      end else if (slip_request[x]) begin
        slip_request[x] = 1'b0;
        need_first[x]   = 1'b1;
        fields.flush    = 1'b1;
      end else if (!hold[x] && line_index[x] + skew[x] < source_count && line_draw(x)) begin
        index = line_index[x];
        line_index[x]++;
        if (!line_locked[x] && index % FRAME == 0 && index / FRAME >= lock_frame[x]) begin
          line_locked[x] = 1'b1;
        end
        if (index % FRAME == 0) begin
          need_first[x] = 1'b0;
        end
        if (line_locked[x] && !need_first[x]) begin
          fields.beat  = 1'b1;
          fields.first = index % FRAME == 0;
          fields.count = count_start + GANG_COUNT_W'(index / FRAME);
          fields.index = index;
          line_llr_q[x] <= line_beat(x, index);
          delivered[x] = index + 1;
        end
      end
      fields.locked = line_locked[x];
      line_q[x]   <= fields;
      view_1_r[x] <= line_q[x];
      view_r[x]   <= view_1_r[x];
    end
  end

  // ===========================================================================
  // Units and links
  // ===========================================================================
  // Unit 0 owns the primary line and unit 1 the secondary line. The slots
  // cross through a sender and a receiver register.
  logic                            xchg_valid     [LINES];
  gang_rx_xchg_t                   xchg_data      [LINES];
  logic                            link_valid_r   [LINES];
  gang_rx_xchg_t                   link_data_r    [LINES];
  logic                            partner_valid_r[LINES];
  gang_rx_xchg_t                   partner_data_r [LINES];
  logic                            dec_beat       [LINES];
  logic                            dec_first      [LINES];
  brd_lane_llr_t                   dec_llr        [LINES];
  logic                            dec_flush      [LINES];
  logic                            locked         [LINES];
  logic                            lead_valid     [LINES];
  logic signed   [GANG_LEAD_W-1:0] lead           [LINES];
  logic                            lead_event     [LINES];
  logic                            flush_event    [LINES];
  logic                            lock_event     [LINES];

  for (genvar x = 0; x < LINES; x++) begin : g_unit
    yf_gang_rx u_dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_pair_run          (pair_run),
        .i_line_beat         (line_q[x].beat),
        .i_line_llr          (line_llr_q[x]),
        .i_primary_beat      (view_r[0].beat),
        .i_primary_first     (view_r[0].first),
        .i_primary_count     (view_r[0].count),
        .i_primary_locked    (view_r[0].locked),
        .i_primary_flush     (view_r[0].flush),
        .i_secondary_beat    (view_r[1].beat),
        .i_secondary_first   (view_r[1].first),
        .i_secondary_count   (view_r[1].count),
        .i_secondary_locked  (view_r[1].locked),
        .i_secondary_flush   (view_r[1].flush),
        .i_own_is_primary    (x == 0),
        .o_xchg_valid        (xchg_valid[x]),
        .o_xchg_data         (xchg_data[x]),
        .i_partner_xchg_valid(partner_valid_r[x]),
        .i_partner_xchg_data (partner_data_r[x]),
        .o_dec_beat          (dec_beat[x]),
        .o_dec_first         (dec_first[x]),
        .o_dec_llr           (dec_llr[x]),
        .o_dec_flush         (dec_flush[x]),
        .o_locked            (locked[x]),
        .o_lead_valid        (lead_valid[x]),
        .o_lead              (lead[x]),
        .o_lead_event        (lead_event[x]),
        .o_flush_event       (flush_event[x]),
        .o_lock_event        (lock_event[x])
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        link_valid_r[x]    <= 1'b0;
        partner_valid_r[x] <= 1'b0;
      end else begin
        link_valid_r[x]    <= xchg_valid[x];
        partner_valid_r[x] <= link_valid_r[1-x];
      end
      link_data_r[x]    <= xchg_data[x];
      partner_data_r[x] <= link_data_r[1-x];
    end
  end

  // ===========================================================================
  // Event matching
  // ===========================================================================
  int unsigned beats_checked = 0;
  int unsigned dut_locks = 0;
  int unsigned dut_flushes = 0;
  int unsigned dut_lead_events = 0;

  task automatic match_event(input string what, ref int unsigned times[$]);
    if (times.size() == 0) begin
      check(1'b0, $sformatf("[%0d] %s event with none in the model", cycle, what));
    end else begin
      check(cycle - times[0] >= 1 && cycle - times[0] <= EVENT_WINDOW, $sformatf(
            "[%0d] %s event %0d cycles after the model", cycle, what, cycle - times[0]));
      void'(times.pop_front());
    end
  endtask

  task automatic overdue_events(input string what, ref int unsigned times[$]);
    if (times.size() != 0 && cycle - times[0] > EVENT_WINDOW) begin
      check(1'b0, $sformatf("[%0d] %s event of model cycle %0d missing", cycle, what, times[0]));
      void'(times.pop_front());
    end
  endtask

  // ===========================================================================
  // Reference model of the pair view
  // ===========================================================================
  // Positions, lead, pair lock and pair flush as interface section 11.4 and
  // 11.5 give them, cycle by cycle on the pair view.
  bit                             model_locked = 1'b0;
  bit          [       LINES-1:0] position_valid;
  logic        [GANG_COUNT_W-1:0] position_count           [  LINES];
  int unsigned                    position_beat            [  LINES];
  int                             model_lead = 0;
  bit                             model_lead_valid = 1'b0;
  bit                             model_beyond = 1'b0;
  bit                             model_beyond_prev = 1'b0;
  int                             lead_history             [HISTORY];
  bit                             lead_valid_history       [HISTORY];
  int unsigned                    view_time                [  LINES] [RING];
  int unsigned                    view_index               [  LINES] [RING];
  int unsigned                    lock_frames              [      $];
  int unsigned                    model_lock_times         [      $];
  int unsigned                    model_flush_times        [      $];
  int unsigned                    model_lead_times         [      $];
  int unsigned                    model_locks = 0;
  int unsigned                    model_flushes = 0;
  int unsigned                    model_lead_events = 0;
  int unsigned                    next_index = 0;
  bit                             expect_active = 1'b0;
  bit                             overdue_seen = 1'b0;
  bit                             after_flush = 1'b0;

  initial begin
    position_valid = '0;
    for (int i = 0; i < HISTORY; i++) begin
      lead_history[i]       = 0;
      lead_valid_history[i] = 1'b0;
    end
    for (int x = 0; x < LINES; x++) begin
      position_count[x] = '0;
      position_beat[x]  = 0;
      for (int i = 0; i < RING; i++) begin
        view_time[x][i]  = 0;
        view_index[x][i] = '1;
      end
    end
  end

  function automatic bit delivered_both(input int unsigned index);
    return view_index[0][index%RING] == index && view_index[1][index%RING] == index;
  endfunction

  function automatic int unsigned both_time(input int unsigned index);
    int unsigned first_time;
    int unsigned second_time;
    first_time  = view_time[0][index%RING];
    second_time = view_time[1][index%RING];
    return first_time > second_time ? first_time : second_time;
  endfunction

  always @(posedge clk) begin
    bit          [       LINES-1:0] start;
    bit                             later_start;
    int unsigned                    later;
    int unsigned                    latency;
    string                          text;
    bit                             flush;
    int                             difference;
    logic        [GANG_COUNT_W-1:0] count_difference;

    if (rst_n) begin
      // no beat of the old lock follows a flush of the decoders
      if (dec_flush[0]) after_flush = 1'b1;

      // positions after the beats of this cycle
      for (int x = 0; x < LINES; x++) begin
        start[x] = view_r[x].beat && view_r[x].first && view_r[x].locked && !view_r[x].flush;
        if (view_r[x].beat && view_r[x].locked) begin
          view_time[x][view_r[x].index%RING]  = cycle;
          view_index[x][view_r[x].index%RING] = view_r[x].index;
        end
        if (!view_r[x].locked || view_r[x].flush) begin
          position_valid[x] = 1'b0;
        end else if (start[x]) begin
          position_valid[x] = 1'b1;
          position_count[x] = view_r[x].count;
          position_beat[x]  = 0;
        end else if (view_r[x].beat) begin
          position_beat[x]++;
        end
      end

      model_lead_valid = position_valid == '1;
      model_lead = 0;
      model_beyond = 1'b0;
      if (model_lead_valid) begin
        count_difference = position_count[0] - position_count[1];
        difference = int'($signed(count_difference));
        if (difference > 1) model_lead = 32767;
        else if (difference < -1) model_lead = -32768;
        else
          model_lead = int'(FRAME) * difference + int'(position_beat[0]) - int'(position_beat[1]);
        model_beyond = model_lead > int'(LEAD_LIMIT) || model_lead < -int'(LEAD_LIMIT);
      end

      if (model_beyond && !model_beyond_prev) begin
        model_lead_times.push_back(cycle);
        model_lead_events++;
      end
      model_beyond_prev = model_beyond;

      for (int i = HISTORY - 1; i > 0; i--) begin
        lead_history[i]       = lead_history[i-1];
        lead_valid_history[i] = lead_valid_history[i-1];
      end
      lead_history[0]       = model_lead;
      lead_valid_history[0] = model_lead_valid;

      // the later line is the secondary for a positive lead
      if (model_lead > 0) later_start = start[1];
      else if (model_lead < 0) later_start = start[0];
      else later_start = start[0] || start[1];

      flush = model_locked && (!pair_run || !view_r[0].locked || !view_r[1].locked ||
          view_r[0].flush || view_r[1].flush || model_beyond);

      if (flush) begin
        model_locked  = 1'b0;
        expect_active = 1'b0;
        model_flushes++;
        model_flush_times.push_back(cycle);
      end else if (!model_locked && pair_run && model_lead_valid && !model_beyond &&
                   later_start) begin
        model_locked  = 1'b1;
        expect_active = 1'b1;
        later         = (model_lead > 0 || (model_lead == 0 && start[1])) ? 1 : 0;
        next_index    = view_r[later].index;
        after_flush   = 1'b0;
        lock_frames.push_back(next_index / FRAME);
        model_lock_times.push_back(cycle);
        model_locks++;
        $display("[%0d] model: pair locks on frame %0d, lead %0d", cycle, next_index / FRAME,
                 model_lead);
      end

      // ---------------------------------------------------------------------
      // Checks of the units in the same cycle
      // ---------------------------------------------------------------------
      // both units agree in every cycle
      check(
          dec_beat[0] == dec_beat[1] && dec_first[0] == dec_first[1] &&
            dec_flush[0] == dec_flush[1],
          $sformatf("[%0d] decoder strobes differ between the units", cycle));
      check(
          locked[0] == locked[1] && lead_valid[0] == lead_valid[1] && lead[0] == lead[1] &&
            lead_event[0] == lead_event[1] && flush_event[0] == flush_event[1] &&
            lock_event[0] == lock_event[1],
          $sformatf("[%0d] status differs between the units", cycle));
      check(!(dec_flush[0] && dec_beat[0]), $sformatf("[%0d] beat with a flush", cycle));

      // lead of the pair view LEAD_DELAY cycles before
      text = $sformatf(
          "[%0d] lead %0d valid %0d, model %0d valid %0d",
          cycle,
          lead[0],
          lead_valid[0],
          lead_history[LEAD_DELAY],
          lead_valid_history[LEAD_DELAY]
      );
      check(
          lead_valid[0] == lead_valid_history[LEAD_DELAY] &&
            int'(lead[0]) == lead_history[LEAD_DELAY],
          text);

      // decoder beats in order, both halves, delivered by both lines
      if (dec_beat[0]) begin
        text = $sformatf("[%0d] decoder beat %0d", cycle, next_index);
        check(!after_flush, {text, " after a flush and before the next lock"});
        check(delivered_both(next_index), {text, " not delivered by both lines"});
        if (delivered_both(next_index)) begin
          latency = cycle - both_time(next_index);
          check(latency >= 1 && latency <= LATENCY_MAX, $sformatf(
                "%s after %0d cycles", text, latency));
        end
        check(dec_first[0] == (next_index % FRAME == 0), {text, " first flag wrong"});
        for (int x = 0; x < LINES; x++) begin
          check(dec_llr[x] === decoder_beat(x, next_index), $sformatf(
                "%s of unit %0d is not frame %0d beat %0d",
                text,
                x,
                next_index / FRAME,
                next_index % FRAME
                ));
        end
        beats_checked++;
        next_index++;
      end

      if (expect_active && !overdue_seen && delivered_both(next_index)) begin
        if (cycle > both_time(next_index) + LATENCY_MAX) begin
          check(1'b0, $sformatf("[%0d] beat %0d not delivered", cycle, next_index));
          overdue_seen = 1'b1;
        end
      end

      // events against the model
      if (lock_event[0]) begin
        dut_locks++;
        match_event("LOCK", model_lock_times);
      end
      if (flush_event[0]) begin
        dut_flushes++;
        match_event("FLUSH", model_flush_times);
      end
      if (lead_event[0]) begin
        dut_lead_events++;
        match_event("LEAD", model_lead_times);
      end
      overdue_events("LOCK", model_lock_times);
      overdue_events("FLUSH", model_flush_times);
      overdue_events("LEAD", model_lead_times);
    end
  end

  // a flush of the decoders goes with every flush event
  always @(posedge clk) begin
    if (rst_n && flush_event[0]) begin
      check(dec_flush[0], $sformatf("[%0d] FLUSH event without a decoder flush", cycle));
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Settings change at the falling edge, so the lines, the units and the
  // model take them at the same rising edge.
  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_source(input int unsigned count);
    while (source_count < count) @(negedge clk);
  endtask

  // Hold one line until the primary is lead_value beats ahead on the lines,
  // then check the lead that the model sees two cycles later.
  task automatic hold_line(input int unsigned line, input int lead_value);
    hold[line] = 1'b1;
    while (int'(delivered[0]) - int'(delivered[1]) != lead_value) @(negedge clk);
    hold[line] = 1'b0;
    wait_cycles(4);
    check(model_lead_valid && model_lead == lead_value, $sformatf(
          "[%0d] model lead %0d, wanted %0d", cycle, model_lead, lead_value));
  endtask

  task automatic start_lines();
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    pair_run   = 1'b1;
    source_run = 1'b1;
  endtask

  // stop the source and let every delivered beat through
  task automatic drain();
    int unsigned both;
    source_run = 1'b0;
    wait_cycles(200);
    both = delivered[0] < delivered[1] ? delivered[0] : delivered[1];
    if (expect_active) begin
      check(next_index == both, $sformatf(
            "decoders ended at beat %0d, lines delivered %0d and %0d",
            next_index,
            delivered[0],
            delivered[1]
            ));
    end
  endtask

  task automatic expect_locks(input int unsigned count, input int unsigned frames[4]);
    string seen;
    string wanted;
    seen   = "";
    wanted = "";
    foreach (lock_frames[i]) seen = {seen, $sformatf(" %0d", lock_frames[i])};
    for (int unsigned i = 0; i < count; i++) wanted = {wanted, $sformatf(" %0d", frames[i])};
    check(seen == wanted, $sformatf("pair locked on frames%s, expected%s", seen, wanted));
  endtask

  // primary ahead, lines locked one after the other, gaps on every side
  task automatic run_lock_gaps();
    source_percent   = 90;
    valid_percent[0] = 98;
    valid_percent[1] = 97;
    skew[1]          = 20;
    lock_frame[0]    = 1;
    lock_frame[1]    = 2;
    start_lines();
    wait_source(5 * FRAME + 300);
    drain();
    expect_locks(1, '{2, 0, 0, 0});
    check(dut_flushes == 0 && model_flushes == 0, "no flush");
    check(beats_checked >= 3 * FRAME, $sformatf("%0d beats checked", beats_checked));
  endtask

  // secondary ahead, the primary locked later
  task automatic run_secondary_ahead();
    source_percent   = 90;
    valid_percent[0] = 98;
    valid_percent[1] = 98;
    skew[0]          = 16;
    lock_frame[0]    = 2;
    lock_frame[1]    = 1;
    start_lines();
    wait_source(4 * FRAME + 500);
    drain();
    expect_locks(1, '{2, 0, 0, 0});
    check(dut_flushes == 0 && model_flushes == 0, "no flush");
    check(beats_checked >= 2 * FRAME, $sformatf("%0d beats checked", beats_checked));
  endtask

  // Lead at the limit for a frame, then one beat past it, no lock there,
  // then a lock at the limit. The leading line is the primary for a sign of
  // 1 and the secondary for -1.
  task automatic run_lead_limit(input int sign);
    int unsigned leading;
    int unsigned later;
    leading = sign > 0 ? 0 : 1;
    later   = 1 - leading;
    start_lines();
    wait_source(FRAME + 200);
    expect_locks(1, '{1, 0, 0, 0});
    hold_line(later, sign * int'(LEAD_LIMIT));
    wait_cycles(FRAME);
    check(dut_flushes == 0 && dut_lead_events == 0, $sformatf(
          "lead %0d kept the lock", sign * int'(LEAD_LIMIT)));
    check(lead_valid[0] && int'(lead[0]) == sign * int'(LEAD_LIMIT), $sformatf(
          "lead reads %0d", lead[0]));
    hold_line(later, sign * (int'(LEAD_LIMIT) + 1));
    wait_cycles(20);
    check(dut_flushes == 1 && dut_lead_events == 1 && model_flushes == 1, $sformatf(
          "lead %0d gave %0d flushes and %0d LEAD events",
          sign * (int'(LEAD_LIMIT) + 1),
          dut_flushes,
          dut_lead_events
          ));
    check(int'(lead[0]) == sign * (int'(LEAD_LIMIT) + 1), $sformatf("lead reads %0d", lead[0]));
    wait_cycles(FRAME + 100);
    check(dut_locks == 1, "no lock beyond the limit");
    // The lead comes back to the limit in the cycle in which the later line
    // starts a frame, so the pair locks there while the leads of the cycles
    // before are still beyond it.
    while (line_index[later] % FRAME != 0) @(negedge clk);
    hold[leading] = 1'b1;
    wait_cycles(1);
    hold[leading] = 1'b0;
    wait_cycles(FRAME / 2);
    expect_locks(2, '{1, 4, 0, 0});
    check(dut_locks == 2 && dut_flushes == 1, $sformatf(
          "%0d locks and %0d flushes after the lead came back", dut_locks, dut_flushes));
    wait_cycles(300);
    drain();
    check(beats_checked >= FRAME, $sformatf("%0d beats checked", beats_checked));
  endtask

  // A skew of whole frames and some beats never locks and sets LEAD once.
  task automatic run_skew(input int unsigned line, input int unsigned beats, input int lead_value);
    source_percent   = 90;
    valid_percent[0] = 98;
    valid_percent[1] = 98;
    skew[line]       = beats;
    start_lines();
    wait_source(5 * FRAME + 300);
    drain();
    expect_locks(0, '{0, 0, 0, 0});
    check(dut_locks == 0 && beats_checked == 0, "never locked");
    check(dut_lead_events == 1 && model_lead_events == 1, $sformatf(
          "%0d LEAD events", dut_lead_events));
    check(lead_valid[0] && int'(lead[0]) == lead_value, $sformatf("lead reads %0d", lead[0]));
  endtask

  // loss of lock of one line, a stop of the pair receive direction, then a
  // relock of the earlier line at another position
  task automatic run_flush_relock();
    source_percent   = 90;
    valid_percent[0] = 98;
    valid_percent[1] = 98;
    skew[1]          = 12;
    start_lines();
    wait_source(2 * FRAME + 600);
    lock_frame[1]   = 5;
    loss_request[1] = 1'b1;
    wait_source(5 * FRAME + 400);
    pair_run = 1'b0;
    wait_cycles(30);
    pair_run = 1'b1;
    wait_source(6 * FRAME + 500);
    slip_request[0] = 1'b1;
    wait_source(8 * FRAME + 300);
    drain();
    expect_locks(4, '{1, 5, 6, 7});
    check(dut_flushes == 3 && model_flushes == 3 && dut_lead_events == 0, $sformatf(
          "%0d flushes, %0d LEAD events", dut_flushes, dut_lead_events));
    check(beats_checked >= 3 * FRAME, $sformatf("%0d beats checked", beats_checked));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lock_gaps";
    $display("tb_yf_gang_rx: test %s", test_name);
    case (test_name)
      "lock_gaps":        run_lock_gaps();
      "secondary_ahead":  run_secondary_ahead();
      "lead_limit":       run_lead_limit(1);
      "lead_limit_back":  run_lead_limit(-1);
      "skew_frame":       run_skew(1, FRAME + 10, int'(FRAME) + 10);
      "skew_frames_back": run_skew(0, 2 * FRAME + 5, -32768);
      "flush_relock":     run_flush_relock();
      default:            check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    check(
        model_lock_times.size() == 0 && model_flush_times.size() == 0 &&
          model_lead_times.size() == 0,
        "every model event seen");
    check(
        dut_locks == model_locks && dut_flushes == model_flushes &&
          dut_lead_events == model_lead_events,
        $sformatf(
        "locks %0d/%0d, flushes %0d/%0d, LEAD %0d/%0d",
        dut_locks,
        model_locks,
        dut_flushes,
        model_flushes,
        dut_lead_events,
        model_lead_events
        ));
    $display("tb_yf_gang_rx: %0d cycles, %0d decoder beats, %0d locks, %0d flushes, %0d checks",
             cycle, beats_checked, dut_locks, dut_flushes, checks_run);
    if (checks_failed == 0 && checks_run > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d of %0d checks)", checks_failed, checks_run);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $display("ERROR: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

endmodule
