// =============================================================================
// tb_yf_stc_dec.sv : staircase decoder test against block model vectors
// =============================================================================
// Files are those written by gen_vectors.py in the same folder, read from
// +VECTOR_DIR.

module tb_yf_stc_dec;

  import yf_pkg::*;

  // A tile row leaves in the fifth cycle after the cycle that presents the
  // frame beat of its read: codeword register, D and G read, then three
  // egress stages.
  localparam int unsigned HANDOVER_CYCLES = 5;
  localparam int unsigned DRAIN_CYCLES = 64;

  typedef logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] words_llr_t;

  logic                                clk;
  logic                                rst_n;
  logic           [       HAM_WORDS-1:0] words_valid;
  logic           [HAM_WORD_INDEX_W-1:0] words_index;
  words_llr_t                          words_llr;
  logic                                flush;
  logic                                tile_valid;
  logic                                tile_first;
  stc_tile_info_t                      tile_info;
  logic           [        STC_TILE-1:0] tile_row_fail;
  logic                                tile_block_fail;
  logic           [STC_TILE_COUNT_W-1:0] tile_ones;
  logic           [STC_TILE_COUNT_W-1:0] tile_zeros;
  logic           [ STC_TILE_FAIL_W-1:0] tile_uncorrectable;

  string                               vector_dir = ".";
  longint                              watchdog_cycles = 4_000_000;
  int unsigned                         gap_percent = 0;
  longint                              cycle = 0;
  int                                  lock = -1;
  int                                  lock_beat = 0;
  int                                  beats_driven = 0;
  int                                  compared = 0;
  int                                  flagged_rows = 0;
  int                                  corrected = 0;
  int                                  errors = 0;
  int                                  expected_fd;
  longint                              first_min = -1;
  longint                              first_max = -1;
  longint                              last_min = -1;
  longint                              last_max = -1;

  // cycle in which each beat of a lock was driven, keyed by lock and beat
  longint                              beat_cycle[longint];
  bit                                  stimulus_done = 1'b0;

  // lock and lock beat driven in each of the last cycles, -1 for none
  int                                  history_lock[HANDOVER_CYCLES+1];
  int                                  history_beat[HANDOVER_CYCLES+1];
  int                                  driven_lock = -1;
  int                                  driven_beat = -1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  yf_stc_dec u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_words_valid       (words_valid),
      .i_words_index       (words_index),
      .i_words_llr         (words_llr),
      .i_flush             (flush),
      .o_tile_valid        (tile_valid),
      .o_tile_first        (tile_first),
      .o_tile_info         (tile_info),
      .o_tile_row_fail     (tile_row_fail),
      .o_tile_block_fail   (tile_block_fail),
      .o_tile_ones         (tile_ones),
      .o_tile_zeros        (tile_zeros),
      .o_tile_uncorrectable(tile_uncorrectable)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("TEST FAILED: watchdog, no end after %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic idle_cycle();
    words_valid <= '0;
    flush       <= 1'b0;
    driven_lock <= -1;
    driven_beat <= -1;
    @(posedge clk);
  endtask

  initial begin
    int         fd;
    int         code;
    string      kind;
    int         index;
    int         valid;
    int         count;
    words_llr_t llr;

    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("GAP_PCT=%d", gap_percent));

    rst_n       = 1'b0;
    words_valid = '0;
    words_index = '0;
    words_llr   = '0;
    flush       = 1'b0;

    fd          = $fopen({vector_dir, "/stc_dec_stimulus.txt"}, "r");
    expected_fd = $fopen({vector_dir, "/stc_dec_expected.txt"}, "r");
    if (fd == 0 || expected_fd == 0) begin
      $error("TEST FAILED: cannot open the vector files in %s", vector_dir);
      $finish;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "beat") begin
        code = $fscanf(fd, "%d %h %h", index, valid, llr);
        if (code != 3) begin
          $error("TEST FAILED: unparsed beat record after beat %0d", beats_driven);
          $finish;
        end
        while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
          idle_cycle();
        end
        words_valid <= HAM_WORDS'(valid);
        words_index <= HAM_WORD_INDEX_W'(index);
        words_llr   <= llr;
        flush       <= 1'b0;
        if (lock < 0) begin
          lock = 0;
          lock_beat = 0;
        end
        driven_lock <= lock;
        driven_beat <= lock_beat;
        beat_cycle[longint'(lock) * 1_000_000 + lock_beat] = cycle;
        lock_beat++;
        beats_driven++;
        @(posedge clk);
      end else if (kind == "flush") begin
        idle_cycle();
        flush <= 1'b1;
        driven_lock <= -1;
        driven_beat <= -1;
        @(posedge clk);
        lock++;
        lock_beat = 0;
      end else if (kind == "idle") begin
        code = $fscanf(fd, "%d", count);
        if (code != 1) begin
          $error("TEST FAILED: unparsed idle record");
          $finish;
        end
        repeat (count) idle_cycle();
      end else begin
        $error("TEST FAILED: unknown stimulus record '%s'", kind);
        $finish;
      end
    end
    $fclose(fd);
    idle_cycle();
    repeat (DRAIN_CYCLES) @(posedge clk);
    stimulus_done = 1'b1;
  end

  // lock beat driven in each cycle
  always @(posedge clk) begin
    for (int k = HANDOVER_CYCLES; k > 0; k--) begin
      history_lock[k] <= history_lock[k-1];
      history_beat[k] <= history_beat[k-1];
    end
    history_lock[0] <= driven_lock;
    history_beat[0] <= driven_beat;
  end

  // ===========================================================================
  // Tile row checks
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && tile_valid) begin
      int             code;
      int             want_lock;
      int             want_beat;
      int             start_beat;
      int             end_beat;
      longint         latency;
      int             block;
      int             row;
      int             first;
      int             row_fail;
      int             block_fail;
      int             ones;
      int             zeros;
      int             uncorrectable;
      stc_tile_info_t info;

      code = $fscanf(expected_fd, "%d %d %d %d %d %d %d %h %d %d %d %d %h", want_lock, want_beat,
                     start_beat, end_beat, block, row, first, row_fail, block_fail, ones, zeros,
                     uncorrectable, info);
      if (code != 13) begin
        $error("tile row hand-over %0d has no expected line", compared);
        errors++;
      end else begin
        if (history_lock[HANDOVER_CYCLES-1] != want_lock ||
            history_beat[HANDOVER_CYCLES-1] != want_beat) begin
          $error("block %0d tile row %0d: read in lock %0d beat %0d, expected lock %0d beat %0d",
                 block, row, history_lock[HANDOVER_CYCLES-1], history_beat[HANDOVER_CYCLES-1],
                 want_lock, want_beat);
          errors++;
        end
        if (tile_first != first[0] || tile_row_fail != STC_TILE'(row_fail) ||
            tile_block_fail != block_fail[0] || tile_ones != STC_TILE_COUNT_W'(ones) ||
            tile_zeros != STC_TILE_COUNT_W'(zeros) ||
            tile_uncorrectable != STC_TILE_FAIL_W'(uncorrectable)) begin
          $error("block %0d tile row %0d: first %0d row fail %h block fail %0d ones %0d zeros %0d uncorrectable %0d",
                 block, row, tile_first, tile_row_fail, tile_block_fail, tile_ones, tile_zeros,
                 tile_uncorrectable);
          $error("block %0d tile row %0d: expected first %0d row fail %h block fail %0d ones %0d zeros %0d uncorrectable %0d",
                 block, row, first, STC_TILE'(row_fail), block_fail, ones, zeros, uncorrectable);
          errors++;
        end
        if (tile_info !== info) begin
          $error("block %0d tile row %0d: %0d information bits differ", block, row,
                 $countones(tile_info ^ info));
          errors++;
        end
        // Cycles from the beats of the tile row's first and last bits to its
        // hand-over. The check runs at the edge after the hand-over cycle.
        if (beat_cycle.exists(longint'(want_lock) * 1_000_000 + start_beat) &&
            beat_cycle.exists(longint'(want_lock) * 1_000_000 + end_beat)) begin
          latency = cycle - 1 - beat_cycle[longint'(want_lock) * 1_000_000 + start_beat];
          if (first_min < 0 || latency < first_min) first_min = latency;
          if (latency > first_max) first_max = latency;
          latency = cycle - 1 - beat_cycle[longint'(want_lock) * 1_000_000 + end_beat];
          if (last_min < 0 || latency < last_min) last_min = latency;
          if (latency > last_max) last_max = latency;
        end
        if (row_fail != 0 || block_fail != 0) begin
          flagged_rows++;
        end
        corrected += ones + zeros;
        compared++;
      end
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================
  initial begin
    int    code;
    string rest;

    wait (stimulus_done);
    code = $fscanf(expected_fd, "%s", rest);
    if (code == 1) begin
      $error("expected tile rows left after tile row %0d", compared);
      errors++;
    end
    $fclose(expected_fd);

    $display("compared %0d tile rows (%0d flagged, %0d corrected bits), %0d errors, %0d beats",
             compared, flagged_rows, corrected, errors, beats_driven);
    $display("beat of the first bit of a tile row to its hand-over: %0d to %0d cycles",
             first_min, first_max);
    $display("beat of the last bit of a tile row to its hand-over: %0d to %0d cycles",
             last_min, last_max);
    if (compared > 0 && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
