// =============================================================================
// tb_yf_bch_hd_stc.sv : staircase t=3 decoder test against model vectors
// =============================================================================

module tb_yf_bch_hd_stc;

  localparam int unsigned M = 10;
  localparam logic [M:0] POLY = 11'h409;
  localparam int unsigned N = 1022;
  localparam int unsigned CHECK_ROWS = 32;
  localparam int unsigned MAX_VECTORS = 16384;

  typedef struct packed {
    logic [4:0] injected;
    logic [1:0] count;
    logic       fail;
  } flags_t;

  typedef struct packed {
    flags_t       flags;
    logic [N-1:0] expected;
    logic [N-1:0] received;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      stamp;
  } pending_t;

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_cycles = 4_000_000;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Vectors
  // ===========================================================================
  vector_t             vectors          [MAX_VECTORS];
  logic        [N-1:0] check_rows       [ CHECK_ROWS];
  int unsigned         vector_count = 0;
  int unsigned         latency = 0;
  string               vector_dir = ".";

  function automatic int unsigned read_number(string path);
    int file;
    int unsigned value;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("TEST FAILED: cannot open %s", path);
      return 0;
    end
    if ($fscanf(file, "%d", value) != 1) begin
      $error("TEST FAILED: no number in %s", path);
      value = 0;
    end
    $fclose(file);
    return value;
  endfunction

  initial begin
    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    vector_count = read_number({vector_dir, "/bch_hd_stc.count"});
    latency      = read_number({vector_dir, "/latency.txt"});
    if (vector_count > MAX_VECTORS) begin
      $error("TEST FAILED: %0d vectors, room for %0d", vector_count, MAX_VECTORS);
      vector_count = 0;
    end
    if (vector_count > 0) begin
      $readmemh({vector_dir, "/bch_hd_stc.hex"}, vectors, 0, vector_count - 1);
      $readmemh({vector_dir, "/bch_hd_stc_check.hex"}, check_rows);
    end
  end

  // ===========================================================================
  // Decoder
  // ===========================================================================
  logic         enable;
  logic         valid;
  logic [N-1:0] word;
  logic         out_valid;
  logic [N-1:0] out_word;
  logic [N-1:0] out_mask;
  logic         out_fail;
  logic [  1:0] out_count;

  yf_bch_hd_stc #(
      .M   (M),
      .POLY(POLY),
      .N   (N)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (enable),
      .i_valid       (valid),
      .i_word        (word),
      .o_valid       (out_valid),
      .o_word        (out_word),
      .o_correct_mask(out_mask),
      .o_fail        (out_fail),
      .o_count       (out_count)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic logic [N-1:0] random_word();
    logic [N-1:0] value;
    for (int unsigned i = 0; i < N; i++) begin
      value[i] = 1'($urandom_range(1));
    end
    return value;
  endfunction

  function automatic bit is_codeword(logic [N-1:0] candidate);
    for (int unsigned r = 0; r < CHECK_ROWS; r++) begin
      if (^(candidate & check_rows[r])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned check(int unsigned index, longint seen_latency);
    vector_t     v = vectors[index];
    int unsigned failures = 0;

    if (seen_latency != longint'(latency)) begin
      $error("vector %0d: latency %0d enabled cycles, expected %0d", index, seen_latency, latency);
      failures++;
    end

    if ($isunknown({out_fail, out_count, out_word, out_mask})) begin
      $error("vector %0d: unknown output", index);
      return failures + 1;
    end

    if (out_word != (v.received ^ out_mask)) begin
      $error("vector %0d: word is not the input xor the mask", index);
      failures++;
    end
    if (!out_fail && (!is_codeword(out_word) || $countones(out_mask) != out_count)) begin
      $error("vector %0d: %0d errors, success with a non-codeword or %0d bits for count %0d",
             index, v.flags.injected, $countones(out_mask), out_count);
      failures++;
    end
    if (out_fail != v.flags.fail || out_count != v.flags.count) begin
      $error("vector %0d: %0d errors, fail %b count %0d, expected fail %b count %0d", index,
             v.flags.injected, out_fail, out_count, v.flags.fail, v.flags.count);
      failures++;
    end
    if (out_word != v.expected) begin
      $error("vector %0d: %0d errors, word differs in bits %h", index, v.flags.injected,
             out_word ^ v.expected);
      failures++;
    end
    if (out_mask != (v.received ^ v.expected)) begin
      $error("vector %0d: %0d errors, mask %h, expected %h", index, v.flags.injected, out_mask,
             v.received ^ v.expected);
      failures++;
    end
    return failures;
  endfunction

  // ===========================================================================
  // Drive and compare
  // ===========================================================================
  // The first quarter of the vectors runs back to back, the rest with random
  // stalls of i_enable and gaps of i_valid. A reset in mid-traffic drops
  // the words in flight, which are counted as lost and not compared.
  pending_t    pending             [$];
  int unsigned next_index = 0;
  longint      enabled_edges = 0;
  int unsigned compared = 0;
  int unsigned lost = 0;
  int unsigned errors = 0;
  int unsigned reset_at = 0;
  int unsigned enable_percent = 70;
  int unsigned valid_percent = 80;
  bit          reset_done = 1'b0;
  bit          in_reset = 1'b1;

  initial begin
    pending_t    head;
    int unsigned percent_enable;
    int unsigned percent_valid;

    enable = 1'b0;
    valid  = 1'b0;
    word   = '0;
    void'($value$plusargs("ENABLE_PERCENT=%d", enable_percent));
    void'($value$plusargs("VALID_PERCENT=%d", valid_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    #1;
    reset_at = vector_count * 3 / 5;
    void'($value$plusargs("RESET_AT=%d", reset_at));

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        enable <= 1'b0;
        valid  <= 1'b0;
        lost += pending.size();
        pending.delete();
        enabled_edges = 0;
        continue;
      end

      if (enable && $isunknown(out_valid)) begin
        $error("unknown o_valid");
        errors++;
      end else if (enable && out_valid) begin
        if (pending.size() == 0) begin
          $error("output without an input");
          errors++;
        end else begin
          head = pending.pop_front();
          errors += check(head.index, enabled_edges - head.stamp);
          compared++;
        end
      end

      if (enable && valid) begin
        pending.push_back('{index: next_index, stamp: enabled_edges});
        next_index++;
      end
      if (enable) begin
        enabled_edges++;
      end

      if (next_index < vector_count / 4) begin
        percent_enable = 100;
        percent_valid  = 100;
      end else begin
        percent_enable = enable_percent;
        percent_valid  = valid_percent;
      end
      enable <= ($urandom_range(99) < percent_enable);
      valid  <= (next_index < vector_count) && ($urandom_range(99) < percent_valid);
      word   <= (next_index < vector_count) ? vectors[next_index].received : random_word();
    end
  end

  // ===========================================================================
  // Reset, watchdog and verdict
  // ===========================================================================
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > watchdog_cycles) begin
        $error("TEST FAILED: watchdog, no end after %0d cycles", cycle);
        $finish;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (vector_count > 0 && next_index >= reset_at);
    repeat ($urandom_range(latency)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_done = 1'b1;
  end

  initial begin
    #1;
    if (latency == 0 || u_dut.LATENCY != latency) begin
      $error("TEST FAILED: LATENCY %0d of the design, %0d in its description", u_dut.LATENCY,
             latency);
      $finish;
    end
    wait (vector_count > 0 && next_index == vector_count && pending.size() == 0 && reset_done);
    repeat (2 * latency + 4) @(posedge clk);

    if (compared + lost != vector_count) begin
      $error("%0d compared and %0d lost of %0d vectors", compared, lost, vector_count);
      errors++;
    end
    $display("bch_hd_stc: %0d vectors compared, %0d lost to the reset, %0d mismatches", compared,
             lost, errors);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches in %0d vectors", errors, compared);
    end
    $finish;
  end

endmodule
