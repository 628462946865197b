// =============================================================================
// tb_yf_bch_hd_bench.sv : vector driver and checker for one field size
// =============================================================================

module tb_yf_bch_hd_bench #(
    parameter int unsigned M = 8,
    parameter logic [M:0] POLY = 9'h11D,
    parameter string NAME = "bch_hd_m8",
    parameter int unsigned MAX_VECTORS = 4096,
    localparam int unsigned N = 2 ** M
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned compared,
    output int unsigned errors
);

  localparam int unsigned CHECK_ROWS = 2 * M + 1;
  localparam int unsigned EXT = N - 1;

  typedef struct packed {
    logic [3:0] injected;
    logic       free;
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

  // ===========================================================================
  // Vectors
  // ===========================================================================
  vector_t             vectors             [MAX_VECTORS];
  logic        [N-1:0] check_rows          [ CHECK_ROWS];
  int unsigned         vector_count = 0;
  string               vector_dir = ".";
  int unsigned         enable_percent = 70;
  int unsigned         valid_percent = 80;

  initial begin
    int    file;
    int    items;
    string path;

    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("ENABLE_PERCENT=%d", enable_percent));
    void'($value$plusargs("VALID_PERCENT=%d", valid_percent));

    path = {vector_dir, "/", NAME, ".count"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("%s: cannot open %s", NAME, path);
    end else begin
      items = $fscanf(file, "%d", vector_count);
      $fclose(file);
      if (items != 1) begin
        $error("%s: no vector count in %s", NAME, path);
        vector_count = 0;
      end
    end

    if (vector_count > MAX_VECTORS) begin
      $error("%s: %0d vectors, room for %0d", NAME, vector_count, MAX_VECTORS);
      vector_count = 0;
    end

    if (vector_count > 0) begin
      $readmemh({vector_dir, "/", NAME, ".hex"}, vectors, 0, vector_count - 1);
      $readmemh({vector_dir, "/", NAME, "_check.hex"}, check_rows);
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

  yf_bch_hd_word #(
      .M   (M),
      .POLY(POLY)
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

  function automatic int unsigned check(vector_t v, longint latency);
    int unsigned failures = 0;

    if (latency != longint'(u_dut.LATENCY)) begin
      $error("%s: latency %0d enabled cycles, expected %0d", NAME, latency, u_dut.LATENCY);
      failures++;
    end

    if ($isunknown({out_fail, out_count, out_word, out_mask})) begin
      $error("%s: unknown output", NAME);
      return failures + 1;
    end

    if (!out_fail && !is_codeword(out_word)) begin
      $error("%s: %0d errors, decoded word is not a codeword", NAME, v.flags.injected);
      failures++;
    end

    if (v.flags.free) begin
      if (!out_fail && $countones(out_mask[EXT-1:0]) > 2) begin
        $error("%s: %0d errors, %0d BCH bits changed", NAME, v.flags.injected,
               $countones(out_mask[EXT-1:0]));
        failures++;
      end
    end else begin
      if (out_fail != v.flags.fail || out_count != v.flags.count) begin
        $error("%s: %0d errors, fail %b count %0d, expected fail %b count %0d", NAME,
               v.flags.injected, out_fail, out_count, v.flags.fail, v.flags.count);
        failures++;
      end
      if (out_word != v.expected) begin
        $error("%s: %0d errors, word %h, expected %h", NAME, v.flags.injected, out_word,
               v.expected);
        failures++;
      end
      if (out_mask != (v.received ^ v.expected)) begin
        $error("%s: %0d errors, mask %h, expected %h", NAME, v.flags.injected, out_mask,
               v.received ^ v.expected);
        failures++;
      end
    end
    return failures;
  endfunction

  // ===========================================================================
  // Drive and compare
  // ===========================================================================
  pending_t    pending       [$];
  int unsigned next_index;
  longint      enabled_edges;
  int unsigned free_agree;
  int unsigned free_total;

  // Both sides look at the values before the edge and drive the next cycle.
  initial begin
    pending_t head;
    vector_t  current;

    done          = 1'b0;
    compared      = 0;
    errors        = 0;
    next_index    = 0;
    enabled_edges = 0;
    free_agree    = 0;
    free_total    = 0;
    enable        = 1'b0;
    valid         = 1'b0;
    word          = '0;

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        enable <= 1'b0;
        valid  <= 1'b0;
        pending.delete();
        next_index    = 0;
        enabled_edges = 0;
        continue;
      end

      if (enable && out_valid) begin
        if (pending.size() == 0) begin
          $error("%s: output without an input", NAME);
          errors++;
        end else begin
          head = pending.pop_front();
          current = vectors[head.index];
          errors += check(current, enabled_edges - head.stamp);
          if (current.flags.free) begin
            free_total++;
            if (out_fail == current.flags.fail && out_word == current.expected) begin
              free_agree++;
            end
          end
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

      enable <= ($urandom_range(99) < enable_percent);
      valid  <= (next_index < vector_count) && ($urandom_range(99) < valid_percent);
      word   <= (next_index < vector_count) ? vectors[next_index].received : random_word();

      if (!done && vector_count > 0 && compared == vector_count) begin
        $display("%s: %0d vectors compared, %0d mismatches, %0d of %0d free vectors as galois",
                 NAME, compared, errors, free_agree, free_total);
        done = 1'b1;
      end
    end
  end

endmodule
