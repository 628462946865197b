// =============================================================================
// yf_ham_sd_pkg.sv : inner code decoder types and check columns
// =============================================================================

package yf_ham_sd_pkg;

  import yf_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned HAM_POS_W = $clog2(HAM_N);  // 7
  localparam int unsigned HAM_REL_W = LLR_W - 1;  // |LLR|, 0..15
  localparam int unsigned HAM_LRPS = 4;
  localparam int unsigned HAM_PATTERNS = 2 ** HAM_LRPS;
  localparam int unsigned HAM_METRIC_W = 7;  // up to five reliabilities of 15

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [HAM_REL_W-1:0] ham_rel_t;
  typedef logic [HAM_POS_W-1:0] ham_pos_t;
  typedef logic [HAM_PARITY_W-1:0] ham_syndrome_t;
  typedef logic [HAM_METRIC_W-1:0] ham_metric_t;
  typedef logic [HAM_LRPS-1:0] ham_pattern_t;

  // one position as it moves through the least reliable search
  typedef struct packed {
    ham_rel_t rel;
    ham_pos_t position;
  } ham_lrp_t;

  // ===========================================================================
  // Check columns
  // ===========================================================================
  // Columns below HAM_K are the values with the top bit set and an odd weight
  // of three or more, ascending, and the parity columns are unit vectors.
  function automatic ham_syndrome_t ham_column(int unsigned position);
    int unsigned index = 0;
    int unsigned weight;
    if (position >= HAM_K) begin
      return ham_syndrome_t'(1 << (position - HAM_K));
    end
    for (int unsigned value = 2 ** (HAM_PARITY_W - 1); value < 2 ** HAM_PARITY_W; value++) begin
      weight = 0;
      for (int unsigned i = 0; i < HAM_PARITY_W; i++) begin
        weight += (value >> i) & 1;
      end
      if (weight >= 3 && weight % 2 == 1) begin
        if (index == position) begin
          return ham_syndrome_t'(value);
        end
        index++;
      end
    end
    return '0;
  endfunction

  typedef ham_syndrome_t [HAM_N-1:0] ham_columns_t;

  function automatic ham_columns_t ham_columns();
    ham_columns_t columns;
    for (int unsigned j = 0; j < HAM_N; j++) begin
      columns[j] = ham_column(j);
    end
    return columns;
  endfunction

  localparam ham_columns_t HAM_COLUMNS = ham_columns();

endpackage
