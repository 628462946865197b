// =============================================================================
// yf_mutant_siso_rank.sv : both rank trees for equivalence proofs
// =============================================================================

module yf_mutant_siso_rank
  import yf_siso_pkg::*;
#(
    localparam int unsigned GROUP  = 16,
    localparam int unsigned BRANCH = 4
) (
    input  lrp_t [ GROUP-1:0][     0:0] i_leaves,
    input  lrp_t [BRANCH-1:0][LRPS-1:0] i_groups,
    output lrp_t [  LRPS-1:0]           o_group,
    output lrp_t [  LRPS-1:0]           o_middle
);

  // parameters of the two instances in yf_siso_lrp
  yf_siso_rank #(
      .LISTS(GROUP),
      .DEPTH(1)
  ) u_group (
      .i_lists   (i_leaves),
      .o_smallest(o_group)
  );

  yf_siso_rank #(
      .LISTS(BRANCH),
      .DEPTH(LRPS)
  ) u_middle (
      .i_lists   (i_groups),
      .o_smallest(o_middle)
  );

endmodule
