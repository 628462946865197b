// =============================================================================
// yf_ram_tb.sv : random access test of the RAM wrappers
// =============================================================================

module yf_ram_tb;

  import yf_ram_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned ONE_PORT_UNITS = 3;
  localparam int unsigned DUAL_PORT_UNITS = 3;

  // ===========================================================================
  // Clock and run length
  // ===========================================================================
  logic        clk = 1'b0;
  int unsigned cycles = 6000;
  int unsigned cycle = 0;
  bit          running = 1'b0;

  always #5 clk = ~clk;

  // ===========================================================================
  // One-port wrappers
  // ===========================================================================
  // Registers, a 4 x 2 tiling of 64 x 21 macros with pad bits and a part-used
  // second row, and the window bank shape with the shape of the wrapper's own
  // choice.
  int unsigned one_errors         [ONE_PORT_UNITS];
  int unsigned one_checks         [ONE_PORT_UNITS];
  int unsigned one_low_checks     [ONE_PORT_UNITS];
  int unsigned one_high_checks    [ONE_PORT_UNITS];
  int unsigned one_after_write    [ONE_PORT_UNITS];
  int unsigned one_write_then_read[ONE_PORT_UNITS];

  yf_ram_1p_check #(
      .NAME ("1p registers"),
      .WIDTH(8),
      .DEPTH(20)
  ) u_one_registers (
      .i_clk            (clk),
      .i_running        (running),
      .o_errors         (one_errors[0]),
      .o_checks         (one_checks[0]),
      .o_low_checks     (one_low_checks[0]),
      .o_high_checks    (one_high_checks[0]),
      .o_after_write    (one_after_write[0]),
      .o_write_then_read(one_write_then_read[0])
  );

  yf_ram_1p_check #(
      .NAME ("1p tiled"),
      .WIDTH(70),
      .DEPTH(100),
      .SHAPE(FAKERAM7_64X21)
  ) u_one_tiled (
      .i_clk            (clk),
      .i_running        (running),
      .o_errors         (one_errors[1]),
      .o_checks         (one_checks[1]),
      .o_low_checks     (one_low_checks[1]),
      .o_high_checks    (one_high_checks[1]),
      .o_after_write    (one_after_write[1]),
      .o_write_then_read(one_write_then_read[1])
  );

  yf_ram_1p_check #(
      .NAME ("1p bank"),
      .WIDTH(1280),
      .DEPTH(11)
  ) u_one_bank (
      .i_clk            (clk),
      .i_running        (running),
      .o_errors         (one_errors[2]),
      .o_checks         (one_checks[2]),
      .o_low_checks     (one_low_checks[2]),
      .o_high_checks    (one_high_checks[2]),
      .o_after_write    (one_after_write[2]),
      .o_write_then_read(one_write_then_read[2])
  );

  // ===========================================================================
  // One read and one write port wrappers
  // ===========================================================================
  // Registers, a 2 x 3 tiling of 32 x 46 macros whose last row is part-used,
  // and the output FIFO shape with the shape of the wrapper's own choice.
  int unsigned dual_errors     [DUAL_PORT_UNITS];
  int unsigned dual_checks     [DUAL_PORT_UNITS];
  int unsigned dual_low_checks [DUAL_PORT_UNITS];
  int unsigned dual_high_checks[DUAL_PORT_UNITS];
  int unsigned dual_collisions [DUAL_PORT_UNITS];
  int unsigned dual_idle_holds [DUAL_PORT_UNITS];

  yf_ram_1r1w_check #(
      .NAME ("1r1w registers"),
      .WIDTH(16),
      .DEPTH(48)
  ) u_dual_registers (
      .i_clk        (clk),
      .i_running    (running),
      .o_errors     (dual_errors[0]),
      .o_checks     (dual_checks[0]),
      .o_low_checks (dual_low_checks[0]),
      .o_high_checks(dual_high_checks[0]),
      .o_collisions (dual_collisions[0]),
      .o_idle_holds (dual_idle_holds[0])
  );

  yf_ram_1r1w_check #(
      .NAME ("1r1w tiled"),
      .WIDTH(70),
      .DEPTH(80),
      .SHAPE(FAKEREGFILE_32X46)
  ) u_dual_tiled (
      .i_clk        (clk),
      .i_running    (running),
      .o_errors     (dual_errors[1]),
      .o_checks     (dual_checks[1]),
      .o_low_checks (dual_low_checks[1]),
      .o_high_checks(dual_high_checks[1]),
      .o_collisions (dual_collisions[1]),
      .o_idle_holds (dual_idle_holds[1])
  );

  yf_ram_1r1w_check #(
      .NAME ("1r1w fifo"),
      .WIDTH(1025),
      .DEPTH(64)
  ) u_dual_fifo (
      .i_clk        (clk),
      .i_running    (running),
      .o_errors     (dual_errors[2]),
      .o_checks     (dual_checks[2]),
      .o_low_checks (dual_low_checks[2]),
      .o_high_checks(dual_high_checks[2]),
      .o_collisions (dual_collisions[2]),
      .o_idle_holds (dual_idle_holds[2])
  );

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
    int unsigned errors;
    bit covered;

    void'($value$plusargs("cycles=%d", cycles));

    @(negedge clk);
    running = 1'b1;
    repeat (cycles) @(posedge clk);
    running = 1'b0;

    errors  = 0;
    covered = 1'b1;
    for (int i = 0; i < ONE_PORT_UNITS; i++) begin
      $display(
          "1p unit %0d: %0d checks (%0d low, %0d high), %0d after a write, %0d reads of the word just written",
          i, one_checks[i], one_low_checks[i], one_high_checks[i], one_after_write[i],
          one_write_then_read[i]);
      errors += one_errors[i];
      covered &= (one_low_checks[i] > 0) && (one_high_checks[i] > 0) && (one_after_write[i] > 0)
          && (one_write_then_read[i] > 0);
    end
    for (int i = 0; i < DUAL_PORT_UNITS; i++) begin
      $display(
          "1r1w unit %0d: %0d checks (%0d low, %0d high), %0d same-address collisions, %0d idle holds",
          i, dual_checks[i], dual_low_checks[i], dual_high_checks[i], dual_collisions[i],
          dual_idle_holds[i]);
      errors += dual_errors[i];
      covered &= (dual_low_checks[i] > 0) && (dual_high_checks[i] > 0) && (dual_collisions[i] > 0)
          && (dual_idle_holds[i] > 0);
    end

    $display("%0d errors", errors);
    if (errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      if (!covered)
        $display("a unit missed a case: low or high half, write, read-back or collision");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
