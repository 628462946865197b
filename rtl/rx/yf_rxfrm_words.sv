// =============================================================================
// yf_rxfrm_words.sv : staircase frame beats to inner codewords
// =============================================================================

module yf_rxfrm_words
  import yf_pkg::*;
#(
    localparam int unsigned WORD_INDEX_W = $clog2(HAM_WORDS_PER_FRAME)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_beat,
    input  logic                                           i_beat_first,
    input  logic [DATA_PER_BEAT-1:0][LLR_W-1:0]            i_data,
    output logic [    HAM_WORDS-1:0]                       o_valid,
    output logic [ WORD_INDEX_W-1:0]                       o_index,
    output logic [    HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] o_llr
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Codeword boundaries fall on multiples of 32 data bits, so the part of a
  // codeword left over from the previous beat is 0, 32, 64 or 96 LLRs long.
  localparam int GRAIN = 32;
  localparam int unsigned PHASES = HAM_N / GRAIN;  // 4
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned TAIL_W = HAM_N - GRAIN;  // 96
  localparam int unsigned TAIL_BASE = DATA_PER_BEAT - TAIL_W;  // 896
  localparam int unsigned COUNT_W = $clog2(HAM_WORDS + 1);

  // 31 grains per beat, so the leftover drops by one grain per beat
  localparam logic [PHASE_W-1:0] PHASE_STEP = PHASE_W'(DATA_PER_BEAT / GRAIN);
  localparam logic [PHASE_W-1:0] PHASE_FIRST = PHASE_W'(STC_FIRST_FEC_W / GRAIN);
  localparam logic [COUNT_W-1:0] FIRST_WORDS = COUNT_W'(STC_FIRST_FEC_W / HAM_N);  // 6
  localparam logic [COUNT_W-1:0] ALIGNED_WORDS = COUNT_W'(DATA_PER_BEAT / HAM_N);  // 7

  // The pad starts inside codeword 17554 at bit 34 and fills the message bits
  // of every later codeword.
  localparam int unsigned PAD_START = STC_BLOCKS_PER_FRAME * STC_BLOCK_W;
  localparam int unsigned PAD_WORD = PAD_START / HAM_K;
  localparam int unsigned PAD_BIT = PAD_START % HAM_K;

  localparam logic [LLR_W-1:0] LLR_KNOWN_ZERO = LLR_W'(15);

  typedef logic [LLR_W-1:0] llr_t;

  // ===========================================================================
  // Beat state
  // ===========================================================================
  logic [     PHASE_W-1:0]            phase_r;
  logic [WORD_INDEX_W-1:0]            index_r;
  logic [      TAIL_W-1:0][LLR_W-1:0] tail_r;
  logic [     COUNT_W-1:0]            count;
  logic [WORD_INDEX_W-1:0]            index;

  always_comb begin
    if (i_beat_first) begin
      count = FIRST_WORDS;
      index = '0;
    end else begin
      count = (phase_r == '0) ? ALIGNED_WORDS : COUNT_W'(HAM_WORDS);
      index = index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      index_r <= '0;
    end else if (i_beat) begin
      phase_r <= i_beat_first ? PHASE_FIRST : phase_r + PHASE_STEP;
      index_r <= index + WORD_INDEX_W'(count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      tail_r <= i_data[DATA_PER_BEAT-1:TAIL_BASE];
    end
  end

  // ===========================================================================
  // Codeword slots
  // ===========================================================================
  // Slot w takes LLR b from data bit 128*w + b - leftover, reaching back into
  // the tail of the previous beat. Beat 0 starts after the FAW.
  logic [HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] llr;

  function automatic llr_t pick(input int signed position,
                                input logic [DATA_PER_BEAT-1:0][LLR_W-1:0] data,
                                input logic [TAIL_W-1:0][LLR_W-1:0] tail);
    if (position < 0) begin
      return tail[TAIL_W+position];
    end else if (position < DATA_PER_BEAT) begin
      return data[position];
    end
    return '0;
  endfunction

  for (genvar w = 0; w < HAM_WORDS; w++) begin : g_slot
    for (genvar b = 0; b < HAM_N; b++) begin : g_llr
      localparam int signed BASE = HAM_N * w + b;

      llr_t from_phase [PHASES];
      llr_t from_first;

      for (genvar p = 0; p < PHASES; p++) begin : g_phase
        assign from_phase[p] = pick(BASE - GRAIN * p, i_data, tail_r);
      end
      assign from_first = pick(BASE + FAW_W, i_data, tail_r);

      assign llr[w][b]  = i_beat_first ? from_first : from_phase[phase_r];
    end
  end

  // ===========================================================================
  // Pad
  // ===========================================================================
  logic [HAM_WORDS-1:0] pad_part;
  logic [HAM_WORDS-1:0] pad_full;

  for (genvar w = 0; w < HAM_WORDS; w++) begin : g_pad
    assign pad_part[w] = index == WORD_INDEX_W'(PAD_WORD - w);
    assign pad_full[w] = index > WORD_INDEX_W'(PAD_WORD - w);
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= '0;
    end else begin
      for (int w = 0; w < HAM_WORDS; w++) begin
        o_valid[w] <= i_beat && COUNT_W'(w) < count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      o_index <= index;
      for (int w = 0; w < HAM_WORDS; w++) begin
        for (int b = 0; b < HAM_N; b++) begin
          if (b < HAM_K && (pad_full[w] || (pad_part[w] && b >= PAD_BIT))) begin
            o_llr[w][b] <= LLR_KNOWN_ZERO;
          end else begin
            o_llr[w][b] <= llr[w][b];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> index + WORD_INDEX_W'(count) <= WORD_INDEX_W'(HAM_WORDS_PER_FRAME));
  a_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat && index + WORD_INDEX_W'(count) == WORD_INDEX_W'(HAM_WORDS_PER_FRAME) |->
      phase_r == PHASE_W'(1));
  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid[HAM_WORDS-1] |-> o_valid[HAM_WORDS-2]);
`endif

endmodule
