// =============================================================================
// yf_gf_mul.sv : GF(2^m) multiplier, one AND plane and XOR trees
// =============================================================================

module yf_gf_mul #(
    parameter int unsigned M = 8,
    parameter logic [M:0] POLY = 9'h11D
) (
    input  logic [M-1:0] i_a,
    input  logic [M-1:0] i_b,
    output logic [M-1:0] o_product
);

  import yf_gf_pkg::*;

  localparam int unsigned TERMS = M * M;

  typedef logic [M-1:0][TERMS-1:0] term_mask_t;

  // ===========================================================================
  // Term masks
  // ===========================================================================
  // Term a[k] b[i] sits at bit i*M + k and adds alpha^(i+k) to the product.
  function automatic term_mask_t term_masks();
    term_mask_t masks = '0;
    gf_t        power;
    for (int unsigned i = 0; i < M; i++) begin
      for (int unsigned k = 0; k < M; k++) begin
        power = gf_alpha_power(i + k, M, gf_poly_t'(POLY));
        for (int unsigned j = 0; j < M; j++) begin
          masks[j][i*M+k] = power[j];
        end
      end
    end
    return masks;
  endfunction

  localparam term_mask_t TERM_MASKS = term_masks();

  // ===========================================================================
  // Partial products and reduction
  // ===========================================================================
  logic [TERMS-1:0] terms;

  always_comb begin
    for (int unsigned i = 0; i < M; i++) begin
      for (int unsigned k = 0; k < M; k++) begin
        terms[i*M+k] = i_a[k] & i_b[i];
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < M; j++) begin
      o_product[j] = ^(terms & TERM_MASKS[j]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (!gf_is_primitive(M, gf_poly_t'(POLY))) begin : g_poly
    $error("yf_gf_mul: POLY is not a primitive polynomial of degree M");
  end
`endif

endmodule
