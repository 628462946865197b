// =============================================================================
// yf_siso_pkg.sv : soft engine types, constants and syndrome columns
// =============================================================================

package yf_siso_pkg;

  import yf_pkg::*;
  import yf_gf_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned POSITIONS = BRD_COMPONENT_W;  // 256
  localparam int unsigned LAST = POSITIONS - 1;  // extended bit
  localparam int unsigned POS_W = $clog2(POSITIONS);
  localparam int unsigned LRPS = 4;
  localparam int unsigned PATTERNS = 2 ** LRPS;
  localparam int unsigned FIXES = 2;  // corrections of one t=2 decode
  localparam int unsigned SYN_W = 2 * BRD_GF_M;  // S1 above S3

  // list entries: the LRPs, bit 255, then two corrections per pattern
  localparam int unsigned ENTRY_LAST = LRPS;
  localparam int unsigned ENTRY_FIX = LRPS + 1;
  localparam int unsigned ENTRIES = ENTRY_FIX + FIXES * PATTERNS;  // 37

  // ===========================================================================
  // Number formats
  // ===========================================================================
  localparam int unsigned RHO_W = 5;  // |r|
  localparam int unsigned SUM_W = 7;  // L + A before saturation
  localparam int unsigned GAIN_W = 5;  // |A|, 0..29
  localparam int unsigned METRIC_W = 8;
  localparam int unsigned METRIC_MAX = 217;
  localparam int unsigned MARGIN_W = 10;  // E before sat15, -248..248

  localparam int unsigned EXT_MAX = 15;
  localparam int unsigned SOFT_MAX = 31;
  localparam int unsigned BETA = 4;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [RHO_W-1:0] rho_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BRD_GF_M-1:0] gf_exp_t;
  typedef logic [SYN_W-1:0] syndrome_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [PATTERNS-1:0] pattern_mask_t;
  typedef logic signed [EXT_W-1:0] ext_t;

  // one least reliable position as it moves through the search
  typedef struct packed {
    rho_t      rho;
    logic      hard;
    pos_t      position;
    syndrome_t column;
  } lrp_t;

  // one position of the short list with the candidates that flip it
  typedef struct packed {
    logic          valid;
    pos_t          position;
    rho_t          rho;
    logic          hard;
    pattern_mask_t flips;
  } entry_t;

  // ===========================================================================
  // Syndrome columns
  // ===========================================================================
  // Bit 255 is outside both syndromes and counts in the parity only.
  function automatic syndrome_t syndrome_column(int unsigned position);
    int unsigned                power;
    logic        [BRD_GF_M-1:0] s1;
    logic        [BRD_GF_M-1:0] s3;
    if (position >= LAST) begin
      return '0;
    end
    power = LAST - 1 - position;
    s1 = BRD_GF_M'(gf_alpha_power(power, BRD_GF_M, gf_poly_t'(BRD_GF_POLY)));
    s3 = BRD_GF_M'(gf_alpha_power((3 * power) % LAST, BRD_GF_M, gf_poly_t'(BRD_GF_POLY)));
    return {s1, s3};
  endfunction

  // (e * v + 8) >> 4, the rounded a-priori magnitude
  function automatic logic [GAIN_W-1:0] apriori_gain(logic [EXT_W-1:0] magnitude,
                                                     logic [EXT_SCALE_W-1:0] scale);
    logic [9:0] product;
    product = 10'(magnitude) * 10'(scale) + 10'd8;
    return GAIN_W'(product >> 4);
  endfunction

endpackage
