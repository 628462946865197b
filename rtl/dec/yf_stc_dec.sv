// =============================================================================
// yf_stc_dec.sv : staircase decoder, inner decoder and window
// =============================================================================

module yf_stc_dec
  import yf_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic           [       HAM_WORDS-1:0]                   i_words_valid,
    input  logic           [HAM_WORD_INDEX_W-1:0]                   i_words_index,
    input  logic           [       HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] i_words_llr,
    input  logic                                         i_flush,
    output logic                                         o_tile_valid,
    output logic                                         o_tile_first,
    output stc_tile_info_t                               o_tile_info,
    output logic           [        STC_TILE-1:0]        o_tile_row_fail,
    output logic                                         o_tile_block_fail,
    output logic           [STC_TILE_COUNT_W-1:0]        o_tile_ones,
    output logic           [STC_TILE_COUNT_W-1:0]        o_tile_zeros,
    output logic           [ STC_TILE_FAIL_W-1:0]        o_tile_uncorrectable
);

  // ===========================================================================
  // Codeword register
  // ===========================================================================
  // Frame beats are taken from beat 0 of a frame until the next flush.
  logic                                       locked_r;
  logic                                       accept;
  logic                                       beat_r;
  logic                                       first_r;
  logic                                       flush_r;
  logic                                       engine_rst_n_r;
  logic [       HAM_WORDS-1:0]                valid_r;
  logic [HAM_WORD_INDEX_W-1:0]                index_r;
  logic [       HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] llr_r;

  assign accept = (i_words_valid != '0) && (i_words_index == '0 || locked_r) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      beat_r   <= 1'b0;
      first_r  <= 1'b0;
      flush_r  <= 1'b0;
      valid_r  <= '0;
    end else begin
      if (i_flush) begin
        locked_r <= 1'b0;
      end else if (accept) begin
        locked_r <= 1'b1;
      end
      beat_r  <= accept;
      first_r <= accept && i_words_index == '0;
      flush_r <= i_flush;
      valid_r <= accept ? i_words_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      index_r <= i_words_index;
      llr_r   <= i_words_llr;
    end
  end

  // A flush drops the codewords inside the inner decoder and the word
  // decoders, so none of the old lock reaches the next one.
  always_ff @(posedge i_clk) begin
    engine_rst_n_r <= i_rst_n && !i_flush;
  end

  // ===========================================================================
  // Inner decoder
  // ===========================================================================
  logic [HAM_WORDS-1:0]            ham_valid;
  logic [HAM_WORDS-1:0][HAM_N-1:0] ham_word;
  logic [HAM_WORDS-1:0]            ham_fail;
  logic [HAM_WORDS-1:0][HAM_N-1:0] sign;

  yf_ham_sd u_ham_sd (
      .i_clk   (i_clk),
      .i_rst_n (engine_rst_n_r),
      .i_enable(beat_r),
      .i_valid (valid_r),
      .i_llr   (llr_r),
      .o_valid (ham_valid),
      .o_word  (ham_word),
      .o_fail  (ham_fail)
  );

  always_comb begin
    for (int unsigned s = 0; s < HAM_WORDS; s++) begin
      for (int unsigned b = 0; b < HAM_N; b++) begin
        sign[s][b] = llr_r[s][b][LLR_W-1];
      end
    end
  end

  // the inner fail flags have no use in the staircase flags
  logic unused_ham_fail;
  assign unused_ham_fail = ^ham_fail;

  // ===========================================================================
  // Window
  // ===========================================================================
  yf_stc_win u_win (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_engine_rst_n      (engine_rst_n_r),
      .i_beat              (beat_r),
      .i_flush             (flush_r),
      .i_first             (first_r),
      .i_index             (index_r),
      .i_valid             (valid_r),
      .i_sign              (sign),
      .i_ham_valid         (ham_valid),
      .i_ham_word          (ham_word),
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
  a_no_words_with_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> i_words_valid == '0)
  else $error("yf_stc_dec: codewords in the cycle of a flush");

`ifndef FORMAL
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_words_valid, i_flush}) && (i_words_valid == '0 || !$isunknown(i_words_index)))
  else $error("yf_stc_dec: unknown codeword valid, index or flush");
`endif
`endif

endmodule
