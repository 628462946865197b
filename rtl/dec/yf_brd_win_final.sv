// =============================================================================
// yf_brd_win_final.sv : lane row flags, final check and egress counts
// =============================================================================

module yf_brd_win_final
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    localparam int unsigned GROUP_W       = 64,
    localparam int unsigned GROUPS        = BRD_B * BRD_N / GROUP_W,              // 32
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1),
    localparam int unsigned SUMS          = 4,
    localparam int unsigned SUM_COUNT_W   = $clog2(GROUP_W * GROUPS / SUMS + 1),
    localparam int unsigned CHECK_COUNT_W = $clog2(BRD_B + 1),
    localparam int unsigned FLAG_ROWS     = 32,
    localparam int unsigned FLAG_INDEX_W  = $clog2(FLAG_ROWS)
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_beat,
    input  logic                                             i_clear,
    input  logic                                             i_flag_set,
    input  logic       [  FLAG_INDEX_W-1:0]                  i_flag_slot,
    input  logic       [     BRD_COLUMNS:0]                  i_flag_rows,
    input  logic       [  FLAG_INDEX_W-1:0]                  i_egress_slot,
    input  logic                                             i_load,
    input  logic                                             i_check,
    input  logic                                             i_sum,
    input  bit_block_t [   BRD_COLUMNS-1:0]                  i_decision,
    input  bit_block_t [   BRD_COLUMNS-1:0]                  i_sign,
    output logic       [BRD_ROW_INFO_W-1:0]                  o_info,
    output logic                                             o_flag,
    output logic                                             o_check_fail,
    output logic       [ CHECK_COUNT_W-1:0]                  o_check_count,
    output logic       [          SUMS-1:0][SUM_COUNT_W-1:0] o_ones,
    output logic       [          SUMS-1:0][SUM_COUNT_W-1:0] o_zeros
);

  localparam int unsigned HALF = BRD_N;
  localparam int unsigned GROUPS_PER_SUM = GROUPS / SUMS;

  // ===========================================================================
  // Row fail flags
  // ===========================================================================
  // Flags sit at their row modulo 32. A stage 5 decode of slot s flags its back
  // row s - 80 (bit 8 of the row mask) and the front rows s - 101 + 2C (bit C)
  // that are not history. Egress of slot s takes and clears row s - 104.
  localparam int unsigned BACK_LAG = 80;
  localparam int unsigned FRONT_LAG = 101;
  localparam int unsigned EGRESS_LAG = 104;

  logic [   FLAG_ROWS-1:0] flag_r;
  logic                    flag_row_r;
  logic [   FLAG_ROWS-1:0] flag_set_mask;
  logic [FLAG_INDEX_W-1:0] egress_row;

  always_comb begin
    flag_set_mask = '0;
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      if (i_flag_rows[c]) begin
        flag_set_mask[FLAG_INDEX_W'(i_flag_slot - FLAG_INDEX_W'(FRONT_LAG) + FLAG_INDEX_W'(2 * c))] =
            1'b1;
      end
    end
    if (i_flag_rows[BRD_COLUMNS]) begin
      flag_set_mask[FLAG_INDEX_W'(i_flag_slot-FLAG_INDEX_W'(BACK_LAG))] = 1'b1;
    end
  end

  assign egress_row = i_egress_slot - FLAG_INDEX_W'(EGRESS_LAG);

  // The egress clear and a stage 5 set can meet in one cycle, so both are
  // applied together.
  logic [FLAG_ROWS-1:0] flag_clear_mask;
  logic [FLAG_ROWS-1:0] flag_add_mask;

  always_comb begin
    flag_clear_mask = '0;
    if (i_load) begin
      flag_clear_mask[egress_row] = 1'b1;
    end
    flag_add_mask = (i_beat && i_flag_set) ? flag_set_mask : '0;
  end

  // The flag of the leaving row is kept through a flush, because a row read
  // in the last beat before the flush loads it in the cycle of the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      flag_r <= '0;
    end else begin
      flag_r <= (flag_r & ~flag_clear_mask) | flag_add_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_row_r <= 1'b0;
    end else if (i_load) begin
      flag_row_r <= flag_r[egress_row];
    end
  end

  assign o_flag = flag_row_r;

  // ===========================================================================
  // Final words
  // ===========================================================================
  // The D and G macro outputs are captured here in the cycle after the egress read.
  bit_block_t [BRD_COLUMNS-1:0] decision_r;
  bit_block_t [BRD_COLUMNS-1:0] sign_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      decision_r <= i_decision;
      sign_r     <= i_sign;
    end
  end

  // ===========================================================================
  // Final check contributions
  // ===========================================================================
  check_t [      BRD_B-1:0]            back_check;
  check_t [BRD_COLUMNS-1:0][BRD_B-1:0] front_check;

  always_comb begin
    back_check  = '0;
    front_check = '0;
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned r = 0; r < BRD_B; r++) begin
        for (int unsigned j = 0; j < BRD_B; j++) begin
          if (decision_r[c][BRD_B*r+j]) begin
            back_check[r] ^= CHECK_COLUMNS[HALF+BRD_B*c+j];
          end
          if (decision_r[c][BRD_B*j+r]) begin
            front_check[c][r] ^= CHECK_COLUMNS[BRD_B*c+j];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Check accumulators
  // ===========================================================================
  // Row d holds the components of block row R + d while row R leaves. Column C
  // of the leaving row adds front bits to row 21 - 2C, and row 0 completes.
  // The clear comes one cycle after the flag clear, together with the check
  // of a row read in the last beat before the flush, which still needs them.
  check_t [WIN_LIVE_ROWS-1:0][BRD_B-1:0] accumulator_r;
  check_t [        BRD_B-1:0]            done_r;
  logic                                  check_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_clear_r <= 1'b0;
    end else begin
      check_clear_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || check_clear_r) begin
      accumulator_r <= '0;
    end else if (i_check) begin
      for (int unsigned d = 0; d + 1 < WIN_LIVE_ROWS; d++) begin
        accumulator_r[d] <= accumulator_r[d+1];
      end
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        for (int unsigned r = 0; r < BRD_B; r++) begin
          accumulator_r[BRD_SPAN-1-2*c][r] <= accumulator_r[BRD_SPAN-2*c][r] ^ front_check[c][r];
        end
      end
      accumulator_r[WIN_LIVE_ROWS-1] <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_check) begin
      for (int unsigned r = 0; r < BRD_B; r++) begin
        done_r[r] <= accumulator_r[0][r] ^ back_check[r];
      end
    end
  end

  // ===========================================================================
  // Corrected bit counts
  // ===========================================================================
  logic [GROUPS-1:0][GROUP_W-1:0] ones_bits;
  logic [GROUPS-1:0][GROUP_W-1:0] zeros_bits;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] ones_group_r;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] zeros_group_r;

  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned p = 0; p < WIN_BLOCK; p++) begin
        ones_bits[(WIN_BLOCK*c+p)/GROUP_W][p%GROUP_W]  = decision_r[c][p] && !sign_r[c][p];
        zeros_bits[(WIN_BLOCK*c+p)/GROUP_W][p%GROUP_W] = !decision_r[c][p] && sign_r[c][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_check) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        ones_group_r[g]  <= GROUP_COUNT_W'($countones(ones_bits[g]));
        zeros_group_r[g] <= GROUP_COUNT_W'($countones(zeros_bits[g]));
      end
    end
  end

  // ===========================================================================
  // Sums
  // ===========================================================================
  localparam int unsigned GROUPS_PER_COLUMN = WIN_BLOCK / GROUP_W;  // 4
  localparam int unsigned COLUMNS_PER_SUM = GROUPS_PER_SUM / GROUPS_PER_COLUMN;  // 2

  logic [         SUMS-1:0][SUM_COUNT_W-1:0] ones_sum;
  logic [         SUMS-1:0][SUM_COUNT_W-1:0] zeros_sum;
  logic [CHECK_COUNT_W-1:0]                  check_count;

  // Sums 0 and 1 take the even block columns and sums 2 and 3 the odd ones,
  // because a gang returns the odd columns to the line that carried them.
  function automatic int unsigned sum_of_group(input int unsigned g);
    int unsigned column;
    column = g / GROUPS_PER_COLUMN;
    return (column % 2) * (SUMS / 2) + (column / 2) / COLUMNS_PER_SUM;
  endfunction

  always_comb begin
    ones_sum  = '0;
    zeros_sum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      ones_sum[sum_of_group(g)] += SUM_COUNT_W'(ones_group_r[g]);
      zeros_sum[sum_of_group(g)] += SUM_COUNT_W'(zeros_group_r[g]);
    end
    check_count = '0;
    for (int unsigned r = 0; r < BRD_B; r++) begin
      check_count += CHECK_COUNT_W'(done_r[r] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      o_ones        <= ones_sum;
      o_zeros       <= zeros_sum;
      o_check_count <= check_count;
      o_check_fail  <= (check_count != '0);
    end
  end

  // ===========================================================================
  // Information bits
  // ===========================================================================
  always_comb begin
    for (int unsigned i = 0; i < BRD_B; i++) begin
      for (int unsigned k = 0; k < BRD_INFO_W; k++) begin
        o_info[BRD_INFO_W*i+k] = decision_r[k/BRD_B][BRD_B*i+k%BRD_B];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_flag_apart_from_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_beat && i_flag_set |-> !flag_set_mask[egress_row])
  else $error("yf_brd_win_final: flag set on the row leaving");

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n && i_clear
  ) |-> flag_r == '0 ##1 accumulator_r == '0)
  else $error("yf_brd_win_final: flags or checks left after flush");
`endif

endmodule
