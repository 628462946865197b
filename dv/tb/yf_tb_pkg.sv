// =============================================================================
// yf_tb_pkg.sv : check bookkeeping shared by the testbench
// =============================================================================

package yf_tb_pkg;

  int unsigned checks_run = 0;
  int unsigned checks_failed = 0;

  function automatic void check(input bit ok, input string message);
    checks_run++;
    if (!ok) begin
      checks_failed++;
      $display("ERROR: %s", message);
    end
  endfunction

  function automatic void check_equal(input string what, input logic [31:0] seen,
                                      input logic [31:0] expected);
    check(seen === expected, $sformatf("%s: read 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

endpackage
