// =============================================================================
// yf_ram_tb.sv : random access test of the RAM wrappers
// =============================================================================

module yf_ram_tb;

  localparam int unsigned DUAL_WIDTH = 16;
  localparam int unsigned DUAL_DEPTH = 48;
  localparam int unsigned DUAL_ADDR_W = $clog2(DUAL_DEPTH);
  localparam int unsigned SINGLE_WIDTH = 8;
  localparam int unsigned SINGLE_DEPTH = 20;
  localparam int unsigned SINGLE_ADDR_W = $clog2(SINGLE_DEPTH);
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  // ===========================================================================
  // Clock and run length
  // ===========================================================================
  logic clk = 1'b0;
  int unsigned cycles = 6000;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned dual_checks = 0;
  int unsigned collisions = 0;
  int unsigned single_checks = 0;
  int unsigned holds = 0;
  bit running = 1'b0;

  always #5 clk = ~clk;

  // ===========================================================================
  // One read and one write port
  // ===========================================================================
  logic dual_read = 1'b0;
  logic [DUAL_ADDR_W-1:0] dual_read_addr = '0;
  logic [DUAL_WIDTH-1:0] dual_read_data;
  logic dual_write = 1'b0;
  logic [DUAL_ADDR_W-1:0] dual_write_addr = '0;
  logic [DUAL_WIDTH-1:0] dual_write_data = '0;
  logic [DUAL_WIDTH-1:0] dual_write_mask = '0;

  // model words and the bits written so far
  logic [DUAL_WIDTH-1:0] dual_model[DUAL_DEPTH];
  logic [DUAL_WIDTH-1:0] dual_known[DUAL_DEPTH];
  logic [DUAL_WIDTH-1:0] dual_expect;
  logic [DUAL_WIDTH-1:0] dual_expect_known = '0;

  yf_ram_1r1w #(
      .WIDTH(DUAL_WIDTH),
      .DEPTH(DUAL_DEPTH)
  ) u_ram_1r1w (
      .i_clk       (clk),
      .i_read      (dual_read),
      .i_read_addr (dual_read_addr),
      .o_read_data (dual_read_data),
      .i_write     (dual_write),
      .i_write_addr(dual_write_addr),
      .i_write_data(dual_write_data),
      .i_write_mask(dual_write_mask)
  );

  always @(negedge clk) begin
    if (running) begin
      // read data of the last read, held while no read is issued
      if ((dual_read_data & dual_expect_known) !== (dual_expect & dual_expect_known)) begin
        $error("1r1w: read %h, expected %h under %h", dual_read_data, dual_expect,
               dual_expect_known);
        errors++;
      end
      if (dual_expect_known != '0) dual_checks++;

      dual_read <= ($urandom_range(3) != 0);
      dual_write <= ($urandom_range(3) != 0);
      dual_read_addr <= DUAL_ADDR_W'($urandom_range(DUAL_DEPTH - 1));
      dual_write_addr <= DUAL_ADDR_W'($urandom_range(DUAL_DEPTH - 1));
      dual_write_data <= DUAL_WIDTH'($urandom);
      dual_write_mask <= ($urandom_range(1) != 0) ? '1 : DUAL_WIDTH'($urandom);
      if ($urandom_range(3) == 0) dual_read_addr <= dual_write_addr;
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (dual_read) begin
        dual_expect <= dual_model[dual_read_addr];
        dual_expect_known <= dual_known[dual_read_addr];
        if (dual_write && dual_write_addr == dual_read_addr && dual_write_mask != '0
            && dual_known[dual_read_addr] != '0) begin
          collisions++;
        end
      end
      if (dual_write) begin
        dual_model[dual_write_addr] <= (dual_model[dual_write_addr] & ~dual_write_mask)
            | (dual_write_data & dual_write_mask);
        dual_known[dual_write_addr] <= dual_known[dual_write_addr] | dual_write_mask;
      end
    end
  end

  // ===========================================================================
  // One port
  // ===========================================================================
  logic single_enable = 1'b0;
  logic single_write = 1'b0;
  logic [SINGLE_ADDR_W-1:0] single_addr = '0;
  logic [SINGLE_WIDTH-1:0] single_write_data = '0;
  logic [SINGLE_WIDTH-1:0] single_write_mask = '0;
  logic [SINGLE_WIDTH-1:0] single_read_data;

  logic [SINGLE_WIDTH-1:0] single_model[SINGLE_DEPTH];
  logic [SINGLE_WIDTH-1:0] single_known[SINGLE_DEPTH];
  logic [SINGLE_WIDTH-1:0] single_expect;
  logic [SINGLE_WIDTH-1:0] single_expect_known = '0;
  bit single_was_write = 1'b0;

  yf_ram_1p #(
      .WIDTH(SINGLE_WIDTH),
      .DEPTH(SINGLE_DEPTH)
  ) u_ram_1p (
      .i_clk       (clk),
      .i_enable    (single_enable),
      .i_write     (single_write),
      .i_addr      (single_addr),
      .i_write_data(single_write_data),
      .i_write_mask(single_write_mask),
      .o_read_data (single_read_data)
  );

  always @(negedge clk) begin
    if (running) begin
      if ((single_read_data & single_expect_known) !== (single_expect & single_expect_known)) begin
        $error("1p: read %h, expected %h under %h", single_read_data, single_expect,
               single_expect_known);
        errors++;
      end
      if (single_expect_known != '0) begin
        single_checks++;
        if (single_was_write) holds++;
      end

      single_enable <= ($urandom_range(4) != 0);
      single_write <= ($urandom_range(1) != 0);
      single_addr <= SINGLE_ADDR_W'($urandom_range(SINGLE_DEPTH - 1));
      single_write_data <= SINGLE_WIDTH'($urandom);
      single_write_mask <= ($urandom_range(1) != 0) ? '1 : SINGLE_WIDTH'($urandom);
    end
  end

  always @(posedge clk) begin
    if (running) begin
      single_was_write <= single_enable && single_write;
      if (single_enable && !single_write) begin
        single_expect <= single_model[single_addr];
        single_expect_known <= single_known[single_addr];
      end
      if (single_enable && single_write) begin
        single_model[single_addr] <= (single_model[single_addr] & ~single_write_mask)
            | (single_write_data & single_write_mask);
        single_known[single_addr] <= single_known[single_addr] | single_write_mask;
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
    void'($value$plusargs("cycles=%d", cycles));
    foreach (dual_known[i]) dual_known[i] = '0;
    foreach (single_known[i]) single_known[i] = '0;

    @(negedge clk);
    running = 1'b1;
    repeat (cycles) @(posedge clk);
    running = 1'b0;

    $display("1r1w: %0d checks, %0d same-address collisions; 1p: %0d checks, %0d after a write",
             dual_checks, collisions, single_checks, holds);
    $display("%0d errors", errors);
    if (errors == 0 && dual_checks > 0 && collisions > 0 && single_checks > 0 && holds > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
