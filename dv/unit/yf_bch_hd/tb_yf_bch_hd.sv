// =============================================================================
// tb_yf_bch_hd.sv : eBCH t=2 word decoder test against galois vectors
// =============================================================================

module tb_yf_bch_hd;

  localparam int unsigned BENCHES = 2;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  longint      watchdog_cycles = 2_000_000;
  logic        done                        [BENCHES];
  int unsigned compared                    [BENCHES];
  int unsigned errors                      [BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Benches
  // ===========================================================================
  tb_yf_bch_hd_bench #(
      .M          (8),
      .POLY       (9'h11D),
      .NAME       ("bch_hd_m8"),
      .MAX_VECTORS(65536)
  ) u_m8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[0]),
      .compared(compared[0]),
      .errors  (errors[0])
  );

  tb_yf_bch_hd_bench #(
      .M          (4),
      .POLY       (5'h13),
      .NAME       ("bch_hd_m4"),
      .MAX_VECTORS(131072)
  ) u_m4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[1]),
      .compared(compared[1]),
      .errors  (errors[1])
  );

  // ===========================================================================
  // Watchdog and verdict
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
    int unsigned total_compared;
    int unsigned total_errors;

    rst_n = 1'b0;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (done[0] && done[1]);
    repeat (2) @(posedge clk);

    total_compared = compared[0] + compared[1];
    total_errors   = errors[0] + errors[1];
    if (total_errors == 0 && compared[0] > 0 && compared[1] > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches in %0d vectors", total_errors, total_compared);
    end
    $finish;
  end

endmodule
