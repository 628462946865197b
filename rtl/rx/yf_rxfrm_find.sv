// =============================================================================
// yf_rxfrm_find.sv : lowest FAW match and tracked position lookup
// =============================================================================

module yf_rxfrm_find
  import yf_pkg::*;
#(
    localparam int unsigned POSITION_W = $clog2(BEAT_W)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_valid,
    input  logic [    BEAT_W-1:0] i_match,
    input  logic [POSITION_W-1:0] i_search_position,
    input  logic [POSITION_W-1:0] i_lock_position,
    output logic                  o_valid,
    output logic                  o_any,
    output logic [POSITION_W-1:0] o_first,
    output logic                  o_any_above,
    output logic [POSITION_W-1:0] o_first_above,
    output logic                  o_search_match,
    output logic                  o_lock_match
);

  // ===========================================================================
  // Groups
  // ===========================================================================
  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = BEAT_W / GROUP_W;
  localparam int unsigned OFFSET_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_IW = $clog2(GROUPS);

  // Pairwise tree, so the depth grows with the log of the width
  function automatic logic [OFFSET_W-1:0] lowest_set(input logic [GROUP_W-1:0] bits);
    logic [GROUP_W-1:0]               any;
    logic [GROUP_W-1:0][OFFSET_W-1:0] index;
    any   = bits;
    index = '0;
    for (int level = 0; level < OFFSET_W; level++) begin
      for (int i = 0; i < (GROUP_W >> (level + 1)); i++) begin
        if (any[2*i]) begin
          index[i] = index[2*i];
        end else begin
          index[i] = index[2*i+1];
          index[i][level] = 1'b1;
        end
        any[i] = any[2*i] | any[2*i+1];
      end
    end
    return index[0];
  endfunction

  // ===========================================================================
  // Positions above the locked one
  // ===========================================================================
  // The mask follows the locked position two cycles late. It is only used at
  // the frame start of the lock, which is a frame after any change. The
  // compare is split by group to keep the fan-out of each term at 32.
  logic [ GROUPS-1:0] group_above_r;
  logic [ GROUPS-1:0] group_same_r;
  logic [GROUP_W-1:0] offset_above_r;
  logic [ BEAT_W-1:0] above_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_above_r[g] <= GROUP_IW'(g) > i_lock_position[POSITION_W-1:OFFSET_W];
      group_same_r[g]  <= GROUP_IW'(g) == i_lock_position[POSITION_W-1:OFFSET_W];
    end
    for (int i = 0; i < GROUP_W; i++) begin
      offset_above_r[i] <= OFFSET_W'(i) > i_lock_position[OFFSET_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP_W; i++) begin
        above_r[g*GROUP_W+i] <= group_above_r[g] || (group_same_r[g] && offset_above_r[i]);
      end
    end
  end

  // ===========================================================================
  // Group stage
  // ===========================================================================
  logic [  GROUPS-1:0]               group_any_r;
  logic [  GROUPS-1:0][OFFSET_W-1:0] group_first_r;
  logic [  GROUPS-1:0]               group_any_above_r;
  logic [  GROUPS-1:0][OFFSET_W-1:0] group_first_above_r;
  logic [  GROUPS-1:0]               group_search_r;
  logic [  GROUPS-1:0]               group_lock_r;
  logic [GROUP_IW-1:0]               search_group_r;
  logic [GROUP_IW-1:0]               lock_group_r;
  logic                              valid_1_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_W-1:0] bits;
    logic [GROUP_W-1:0] bits_above;

    assign bits       = i_match[g*GROUP_W+:GROUP_W];
    assign bits_above = bits & above_r[g*GROUP_W+:GROUP_W];

    always_ff @(posedge i_clk) begin
      group_any_r[g]         <= |bits;
      group_first_r[g]       <= lowest_set(bits);
      group_any_above_r[g]   <= |bits_above;
      group_first_above_r[g] <= lowest_set(bits_above);
      group_search_r[g]      <= bits[i_search_position[OFFSET_W-1:0]];
      group_lock_r[g]        <= bits[i_lock_position[OFFSET_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    search_group_r <= i_search_position[POSITION_W-1:OFFSET_W];
    lock_group_r   <= i_lock_position[POSITION_W-1:OFFSET_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
    end
  end

  // ===========================================================================
  // Beat stage
  // ===========================================================================
  logic [GROUP_IW-1:0] first_group;
  logic [GROUP_IW-1:0] first_above_group;

  assign first_group       = GROUP_IW'(lowest_set(group_any_r));
  assign first_above_group = GROUP_IW'(lowest_set(group_any_above_r));

  logic                  valid_2_r;
  logic                  any_r;
  logic [POSITION_W-1:0] first_r;
  logic                  any_above_r;
  logic [POSITION_W-1:0] first_above_r;
  logic                  search_match_r;
  logic                  lock_match_r;

  always_ff @(posedge i_clk) begin
    any_r          <= |group_any_r;
    first_r        <= {first_group, group_first_r[first_group]};
    any_above_r    <= |group_any_above_r;
    first_above_r  <= {first_above_group, group_first_above_r[first_above_group]};
    search_match_r <= group_search_r[search_group_r];
    lock_match_r   <= group_lock_r[lock_group_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  assign o_valid        = valid_2_r;
  assign o_any          = any_r;
  assign o_first        = first_r;
  assign o_any_above    = any_above_r;
  assign o_first_above  = first_above_r;
  assign o_search_match = search_match_r;
  assign o_lock_match   = lock_match_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_first_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_2_r && any_r |-> ~$isunknown(
      first_r
  ));
`endif

endmodule
