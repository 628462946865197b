// =============================================================================
// yf_stc_win.sv : staircase decoder window on D and G banks
// =============================================================================

module yf_stc_win
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_engine_rst_n,
    input  logic                                       i_beat,
    input  logic                                       i_flush,
    // codeword register
    input  logic                                       i_first,
    input  logic           [HAM_WORD_INDEX_W-1:0]      i_index,
    input  logic           [       HAM_WORDS-1:0]      i_valid,
    input  logic           [       HAM_WORDS-1:0][HAM_N-1:0] i_sign,
    // inner decoder
    input  logic           [       HAM_WORDS-1:0]      i_ham_valid,
    input  logic           [       HAM_WORDS-1:0][HAM_N-1:0] i_ham_word,
    // tile row hand-over
    output logic                                       o_tile_valid,
    output logic                                       o_tile_first,
    output stc_tile_info_t                             o_tile_info,
    output logic           [        STC_TILE-1:0]      o_tile_row_fail,
    output logic                                       o_tile_block_fail,
    output logic           [STC_TILE_COUNT_W-1:0]      o_tile_ones,
    output logic           [STC_TILE_COUNT_W-1:0]      o_tile_zeros,
    output logic           [ STC_TILE_FAIL_W-1:0]      o_tile_uncorrectable
);

  // ===========================================================================
  // Lock start
  // ===========================================================================
  // The first beat after reset or a flush is beat 0 of the lock's first frame.
  logic started_r;
  logic lock_start;

  assign lock_start = i_beat && !started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      started_r <= 1'b0;
    end else if (i_beat) begin
      started_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Arrival
  // ===========================================================================
  logic                             complete;
  logic       [7:0]                 complete_row;
  logic                             hard_half;
  logic                             sign_half;
  tile_line_t                       hard_tiles;
  tile_line_t                       next_sign_tiles;
  logic       [7:0][STC_TILE_COUNT_W-1:0] parity_ones;
  logic       [7:0][STC_TILE_COUNT_W-1:0] parity_zeros;

  yf_stc_win_arrival u_arrival (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_beat           (i_beat),
      .i_flush          (i_flush),
      .i_first          (i_first),
      .i_index          (i_index),
      .i_valid          (i_valid),
      .i_sign           (i_sign),
      .i_ham_valid      (i_ham_valid),
      .i_ham_word       (i_ham_word),
      .o_complete       (complete),
      .o_complete_row   (complete_row),
      .i_hard_half      (hard_half),
      .i_sign_half      (sign_half),
      .o_hard_tiles     (hard_tiles),
      .o_next_sign_tiles(next_sign_tiles),
      .o_parity_ones    (parity_ones),
      .o_parity_zeros   (parity_zeros)
  );

  // ===========================================================================
  // Periods, slots and pointers
  // ===========================================================================
  stw_issue_t  [STW_TRIP-1:0] issue;
  stw_beat_t                  next;
  stw_access_t                egress_read;
  logic                       egress_first;
  logic        [2:0]          egress_slot;
  logic        [2:0]          egress_next_slot;

  yf_stc_win_timing u_timing (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat            (i_beat),
      .i_flush           (i_flush),
      .i_complete        (complete),
      .i_complete_row    (complete_row),
      .o_hard_half       (hard_half),
      .o_sign_half       (sign_half),
      .o_issue           (issue),
      .o_next            (next),
      .o_egress_read     (egress_read),
      .o_egress_first    (egress_first),
      .o_egress_slot     (egress_slot),
      .o_egress_next_slot(egress_next_slot)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================
  tile_t      [STW_TILES-1:0][1:0][1:0] hard;
  tile_line_t                           sign;
  tile_line_t                           row_write_tiles;
  tile_line_t                           column_write_tiles;

  yf_stc_win_banks u_banks (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_beat              (i_beat),
      .i_flush             (i_flush),
      .i_lock_start        (lock_start),
      .i_next              (next),
      .i_row_write_tiles   (row_write_tiles),
      .i_column_write_tiles(column_write_tiles),
      .i_hard_write_tiles  (hard_tiles),
      .i_next_sign_tiles   (next_sign_tiles),
      .o_hard              (hard),
      .o_sign              (sign)
  );

  // ===========================================================================
  // Pair decodes
  // ===========================================================================
  logic                    reject_write;
  logic [2:0]              reject_slot;
  logic [4:0]              reject_q;
  logic [STW_DECODERS-1:0] reject;

  yf_stc_win_decode u_decode (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_engine_rst_n      (i_engine_rst_n),
      .i_beat              (i_beat),
      .i_flush             (i_flush),
      .i_issue             (issue),
      .i_hard              (hard),
      .o_row_write_tiles   (row_write_tiles),
      .o_column_write_tiles(column_write_tiles),
      .o_reject_write      (reject_write),
      .o_reject_slot       (reject_slot),
      .o_reject_q          (reject_q),
      .o_reject            (reject)
  );

  // ===========================================================================
  // Final check and hand-over
  // ===========================================================================
  yf_stc_win_final u_final (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (lock_start),
      .i_reject_write      (reject_write),
      .i_reject_slot       (reject_slot),
      .i_reject_q          (reject_q),
      .i_reject            (reject),
      .i_egress_read       (egress_read),
      .i_egress_first      (egress_first),
      .i_egress_slot       (egress_slot),
      .i_egress_next_slot  (egress_next_slot),
      .i_hard              (hard),
      .i_sign              (sign),
      .i_parity_ones       (parity_ones),
      .i_parity_zeros      (parity_zeros),
      .o_tile_valid        (o_tile_valid),
      .o_tile_first        (o_tile_first),
      .o_tile_info         (o_tile_info),
      .o_tile_row_fail     (o_tile_row_fail),
      .o_tile_block_fail   (o_tile_block_fail),
      .o_tile_ones         (o_tile_ones),
      .o_tile_zeros        (o_tile_zeros),
      .o_tile_uncorrectable(o_tile_uncorrectable)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_start |-> i_first)
  else $error("yf_stc_win: lock starts away from beat 0 of a frame");
`endif

endmodule
