// =============================================================================
// tb_yf_rxfrm.sv : receive framer test against the framer model
// =============================================================================

module tb_yf_rxfrm;
  import yf_pkg::*;

  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned LANE_LLRS = BRD_LANES * BRD_LANE_BEAT_W;
  localparam int unsigned WORD_INDEX_W = $clog2(HAM_WORDS_PER_FRAME);

  typedef logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] words_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint now;
  longint edges;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                             run;
  config_t                          cfg;
  logic                             line_valid;
  llr_beat_t                        line_llr;
  logic                             loop_valid;
  beat_t                            loop_data;
  logic                             beat;
  logic                             beat_first;
  brd_lane_llr_t                    lane_llr;
  logic                             flush;
  logic          [   HAM_WORDS-1:0] words_valid;
  logic          [WORD_INDEX_W-1:0] words_index;
  words_t                           words_llr;
  logic                             locked;
  logic                             los;
  logic                             lock_event;
  logic                             lock_loss_event;
  logic                             frame_event;

  yf_rxfrm u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_run            (run),
      .i_config         (cfg),
      .i_line_valid     (line_valid),
      .i_line_llr       (line_llr),
      .i_loop_valid     (loop_valid),
      .i_loop_data      (loop_data),
      .o_beat           (beat),
      .o_beat_first     (beat_first),
      .o_lane_llr       (lane_llr),
      .o_flush          (flush),
      .o_words_valid    (words_valid),
      .o_words_index    (words_index),
      .o_words_llr      (words_llr),
      .o_locked         (locked),
      .o_los            (los),
      .o_lock_event     (lock_event),
      .o_lock_loss_event(lock_loss_event),
      .o_frame_event    (frame_event),
      .i_gang           (1'b0),
      .i_secondary      (1'b0)
  );

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;
  int unsigned beats_matched;
  int unsigned optional_skipped;
  int unsigned dropped_at_loss;
  int unsigned frame_events;
  int unsigned first_beats;
  int          los_total;
  bit          staircase;
  int unsigned start_flushes;

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR: cycle %0d: %s", now, message);
  endfunction

  // ===========================================================================
  // Expected beats
  // ===========================================================================
  localparam int unsigned LOOK_AHEAD = 8;

  typedef struct {
    longint        cycle;
    bit            optional;
    bit            first;
    int            lock;
    brd_lane_llr_t llr;
    int            index;
    int            count;
    words_t        words;
  } expected_beat_t;

  expected_beat_t expected_beats[$];
  int unsigned    next_beat;
  longint         beat_latency;
  int             current_lock;

  task automatic load_expected(input string path);
    int             file;
    int             items;
    int             optional;
    int             first;
    expected_beat_t entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      if (staircase) begin
        items = $fscanf(
            file,
            "%d %d %d %d %d %d %h\n",
            entry.cycle,
            optional,
            first,
            entry.lock,
            entry.index,
            entry.count,
            entry.words
        );
        if (items != 7) break;
      end else begin
        items =
            $fscanf(file, "%d %d %d %d %h\n", entry.cycle, optional, first, entry.lock, entry.llr);
        if (items != 5) break;
      end
      entry.optional = optional != 0;
      entry.first = first != 0;
      expected_beats.push_back(entry);
    end
    $fclose(file);
  endtask

  function automatic string llr_difference(input brd_lane_llr_t seen, input brd_lane_llr_t wanted);
    int unsigned count;
    string       text;
    count = 0;
    text  = "";
    for (int l = 0; l < BRD_LANES; l++) begin
      for (int j = 0; j < BRD_LANE_BEAT_W; j++) begin
        if (seen[l][j] !== wanted[l][j]) begin
          if (count == 0)
            text = $sformatf(
                ", first at lane %0d entry %0d: seen %0d, expected %0d",
                l,
                j,
                $signed(
                    seen[l][j]
                ),
                $signed(
                    wanted[l][j]
                )
            );
          count++;
        end
      end
    end
    return $sformatf("%0d of %0d LLRs differ%s", count, LANE_LLRS, text);
  endfunction

  function automatic string words_difference(input int unsigned index);
    int unsigned count;
    string       text;
    count = 0;
    text  = "";
    for (int w = 0; w < expected_beats[index].count; w++) begin
      for (int b = 0; b < HAM_N; b++) begin
        if (words_llr[w][b] !== expected_beats[index].words[w][b]) begin
          if (count == 0)
            text = $sformatf(
                ", first at slot %0d LLR %0d: seen %0d, expected %0d",
                w,
                b,
                $signed(
                    words_llr[w][b]
                ),
                $signed(
                    expected_beats[index].words[w][b]
                )
            );
          count++;
        end
      end
    end
    return $sformatf(
        "index %0d expected %0d, valid %b for %0d codewords, %0d LLRs differ%s",
        words_index,
        expected_beats[index].index,
        words_valid,
        expected_beats[index].count,
        count,
        text
    );
  endfunction

  // Only the LLRs of the valid slots are compared.
  function automatic bit words_match(input int unsigned index);
    if (words_valid !== HAM_WORDS'((1 << expected_beats[index].count) - 1)) return 0;
    if (words_index !== WORD_INDEX_W'(expected_beats[index].index)) return 0;
    for (int w = 0; w < expected_beats[index].count; w++) begin
      if (words_llr[w] !== expected_beats[index].words[w]) return 0;
    end
    return 1;
  endfunction

  function automatic bit beat_matches(input int unsigned index);
    if (now - expected_beats[index].cycle != beat_latency) return 0;
    if (staircase) return words_match(index);
    return beat_first === expected_beats[index].first && lane_llr === expected_beats[index].llr;
  endfunction

  // A beat that matches none of the next few expected beats is reported
  // against the first of them. A match further on reports the required
  // beats in between as missing.
  task automatic take_beat();
    int unsigned index;
    checks++;
    if (next_beat >= expected_beats.size()) begin
      fail("o_beat with no frame beat left in the model output");
      return;
    end
    if (beat_latency < 0) begin
      while (next_beat < expected_beats.size() && expected_beats[next_beat].optional) next_beat++;
      beat_latency = now - expected_beats[next_beat].cycle;
      $display("frame beat latency %0d cycles from the completing line beat", beat_latency);
    end
    for (
        index = next_beat; index < expected_beats.size() && index < next_beat + LOOK_AHEAD; index++
    ) begin
      if (beat_matches(index)) break;
    end
    if (index < expected_beats.size() && index < next_beat + LOOK_AHEAD) begin
      for (int unsigned skipped = next_beat; skipped < index; skipped++) begin
        if (expected_beats[skipped].optional) optional_skipped++;
        else
          fail($sformatf(
               "frame beat of line cycle %0d (first %b) missing, due at cycle %0d",
               expected_beats[skipped].cycle,
               expected_beats[skipped].first,
               expected_beats[skipped].cycle + beat_latency
               ));
      end
      beats_matched++;
      first_beats += int'(expected_beats[index].first);
      current_lock = expected_beats[index].lock;
      next_beat = index + 1;
    end else begin
      fail($sformatf(
           "%s: expected beat of line cycle %0d at latency %0d, seen at latency %0d, first %b expected %b, %s",
           staircase ? "o_words_valid" : "o_beat",
           expected_beats[next_beat].cycle,
           beat_latency,
           now - expected_beats[next_beat].cycle,
           staircase ? words_index == '0 : beat_first,
           expected_beats[next_beat].first,
           staircase ? words_difference(
               next_beat
           ) : llr_difference(
               lane_llr, expected_beats[next_beat].llr
           )
           ));
      next_beat++;
    end
  endtask

  // A loss ends the lock at o_flush. Every beat of it due before the flush
  // must have been presented, and the later ones are dropped.
  task automatic drop_old_lock();
    while (next_beat < expected_beats.size() && expected_beats[next_beat].lock == current_lock)
    begin
      checks++;
      if (expected_beats[next_beat].cycle + beat_latency < now)
        fail($sformatf(
             "frame beat of line cycle %0d due in cycle %0d, before the loss, missing",
             expected_beats[next_beat].cycle,
             expected_beats[next_beat].cycle + beat_latency
             ));
      else dropped_at_loss++;
      next_beat++;
    end
  endtask

  // ===========================================================================
  // Expected events
  // ===========================================================================
  typedef struct {
    longint cycle;
    string  cause;
  } event_t;

  event_t event_queue  [string] [$];
  longint event_latency[string];
  int     event_seen   [string];

  task automatic load_events(input string path);
    int     file;
    int     items;
    string  kind;
    string  cause;
    longint at;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      items = $fscanf(file, "%s %d %s\n", kind, at, cause);
      if (items != 3) break;
      event_queue[kind].push_back('{at, cause});
    end
    $fclose(file);
  endtask

  // A loss of lock and its replacement are both decided by a FAW check, so
  // they share one latency.
  function automatic string latency_class(input string kind, input string cause);
    if (kind == "lock") return kind;
    if (kind == "los_loss") return {"loss_", cause};
    if (cause == "replace") return {kind, "_faw"};
    return {kind, "_", cause};
  endfunction

  function automatic int pending(input string kind);
    return event_queue.exists(kind) ? event_queue[kind].size() : 0;
  endfunction

  task automatic take_event(input string kind);
    event_t expected;
    string  key;
    longint latency;
    checks++;
    event_seen[kind] = event_seen.exists(kind) ? event_seen[kind] + 1 : 1;
    if (kind == "loss" && pending(
            "los_loss"
        ) > 0 && (pending(
            "loss"
        ) == 0 || event_queue["los_loss"][0].cycle < event_queue["loss"][0].cycle))
      kind = "los_loss";
    if (!event_queue.exists(kind) || event_queue[kind].size() == 0) begin
      fail($sformatf("unexpected %s", kind));
      return;
    end
    expected = event_queue[kind].pop_front();
    if (kind == "flush" && expected.cause != "stop") drop_old_lock();
    key = latency_class(kind, expected.cause);
    latency = now - expected.cycle;
    if (!event_latency.exists(key)) begin
      event_latency[key] = latency;
      $display("%s latency %0d cycles (cycle %0d)", key, latency, now);
      if (latency <= 0) fail($sformatf("%s before the input that decides it", key));
    end else if (latency != event_latency[key]) begin
      fail($sformatf(
           "%s of line cycle %0d at latency %0d, earlier %0d",
           key,
           expected.cycle,
           latency,
           event_latency[key]
           ));
    end
  endtask

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  logic los_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      los_q <= 1'b0;
    end else begin
      los_q <= los;
      if ($isunknown(
              {beat, flush, locked, los, lock_event, lock_loss_event, frame_event, words_valid}
          ))
        fail("unknown value on a control output");
      if (staircase && beat === 1'b1) fail("o_beat in staircase mode");
      if (!staircase && words_valid !== '0) fail("o_words_valid in braided mode");
      if (words_valid !== '0) begin
        if ($isunknown(words_index)) fail("unknown o_words_index");
        if (locked !== 1'b1) fail("o_words_valid while o_locked is low");
        if (flush === 1'b1) fail("o_words_valid and o_flush in one cycle");
        if (now < 0) fail("o_words_valid before the stimulus");
        else take_beat();
      end
      if (beat === 1'b1) begin
        if ($isunknown({beat_first, lane_llr})) fail("unknown o_beat_first or o_lane_llr");
        if (locked !== 1'b1) fail("o_beat while o_locked is low");
        if (flush === 1'b1) fail("o_beat and o_flush in one cycle");
        if (now < 0) fail("o_beat before the stimulus");
        else take_beat();
      end
      if (lock_event === 1'b1) take_event("lock");
      if (lock_loss_event === 1'b1) take_event("loss");
      if (los === 1'b1 && los_q !== 1'b1) take_event("los");
      // The mode is set with the reset, and the framer takes it one cycle
      // later as a change with its flush.
      if (flush === 1'b1 && staircase && now < 0) start_flushes++;
      else if (flush === 1'b1) take_event("flush");
      if (frame_event === 1'b1) frame_events++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic llr_beat_t random_llr_beat();
    llr_beat_t value;
    for (int word = 0; word < $bits(llr_beat_t) / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  initial begin
    string     dir;
    int        config_file;
    int        stim_file;
    int        items;
    int        lock_count;
    int        loss_count;
    int        faw_tolerance;
    int        pilot_window;
    int        pilot_threshold;
    int        los_timeout;
    int        loopback;
    int        mode;
    int        modes_file;
    longint    mode_change;
    longint    mode_changes    [$];
    longint    stim_cycles;
    int        stim_run;
    int        stim_valid;
    llr_beat_t stim_llr;
    beat_t     stim_bits;

    checks = 0;
    errors = 0;
    start_flushes = 0;
    beats_matched = 0;
    optional_skipped = 0;
    dropped_at_loss = 0;
    current_lock = -1;
    frame_events = 0;
    first_beats = 0;
    beat_latency = -1;
    next_beat = 0;
    now = -1;
    rst_n = 1'b0;
    run = 1'b0;
    cfg = '0;
    line_valid = 1'b0;
    line_llr = '0;
    loop_valid = 1'b0;
    loop_data = '0;

    if (!$value$plusargs("VECTOR_DIR=%s", dir)) dir = ".";
    config_file = $fopen({dir, "/config.txt"}, "r");
    if (config_file == 0) $fatal(1, "cannot open %s/config.txt", dir);
    items = $fscanf(
        config_file,
        "%d %d %d %d %d %d %d %d %d",
        lock_count,
        loss_count,
        faw_tolerance,
        pilot_window,
        pilot_threshold,
        los_timeout,
        loopback,
        stim_cycles,
        mode
    );
    if (items != 9) $fatal(1, "config.txt holds %0d fields, expected 9", items);
    staircase = mode != 0;
    $fclose(config_file);
    watchdog_limit      = stim_cycles + DRAIN_CYCLES + 1000;

    cfg.mode            = staircase ? MODE_STAIRCASE : MODE_BRAIDED;
    cfg.rx_enable       = 1'b1;
    cfg.loopback        = loopback != 0;
    cfg.lock_count      = LOCK_COUNT_W'(lock_count);
    cfg.loss_count      = LOSS_COUNT_W'(loss_count);
    cfg.faw_tolerance   = FAW_TOLERANCE_W'(faw_tolerance);
    cfg.pilot_window    = PILOT_WINDOW_W'(pilot_window);
    cfg.pilot_threshold = PILOT_THRESHOLD_W'(pilot_threshold);
    cfg.los_timeout     = LOS_TIMEOUT_W'(los_timeout);
    cfg.ext_scale       = {5'd12, 5'd10, 5'd8};

    load_expected({dir, "/expect_beats.hex"});
    load_events({dir, "/expect_events.txt"});
    los_total  = pending("los_loss");
    // cycles in which CTRL.MODE changes, taken as the first cycle of the new
    // value on i_config
    modes_file = $fopen({dir, "/modes.txt"}, "r");
    if (modes_file != 0) begin
      while ($fscanf(modes_file, "%d", mode_change) == 1) mode_changes.push_back(mode_change);
      $fclose(modes_file);
    end
    stim_file = $fopen({dir, "/stim.hex"}, "r");
    if (stim_file == 0) $fatal(1, "cannot open %s/stim.hex", dir);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // one record per cycle, the LLRs only with valid; the unused input
    // carries random values that the framer must ignore
    for (longint c = 0; c < stim_cycles; c++) begin
      items = $fscanf(stim_file, "%d %d", stim_run, stim_valid);
      if (items != 2) $fatal(1, "stim.hex ends at cycle %0d of %0d", c, stim_cycles);
      if (stim_valid != 0) begin
        if (loopback != 0) items = $fscanf(stim_file, "%h", stim_bits);
        else items = $fscanf(stim_file, "%h", stim_llr);
        if (items != 1) $fatal(1, "stim.hex has no beat in cycle %0d", c);
      end
      now <= c;
      run <= stim_run[0];
      if (mode_changes.size() > 0 && mode_changes[0] == c) begin
        void'(mode_changes.pop_front());
        cfg.mode <= cfg.mode == MODE_STAIRCASE ? MODE_BRAIDED : MODE_STAIRCASE;
      end
      if (loopback != 0) begin
        loop_valid <= stim_valid[0];
        loop_data  <= stim_valid != 0 ? stim_bits : beat_t'(random_llr_beat());
        line_valid <= 1'($urandom());
        line_llr   <= random_llr_beat();
      end else begin
        line_valid <= stim_valid[0];
        line_llr   <= stim_valid != 0 ? stim_llr : random_llr_beat();
        loop_valid <= 1'($urandom());
        loop_data  <= beat_t'(random_llr_beat());
      end
      @(posedge clk);
    end
    $fclose(stim_file);

    run <= 1'b0;
    line_valid <= 1'b0;
    loop_valid <= 1'b0;
    for (int c = 0; c < DRAIN_CYCLES; c++) begin
      now <= now + 1;
      @(posedge clk);
    end

    // verdict
    while (next_beat < expected_beats.size() && expected_beats[next_beat].optional) begin
      optional_skipped++;
      next_beat++;
    end
    checks++;
    if (next_beat < expected_beats.size())
      fail($sformatf(
           "%0d frame beats never left, first of line cycle %0d",
           expected_beats.size() - next_beat,
           expected_beats[next_beat].cycle
           ));
    if (staircase) begin
      checks++;
      if (start_flushes != 1)
        fail($sformatf("%0d flushes before the stimulus, the mode change gives 1", start_flushes));
    end
    foreach (event_queue[kind]) begin
      checks++;
      if (kind == "los_loss") begin
        if (event_queue[kind].size() != 0 && event_queue[kind].size() != los_total)
          fail($sformatf(
               "o_lock_loss_event came with %0d of %0d LOS",
               los_total - event_queue[kind].size(),
               los_total
               ));
        else if (los_total > 0)
          $display(
              "o_lock_loss_event %s with LOS",
              event_queue[kind].size() == 0 ? "comes" : "never comes"
          );
      end else if (event_queue[kind].size() != 0) begin
        fail($sformatf(
             "%0d %s event(s) missing, first of line cycle %0d",
             event_queue[kind].size(),
             kind,
             event_queue[kind][0].cycle
             ));
      end
    end
    $display(
        "%0d frame beats matched, %0d optional beats not sent, %0d dropped at a loss, %0d checks",
        beats_matched, optional_skipped, dropped_at_loss, checks);
    foreach (event_seen[kind]) $display("%0d %s event(s)", event_seen[kind], kind);
    $display("o_frame_event pulsed %0d times for %0d first beats (not checked, no rule given)",
             frame_events, first_beats);
    if (errors == 0 && beats_matched > 0 && event_seen.exists("lock")) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d frame beats matched", errors, beats_matched);
    end
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (watchdog_limit > 0 && edges > watchdog_limit) begin
        $display("TEST FAILED");
        $error("watchdog expired after %0d cycles", edges);
        $finish;
      end
    end
  end

endmodule
