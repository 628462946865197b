// =============================================================================
// tb_yf_egress_gearbox.sv : row pairs that arrive after a stop or a flush
// =============================================================================

module tb_yf_egress_gearbox;
  import yf_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  // A row pair of 3552 bits completes three host beats from an empty fill.
  localparam int unsigned FIRST_ROW_BEATS = 3;
  localparam int unsigned WATCHDOG = 2000;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          run = 1'b0;
  logic          flush = 1'b0;
  logic          row_valid = 1'b0;
  logic          row_first = 1'b0;
  logic          row_fail = 1'b0;
  brd_row_info_t row_info = '0;
  logic          beat_valid;
  logic          beat_first;
  beat_t         beat_data;
  logic          beat_fail;

  int            cycle = 0;
  int            beats = 0;
  int            errors = 0;

  always #5 clk = ~clk;

  yf_egress_gearbox u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_run       (run),
      .i_flush     (flush),
      .i_row_valid (row_valid),
      .i_row_first (row_first),
      .i_row_info  (row_info),
      .i_row_fail  (row_fail),
      .o_beat_valid(beat_valid),
      .o_beat_first(beat_first),
      .o_beat_data (beat_data),
      .o_beat_fail (beat_fail)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (beat_valid) begin
      beats <= beats + 1;
    end
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  // ===========================================================================
  // Tasks
  // ===========================================================================
  task automatic idle(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_row(input bit first);
    row_valid <= 1'b1;
    row_first <= first;
    row_info  <= {$urandom, $urandom, $urandom, $urandom};
    @(posedge clk);
    row_valid <= 1'b0;
    row_first <= 1'b0;
  endtask

  task automatic expect_beats(input string what, input int expected);
    idle(12);
    if (beats != expected) begin
      $error("%s: %0d host beats, expected %0d", what, beats, expected);
      errors++;
    end else begin
      $display("%s: %0d host beats", what, beats);
    end
    beats = 0;
  endtask

  // every case begins with a flush and a new lock
  task automatic start_lock();
    flush <= 1'b1;
    idle(1);
    flush <= 1'b0;
    idle(20);
    send_row(1'b1);
    idle(8);
    send_row(1'b0);
    idle(8);
    send_row(1'b0);
    idle(8);
    beats = 0;
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  // A stop of two cycles, with a row pair of the old lock that the decoder
  // hands over after the start, must deliver nothing.
  task automatic case_short_stop(input int late);
    start_lock();
    run <= 1'b0;
    idle(2);
    run   <= 1'b1;
    flush <= 1'b1;
    idle(1);
    flush <= 1'b0;
    idle(late);
    send_row(1'b1);
    expect_beats($sformatf("row pair %0d cycles after a short stop", late + 1), 0);
  endtask

  // A row pair that left the decoder before a flush is complete and is
  // delivered, and the next lock then starts a frame of its own.
  task automatic case_late_after_flush(input int late);
    start_lock();
    flush <= 1'b1;
    idle(1);
    flush <= 1'b0;
    idle(late);
    send_row(1'b1);
    expect_beats($sformatf("first row pair %0d cycles after a flush", late), FIRST_ROW_BEATS);
    idle(200);
    send_row(1'b1);
    expect_beats("first row pair of the next lock", FIRST_ROW_BEATS);
  endtask

  initial begin
    idle(3);
    rst_n <= 1'b1;
    run   <= 1'b1;
    idle(2);

    for (int late = 0; late < 4; late++) begin
      case_short_stop(late);
    end
    for (int late = 0; late < 4; late++) begin
      case_late_after_flush(late);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
