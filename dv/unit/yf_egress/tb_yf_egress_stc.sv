// =============================================================================
// tb_yf_egress_stc.sv : staircase egress against generated host beats
// =============================================================================

module tb_yf_egress_stc;
  import yf_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int unsigned DRAIN_CYCLES = 400;

  // The decoder hands a tile row over 5 cycles after the frame beat at its
  // inputs, and the testbench drives the frame beat that far ahead.
  localparam int unsigned TILE_BEAT_DELAY = 5;

  // frame beats after the tile row tried for the latency
  localparam int unsigned LATENCY_BEATS = 32;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                run = 1'b0;
  logic                flush = 1'b0;
  logic [HAM_WORDS-1:0] words_valid = '0;
  logic                tile_valid = 1'b0;
  logic                tile_first = 1'b0;
  stc_tile_info_t      tile_info = '0;
  logic [STC_TILE-1:0] tile_row_fail = '0;
  logic                tile_block_fail = 1'b0;
  logic                rx_tvalid;
  logic                rx_tready = 1'b1;
  beat_t               rx_tdata;
  logic                rx_tuser;
  logic                drop_event;
  logic                failed_beat_event;

  always #5 clk = ~clk;

  yf_egress u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_run              (run),
      .i_flush            (flush),
      .i_count_clear      (1'b0),
      .i_row_valid        (1'b0),
      .i_row_first        (1'b0),
      .i_row_info         ('0),
      .i_row_fail         (1'b0),
      .i_words_valid      (words_valid),
      .i_tile_valid       (tile_valid),
      .i_tile_first       (tile_first),
      .i_tile_info        (tile_info),
      .i_tile_row_fail    (tile_row_fail),
      .i_tile_block_fail  (tile_block_fail),
      .o_rx_tvalid        (rx_tvalid),
      .i_rx_tready        (rx_tready),
      .o_rx_tdata         (rx_tdata),
      .o_rx_tuser         (rx_tuser),
      .o_drop_event       (drop_event),
      .o_failed_beat_event(failed_beat_event)
  );

  // ===========================================================================
  // Expected host beats
  // ===========================================================================
  string vector_dir = ".";
  int    ready_percent = 100;
  int    watchdog = 200000;
  bit    expected_fail[$];
  beat_t expected_data[$];
  int    expected_position[$];
  int    expected_beat[$];
  int    received = 0;
  int    flagged = 0;
  int    failed_events = 0;
  int    errors = 0;
  int    cycle = 0;
  int    capture = 0;
  int    full_cycles = 0;
  int    full_min = 0;
  int    first_tile_cycle = -1;
  int    first_beat_cycle = -1;

  task automatic load_expected();
    int    file;
    int    fail;
    beat_t data;
    int    position;
    int    beat;
    file = $fopen({vector_dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expected.txt", vector_dir);
    while ($fscanf(file, "%d %h %d %d", fail, data, position, beat) == 4) begin
      expected_fail.push_back(fail[0]);
      expected_data.push_back(data);
      expected_position.push_back(position);
      expected_beat.push_back(beat);
    end
    $fclose(file);
    $display("%0d host beats expected", expected_data.size());
  endtask

  // ===========================================================================
  // Host side
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $error("watchdog: no end after %0d cycles", watchdog);
      $finish;
    end

    if (rst_n && drop_event) begin
      $error("host beat dropped in cycle %0d", cycle);
      errors++;
    end
    if (rst_n && failed_beat_event) failed_events++;
    if (rst_n && u_dut.u_stc.queued_r == 2) full_cycles++;
    if (rst_n && tile_valid && first_tile_cycle < 0) first_tile_cycle = cycle;
    if (rst_n && rx_tvalid && first_beat_cycle < 0) first_beat_cycle = cycle;

    if (rst_n && rx_tvalid && rx_tready) begin
      if (received >= expected_data.size()) begin
        $error("host beat %0d beyond the %0d expected", received, expected_data.size());
        errors++;
      end else begin
        if (rx_tdata !== expected_data[received]) begin
          if (errors < 10) $error("host beat %0d: data differs", received);
          errors++;
        end
        if (rx_tuser !== expected_fail[received]) begin
          if (errors < 10)
            $error("host beat %0d: flag %b, expected %b", received, rx_tuser,
                   expected_fail[received]);
          errors++;
        end
      end
      if (received < expected_data.size() && expected_position[received] >= 0) begin
        time_host_beat(expected_position[received], expected_beat[received], cycle - stream_start);
      end
      $fdisplay(capture, "%0d %0d %h", cycle, rx_tuser, rx_tdata);
      received++;
      if (rx_tuser === 1'b1) flagged++;
    end
  end

  bit draining = 1'b0;

  always @(negedge clk) begin
    rx_tready <= draining || ($urandom_range(0, 99) < ready_percent);
  end

  // ===========================================================================
  // Frame beats
  // ===========================================================================
  // The records are read ahead, so that the frame beat of every stream cycle
  // is known before the tile row of that beat is driven. Idle cycles and tile
  // rows are frame beats, flush, stop and gap cycles are not, and the line
  // runs on without gaps after the last record.
  typedef struct {
    string          op;
    int             gap;
    int             arg;
    int             first;
    int             block_fail;
    int             row_fail;
    stc_tile_info_t info;
  } record_t;

  record_t records[$];
  bit      beat_at[$];
  int      beat_cycle[$];
  int      stream_cycle = 0;
  int      stream_start = -1;

  task automatic load_records();
    int      file;
    record_t record;
    file = $fopen({vector_dir, "/tiles.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/tiles.txt", vector_dir);
    while ($fscanf(file, "%s %d %d %d %d %h %h", record.op, record.gap, record.arg, record.first,
                   record.block_fail, record.row_fail, record.info) == 7) begin
      records.push_back(record);
      repeat (record.gap) beat_at.push_back(1'b1);
      case (record.op)
        "T": beat_at.push_back(1'b1);
        "F": beat_at.push_back(1'b0);
        "S": repeat (record.arg + 1) beat_at.push_back(1'b0);
        "G": repeat (record.arg) beat_at.push_back(1'b0);
        default: $fatal(1, "unknown record '%s'", record.op);
      endcase
    end
    $fclose(file);
    repeat (DRAIN_CYCLES + TILE_BEAT_DELAY) beat_at.push_back(1'b1);
    foreach (beat_at[c]) begin
      if (beat_at[c]) beat_cycle.push_back(c);
    end
  endtask

  function automatic bit beat_in(int stream_at);
    return stream_at >= 0 && stream_at < beat_at.size() && beat_at[stream_at];
  endfunction

  // ===========================================================================
  // Latency per host beat position
  // ===========================================================================
  // A host beat must leave D frame beats after the beat of the tile row that
  // completes it, plus a number of cycles that depends on its position alone.
  // D is one number for every position. Each D up to LATENCY_BEATS is tried,
  // and it holds when no host beat leaves ahead of its frame beat and every
  // position seen in two frames or more keeps its cycles.
  int timed_position[$];
  int timed_beat[$];
  int timed_cycle[$];

  task automatic time_host_beat(int position, int arrival_beat, int stream_at);
    timed_position.push_back(position);
    timed_beat.push_back(arrival_beat);
    timed_cycle.push_back(stream_at);
  endtask

  task automatic report_latency();
    int    seen      [int];
    int    cycles_min[int];
    int    cycles_max[int];
    int    checked;
    int    varied;
    int    best_varied;
    int    best_beats;
    int    best_checked;
    int    best_low;
    int    best_high;
    int    low;
    int    high;
    bit    early;
    string offsets;
    if (timed_position.size() == 0) return;
    best_varied = 1 << 30;
    best_beats  = -1;
    offsets     = "";
    for (int beats = 0; beats < LATENCY_BEATS; beats++) begin
      seen.delete();
      cycles_min.delete();
      cycles_max.delete();
      early = 1'b0;
      foreach (timed_position[n]) begin
        int p;
        int cycles;
        p = timed_position[n];
        if (timed_beat[n] + beats >= beat_cycle.size()) begin
          early = 1'b1;
          break;
        end
        cycles = timed_cycle[n] - beat_cycle[timed_beat[n]+beats];
        if (cycles < 0) begin
          early = 1'b1;
          break;
        end
        if (!seen.exists(p)) begin
          seen[p]       = 0;
          cycles_min[p] = cycles;
          cycles_max[p] = cycles;
        end
        if (cycles < cycles_min[p]) cycles_min[p] = cycles;
        if (cycles > cycles_max[p]) cycles_max[p] = cycles;
        seen[p]++;
      end
      if (early) break;
      checked = 0;
      varied  = 0;
      low     = 1 << 30;
      high    = 0;
      foreach (seen[p]) begin
        if (seen[p] < 2) continue;
        checked++;
        if (cycles_max[p] != cycles_min[p]) begin
          if (beats == 0 && varied < 10) begin
            $display("host beat position %0d: %0d to %0d cycles after its tile row frame beat", p,
                     cycles_min[p], cycles_max[p]);
          end
          varied++;
        end
        if (cycles_min[p] < low) low = cycles_min[p];
        if (cycles_max[p] > high) high = cycles_max[p];
      end
      if (checked == 0) begin
        $error("no host beat position was timed twice");
        errors++;
        return;
      end
      if (varied == 0) offsets = {offsets, $sformatf(" %0d", beats)};
      if (varied < best_varied) begin
        best_varied  = varied;
        best_beats   = beats;
        best_checked = checked;
        best_low     = low;
        best_high    = high;
      end
    end
    $display("%0d host beat positions timed in two frames or more, %0d vary at %0d frame beats",
             best_checked, best_varied, best_beats);
    $display("cycles from that frame beat to the host beat: %0d to %0d", best_low, best_high);
    $display("frame beats after the tile row that give every position fixed cycles:%s", offsets);
    if (best_varied != 0) begin
      $error("no number of frame beats gives every host beat position a fixed latency, %0d %s %0d",
             best_varied, "positions vary at", best_beats);
      errors++;
    end
  endtask

  // ===========================================================================
  // Tile row stream
  // ===========================================================================
  // Inputs change on the falling edge, one record after the other. The frame
  // beat of a cycle is driven TILE_BEAT_DELAY cycles ahead of it.
  task automatic next_cycle();
    @(negedge clk);
    stream_cycle++;
    words_valid = beat_in(stream_cycle + TILE_BEAT_DELAY) ? '1 : '0;
  endtask

  task automatic settle(input int count);
    repeat (count) next_cycle();
  endtask

  task automatic idle(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drive_stream();
    @(negedge clk);
    stream_start = cycle;
    stream_cycle = 0;
    words_valid  = beat_in(TILE_BEAT_DELAY) ? '1 : '0;
    foreach (records[r]) begin
      settle(records[r].gap);
      case (records[r].op)
        "T": begin
          tile_valid      = 1'b1;
          tile_first      = records[r].first[0];
          tile_block_fail = records[r].block_fail[0];
          tile_row_fail   = records[r].row_fail[STC_TILE-1:0];
          tile_info       = records[r].info;
          settle(1);
          tile_valid      = 1'b0;
          tile_first      = 1'bx;
          tile_block_fail = 1'bx;
          tile_row_fail   = 'x;
          tile_info       = 'x;
        end
        "F": begin
          flush = 1'b1;
          settle(1);
          flush = 1'b0;
        end
        "S": begin
          run = 1'b0;
          settle(records[r].arg);
          run = 1'b1;
          settle(1);
        end
        "G": settle(records[r].arg);
        default: $fatal(1, "unknown record '%s'", records[r].op);
      endcase
    end
  endtask

  // frame beats go on while the FIFO drains
  task automatic drain(input int count);
    settle(count);
  endtask

  // ===========================================================================
  // Run and verdict
  // ===========================================================================
  initial begin
    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("READY_PCT=%d", ready_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("FULL_MIN=%d", full_min));
    load_expected();
    load_records();
    capture = $fopen("received.txt", "w");

    idle(3);
    rst_n <= 1'b1;
    run   <= 1'b1;
    idle(2);
    drive_stream();

    draining = 1'b1;
    drain(DRAIN_CYCLES);

    $display("%0d host beats received, %0d flagged, %0d failed beat events", received, flagged,
             failed_events);
    if (received != expected_data.size()) begin
      $error("%0d host beats received, %0d expected", received, expected_data.size());
      errors++;
    end
    $display("%0d cycles with two tile rows waiting behind the stream", full_cycles);
    $display("first host beat valid %0d cycles after the first tile row",
             first_beat_cycle - first_tile_cycle);
    if (full_cycles < full_min) begin
      $error("tile row queue full in %0d cycles, at least %0d expected", full_cycles, full_min);
      errors++;
    end
    report_latency();
    if (failed_events != flagged) begin
      $error("%0d failed beat events for %0d flagged host beats", failed_events, flagged);
      errors++;
    end
    if (errors == 0 && received > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
