// =============================================================================
// tb_yf_stc_enc.sv : staircase encoder test against model vectors
// =============================================================================
// Files are those of dv/unit/yf_stc_enc/gen_vectors.py, read from +VECTOR_DIR.

module tb_yf_stc_enc;

  import yf_pkg::*;

  localparam int unsigned PAIR_INFO_W = 2 * STC_INFO_W;
  localparam int unsigned CODED_W = HAM_WORDS * HAM_N;
  localparam int unsigned PAIRS_PER_BLOCK = STC_ROWS / 2;
  // row pairs on each side of a block boundary that are sent back to back
  localparam int unsigned BURST_REACH = 6;
  localparam int unsigned QUIET_CYCLES = 40;

  logic                   clk;
  logic                   rst_n;
  logic                   run;
  logic                   info_valid;
  logic                   info_ready;
  logic [PAIR_INFO_W-1:0] info;
  logic                   coded_valid;
  logic                   coded_ready;
  logic [    CODED_W-1:0] coded;
  logic                   coded_first;

  string                  vector_dir = ".";
  longint                 watchdog_cycles = 100_000;
  int unsigned            valid_gap_percent = 20;
  int unsigned            ready_gap_percent = 20;
  longint                 cycle = 0;
  int unsigned            checks_run = 0;
  int unsigned            checks_failed = 0;

  // expected words of the run in progress and the words taken from it
  logic [    CODED_W-1:0] expected_word  [$];
  bit                     expected_first [$];
  int unsigned            received = 0;
  int unsigned            received_total = 0;
  bit                     burst = 1'b0;
  bit                     stall = 1'b0;
  int unsigned            hold_left = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // DUT
  // ===========================================================================
  yf_stc_enc u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run        (run),
      .i_info_valid (info_valid),
      .o_info_ready (info_ready),
      .i_info       (info),
      .o_coded_valid(coded_valid),
      .i_coded_ready(coded_ready),
      .o_coded      (coded),
      .o_coded_first(coded_first)
  );

  function automatic void check(input bit ok, input string message);
    checks_run++;
    if (!ok) begin
      checks_failed++;
      $display("ERROR: %s", message);
    end
  endfunction

  // ===========================================================================
  // Output side
  // ===========================================================================
  // Ready drops at random and, now and then, for a long hold that fills the
  // spare register and stops the pipeline. It stays high inside a burst.
  always @(posedge clk) begin
    if (rst_n && coded_valid === 1'b1 && coded_ready === 1'b1) begin
      if (received >= expected_word.size()) begin
        check(1'b0, $sformatf("word %0d of the run in cycle %0d is beyond the %0d expected",
                              received, cycle, expected_word.size()));
      end else begin
        check(coded === expected_word[received], $sformatf(
              "word %0d of the run in cycle %0d differs from the model in %0d bits", received, cycle,
              $countones(coded ^ expected_word[received])));
        check(coded_first === expected_first[received], $sformatf(
              "word %0d of the run in cycle %0d: o_coded_first %b, expected %b", received, cycle,
              coded_first, expected_first[received]));
      end
      received <= received + 1;
      received_total <= received_total + 1;
    end

    if (hold_left > 0) hold_left <= hold_left - 1;
    else if (!burst && $urandom_range(0, 299) == 0) hold_left <= $urandom_range(10, 30);
    coded_ready <= !stall && (burst || (hold_left == 0 && $urandom_range(0, 99) >= ready_gap_percent));
  end

  // ===========================================================================
  // Input side
  // ===========================================================================
  // Valid stays high from one row pair to the next unless a gap is drawn,
  // so that no cycle gets two assignments to it.
  task automatic send_pair(input logic [PAIR_INFO_W-1:0] value, input int unsigned index);
    int unsigned place = index % PAIRS_PER_BLOCK;
    burst = index > 0 && (place < BURST_REACH || place >= PAIRS_PER_BLOCK - BURST_REACH);
    if (!burst) begin
      while ($urandom_range(0, 99) < valid_gap_percent) begin
        info_valid <= 1'b0;
        info       <= {(PAIR_INFO_W / 32 + 1) {$urandom()}};
        @(posedge clk);
      end
    end
    info_valid <= 1'b1;
    info       <= value;
    do @(posedge clk); while (info_ready !== 1'b1);
  endtask

  task automatic stop_encoder(input int unsigned cycles);
    run <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Runs
  // ===========================================================================
  task automatic read_expected(input int file);
    int                 count;
    int                 first;
    logic [CODED_W-1:0] word;
    string              kind;
    check($fscanf(file, "%s %d", kind, count) == 2 && kind == "run", "expected file: no run header");
    expected_word.delete();
    expected_first.delete();
    for (int index = 0; index < count; index++) begin
      check($fscanf(file, "%d %h", first, word) == 2, "expected file: short run");
      expected_word.push_back(word);
      expected_first.push_back(first != 0);
    end
  endtask

  task automatic do_run(input int stimulus, input int expected, output bit more);
    int                     count;
    int                     cut;
    int                     sent;
    string                  kind;
    string                  ending;
    logic [PAIR_INFO_W-1:0] pairs [$];
    logic [PAIR_INFO_W-1:0] value;
    longint                 last_word_cycle;

    more = $fscanf(stimulus, "%s %d %s %d", kind, count, ending, cut) == 4;
    if (!more) return;
    check(kind == "run" && (ending == "drain" || ending == "cut" || ending == "reset"),
          "stimulus file: bad run header");
    for (int index = 0; index < count; index++) begin
      check($fscanf(stimulus, "%h", value) == 1, "stimulus file: short run");
      pairs.push_back(value);
    end
    read_expected(expected);
    received = 0;
    sent = ending == "drain" ? count : cut;
    $display("run of %0d row pairs from cycle %0d, %s after %0d, %0d words expected", count, cycle,
             ending, sent, expected_word.size());

    @(posedge clk);
    run <= 1'b1;
    for (int index = 0; index < sent; index++) send_pair(pairs[index], index);
    info_valid <= 1'b0;
    burst = 1'b0;

    // A cut holds the output from its last row pair on, so the last words
    // are still inside the encoder when it stops. The stop comes after the
    // spare register has filled, and the reset while words are still in
    // the stages before it.
    if (ending != "drain") begin
      stall = 1'b1;
      repeat (ending == "cut" ? $urandom_range(8, 12) : $urandom_range(0, 3)) @(posedge clk);
      if (ending == "reset") begin
        rst_n <= 1'b0;
        stop_encoder(2 + $urandom_range(0, 3));
        rst_n <= 1'b1;
        @(posedge clk);
      end else begin
        stop_encoder(2 + $urandom_range(0, 3));
      end
      stall = 1'b0;
      $display("%s in cycle %0d with %0d of %0d words taken", ending, cycle, received,
               expected_word.size());
      return;
    end

    // every complete word, then nothing more
    last_word_cycle = cycle;
    while (received < expected_word.size() && cycle - last_word_cycle < 200) begin
      @(posedge clk);
      if (coded_valid === 1'b1 && coded_ready === 1'b1) last_word_cycle = cycle;
    end
    check(received == expected_word.size(), $sformatf("run ended with %0d of %0d words", received,
                                                      expected_word.size()));
    repeat (QUIET_CYCLES) @(posedge clk);
    check(received == expected_word.size(), $sformatf(
          "%0d words after the %0d expected of the run", received - expected_word.size(),
          expected_word.size()));
    stop_encoder(2 + $urandom_range(0, 3));
  endtask

  // ===========================================================================
  // Stimulus and verdict
  // ===========================================================================
  initial begin
    int stimulus;
    int expected;
    bit more;
    int runs;

    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("VALID_GAP_PCT=%d", valid_gap_percent));
    void'($value$plusargs("READY_GAP_PCT=%d", ready_gap_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    stimulus = $fopen({vector_dir, "/stc_enc_stimulus.txt"}, "r");
    expected = $fopen({vector_dir, "/stc_enc_expected.txt"}, "r");
    if (stimulus == 0 || expected == 0) $fatal(1, "cannot open the vector files in %s", vector_dir);

    rst_n      = 1'b0;
    run        = 1'b0;
    info_valid = 1'b0;
    info       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    runs = 0;
    forever begin
      do_run(stimulus, expected, more);
      if (!more) break;
      runs++;
    end

    check(runs > 0, "no run in the stimulus file");
    $display("%0d runs, %0d words compared, %0d checks, %0d failed, %0d cycles", runs,
             received_total, checks_run, checks_failed, cycle);
    if (checks_run > 0 && checks_failed == 0 && received_total > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("staircase encoder test failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      $display("TEST FAILED");
      $error("watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_outputs_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({coded_valid, info_ready}))
  else check(1'b0, $sformatf("o_coded_valid or o_info_ready unknown in cycle %0d", cycle));

  a_coded_known :
  assert property (@(posedge clk) rst_n && coded_valid |-> !$isunknown({coded, coded_first}))
  else check(1'b0, $sformatf("o_coded or o_coded_first unknown in a valid word in cycle %0d", cycle));

  a_coded_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && run && coded_valid && !coded_ready |=> !run || (coded_valid && $stable({coded, coded_first})))
  else check(1'b0, $sformatf("coded word dropped or changed before its transfer in cycle %0d", cycle));

  // Both flags are registers, so the check starts in the second cycle of a stop.
  a_idle_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run && $past(rst_n && !run) |-> !coded_valid && !info_ready)
  else check(1'b0, $sformatf("o_coded_valid or o_info_ready high while stopped in cycle %0d", cycle));

endmodule
