// =============================================================================
// yf_bch_hd_t2.sv : two-error BCH locator solver from syndromes
// =============================================================================

module yf_bch_hd_t2 #(
    parameter int unsigned M = 8,
    parameter logic [M:0] POLY = 9'h11D
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_enable,
    input  logic                i_valid,
    input  logic [M-1:0]        i_s1,
    input  logic [M-1:0]        i_s3,
    input  logic                i_parity,
    output logic                o_valid,
    output logic                o_fail,
    output logic [  1:0]        o_count,
    output logic [  1:0]        o_loc_valid,
    output logic [  1:0][M-1:0] o_loc_exp,
    output logic                o_flip_ext
);

  import yf_gf_pkg::*;

  localparam int unsigned LATENCY = 4;

  localparam int unsigned FIELD = 2 ** M;
  localparam int unsigned ORDER = FIELD - 1;
  localparam int unsigned LOCATORS = 2;

  localparam logic [M-1:0] ONE = M'(1);

  typedef logic [FIELD-1:0][M-1:0] table_t;
  typedef logic [M-1:0][M-1:0] matrix_t;

  // ===========================================================================
  // Constant tables
  // ===========================================================================
  function automatic table_t exp_table();
    table_t powers = '0;
    gf_t    power = gf_t'(1);
    for (int unsigned e = 0; e < ORDER; e++) begin
      powers[e] = power[M-1:0];
      power = gf_times_alpha(power, M, gf_poly_t'(POLY));
    end
    return powers;
  endfunction

  // entry 0 is 0 and never used as a locator
  function automatic table_t log_table();
    table_t powers = exp_table();
    table_t logs = '0;
    for (int unsigned e = 0; e < ORDER; e++) begin
      logs[powers[e]] = M'(e);
    end
    return logs;
  endfunction

  // x^-3 for x != 0, and 0 for x = 0
  function automatic table_t inverse_cube_table();
    table_t powers = exp_table();
    table_t inverses = '0;
    for (int unsigned e = 0; e < ORDER; e++) begin
      inverses[powers[e]] = powers[(3*(ORDER-e))%ORDER];
    end
    return inverses;
  endfunction

  // bit i is the trace of alpha^i
  function automatic logic [M-1:0] trace_mask();
    logic [M-1:0] mask = '0;
    for (int unsigned i = 0; i < M; i++) begin
      mask[i] = gf_trace(gf_alpha_power(i, M, gf_poly_t'(POLY)), M, gf_poly_t'(POLY));
    end
    return mask;
  endfunction

  // Column i holds the root of y^2 + y = alpha^i with bit 0 clear. A basis
  // element of trace 1 is first paired with the lowest such element, which
  // maps to 0, so the columns stay linear and give the right root for every c
  // of trace 0.
  function automatic matrix_t solve_matrix();
    matrix_t             matrix = '0;
    logic        [M-1:0] traces = trace_mask();
    int unsigned         odd = 0;
    gf_t                 target;
    gf_t                 root;
    gf_t                 candidate;
    for (int i = M - 1; i >= 0; i--) begin
      if (traces[i]) begin
        odd = i;
      end
    end
    for (int unsigned i = 0; i < M; i++) begin
      target = gf_alpha_power(i, M, gf_poly_t'(POLY));
      if (traces[i]) begin
        target ^= gf_alpha_power(odd, M, gf_poly_t'(POLY));
      end
      root = '0;
      for (int unsigned y = 0; y < FIELD; y += 2) begin
        candidate = gf_t'(y);
        if ((gf_mul(candidate, candidate, M, gf_poly_t'(POLY)) ^ candidate) == target) begin
          root = candidate;
        end
      end
      for (int unsigned j = 0; j < M; j++) begin
        matrix[j][i] = root[j];
      end
    end
    return matrix;
  endfunction

  localparam table_t LOG_TABLE = log_table();
  localparam table_t INVERSE_CUBE_TABLE = inverse_cube_table();
  localparam logic [M-1:0] TRACE_MASK = trace_mask();
  localparam matrix_t SOLVE_MATRIX = solve_matrix();

  // ===========================================================================
  // Stage 1: S1^-3 by table
  // ===========================================================================
  logic         cube_valid_r;
  logic [M-1:0] cube_s1_r;
  logic [M-1:0] cube_s3_r;
  logic [M-1:0] cube_inverse_r;
  logic         cube_s1_zero_r;
  logic         cube_s3_zero_r;
  logic         cube_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cube_valid_r <= 1'b0;
    end else if (i_enable) begin
      cube_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      cube_s1_r      <= i_s1;
      cube_s3_r      <= i_s3;
      cube_inverse_r <= INVERSE_CUBE_TABLE[i_s1];
      cube_s1_zero_r <= (i_s1 == '0);
      cube_s3_zero_r <= (i_s3 == '0);
      cube_parity_r  <= i_parity;
    end
  end

  // ===========================================================================
  // Stage 2: c = S3 / S1^3 + 1, trace and root y
  // ===========================================================================
  logic [M-1:0] quotient;
  logic [M-1:0] constant_term;
  logic [M-1:0] root;
  logic         root_exists;

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_quotient (
      .i_a      (cube_s3_r),
      .i_b      (cube_inverse_r),
      .o_product(quotient)
  );

  assign constant_term = quotient ^ ONE;
  assign root_exists   = ~^(constant_term & TRACE_MASK);

  always_comb begin
    for (int unsigned j = 0; j < M; j++) begin
      root[j] = ^(constant_term & SOLVE_MATRIX[j]);
    end
  end

  logic         solve_valid_r;
  logic [M-1:0] solve_s1_r;
  logic [M-1:0] solve_root_r;
  logic         solve_root_exists_r;
  logic         solve_s1_zero_r;
  logic         solve_s3_zero_r;
  logic         solve_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_valid_r <= 1'b0;
    end else if (i_enable) begin
      solve_valid_r <= cube_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && cube_valid_r) begin
      solve_s1_r          <= cube_s1_r;
      solve_root_r        <= root;
      solve_root_exists_r <= root_exists;
      solve_s1_zero_r     <= cube_s1_zero_r;
      solve_s3_zero_r     <= cube_s3_zero_r;
      solve_parity_r      <= cube_parity_r;
    end
  end

  // ===========================================================================
  // Stage 3: locators X = S1 y and S1 (y + 1), decision
  // ===========================================================================
  logic [LOCATORS-1:0][M-1:0] locator;
  logic [         1:0]        bch_errors;
  logic                       fail_nxt;
  logic                       flip_nxt;
  logic [LOCATORS-1:0]        loc_valid_nxt;
  logic [         1:0]        count_nxt;

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_locator (
      .i_a      (solve_s1_r),
      .i_b      (solve_root_r),
      .o_product(locator[1])
  );

  // a single error leaves y = 0, so its locator S1 lands in slot 0
  assign locator[0] = locator[1] ^ solve_s1_r;

  always_comb begin
    bch_errors = 2'd0;
    fail_nxt   = 1'b0;
    if (solve_s1_zero_r) begin
      fail_nxt = !solve_s3_zero_r;
    end else if (!solve_root_exists_r) begin
      fail_nxt = 1'b1;
    end else if (solve_root_r == '0) begin
      bch_errors = 2'd1;
    end else begin
      bch_errors = 2'd2;
    end

    flip_nxt = solve_parity_r ^ bch_errors[0];
    if (bch_errors == 2'd2 && flip_nxt) begin
      fail_nxt = 1'b1;
    end

    if (fail_nxt) begin
      loc_valid_nxt = '0;
      flip_nxt      = 1'b0;
      count_nxt     = 2'd0;
    end else begin
      loc_valid_nxt = {bch_errors == 2'd2, bch_errors != 2'd0};
      count_nxt     = bch_errors + {1'b0, flip_nxt};
    end
  end

  logic                       locate_valid_r;
  logic [LOCATORS-1:0][M-1:0] locate_locator_r;
  logic                       locate_fail_r;
  logic [LOCATORS-1:0]        locate_loc_valid_r;
  logic                       locate_flip_r;
  logic [         1:0]        locate_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locate_valid_r <= 1'b0;
    end else if (i_enable) begin
      locate_valid_r <= solve_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && solve_valid_r) begin
      locate_locator_r   <= locator;
      locate_fail_r      <= fail_nxt;
      locate_loc_valid_r <= loc_valid_nxt;
      locate_flip_r      <= flip_nxt;
      locate_count_r     <= count_nxt;
    end
  end

  // ===========================================================================
  // Stage 4: locator exponents by table
  // ===========================================================================
  logic                       out_valid_r;
  logic                       out_fail_r;
  logic [         1:0]        out_count_r;
  logic [LOCATORS-1:0]        out_loc_valid_r;
  logic [LOCATORS-1:0][M-1:0] out_loc_exp_r;
  logic                       out_flip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_enable) begin
      out_valid_r <= locate_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && locate_valid_r) begin
      out_fail_r      <= locate_fail_r;
      out_count_r     <= locate_count_r;
      out_loc_valid_r <= locate_loc_valid_r;
      out_flip_r      <= locate_flip_r;
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        out_loc_exp_r[i] <= LOG_TABLE[locate_locator_r[i]];
      end
    end
  end

  assign o_valid     = out_valid_r;
  assign o_fail      = out_fail_r;
  assign o_count     = out_count_r;
  assign o_loc_valid = out_loc_valid_r;
  assign o_loc_exp   = out_loc_exp_r;
  assign o_flip_ext  = out_flip_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (!gf_is_primitive(M, gf_poly_t'(POLY))) begin : g_poly
    $error("yf_bch_hd_t2: POLY is not a primitive polynomial of degree M");
  end

  // input valid delayed by LATENCY enabled cycles
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else if (i_enable) begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("yf_bch_hd_t2: output valid off the latency");

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || $past(
      i_enable
  ) || {cube_valid_r, solve_valid_r, locate_valid_r, out_valid_r} == $past(
      {cube_valid_r, solve_valid_r, locate_valid_r, out_valid_r}
  ))
  else $error("yf_bch_hd_t2: valid pipeline moved without enable");

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || 32'(o_count) == $countones(
      o_loc_valid
  ) + 32'(o_flip_ext))
  else $error("yf_bch_hd_t2: count differs from locators and flip");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_count <= 2'd2)
  else $error("yf_bch_hd_t2: count above two");

  a_fail_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || (o_loc_valid == '0 && !o_flip_ext))
  else $error("yf_bch_hd_t2: correction on a failed word");

  a_locators_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_loc_valid != 2'b10)
  else $error("yf_bch_hd_t2: second locator without the first");

  a_locators_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_loc_valid == 2'b11) || o_loc_exp[0] != o_loc_exp[1])
  else $error("yf_bch_hd_t2: two equal locators");

  // The proofs run on two-state models, so the X checks stay in simulation.
`ifndef FORMAL
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_enable, i_valid}))
  else $error("yf_bch_hd_t2: unknown enable or valid");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enable && i_valid) || !$isunknown(
      {i_s1, i_s3, i_parity}
  ))
  else $error("yf_bch_hd_t2: unknown syndrome or parity");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_fail, o_count, o_loc_valid, o_flip_ext}
  ))
  else $error("yf_bch_hd_t2: unknown result");
`endif
`endif

endmodule
