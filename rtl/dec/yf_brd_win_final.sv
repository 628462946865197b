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
    localparam int unsigned CHECK_COUNT_W = $clog2(BRD_B + 1)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_beat,
    input  logic                                              i_clear,
    input  logic                                              i_flag_shift,
    input  logic                                              i_flag_set,
    input  logic                                              i_check,
    input  logic                                              i_sum,
    input  hard_block_t [   BRD_COLUMNS-1:0]                  i_final,
    output logic        [BRD_ROW_INFO_W-1:0]                  o_info,
    output logic                                              o_flag,
    output logic                                              o_check_fail,
    output logic        [ CHECK_COUNT_W-1:0]                  o_check_count,
    output logic        [          SUMS-1:0][SUM_COUNT_W-1:0] o_ones,
    output logic        [          SUMS-1:0][SUM_COUNT_W-1:0] o_zeros
);

  localparam int unsigned HALF = BRD_N;
  localparam int unsigned GROUPS_PER_SUM = GROUPS / SUMS;

  // ===========================================================================
  // Row fail flags
  // ===========================================================================
  // Index d holds row s - 101 + d of the slot whose stage 5 result is applied.
  logic [WIN_LIVE_ROWS-1:0] flag_r;
  logic                     flag_row_r;
  logic [WIN_LIVE_ROWS-1:0] flag_set_mask;

  always_comb begin
    flag_set_mask = '0;
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      flag_set_mask[2*c] = 1'b1;
    end
    flag_set_mask[WIN_LIVE_ROWS-1] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      flag_r <= '0;
    end else if (i_beat) begin
      if (i_flag_set) begin
        flag_r <= flag_r | flag_set_mask;
      end else if (i_flag_shift) begin
        flag_r     <= {1'b0, flag_r[WIN_LIVE_ROWS-1:1]};
        flag_row_r <= flag_r[0];
      end
    end
  end

  assign o_flag = flag_row_r;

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
          if (i_final[c].decision[BRD_B*r+j]) begin
            back_check[r] ^= CHECK_COLUMNS[HALF+BRD_B*c+j];
          end
          if (i_final[c].decision[BRD_B*j+r]) begin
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
  check_t [WIN_LIVE_ROWS-1:0][BRD_B-1:0] accumulator_r;
  check_t [        BRD_B-1:0]            done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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
        ones_bits[(WIN_BLOCK*c+p)/GROUP_W][p%GROUP_W] =
            i_final[c].decision[p] && !i_final[c].sign[p];
        zeros_bits[(WIN_BLOCK*c+p)/GROUP_W][p%GROUP_W] =
            !i_final[c].decision[p] && i_final[c].sign[p];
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
  logic [         SUMS-1:0][SUM_COUNT_W-1:0] ones_sum;
  logic [         SUMS-1:0][SUM_COUNT_W-1:0] zeros_sum;
  logic [CHECK_COUNT_W-1:0]                  check_count;

  always_comb begin
    ones_sum  = '0;
    zeros_sum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      ones_sum[g/GROUPS_PER_SUM] += SUM_COUNT_W'(ones_group_r[g]);
      zeros_sum[g/GROUPS_PER_SUM] += SUM_COUNT_W'(zeros_group_r[g]);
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
        o_info[BRD_INFO_W*i+k] = i_final[k/BRD_B].decision[BRD_B*i+k%BRD_B];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_flag_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> !(i_flag_set && i_flag_shift))
  else $error("yf_brd_win_final: flag set and shift in one beat");

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_clear
  ) |-> flag_r == '0 && accumulator_r == '0)
  else $error("yf_brd_win_final: flags or checks left after flush");
`endif

endmodule
