// =============================================================================
// yf_mutant_row_to_tiles.sv : tile row split for equivalence proofs
// =============================================================================

module yf_mutant_row_to_tiles
  import yf_stc_win_pkg::*;
(
    input  logic       [STW_ROW_W-1:0] i_row,
    output tile_line_t                 o_tiles
);

  assign o_tiles = row_to_tiles(i_row);

endmodule
