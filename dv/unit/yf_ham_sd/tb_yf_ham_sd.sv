// =============================================================================
// tb_yf_ham_sd.sv : Hamming Chase decoder test against model vectors
// =============================================================================

module tb_yf_ham_sd;

  import yf_pkg::*;

  localparam int unsigned MAX_VECTORS = 16384;
  localparam int unsigned RING = 64;

  typedef logic [HAM_N-1:0][LLR_W-1:0] word_llr_t;

  typedef struct packed {
    logic [6:0]       label;
    logic             fail;
    logic [HAM_N-1:0] expected;
    word_llr_t        llr;
  } vector_t;

  typedef struct {
    logic [HAM_WORDS-1:0] valid;
    int unsigned          index[HAM_WORDS];
  } slot_t;

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_cycles = 2_000_000;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Vectors
  // ===========================================================================
  vector_t     vectors          [MAX_VECTORS];
  int unsigned vector_count = 0;
  int unsigned latency = 0;
  string       vector_dir = ".";

  function automatic int unsigned read_number(string path);
    int          file;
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
    vector_count = read_number({vector_dir, "/ham_sd.count"});
    latency      = read_number({vector_dir, "/latency.txt"});
    if (vector_count > MAX_VECTORS) begin
      $error("TEST FAILED: %0d vectors, room for %0d", vector_count, MAX_VECTORS);
      vector_count = 0;
    end
    if (vector_count > 0) begin
      $readmemh({vector_dir, "/ham_sd.hex"}, vectors, 0, vector_count - 1);
    end
  end

  // ===========================================================================
  // Decoder
  // ===========================================================================
  logic                                       enable;
  logic [HAM_WORDS-1:0]                       valid;
  logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] llr;
  logic [HAM_WORDS-1:0]                       out_valid;
  logic [HAM_WORDS-1:0][HAM_N-1:0]            out_word;
  logic [HAM_WORDS-1:0]                       out_fail;

  yf_ham_sd u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (valid),
      .i_llr   (llr),
      .o_valid (out_valid),
      .o_word  (out_word),
      .o_fail  (out_fail)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic word_llr_t random_llr();
    word_llr_t value;
    for (int unsigned b = 0; b < HAM_N; b++) begin
      value[b] = LLR_W'($urandom_range((1 << LLR_W) - 1));
    end
    return value;
  endfunction

  function automatic int unsigned check(int unsigned slot, int unsigned index);
    vector_t v = vectors[index];
    if ($isunknown({out_fail[slot], out_word[slot]})) begin
      $error("vector %0d slot %0d: unknown output", index, slot);
      return 1;
    end
    if (out_fail[slot] != v.fail || out_word[slot] != v.expected) begin
      $error("vector %0d class %0d slot %0d: fail %b word %h, expected fail %b word %h", index,
             v.label, slot, out_fail[slot], out_word[slot], v.fail, v.expected);
      return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Drive and compare
  // ===========================================================================
  // The slots taken at enabled edge e must come out, and no other slot, at
  // enabled edge e + latency. The first quarter of the vectors runs with all
  // slots valid and no stall, the rest with random masks and stalls. A
  // reset in mid-traffic drops the words in flight.
  slot_t       taken               [RING];
  longint      enabled_edges = 0;
  int unsigned next_index = 0;
  int unsigned compared = 0;
  int unsigned lost = 0;
  int unsigned errors = 0;
  int unsigned enable_percent = 70;
  int unsigned slot_percent = 60;
  int unsigned reset_at = 0;
  bit          reset_done = 1'b0;

  initial begin
    slot_t                       slot_entry;
    logic        [HAM_WORDS-1:0] expected_valid;
    logic        [HAM_WORDS-1:0] mask;
    bit                          full_rate;
    int unsigned                 fill;
    longint                      first_edge;
    longint                      expected_slot;

    enable = 1'b0;
    valid  = '0;
    llr    = '0;
    void'($value$plusargs("ENABLE_PERCENT=%d", enable_percent));
    void'($value$plusargs("SLOT_PERCENT=%d", slot_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    #1;
    reset_at = vector_count * 3 / 5;
    void'($value$plusargs("RESET_AT=%d", reset_at));

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        first_edge = (enabled_edges > latency) ? enabled_edges - latency : 0;
        for (longint e = first_edge; e < enabled_edges; e++) begin
          lost += $countones(taken[e%RING].valid);
        end
        enable <= 1'b0;
        valid  <= '0;
        enabled_edges = 0;
        continue;
      end

      if (enable) begin
        expected_slot  = (enabled_edges - latency) % RING;
        expected_valid = (enabled_edges >= latency) ? taken[expected_slot].valid : '0;
        if ($isunknown(out_valid) || out_valid != expected_valid) begin
          $error("edge %0d: o_valid %b, expected %b", enabled_edges, out_valid, expected_valid);
          errors++;
        end else begin
          for (int unsigned s = 0; s < HAM_WORDS; s++) begin
            if (expected_valid[s]) begin
              errors += check(s, taken[expected_slot].index[s]);
              compared++;
            end
          end
        end

        slot_entry.valid = valid;
        for (int unsigned s = 0; s < HAM_WORDS; s++) begin
          slot_entry.index[s] = 0;
        end
        fill = 0;
        for (int unsigned s = 0; s < HAM_WORDS; s++) begin
          if (valid[s]) begin
            slot_entry.index[s] = next_index + fill;
            fill++;
          end
        end
        taken[enabled_edges%RING] = slot_entry;
        next_index += fill;
        enabled_edges++;
      end

      // next slots, filled in slot order from the next vector
      full_rate = next_index < vector_count / 4;
      mask = '0;
      fill = 0;
      for (int unsigned s = 0; s < HAM_WORDS; s++) begin
        if (next_index + fill < vector_count && (full_rate || $urandom_range(
                99
            ) < slot_percent)) begin
          mask[s] = 1'b1;
          llr[s] <= vectors[next_index+fill].llr;
          fill++;
        end else begin
          llr[s] <= random_llr();
        end
      end
      valid  <= mask;
      enable <= full_rate || ($urandom_range(99) < enable_percent);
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
    longint last_edge;

    #1;
    if (latency == 0 || latency >= RING || u_dut.LATENCY != latency) begin
      $error("TEST FAILED: LATENCY %0d of the design, %0d in its description", u_dut.LATENCY,
             latency);
      $finish;
    end
    wait (vector_count > 0 && next_index >= vector_count && reset_done);
    last_edge = enabled_edges;
    wait (enabled_edges >= last_edge + latency + 4);
    repeat (2) @(posedge clk);

    if (compared + lost != vector_count) begin
      $error("%0d compared and %0d lost of %0d vectors", compared, lost, vector_count);
      errors++;
    end
    $display("ham_sd: %0d vectors compared, %0d lost to the reset, %0d mismatches", compared, lost,
             errors);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches in %0d vectors", errors, compared);
    end
    $finish;
  end

endmodule
