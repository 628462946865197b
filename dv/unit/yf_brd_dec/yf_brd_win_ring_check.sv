// =============================================================================
// yf_brd_win_ring_check.sv : shape check of every window ring
// =============================================================================

module yf_brd_win_ring_check #(
    parameter int unsigned ROWS    = 66,
    parameter int unsigned CLASSES = 6,
    parameter int unsigned ADDR_W  = 4
) ();

  import "DPI-C" function void exit(input int status);

  // Exit the process at time 0. A ring without rows never leaves the loop of
  // its position check, which the simulator settles before it acts on a
  // $fatal, and no cycle passes for the watchdog.
  initial begin
    if (ROWS < CLASSES || ROWS / CLASSES > 2 ** ADDR_W) begin
      $display("TEST FAILED: %m has %0d rows in %0d classes for a %0d-bit address", ROWS, CLASSES,
               ADDR_W);
      exit(1);
    end
  end

endmodule

bind yf_brd_win_ring yf_brd_win_ring_check #(
    .ROWS   (ROWS),
    .CLASSES(CLASSES),
    .ADDR_W (ADDR_W)
) u_shape_check ();
