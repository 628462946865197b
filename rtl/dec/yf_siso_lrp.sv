// =============================================================================
// yf_siso_lrp.sv : least reliable positions and pattern syndromes
// =============================================================================

module yf_siso_lrp
  import yf_pkg::*;
  import yf_siso_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_enable,
    input  logic                          i_valid,
    input  rho_t          [POSITIONS-1:0] i_rho,
    input  logic          [POSITIONS-1:0] i_hard,
    output lrp_t          [     LRPS-1:0] o_lrp,
    output syndrome_t     [ PATTERNS-1:0] o_syndrome,
    output pattern_mask_t                 o_parity
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = POSITIONS / GROUP;  // 16
  localparam int unsigned BRANCH = 4;
  localparam int unsigned MIDDLE = GROUPS / BRANCH;  // 4

  // ===========================================================================
  // Leaves with their constant syndrome columns
  // ===========================================================================
  lrp_t [GROUPS-1:0][GROUP-1:0][0:0] leaf;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        leaf[g][i][0].rho      = i_rho[g*GROUP+i];
        leaf[g][i][0].hard     = i_hard[g*GROUP+i];
        leaf[g][i][0].position = pos_t'(g * GROUP + i);
        leaf[g][i][0].column   = syndrome_column(g * GROUP + i);
      end
    end
  end

  // ===========================================================================
  // Stage 4: four smallest of every group of sixteen
  // ===========================================================================
  lrp_t [GROUPS-1:0][LRPS-1:0] group_nxt;
  lrp_t [GROUPS-1:0][LRPS-1:0] group_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    yf_siso_rank #(
        .LISTS(GROUP),
        .DEPTH(1)
    ) u_rank (
        .i_lists   (leaf[g]),
        .o_smallest(group_nxt[g])
    );
  end

  // syndrome and parity of the hard decision
  syndrome_t syndrome_nxt;
  logic      parity_nxt;
  syndrome_t syndrome_r   [2];
  logic      parity_r     [2];

  always_comb begin
    syndrome_nxt = '0;
    for (int j = 0; j < POSITIONS; j++) begin
      if (i_hard[j]) begin
        syndrome_nxt ^= syndrome_column(j);
      end
    end
    parity_nxt = ^i_hard;
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      group_r <= group_nxt;
      syndrome_r[0] <= syndrome_nxt;
      parity_r[0] <= parity_nxt;
    end
  end

  // ===========================================================================
  // Stage 5: four smallest of every four groups
  // ===========================================================================
  lrp_t [MIDDLE-1:0][LRPS-1:0] middle_nxt;
  lrp_t [MIDDLE-1:0][LRPS-1:0] middle_r;

  for (genvar m = 0; m < MIDDLE; m++) begin : g_middle
    yf_siso_rank #(
        .LISTS(BRANCH),
        .DEPTH(LRPS)
    ) u_rank (
        .i_lists   (group_r[m*BRANCH+:BRANCH]),
        .o_smallest(middle_nxt[m])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      middle_r <= middle_nxt;
      syndrome_r[1] <= syndrome_r[0];
      parity_r[1] <= parity_r[0];
    end
  end

  // ===========================================================================
  // Stage 6: final four and the sixteen pattern syndromes
  // ===========================================================================
  lrp_t          [    LRPS-1:0] lrp_nxt;
  syndrome_t     [PATTERNS-1:0] pattern_syndrome_nxt;
  pattern_mask_t                pattern_parity_nxt;

  yf_siso_rank #(
      .LISTS(BRANCH),
      .DEPTH(LRPS)
  ) u_rank_final (
      .i_lists   (middle_r),
      .o_smallest(lrp_nxt)
  );

  always_comb begin
    for (int k = 0; k < PATTERNS; k++) begin
      pattern_syndrome_nxt[k] = syndrome_r[1];
      pattern_parity_nxt[k]   = parity_r[1] ^ (^k[LRPS-1:0]);
      for (int i = 0; i < LRPS; i++) begin
        if (k[i]) begin
          pattern_syndrome_nxt[k] ^= lrp_nxt[i].column;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_lrp      <= lrp_nxt;
      o_syndrome <= pattern_syndrome_nxt;
      o_parity   <= pattern_parity_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // i_valid marks a component in the output registers
  for (genvar i = 0; i + 1 < LRPS; i++) begin : g_order
    a_key_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_valid || {o_lrp[i].rho, o_lrp[i].position} < {o_lrp[i+1].rho, o_lrp[i+1].position})
    else $error("yf_siso_lrp: LRP %0d not below LRP %0d in key order", i, i + 1);
  end
`endif

endmodule
