// =============================================================================
// yf_fifo_tb.sv : random push, pop and clear test of yf_fifo
// =============================================================================

module yf_fifo_tb;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned CONFIGS = 3;
  localparam int unsigned DEPTHS[CONFIGS] = '{1, 3, 4};
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  // ===========================================================================
  // Clock, reset and run length
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = 6000;
  int unsigned cycle = 0;
  int unsigned checks[CONFIGS];
  int unsigned errors = 0;
  bit seen_full[CONFIGS];
  bit seen_empty_pop[CONFIGS];
  bit seen_clear[CONFIGS];
  bit seen_both[CONFIGS];

  always #5 clk = ~clk;

  // fill and drain phases of 64 cycles
  function automatic bit draw(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit filling();
    return ((cycle / 64) % 2) == 0;
  endfunction

  // ===========================================================================
  // One FIFO and its queue model per depth
  // ===========================================================================
  for (genvar g = 0; g < CONFIGS; g++) begin : g_fifo
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic clear = 1'b0;
    logic push = 1'b0;
    logic pop = 1'b0;
    logic [WIDTH-1:0] data = '0;
    logic full;
    logic empty;
    logic [WIDTH-1:0] head;
    logic [COUNT_W-1:0] count;
    logic [WIDTH-1:0] model[$];

    yf_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_clear(clear),
        .i_push (push),
        .i_data (data),
        .o_full (full),
        .i_pop  (pop),
        .o_data (head),
        .o_empty(empty),
        .o_count(count)
    );

    // check after the edge, then drive the next cycle
    always @(negedge clk) begin
      if (!rst_n) begin
        model.delete();
        clear <= 1'b0;
        push  <= 1'b0;
        pop   <= 1'b0;
      end else begin
        checks[g]++;
        if (int'(count) != model.size()) begin
          $error("depth %0d: count %0d, expected %0d", DEPTH, count, model.size());
          errors++;
        end
        if (full !== (model.size() == DEPTH) || empty !== (model.size() == 0)) begin
          $error("depth %0d: full %b empty %b with %0d words", DEPTH, full, empty, model.size());
          errors++;
        end
        if (model.size() != 0 && head !== model[0]) begin
          $error("depth %0d: head %h, expected %h", DEPTH, head, model[0]);
          errors++;
        end
        if (model.size() == DEPTH) seen_full[g] = 1'b1;

        clear <= draw(2);
        push  <= 1'b0;
        pop   <= 1'b0;
        data  <= WIDTH'($urandom);
        if (model.size() < DEPTH) push <= draw(filling() ? 80 : 35);
        if (model.size() > 0) pop <= draw(filling() ? 35 : 80);
      end
    end

    // the model takes the cycle's request at the edge
    always @(posedge clk) begin
      if (rst_n) begin
        if (clear) begin
          if (model.size() != 0) seen_clear[g] = 1'b1;
          model.delete();
        end else begin
          if (pop) begin
            void'(model.pop_front());
            if (model.size() == 0 && !push) seen_empty_pop[g] = 1'b1;
          end
          if (push) model.push_back(data);
          if (push && pop) seen_both[g] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Sequence and verdict
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    bit covered;
    int unsigned total;

    void'($value$plusargs("cycles=%d", cycles));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles / 2) @(posedge clk);

    // reset in the middle of traffic
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles / 2) @(posedge clk);

    covered = 1'b1;
    total   = 0;
    for (int g = 0; g < CONFIGS; g++) begin
      total += checks[g];
      if (!(seen_full[g] && seen_empty_pop[g] && seen_clear[g])) begin
        $display("depth %0d: full %b, drained %b, cleared %b", DEPTHS[g], seen_full[g],
                 seen_empty_pop[g], seen_clear[g]);
        covered = 1'b0;
      end
    end

    $display("%0d checks, %0d errors", total, errors);
    if (errors == 0 && total > 0 && covered) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
