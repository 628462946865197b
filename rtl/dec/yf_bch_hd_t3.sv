// =============================================================================
// yf_bch_hd_t3.sv : three-error BCH locator solver from syndromes
// =============================================================================

module yf_bch_hd_t3 #(
    parameter int unsigned M    = 10,
    parameter logic [M:0]  POLY = 11'h409,
    parameter int unsigned N    = 1022
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_enable,
    input  logic                i_valid,
    input  logic [M-1:0]        i_s1,
    input  logic [M-1:0]        i_s3,
    input  logic [M-1:0]        i_s5,
    input  logic                i_parity_even,
    input  logic                i_parity_odd,
    output logic                o_valid,
    output logic                o_fail,
    output logic [  1:0]        o_count,
    output logic [  2:0]        o_loc_valid,
    output logic [  2:0][M-1:0] o_locator,
    output logic [N-1:0]        o_mask
);

  import yf_gf_pkg::*;

  localparam int unsigned LATENCY = 4;

  localparam int unsigned FIELD = 2 ** M;
  localparam int unsigned ORDER = FIELD - 1;
  localparam int unsigned LOCATORS = 3;
  localparam int unsigned HALF = (ORDER + 1) / 2;  // e * HALF is e/2 modulo ORDER

  typedef logic [FIELD-1:0][M-1:0] table_t;
  typedef logic [FIELD-1:0] flag_table_t;
  typedef logic [M-1:0][M-1:0] matrix_t;

  // ===========================================================================
  // Field tables
  // ===========================================================================
  // Tables are cleared entry by entry, because a fill of the whole vector
  // is past the replication limit of lint.
  function automatic table_t exp_table();
    table_t powers;
    gf_t    power = gf_t'(1);
    for (int unsigned e = 0; e < FIELD; e++) begin
      powers[e] = '0;
    end
    for (int unsigned e = 0; e < ORDER; e++) begin
      powers[e] = power[M-1:0];
      power = gf_times_alpha(power, M, gf_poly_t'(POLY));
    end
    return powers;
  endfunction

  localparam table_t EXP = exp_table();

  // x^(power/2) for x = alpha^e, and 0 for x = 0
  function automatic table_t half_power_table(int unsigned power);
    table_t values;
    for (int unsigned x = 0; x < FIELD; x++) begin
      values[x] = '0;
    end
    for (int unsigned e = 0; e < ORDER; e++) begin
      values[EXP[e]] = EXP[((power*e)%ORDER)*HALF%ORDER];
    end
    return values;
  endfunction

  // A cube root when x has three of them, which needs 3 to divide the order.
  function automatic table_t cube_root_table();
    table_t roots;
    for (int unsigned x = 0; x < FIELD; x++) begin
      roots[x] = '0;
    end
    if (ORDER % 3 == 0) begin
      for (int unsigned e = 0; e < ORDER; e += 3) begin
        roots[EXP[e]] = EXP[e/3];
      end
    end
    return roots;
  endfunction

  function automatic flag_table_t cube_flag_table();
    flag_table_t flags = '0;
    if (ORDER % 3 == 0) begin
      for (int unsigned e = 0; e < ORDER; e += 3) begin
        flags[EXP[e]] = 1'b1;
      end
    end
    return flags;
  endfunction

  // Roots of z^3 + z + c, indexed by c. Only a c with three roots is marked,
  // and their sum is zero, so two of them are stored.
  typedef struct packed {
    logic         three;
    logic [M-1:0] first;
    logic [M-1:0] second;
  } roots_t;

  typedef roots_t [FIELD-1:0] roots_table_t;

  function automatic roots_table_t cubic_roots_table();
    roots_table_t         roots;
    logic         [  1:0] found    [FIELD];
    logic         [M-1:0] constant;
    roots = roots_table_t'(0);
    found = '{default: '0};
    for (int unsigned z = 0; z < FIELD; z++) begin
      constant = M'(gf_mul(gf_mul(gf_t'(z), gf_t'(z), M, gf_poly_t'(POLY)), gf_t'(z), M,
                           gf_poly_t'(POLY)) ^ gf_t'(z));
      case (found[constant])
        2'd0: roots[constant].first = M'(z);
        2'd1: roots[constant].second = M'(z);
        default: ;
      endcase
      if (found[constant] != 2'd3) begin
        found[constant] += 2'd1;
      end
    end
    for (int unsigned c = 0; c < FIELD; c++) begin
      roots[c].three = (found[c] == 2'd3);
    end
    return roots;
  endfunction

  // locator inside bits 0 to N-1, and locator of an even bit k
  function automatic flag_table_t inside_table();
    flag_table_t flags = '0;
    for (int unsigned e = 0; e < N; e++) begin
      flags[EXP[e]] = 1'b1;
    end
    return flags;
  endfunction

  function automatic flag_table_t even_table();
    flag_table_t flags = '0;
    for (int unsigned e = 0; e < N; e++) begin
      flags[EXP[e]] = ((N - 1 - e) % 2 == 0);
    end
    return flags;
  endfunction

  // Column i is the image of alpha^i under x -> x^power * factor.
  function automatic matrix_t linear_matrix(int unsigned power, gf_t factor);
    matrix_t matrix = '0;
    gf_t     image;
    for (int unsigned i = 0; i < M; i++) begin
      image = gf_mul(gf_t'(EXP[(i*power)%ORDER]), factor, M, gf_poly_t'(POLY));
      for (int unsigned j = 0; j < M; j++) begin
        matrix[j][i] = image[j];
      end
    end
    return matrix;
  endfunction

  function automatic logic [M-1:0] apply(matrix_t matrix, logic [M-1:0] value);
    logic [M-1:0] result;
    for (int unsigned j = 0; j < M; j++) begin
      result[j] = ^(value & matrix[j]);
    end
    return result;
  endfunction

  localparam gf_t OMEGA = (ORDER % 3 == 0) ? gf_t'(EXP[ORDER/3]) : gf_t'(1);

  localparam table_t INVERSE_SQRT_CUBE = half_power_table(3 * ORDER - 3);
  localparam table_t INVERSE_SQRT = half_power_table(ORDER - 1);
  localparam table_t CUBE_ROOT = cube_root_table();
  localparam flag_table_t IS_CUBE = cube_flag_table();
  localparam roots_table_t CUBIC_ROOTS = cubic_roots_table();
  localparam flag_table_t INSIDE = inside_table();
  localparam flag_table_t EVEN = even_table();

  localparam matrix_t SQUARE = linear_matrix(2, gf_t'(1));
  localparam matrix_t SQRT = linear_matrix(HALF, gf_t'(1));
  localparam matrix_t TIMES_OMEGA = linear_matrix(1, OMEGA);

  // ===========================================================================
  // Stage 1: D = S1^3 + S3 and A = S1^5 + S5
  // ===========================================================================
  logic [M-1:0] s1_square;
  logic [M-1:0] s1_cube;
  logic [M-1:0] s1_fifth;

  assign s1_square = apply(SQUARE, i_s1);

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_s1_cube (
      .i_a      (i_s1),
      .i_b      (s1_square),
      .o_product(s1_cube)
  );

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_s1_fifth (
      .i_a      (s1_cube),
      .i_b      (s1_square),
      .o_product(s1_fifth)
  );

  logic         power_valid_r;
  logic [M-1:0] power_s1_r;
  logic [M-1:0] power_d_r;
  logic [M-1:0] power_a_r;
  logic         power_parity_even_r;
  logic         power_parity_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_valid_r <= 1'b0;
    end else if (i_enable) begin
      power_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      power_s1_r          <= i_s1;
      power_d_r           <= s1_cube ^ i_s3;
      power_a_r           <= s1_fifth ^ i_s5;
      power_parity_even_r <= i_parity_even;
      power_parity_odd_r  <= i_parity_odd;
    end
  end

  // ===========================================================================
  // Stage 2: A^(-3/2), D^(-1/2), D^(5/2) and the cube root of D
  // ===========================================================================
  logic [M-1:0] d_square;
  logic [M-1:0] d_root;
  logic [M-1:0] d_five_halves;

  assign d_square = apply(SQUARE, power_d_r);
  assign d_root   = apply(SQRT, power_d_r);

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_d_five_halves (
      .i_a      (d_square),
      .i_b      (d_root),
      .o_product(d_five_halves)
  );

  logic         table_valid_r;
  logic [M-1:0] table_s1_r;
  logic         table_d_zero_r;
  logic         table_a_zero_r;
  logic [M-1:0] table_a_root_r;
  logic [M-1:0] table_a_inverse_r;
  logic [M-1:0] table_d_inverse_r;
  logic [M-1:0] table_d_five_halves_r;
  logic [M-1:0] table_cube_root_r;
  logic         table_is_cube_r;
  logic         table_parity_even_r;
  logic         table_parity_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r <= 1'b0;
    end else if (i_enable) begin
      table_valid_r <= power_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && power_valid_r) begin
      table_s1_r            <= power_s1_r;
      table_d_zero_r        <= (power_d_r == '0);
      table_a_zero_r        <= (power_a_r == '0);
      table_a_root_r        <= apply(SQRT, power_a_r);
      table_a_inverse_r     <= INVERSE_SQRT_CUBE[power_a_r];
      table_d_inverse_r     <= INVERSE_SQRT[power_d_r];
      table_d_five_halves_r <= d_five_halves;
      table_cube_root_r     <= CUBE_ROOT[power_d_r];
      table_is_cube_r       <= IS_CUBE[power_d_r];
      table_parity_even_r   <= power_parity_even_r;
      table_parity_odd_r    <= power_parity_odd_r;
    end
  end

  // ===========================================================================
  // Stage 3: c = D^(5/2) A^(-3/2), lambda = sqrt(A/D), roots of z^3 + z + c
  // ===========================================================================
  logic [M-1:0] constant_term;
  logic [M-1:0] scale;

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_constant (
      .i_a      (table_d_five_halves_r),
      .i_b      (table_a_inverse_r),
      .o_product(constant_term)
  );

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_scale (
      .i_a      (table_a_root_r),
      .i_b      (table_d_inverse_r),
      .o_product(scale)
  );

  logic           roots_valid_r;
  logic   [M-1:0] roots_s1_r;
  logic           roots_d_zero_r;
  logic           roots_a_zero_r;
  logic   [M-1:0] roots_scale_r;
  roots_t         roots_cubic_r;
  logic   [M-1:0] roots_cube_root_r;
  logic           roots_is_cube_r;
  logic           roots_parity_even_r;
  logic           roots_parity_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      roots_valid_r <= 1'b0;
    end else if (i_enable) begin
      roots_valid_r <= table_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && table_valid_r) begin
      roots_s1_r          <= table_s1_r;
      roots_d_zero_r      <= table_d_zero_r;
      roots_a_zero_r      <= table_a_zero_r;
      roots_scale_r       <= scale;
      roots_cubic_r       <= CUBIC_ROOTS[constant_term];
      roots_cube_root_r   <= table_cube_root_r;
      roots_is_cube_r     <= table_is_cube_r;
      roots_parity_even_r <= table_parity_even_r;
      roots_parity_odd_r  <= table_parity_odd_r;
    end
  end

  // ===========================================================================
  // Stage 4: locators X = Y + S1 and decision
  // ===========================================================================
  logic [M-1:0] scaled_first;
  logic [M-1:0] scaled_second;

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_first (
      .i_a      (roots_scale_r),
      .i_b      (roots_cubic_r.first),
      .o_product(scaled_first)
  );

  yf_gf_mul #(
      .M   (M),
      .POLY(POLY)
  ) u_second (
      .i_a      (roots_scale_r),
      .i_b      (roots_cubic_r.second),
      .o_product(scaled_second)
  );

  logic [LOCATORS-1:0][M-1:0] shifted;
  logic [LOCATORS-1:0][M-1:0] locator_nxt;
  logic                       roots_found_nxt;

  always_comb begin
    if (roots_a_zero_r) begin
      shifted[0]      = roots_cube_root_r;
      shifted[1]      = apply(TIMES_OMEGA, roots_cube_root_r);
      roots_found_nxt = roots_is_cube_r;
    end else begin
      shifted[0]      = scaled_first;
      shifted[1]      = scaled_second;
      roots_found_nxt = roots_cubic_r.three;
    end
    shifted[2] = shifted[0] ^ shifted[1];

    // D = 0 leaves the single locator S1, which needs A = 0 as well
    if (roots_d_zero_r) begin
      locator_nxt     = '0;
      locator_nxt[0]  = roots_s1_r;
      roots_found_nxt = roots_a_zero_r;
    end else begin
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        locator_nxt[i] = shifted[i] ^ roots_s1_r;
      end
    end
  end

  // positions, parity rule and decision
  // A zero locator is no error. The roots are distinct, so at most one is zero.
  logic [LOCATORS-1:0] present;
  logic [LOCATORS-1:0] outside;
  logic [LOCATORS-1:0] even;
  logic                fail_nxt;
  logic [         1:0] count_nxt;
  logic [LOCATORS-1:0] loc_valid_nxt;

  always_comb begin
    for (int unsigned i = 0; i < LOCATORS; i++) begin
      present[i] = (locator_nxt[i] != '0);
      outside[i] = present[i] && !INSIDE[locator_nxt[i]];
      even[i]    = present[i] && EVEN[locator_nxt[i]];
    end

    fail_nxt = !roots_found_nxt || (outside != '0)
        || (^even != roots_parity_even_r)
        || (^(present & ~even) != roots_parity_odd_r);

    if (fail_nxt) begin
      loc_valid_nxt = '0;
      count_nxt     = 2'd0;
    end else begin
      loc_valid_nxt = present;
      count_nxt     = 2'(present[0]) + 2'(present[1]) + 2'(present[2]);
    end
  end

  // Bit k of the word has the locator alpha^(N-1-k). The mask is decoded
  // here, ahead of the output register, so that the user applies it to its
  // word through one XOR.
  logic [N-1:0] mask_nxt;

  always_comb begin
    mask_nxt = '0;
    for (int unsigned k = 0; k < N; k++) begin
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        if (loc_valid_nxt[i] && locator_nxt[i] == EXP[N-1-k]) begin
          mask_nxt[k] = 1'b1;
        end
      end
    end
  end

  logic                       out_valid_r;
  logic                       out_fail_r;
  logic [         1:0]        out_count_r;
  logic [LOCATORS-1:0]        out_loc_valid_r;
  logic [LOCATORS-1:0][M-1:0] out_locator_r;
  logic [       N-1:0]        out_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_enable) begin
      out_valid_r <= roots_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && roots_valid_r) begin
      out_fail_r      <= fail_nxt;
      out_count_r     <= count_nxt;
      out_loc_valid_r <= loc_valid_nxt;
      out_locator_r   <= locator_nxt;
      out_mask_r      <= mask_nxt;
    end
  end

  assign o_valid     = out_valid_r;
  assign o_fail      = out_fail_r;
  assign o_count     = out_count_r;
  assign o_loc_valid = out_loc_valid_r;
  assign o_locator   = out_locator_r;
  assign o_mask      = out_mask_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (!gf_is_primitive(M, gf_poly_t'(POLY))) begin : g_poly
    $error("yf_bch_hd_t3: POLY is not a primitive polynomial of degree M");
  end

  if (N < 8 || N >= FIELD) begin : g_length
    $error("yf_bch_hd_t3: N must lie between 8 and 2^M - 1");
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
  else $error("yf_bch_hd_t3: output valid off the latency");

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || $past(
      i_enable
  ) || {power_valid_r, table_valid_r, roots_valid_r, out_valid_r} == $past(
      {power_valid_r, table_valid_r, roots_valid_r, out_valid_r}
  ))
  else $error("yf_bch_hd_t3: valid pipeline moved without enable");

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || 32'(o_count) == $countones(
      o_loc_valid
  ))
  else $error("yf_bch_hd_t3: count differs from the locators");

  a_fail_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && o_fail) || (o_loc_valid == '0 && o_count == 2'd0))
  else $error("yf_bch_hd_t3: correction on a failed word");

  // expected mask, decoded from the registered locators
  logic [N-1:0] check_mask;

  always_comb begin
    check_mask = '0;
    for (int unsigned k = 0; k < N; k++) begin
      for (int unsigned i = 0; i < LOCATORS; i++) begin
        if (o_loc_valid[i] && o_locator[i] == EXP[N-1-k]) begin
          check_mask[k] = 1'b1;
        end
      end
    end
  end

  a_mask_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_mask == check_mask)
  else $error("yf_bch_hd_t3: flip mask differs from the locators");

  a_locators_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid
      || !(o_loc_valid[0] && o_loc_valid[1] && o_locator[0] == o_locator[1])
      && !(o_loc_valid[0] && o_loc_valid[2] && o_locator[0] == o_locator[2])
      && !(o_loc_valid[1] && o_loc_valid[2] && o_locator[1] == o_locator[2]))
  else $error("yf_bch_hd_t3: two equal locators");

  // Simulation form of the proved result. The proof harness states that the
  // locators are those of the sent error, which the solver cannot know, and
  // here the locators of a decode must give back its syndromes and parities.
`ifndef FORMAL
  // syndromes and parities delayed by LATENCY enabled cycles
  logic [LATENCY-1:0][M-1:0] s1_history_r;
  logic [LATENCY-1:0][M-1:0] s3_history_r;
  logic [LATENCY-1:0][M-1:0] s5_history_r;
  logic [LATENCY-1:0]        parity_even_history_r;
  logic [LATENCY-1:0]        parity_odd_history_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      s1_history_r          <= {s1_history_r[LATENCY-2:0], i_s1};
      s3_history_r          <= {s3_history_r[LATENCY-2:0], i_s3};
      s5_history_r          <= {s5_history_r[LATENCY-2:0], i_s5};
      parity_even_history_r <= {parity_even_history_r[LATENCY-2:0], i_parity_even};
      parity_odd_history_r  <= {parity_odd_history_r[LATENCY-2:0], i_parity_odd};
    end
  end

  function automatic logic [M-1:0] power_sum(logic [LOCATORS-1:0] loc_valid,
                                             logic [LOCATORS-1:0][M-1:0] locator,
                                             int unsigned power);
    gf_t sum = '0;
    gf_t term;
    for (int unsigned i = 0; i < LOCATORS; i++) begin
      term = gf_t'(1);
      for (int unsigned p = 0; p < power; p++) begin
        term = gf_mul(term, gf_t'(locator[i]), M, gf_poly_t'(POLY));
      end
      if (loc_valid[i]) begin
        sum ^= term;
      end
    end
    return sum[M-1:0];
  endfunction

  logic [       M-1:0] out_s1;
  logic [       M-1:0] out_s3;
  logic [       M-1:0] out_s5;
  logic [LOCATORS-1:0] out_inside;
  logic [LOCATORS-1:0] out_even;

  always_comb begin
    out_s1 = power_sum(o_loc_valid, o_locator, 1);
    out_s3 = power_sum(o_loc_valid, o_locator, 3);
    out_s5 = power_sum(o_loc_valid, o_locator, 5);
    for (int unsigned i = 0; i < LOCATORS; i++) begin
      out_inside[i] = INSIDE[o_locator[i]];
      out_even[i]   = EVEN[o_locator[i]];
    end
  end

  a_locators_explain_syndromes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && !o_fail)
      || (out_s1 == s1_history_r[LATENCY-1] && out_s3 == s3_history_r[LATENCY-1]
      && out_s5 == s5_history_r[LATENCY-1]))
  else $error("yf_bch_hd_t3: locators do not give the syndromes of their word");

  a_locators_explain_parities :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && !o_fail)
      || ((o_loc_valid & ~out_inside) == '0
      && ^(o_loc_valid & out_even) == parity_even_history_r[LATENCY-1]
      && ^(o_loc_valid & ~out_even) == parity_odd_history_r[LATENCY-1]))
  else $error("yf_bch_hd_t3: locators outside the word or off its parities");

  // The proofs run on two-state models, so the X checks stay in simulation.
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_enable, i_valid}))
  else $error("yf_bch_hd_t3: unknown enable or valid");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enable && i_valid) || !$isunknown(
      {i_s1, i_s3, i_s5, i_parity_even, i_parity_odd}
  ))
  else $error("yf_bch_hd_t3: unknown syndrome or parity");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || !$isunknown(
      {o_fail, o_count, o_loc_valid, o_locator}
  ))
  else $error("yf_bch_hd_t3: unknown result");
`endif
`endif

endmodule
