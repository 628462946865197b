// =============================================================================
// tb_yf_egress_stc.sv : staircase egress against generated host beats
// =============================================================================

module tb_yf_egress_stc;
  import yf_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int unsigned DRAIN_CYCLES = 400;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                run = 1'b0;
  logic                flush = 1'b0;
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
      .i_row_valid        (1'b0),
      .i_row_first        (1'b0),
      .i_row_info         ('0),
      .i_row_fail         (1'b0),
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
    file = $fopen({vector_dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expected.txt", vector_dir);
    while ($fscanf(file, "%d %h", fail, data) == 2) begin
      expected_fail.push_back(fail[0]);
      expected_data.push_back(data);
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
  // Tile row stream
  // ===========================================================================
  task automatic idle(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Inputs change on the falling edge, one record after the other.
  task automatic settle(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drive_stream();
    int             file;
    string          op;
    int             gap;
    int             arg;
    int             first;
    int             block_fail;
    int             row_fail;
    stc_tile_info_t info;

    file = $fopen({vector_dir, "/tiles.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/tiles.txt", vector_dir);
    @(negedge clk);
    while ($fscanf(file, "%s %d %d %d %d %h %h", op, gap, arg, first, block_fail, row_fail, info)
           == 7) begin
      settle(gap);
      case (op)
        "T": begin
          tile_valid      = 1'b1;
          tile_first      = first[0];
          tile_block_fail = block_fail[0];
          tile_row_fail   = row_fail[STC_TILE-1:0];
          tile_info       = info;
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
          settle(arg);
          run = 1'b1;
          settle(1);
        end
        default: $fatal(1, "unknown record '%s'", op);
      endcase
    end
    $fclose(file);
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
    capture = $fopen("received.txt", "w");

    idle(3);
    rst_n <= 1'b1;
    run   <= 1'b1;
    idle(2);
    drive_stream();

    draining = 1'b1;
    idle(DRAIN_CYCLES);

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
