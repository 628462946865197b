// =============================================================================
// tb_yf_brd_dec.sv : braided decoder test against window model vectors
// =============================================================================
// Files are those of dv/unit/yf_brd_dec/README.rst, read from +VECTOR_DIR.

module tb_yf_brd_dec;

  import yf_pkg::*;

  // A row leaves in the sixth cycle after the cycle that presents its D and G
  // read beat, one cycle for the capture of the macro outputs.
  localparam int unsigned OUTPUT_CYCLES = 5;
  localparam int unsigned DRAIN_CYCLES = 64;

  logic                                              clk;
  logic                                              rst_n;
  logic          [ SOFT_STAGES-1:0][EXT_SCALE_W-1:0] ext_scale;
  logic                                              beat;
  logic                                              beat_first;
  brd_lane_llr_t                                     lane_llr;
  logic                                              flush;
  logic                                              row_valid;
  logic                                              row_first;
  brd_row_info_t                                     row_info;
  logic                                              row_fail;
  logic          [ ROW_COUNT_W-1:0]                  row_ones;
  logic          [ ROW_COUNT_W-1:0]                  row_zeros;
  logic          [SLOT_COUNT_W-1:0]                  row_uncorrectable;

  string                                             vector_dir = ".";
  longint                                            watchdog_cycles = 20_000_000;
  int unsigned                                       gap_percent = 0;
  longint                                            cycle = 0;
  int                                                beats_driven = 0;
  int                                                beat_index = -1;
  int                                                compared = 0;
  int                                                errors = 0;
  int                                                expected_fd;
  int                                                beat_offset = -1;
  bit                                                stimulus_done = 1'b0;

  // beat index driven in each of the last cycles, -1 for none
  int                                                beat_history                 [OUTPUT_CYCLES+1];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  yf_brd_dec u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_ext_scale        (ext_scale),
      .i_beat             (beat),
      .i_beat_first       (beat_first),
      .i_lane_llr         (lane_llr),
      .i_flush            (flush),
      .o_row_valid        (row_valid),
      .o_row_first        (row_first),
      .o_row_info         (row_info),
      .o_row_fail         (row_fail),
      .o_row_ones         (row_ones),
      .o_row_zeros        (row_zeros),
      .o_row_uncorrectable(row_uncorrectable)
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
    beat       <= 1'b0;
    beat_first <= 1'b0;
    flush      <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int            fd;
    int            code;
    string         kind;
    int            first;
    int            value [SOFT_STAGES];
    brd_lane_llr_t llr;

    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("GAP_PCT=%d", gap_percent));

    rst_n       = 1'b0;
    beat        = 1'b0;
    beat_first  = 1'b0;
    flush       = 1'b0;
    lane_llr    = '0;
    ext_scale   = '0;

    fd          = $fopen({vector_dir, "/brd_dec_stimulus.txt"}, "r");
    expected_fd = $fopen({vector_dir, "/brd_dec_expected.txt"}, "r");
    if (fd == 0 || expected_fd == 0) begin
      $error("TEST FAILED: cannot open the vector files in %s", vector_dir);
      $finish;
    end

    code = $fscanf(fd, "%s %d %d %d", kind, value[0], value[1], value[2]);
    if (code != 4 || kind != "scale") begin
      $error("TEST FAILED: stimulus does not start with a scale record");
      $finish;
    end
    for (int t = 0; t < SOFT_STAGES; t++) begin
      ext_scale[t] = EXT_SCALE_W'(value[t]);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "beat") begin
        code = $fscanf(fd, "%d %h", first, llr);
        if (code != 2) begin
          $error("TEST FAILED: unparsed beat record after beat %0d", beats_driven);
          $finish;
        end
        while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
          idle_cycle();
        end
        beat       <= 1'b1;
        beat_first <= first[0];
        lane_llr   <= llr;
        flush      <= 1'b0;
        beat_index <= beats_driven;
        beats_driven++;
        @(posedge clk);
      end else if (kind == "flush") begin
        idle_cycle();
        flush <= 1'b1;
        @(posedge clk);
        idle_cycle();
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

  // index of the beat driven in each cycle
  always @(posedge clk) begin
    for (int k = OUTPUT_CYCLES; k > 0; k--) begin
      beat_history[k] <= beat_history[k-1];
    end
    beat_history[0] <= beat ? beat_index : -1;
  end

  // ===========================================================================
  // Row checks
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && row_valid) begin
      int            code;
      int            read_beat;
      int            first;
      int            fail;
      int            ones;
      int            zeros;
      int            uncorrectable;
      brd_row_info_t info;
      int            offset;

      code = $fscanf(
          expected_fd,
          "%d %d %d %d %d %d %h",
          read_beat,
          first,
          fail,
          ones,
          zeros,
          uncorrectable,
          info
      );
      if (code != 7) begin
        $error("row hand-over %0d has no expected line", compared);
        errors++;
      end else begin
        offset = beat_history[OUTPUT_CYCLES] - read_beat;
        if (beat_offset < 0) begin
          beat_offset = offset;
          $display("rows leave %0d beats after their read beat (%0d cycles)", beat_offset,
                   OUTPUT_CYCLES + 1);
        end
        if (beat_history[OUTPUT_CYCLES] < 0 || offset != beat_offset) begin
          $error("row %0d: hand-over %0d beats after beat %0d, first row %0d", compared, offset,
                 read_beat, beat_offset);
          errors++;
        end
        // case inequality, so that an unknown flag or count fails
        if (row_first !== first[0] || row_fail !== fail[0] || row_ones !== ROW_COUNT_W'(ones) ||
            row_zeros !== ROW_COUNT_W'(zeros) ||
            row_uncorrectable !== SLOT_COUNT_W'(uncorrectable)) begin
          $error(
              "row %0d (beat %0d): first %0d fail %0d ones %0d zeros %0d uncorrectable %0d, expected %0d %0d %0d %0d %0d",
              compared, read_beat, row_first, row_fail, row_ones, row_zeros, row_uncorrectable,
              first, fail, ones, zeros, uncorrectable);
          errors++;
        end
        if (row_info !== info) begin
          for (int l = 0; l < BRD_LANES; l++) begin
            if (row_info[l] !== info[l]) begin
              $error("row %0d (beat %0d) lane %0d: %0d information bits differ", compared,
                     read_beat, l, $countones(row_info[l] ^ info[l]));
            end
          end
          errors++;
        end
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
      $error("expected rows left after row %0d", compared);
      errors++;
    end
    $fclose(expected_fd);

    $display("compared %0d rows, %0d errors, %0d beats", compared, errors, beats_driven);
    if (compared > 0 && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
