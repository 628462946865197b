// =============================================================================
// yf_tb_pkg.sv : check bookkeeping and BFM random numbers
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

  // ===========================================================================
  // Output files of the paired testbench
  // ===========================================================================
  // A model that serves one instance of a pair writes its file with _p or _s
  // before the extension. A single instance keeps the plain name.
  function automatic string half_suffix(input int unsigned halves, input int unsigned half);
    if (halves < 2) return "";
    return half == 0 ? "_p" : "_s";
  endfunction

  function automatic string suffixed(input string path, input string suffix);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "/") break;
      if (path[i] == ".") return {path.substr(0, i - 1), suffix, path.substr(i, path.len() - 1)};
    end
    return {path, suffix};
  endfunction

  // ===========================================================================
  // BFM random numbers
  // ===========================================================================
  // Every bus-functional model draws from its own xorshift32 state instead of
  // $urandom, because Verilator serves every process from one generator and
  // its order changes with the build. A pattern drawn in one simulator then
  // replays in the other. +BFM_SEED replaces the test seed (+SEED) here.
  function automatic int unsigned bfm_seed(input int unsigned instance_number);
    int unsigned seed;
    int unsigned state;
    seed = 1;
    if (!$value$plusargs("BFM_SEED=%d", seed)) void'($value$plusargs("SEED=%d", seed));
    state = seed * 32'h9E37_79B9 ^ instance_number * 32'h85EB_CA6B;
    state ^= state >> 16;
    state *= 32'h7FEB_352D;
    state ^= state >> 15;
    return state == 0 ? 32'h6D2B_79F5 : state;
  endfunction

  // Each model steps its own state with this function and keeps the result.
  // The state is not passed as an inout argument, because Verilator then made
  // it a local of the drawing process that restarted from zero at every call
  // in some builds, so that every draw was zero. A zero state is fatal.
  function automatic int unsigned bfm_next(input int unsigned state);
    if (state == 0) $fatal(1, "BFM random state is zero");
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
