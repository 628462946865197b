// =============================================================================
// yf_gf_pkg.sv : GF(2^m) constant functions for table building
// =============================================================================

package yf_gf_pkg;

  // widest field the helpers take
  localparam int unsigned GF_MAX_M = 16;

  typedef logic [GF_MAX_M-1:0] gf_t;
  typedef logic [GF_MAX_M:0] gf_poly_t;

  // ===========================================================================
  // Field arithmetic
  // ===========================================================================
  function automatic gf_t gf_mask(int unsigned m);
    return gf_t'((32'd1 << m) - 1);
  endfunction

  function automatic gf_t gf_times_alpha(gf_t a, int unsigned m, gf_poly_t poly);
    gf_poly_t shifted;
    shifted = {a, 1'b0};
    if (a[m-1]) begin
      shifted ^= poly;
    end
    return gf_t'(shifted & gf_poly_t'(gf_mask(m)));
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b, int unsigned m, gf_poly_t poly);
    gf_t product = '0;
    gf_t addend = a;
    for (int unsigned i = 0; i < m; i++) begin
      if (b[i]) begin
        product ^= addend;
      end
      addend = gf_times_alpha(addend, m, poly);
    end
    return product;
  endfunction

  function automatic gf_t gf_alpha_power(int unsigned exponent, int unsigned m, gf_poly_t poly);
    gf_t power = gf_t'(1);
    for (int unsigned i = 0; i < exponent; i++) begin
      power = gf_times_alpha(power, m, poly);
    end
    return power;
  endfunction

  // x + x^2 + x^4 + ... + x^(2^(m-1)), which is 0 or 1
  function automatic logic gf_trace(gf_t a, int unsigned m, gf_poly_t poly);
    gf_t sum = '0;
    gf_t conjugate = a;
    for (int unsigned i = 0; i < m; i++) begin
      sum ^= conjugate;
      conjugate = gf_mul(conjugate, conjugate, m, poly);
    end
    return sum[0];
  endfunction

  // ===========================================================================
  // Field checks
  // ===========================================================================
  // alpha must have order 2^m - 1, so no power below that is 1
  function automatic bit gf_is_primitive(int unsigned m, gf_poly_t poly);
    gf_t power = gf_t'(1);
    if (m < 2 || m > GF_MAX_M || !poly[m] || !poly[0] || (poly >> (m + 1)) != '0) begin
      return 1'b0;
    end
    for (int unsigned i = 1; i < (32'd1 << m) - 1; i++) begin
      power = gf_times_alpha(power, m, poly);
      if (power == gf_t'(1)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
