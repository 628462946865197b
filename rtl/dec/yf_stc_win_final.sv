// =============================================================================
// yf_stc_win_final.sv : staircase egress read, final check and flags
// =============================================================================

module yf_stc_win_final
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    // registered reject flags from the pair decodes
    input  logic                                          i_reject_write,
    input  logic           [                 2:0]         i_reject_slot,
    input  logic           [                 4:0]         i_reject_q,
    input  logic           [    STW_DECODERS-1:0]         i_reject,
    // egress read of this beat
    input  stw_access_t                                   i_egress_read,
    input  logic                                          i_egress_first,
    input  logic           [                 2:0]         i_egress_slot,
    input  logic           [                 2:0]         i_egress_next_slot,
    input  tile_t          [       STW_TILES-1:0][1:0][1:0] i_hard,
    input  tile_line_t                                    i_sign,
    input  logic           [                 7:0][STC_TILE_COUNT_W-1:0] i_parity_ones,
    input  logic           [                 7:0][STC_TILE_COUNT_W-1:0] i_parity_zeros,
    // tile row hand-over
    output logic                                          o_tile_valid,
    output logic                                          o_tile_first,
    output stc_tile_info_t                                o_tile_info,
    output logic           [        STC_TILE-1:0]         o_tile_row_fail,
    output logic                                          o_tile_block_fail,
    output logic           [STC_TILE_COUNT_W-1:0]         o_tile_ones,
    output logic           [STC_TILE_COUNT_W-1:0]         o_tile_zeros,
    output logic           [ STC_TILE_FAIL_W-1:0]         o_tile_uncorrectable
);

  localparam int unsigned BLOCK_ROW_COUNT_W = $clog2(STC_COLUMNS + 1);
  localparam int unsigned LAST_ROW = STW_TILES - 1;

  typedef logic [STC_COLUMNS-1:0] block_row_t;

  // bits of a block row as a polynomial in x^(509 - column) mod g(x)
  function automatic syndrome_t row_remainder(block_row_t row);
    syndrome_t result = '0;
    for (int unsigned c = 0; c < STC_COLUMNS; c++) begin
      if (row[c]) begin
        result ^= STW_REMAINDERS[STC_COLUMNS-1-c];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Reject flags
  // ===========================================================================
  // Each decode of a pair overwrites its flags, so after the fifth decode a
  // slot holds the last decode of every component until egress of its block.
  logic [STW_PAIR_SLOTS-1:0][STC_ROWS-1:0] reject_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reject_r <= '0;
    end else if (i_reject_write) begin
      for (int unsigned s = 0; s < STW_PAIR_SLOTS; s++) begin
        if (i_reject_slot == 3'(s)) begin
          reject_r[s][STC_TILE*i_reject_q+:STC_TILE] <= i_reject;
        end
      end
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  // The egress pipeline runs in every cycle, so a tile row leaves a fixed
  // number of cycles after its read. It is not cleared by a flush, and a
  // tile row read before the flush is handed over after it.
  logic       read_valid_r;
  logic [2:0] read_block_r;
  logic [4:0] read_row_r;
  logic       read_first_r;
  logic [2:0] read_slot_r;
  logic [2:0] read_next_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_egress_read.enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_egress_read.enable) begin
      read_block_r     <= i_egress_read.block;
      read_row_r       <= i_egress_read.index;
      read_first_r     <= i_egress_first;
      read_slot_r      <= i_egress_slot;
      read_next_slot_r <= i_egress_next_slot;
    end
  end

  // ===========================================================================
  // Tile stage
  // ===========================================================================
  logic                 tile_valid_r;
  logic [2:0]           tile_block_r;
  logic [4:0]           tile_row_r;
  logic                 tile_first_r;
  logic [2:0]           tile_slot_r;
  logic [2:0]           tile_next_slot_r;
  logic [STW_ROW_W-1:0] tile_hard_r;
  logic [STW_ROW_W-1:0] tile_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_valid_r <= 1'b0;
    end else begin
      tile_valid_r <= read_valid_r;
    end
  end

  tile_line_t read_banks;

  always_comb begin
    for (int unsigned d = 0; d < STW_TILES; d++) begin
      read_banks[d] = i_hard[d][read_block_r[0]][read_row_r[0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      tile_block_r     <= read_block_r;
      tile_row_r       <= read_row_r;
      tile_first_r     <= read_first_r;
      tile_slot_r      <= read_slot_r;
      tile_next_slot_r <= read_next_slot_r;
      tile_hard_r      <= tiles_to_row(from_banks(read_banks, read_row_r));
      tile_sign_r      <= tiles_to_row(i_sign);
    end
  end

  // ===========================================================================
  // Check stage
  // ===========================================================================
  // Egress of block j - 1 adds its tile rows to the front part of components
  // (j, c + 2) by Horner's rule, 16 bits a read. Tile row t of block j then
  // completes components (j, 16t) to (j, 16t + 15) with their row bits.
  logic [1:0][STC_ROWS-1:0][STW_SYNDROME_W-1:0] front_r;

  block_row_t [STC_TILE-1:0] hard_rows;
  block_row_t [STC_TILE-1:0] sign_rows;
  logic       [STC_TILE-1:0] syndrome_fail;
  logic       [STC_TILE-1:0] row_reject;
  logic                      block_reject;

  always_comb begin
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      syndrome_t front;
      hard_rows[i]     = tile_hard_r[STC_COLUMNS*i+:STC_COLUMNS];
      sign_rows[i]     = tile_sign_r[STC_COLUMNS*i+:STC_COLUMNS];
      front            = front_r[tile_block_r[0]][STC_TILE*tile_row_r+i];
      syndrome_fail[i] = (shift_remainder(front, STC_COLUMNS) ^ row_remainder(hard_rows[i])) != '0;
    end
    row_reject   = '0;
    block_reject = 1'b0;
    for (int unsigned s = 0; s < STW_PAIR_SLOTS; s++) begin
      if (tile_slot_r == 3'(s)) begin
        row_reject = reject_r[s][STC_TILE*tile_row_r+:STC_TILE];
      end

      // A failed column component flags the whole block even when row
      // components failed, because a row decoded into another codeword passes.
      if (tile_next_slot_r == 3'(s)) begin
        block_reject = reject_r[s][STC_ZERO_ROWS+STC_INFO_W-1:STC_ZERO_ROWS] != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned c = 0; c < STC_ROWS; c++) begin
          front_r[s][c] <= '0;
        end
      end
    end else if (tile_valid_r) begin
      for (int unsigned c = 0; c < STC_COLUMNS; c++) begin
        syndrome_t chunk;
        chunk = '0;
        for (int unsigned i = 0; i < STC_TILE; i++) begin
          chunk[STC_TILE-1-i] = hard_rows[i][c];
        end
        front_r[!tile_block_r[0]][c+STC_ZERO_ROWS] <=
            shift_remainder(front_r[!tile_block_r[0]][c+STC_ZERO_ROWS], STC_TILE) ^ chunk;
      end
      for (int unsigned i = 0; i < STC_TILE; i++) begin
        front_r[tile_block_r[0]][STC_TILE*tile_row_r+i] <= '0;
      end
    end
  end

  logic                                    check_valid_r;
  logic                                    check_first_r;
  stc_tile_info_t                          check_info_r;
  logic [STC_TILE-1:0]                     check_row_fail_r;
  logic [STC_TILE-1:0]                     check_syndrome_fail_r;
  logic                                    check_block_fail_r;
  logic [STC_TILE-1:0][BLOCK_ROW_COUNT_W-1:0]    check_ones_r;
  logic [STC_TILE-1:0][BLOCK_ROW_COUNT_W-1:0]    check_zeros_r;
  logic [STC_TILE_COUNT_W-1:0]             check_parity_ones_r;
  logic [STC_TILE_COUNT_W-1:0]             check_parity_zeros_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= tile_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tile_valid_r) begin
      check_first_r         <= tile_block_r == '0 && tile_row_r == '0;
      check_row_fail_r      <= row_reject | syndrome_fail;
      check_syndrome_fail_r <= syndrome_fail;
      check_block_fail_r    <= block_reject || tile_first_r;
      for (int unsigned i = 0; i < STC_TILE; i++) begin
        check_info_r[STC_INFO_W*i+:STC_INFO_W] <= hard_rows[i][STC_INFO_W-1:0];
        check_ones_r[i]  <= BLOCK_ROW_COUNT_W'($countones(hard_rows[i] & ~sign_rows[i]));
        check_zeros_r[i] <= BLOCK_ROW_COUNT_W'($countones(~hard_rows[i] & sign_rows[i]));
      end
      if (tile_row_r == 5'(LAST_ROW)) begin
        check_parity_ones_r  <= i_parity_ones[tile_block_r];
        check_parity_zeros_r <= i_parity_zeros[tile_block_r];
      end else begin
        check_parity_ones_r  <= '0;
        check_parity_zeros_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Hand-over registers
  // ===========================================================================
  logic [STC_TILE_COUNT_W-1:0] ones_sum;
  logic [STC_TILE_COUNT_W-1:0] zeros_sum;

  always_comb begin
    ones_sum  = check_parity_ones_r;
    zeros_sum = check_parity_zeros_r;
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      ones_sum  = ones_sum + STC_TILE_COUNT_W'(check_ones_r[i]);
      zeros_sum = zeros_sum + STC_TILE_COUNT_W'(check_zeros_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tile_valid <= 1'b0;
    end else begin
      o_tile_valid <= check_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      o_tile_first         <= check_first_r;
      o_tile_info          <= check_info_r;
      o_tile_row_fail      <= check_row_fail_r;
      o_tile_block_fail    <= check_block_fail_r;
      o_tile_ones          <= ones_sum;
      o_tile_zeros         <= zeros_sum;
      o_tile_uncorrectable <= STC_TILE_FAIL_W'($countones(check_syndrome_fail_r));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // hand-over in the fixed cycle after the read
  logic [STW_HANDOVER-1:0] read_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_history_r <= '0;
    end else begin
      read_history_r <= {read_history_r[STW_HANDOVER-2:0], i_egress_read.enable};
    end
  end

  a_handover_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tile_valid == read_history_r[STW_HANDOVER-1])
  else $error("yf_stc_win_final: tile row hand-over off its fixed cycle");

`ifndef FORMAL
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tile_valid |-> !$isunknown({o_tile_first, o_tile_info, o_tile_row_fail,
                                    o_tile_block_fail, o_tile_ones, o_tile_zeros,
                                    o_tile_uncorrectable}))
  else $error("yf_stc_win_final: unknown hand-over value");

  a_tile_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_valid_r |-> !$isunknown({tile_hard_r, tile_sign_r}))
  else $error("yf_stc_win_final: egress read of an unwritten tile");
`endif
`endif

endmodule
