// =============================================================================
// tb_yf_siso.sv : soft engine test against reference model vectors
// =============================================================================

module tb_yf_siso;

  import yf_pkg::*;

  localparam int unsigned N = BRD_COMPONENT_W;
  localparam int unsigned MAX_VECTORS = 8192;
  localparam int unsigned MAX_REPORTS = 20;

  typedef struct packed {
    logic [1:0]              spare;
    logic                    decoded;
    logic [N-1:0][EXT_W-1:0] expected;
    logic [EXT_SCALE_W-1:0]  scale;
    logic [N-1:0]            history;
    logic [N-1:0][EXT_W-1:0] extrinsic;
    logic [N-1:0][LLR_W-1:0] channel;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      stamp;
  } pending_t;

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_cycles = 400_000;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Vectors
  // ===========================================================================
  vector_t     vectors             [MAX_VECTORS];
  int unsigned vector_count = 0;
  string       vector_dir = ".";
  int unsigned enable_percent = 75;
  int unsigned valid_percent = 100;

  initial begin
    int    file;
    int    items;
    string path;

    void'($value$plusargs("VECTOR_DIR=%s", vector_dir));
    void'($value$plusargs("ENABLE_PERCENT=%d", enable_percent));
    void'($value$plusargs("VALID_PERCENT=%d", valid_percent));

    path = {vector_dir, "/siso.count"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("siso: cannot open %s", path);
    end else begin
      items = $fscanf(file, "%d", vector_count);
      $fclose(file);
      if (items != 1) begin
        $error("siso: no vector count in %s", path);
        vector_count = 0;
      end
    end

    if (vector_count > MAX_VECTORS) begin
      $error("siso: %0d vectors, room for %0d", vector_count, MAX_VECTORS);
      vector_count = 0;
    end

    if (vector_count > 0) begin
      $readmemh({vector_dir, "/siso.hex"}, vectors, 0, vector_count - 1);
    end
  end

  // ===========================================================================
  // Engine
  // ===========================================================================
  logic                              enable;
  logic                              valid;
  logic [          N-1:0][LLR_W-1:0] channel;
  logic [          N-1:0][EXT_W-1:0] extrinsic;
  logic [          N-1:0]            history;
  logic [EXT_SCALE_W-1:0]            scale;
  logic                              out_valid;
  logic [          N-1:0][EXT_W-1:0] out_extrinsic;
  logic                              out_decoded;

  yf_siso u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_enable   (enable),
      .i_valid    (valid),
      .i_channel  (channel),
      .i_extrinsic(extrinsic),
      .i_history  (history),
      .i_scale    (scale),
      .o_valid    (out_valid),
      .o_extrinsic(out_extrinsic),
      .o_decoded  (out_decoded)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned reports = 0;

  function automatic int unsigned check(int unsigned index, longint latency);
    vector_t     v = vectors[index];
    int unsigned failures = 0;

    if (latency != longint'(u_dut.LATENCY)) begin
      $error("siso: vector %0d latency %0d enabled cycles, expected %0d", index, latency,
             u_dut.LATENCY);
      failures++;
    end

    if ($isunknown({out_extrinsic, out_decoded})) begin
      $error("siso: vector %0d unknown output", index);
      return failures + 1;
    end

    if (out_decoded != v.decoded) begin
      $error("siso: vector %0d decoded %b, expected %b", index, out_decoded, v.decoded);
      failures++;
    end

    for (int j = 0; j < N; j++) begin
      if (out_extrinsic[j] != v.expected[j]) begin
        if (reports < MAX_REPORTS) begin
          $error("siso: vector %0d position %0d extrinsic %0d, expected %0d", index, j,
                 $signed(out_extrinsic[j]), $signed(v.expected[j]));
          reports++;
        end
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
  int unsigned compared;
  int unsigned errors;
  longint      enabled_edges;
  bit          done;

  // Both sides look at the values before the edge and drive the next cycle.
  initial begin
    pending_t head;

    done          = 1'b0;
    compared      = 0;
    errors        = 0;
    next_index    = 0;
    enabled_edges = 0;
    enable        = 1'b0;
    valid         = 1'b0;
    channel       = '0;
    extrinsic     = '0;
    history       = '0;
    scale         = '0;

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        continue;
      end

      if (enable && out_valid) begin
        if (pending.size() == 0) begin
          $error("siso: output without an input");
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

      enable <= ($urandom_range(99) < enable_percent);
      valid  <= (next_index < vector_count) && ($urandom_range(99) < valid_percent);
      if (next_index < vector_count) begin
        channel   <= vectors[next_index].channel;
        extrinsic <= vectors[next_index].extrinsic;
        history   <= vectors[next_index].history;
        scale     <= vectors[next_index].scale;
      end else begin
        channel   <= 'x;
        extrinsic <= 'x;
        history   <= 'x;
        scale     <= 'x;
      end

      if (!done && vector_count > 0 && compared == vector_count) begin
        done = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Watchdog and verdict
  // ===========================================================================
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > watchdog_cycles) begin
        $error("TEST FAILED: watchdog, %0d of %0d vectors compared after %0d cycles", compared,
               vector_count, cycle);
        $finish;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (done);
    repeat (20) @(posedge clk);

    if (pending.size() != 0) begin
      $error("siso: %0d components still in flight", pending.size());
      errors++;
    end

    $display("siso: %0d vectors compared, %0d mismatches", compared, errors);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches in %0d vectors", errors, compared);
    end
    $finish;
  end

endmodule
