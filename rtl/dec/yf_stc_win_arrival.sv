// =============================================================================
// yf_stc_win_arrival.sv : staircase tile row assembly from inner decodes
// =============================================================================

module yf_stc_win_arrival
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_beat,
    input  logic                                         i_flush,
    // codeword register
    input  logic                                         i_first,
    input  logic [HAM_WORD_INDEX_W-1:0]                  i_index,
    input  logic [       HAM_WORDS-1:0]                  i_valid,
    input  logic [       HAM_WORDS-1:0][    HAM_N-1:0]   i_sign,
    // inner decoder outputs, six beats later
    input  logic [       HAM_WORDS-1:0]                  i_ham_valid,
    input  logic [       HAM_WORDS-1:0][    HAM_N-1:0]   i_ham_word,
    // complete tile rows and the ring halves of the waiting ones
    output logic                                         o_complete,
    output logic [                 7:0]                  o_complete_row,
    input  logic                                         i_hard_half,
    input  logic                                         i_sign_half,
    output tile_line_t                                   o_hard_tiles,
    output tile_line_t                                   o_next_sign_tiles,
    // corrected parity and pad bits of each block position
    output logic [                 7:0][STC_TILE_COUNT_W-1:0] o_parity_ones,
    output logic [                 7:0][STC_TILE_COUNT_W-1:0] o_parity_zeros
);

  localparam int unsigned BEAT_BITS = HAM_WORDS * HAM_K;  // 952
  localparam int unsigned WORD_COUNT_W = $clog2(HAM_N + 1);
  localparam int unsigned BEAT_COUNT_W = WORD_COUNT_W + $clog2(HAM_WORDS);

  // ===========================================================================
  // Sign delay
  // ===========================================================================
  // Signs, slot valid bits and word index follow the codewords through
  // yf_ham_sd, so stage STW_HAM_LATENCY-1 lines up with its outputs.
  logic [STW_HAM_LATENCY-1:0][HAM_WORDS-1:0]                       delay_valid_r;
  logic [STW_HAM_LATENCY-1:0]                                      delay_first_r;
  logic [STW_HAM_LATENCY-1:0][HAM_WORD_INDEX_W-1:0]                delay_index_r;
  logic [STW_HAM_LATENCY-1:0][HAM_WORDS-1:0][HAM_N-1:0]            delay_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      delay_valid_r <= '0;
      delay_first_r <= '0;
    end else if (i_beat) begin
      delay_valid_r <= {delay_valid_r[STW_HAM_LATENCY-2:0], i_valid};
      delay_first_r <= {delay_first_r[STW_HAM_LATENCY-2:0], i_first && (i_valid != '0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      delay_index_r <= {delay_index_r[STW_HAM_LATENCY-2:0], i_index};
      delay_sign_r  <= {delay_sign_r[STW_HAM_LATENCY-2:0], i_sign};
    end
  end

  logic [HAM_WORDS-1:0]             ham_valid;
  logic                             ham_first;
  logic [HAM_WORD_INDEX_W-1:0]      ham_index;
  logic [HAM_WORDS-1:0][HAM_N-1:0]  ham_sign;

  assign ham_valid = delay_valid_r[STW_HAM_LATENCY-1];
  assign ham_first = delay_first_r[STW_HAM_LATENCY-1];
  assign ham_index = delay_index_r[STW_HAM_LATENCY-1];
  assign ham_sign  = delay_sign_r[STW_HAM_LATENCY-1];

  // ===========================================================================
  // Codeword register
  // ===========================================================================
  // Codeword, tile row and ring lengths are all multiples of 17 bits, so the
  // fill pointer counts in units of 17 and the ring rotates only to those
  // positions, in 10 mux levels.
  localparam int unsigned FILL_UNIT  = 17;
  localparam int unsigned ROW_UNITS  = STW_ROW_W / FILL_UNIT;  // 480
  localparam int unsigned RING_UNITS = STW_RING_W / FILL_UNIT;  // 960
  localparam int unsigned WORD_UNITS = HAM_K / FILL_UNIT;  // 7
  localparam int unsigned FILL_W     = $clog2(RING_UNITS);  // 10

  // Parity and pad bits are counted after the codeword register, which
  // keeps the parity bits and the pad position of each word.
  logic [HAM_WORDS-1:0]      word_pad_all;
  logic [HAM_WORDS-1:0]      word_pad_part;
  logic [HAM_WORDS-1:0][2:0] word_block;
  logic [HAM_WORDS-1:0]      word_opens;

  always_comb begin
    for (int unsigned s = 0; s < HAM_WORDS; s++) begin
      logic [HAM_WORD_INDEX_W-1:0] word;
      word             = ham_index + HAM_WORD_INDEX_W'(s);
      word_pad_all[s]  = word > HAM_WORD_INDEX_W'(STW_PAD_WORD);
      word_pad_part[s] = word == HAM_WORD_INDEX_W'(STW_PAD_WORD);

      word_block[s] = '0;
      word_opens[s] = (word == '0);
      for (int unsigned block = 1; block < STC_BLOCKS_PER_FRAME; block++) begin
        if (word >= HAM_WORD_INDEX_W'(block_first_word(block))) begin
          word_block[s] = 3'(block);
        end
        if (word == HAM_WORD_INDEX_W'(block_first_word(block))) begin
          word_opens[s] = 1'b1;
        end
      end
    end
  end

  logic                                     hold_valid_r;
  logic                                     hold_first_r;
  logic [BEAT_BITS-1:0]                     hold_hard_r;
  logic [BEAT_BITS-1:0]                     hold_sign_r;
  logic [HAM_WORDS-1:0]                     hold_slot_r;
  logic [HAM_WORDS-1:0][HAM_PARITY_W-1:0]   hold_parity_hard_r;
  logic [HAM_WORDS-1:0][HAM_PARITY_W-1:0]   hold_parity_sign_r;
  logic [HAM_WORDS-1:0]                     hold_counted_r;
  logic [HAM_WORDS-1:0]                     hold_pad_all_r;
  logic [HAM_WORDS-1:0]                     hold_pad_part_r;
  logic [HAM_WORDS-1:0][2:0]                hold_block_r;
  logic [HAM_WORDS-1:0]                     hold_opens_r;
  logic [   FILL_W-1:0]                     hold_step_r;
  logic                                     hold_first_nxt;
  logic [   FILL_W-1:0]                     hold_step_nxt;

  assign hold_first_nxt = (i_ham_valid != '0) ? ham_first : hold_first_r;
  assign hold_step_nxt  = FILL_W'(WORD_UNITS * $countones(i_ham_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r <= 1'b0;
      hold_slot_r  <= '0;
      hold_step_r  <= '0;
    end else if (i_beat) begin
      hold_valid_r <= (i_ham_valid != '0);
      hold_slot_r  <= i_ham_valid;
      hold_step_r  <= hold_step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat && i_ham_valid != '0) begin
      hold_first_r <= hold_first_nxt;
      for (int unsigned s = 0; s < HAM_WORDS; s++) begin
        hold_hard_r[HAM_K*s+:HAM_K] <= i_ham_word[s][HAM_K-1:0];
        hold_sign_r[HAM_K*s+:HAM_K] <= ham_sign[s][HAM_K-1:0];
        hold_parity_hard_r[s] <= i_ham_word[s][HAM_N-1:HAM_K];
        hold_parity_sign_r[s] <= ham_sign[s][HAM_N-1:HAM_K];
        hold_counted_r[s]     <= ham_valid[s];
        hold_pad_all_r[s]     <= word_pad_all[s];
        hold_pad_part_r[s]    <= word_pad_part[s];
        hold_block_r[s]       <= word_block[s];
        hold_opens_r[s]       <= word_opens[s];
      end
    end
  end

  // ===========================================================================
  // Assembly ring
  // ===========================================================================
  // Two tile rows of decisions and of signs. Staircase bit n of a frame lies
  // at ring position n mod 16320, which the fill pointer counts in units.
  function automatic logic [STW_RING_W-1:0] rotate_units(logic [STW_RING_W-1:0] value,
                                                         logic [FILL_W-1:0] units);
    logic [STW_RING_W-1:0] result;
    result = value;
    for (int unsigned i = 0; i < FILL_W; i++) begin
      if (units[i]) begin
        result = (result << ((FILL_UNIT << i) % STW_RING_W)) |
            (result >> (STW_RING_W - ((FILL_UNIT << i) % STW_RING_W)));
      end
    end
    return result;
  endfunction

  // placement masks, one bit a unit
  function automatic logic [RING_UNITS-1:0] rotate_mask(logic [RING_UNITS-1:0] value,
                                                        logic [FILL_W-1:0] units);
    logic [RING_UNITS-1:0] result;
    result = value;
    for (int unsigned i = 0; i < FILL_W; i++) begin
      if (units[i]) begin
        result = (result << ((1 << i) % RING_UNITS)) |
            (result >> (RING_UNITS - ((1 << i) % RING_UNITS)));
      end
    end
    return result;
  endfunction

  function automatic logic [RING_UNITS-1:0] slot_units(logic [HAM_WORDS-1:0] slots);
    logic [RING_UNITS-1:0] units;
    units = '0;
    for (int unsigned s = 0; s < HAM_WORDS; s++) begin
      if (slots[s]) begin
        units[WORD_UNITS*s+:WORD_UNITS] = '1;
      end
    end
    return units;
  endfunction

  function automatic logic [STW_RING_W-1:0] unit_bits(logic [RING_UNITS-1:0] units);
    logic [STW_RING_W-1:0] bits;
    for (int unsigned j = 0; j < RING_UNITS; j++) begin
      bits[FILL_UNIT*j+:FILL_UNIT] = {FILL_UNIT{units[j]}};
    end
    return bits;
  endfunction

  logic [STW_RING_W-1:0] ring_hard_r;
  logic [STW_RING_W-1:0] ring_sign_r;
  logic [    FILL_W-1:0] fill_r;
  logic [           8:0] row_r;

  logic [    FILL_W-1:0] fill_base;
  logic [      FILL_W:0] fill_end;
  logic [    FILL_W-1:0] fill_next;
  logic [           8:0] row_base;
  logic                  complete;

  assign fill_base = hold_first_r ? '0 : fill_r;
  assign row_base  = hold_first_r ? '0 : row_r;

  always_comb begin
    fill_end = (FILL_W + 1)'(fill_base) + (FILL_W + 1)'(hold_step_r);
    if (fill_end >= (FILL_W + 1)'(RING_UNITS)) begin
      fill_next = FILL_W'(fill_end - (FILL_W + 1)'(RING_UNITS));
    end else begin
      fill_next = FILL_W'(fill_end);
    end
  end

  // A beat of at most 952 bits completes at most one tile row. The 2,584 pad
  // bits after tile row 255 start on a ring boundary and never complete one.
  function automatic logic completes(logic valid, logic [FILL_W-1:0] base,
                                     logic [FILL_W-1:0] step);
    logic [FILL_W:0] fill_stop;
    fill_stop = (FILL_W + 1)'(base) + (FILL_W + 1)'(step);
    return valid && ((base < FILL_W'(ROW_UNITS) && fill_stop >= (FILL_W + 1)'(ROW_UNITS)) ||
                     fill_stop >= (FILL_W + 1)'(RING_UNITS));
  endfunction

  // The completion of a beat is found in the beat before from the next
  // codeword register and fill pointer, so that it leaves from a register.
  logic              complete_r;
  logic              complete_found;
  logic              complete_nxt;
  logic [FILL_W-1:0] fill_nxt;

  always_comb begin
    fill_nxt       = hold_valid_r ? fill_next : fill_r;
    complete_found = completes(i_ham_valid != '0, hold_first_nxt ? '0 : fill_nxt, hold_step_nxt);
    if (!i_rst_n || i_flush) begin
      complete_nxt = 1'b0;
    end else if (i_beat) begin
      complete_nxt = complete_found;
    end else begin
      complete_nxt = complete_r;
    end
  end

  always_ff @(posedge i_clk) begin
    complete_r <= complete_nxt;
  end

  assign complete = complete_r;

  // fill pointer and tile row
  logic       row_first_nxt;
  logic [8:0] row_nxt;
  logic [7:0] row_base_nxt;

  always_comb begin
    if (!i_rst_n || i_flush) begin
      row_nxt = '0;
    end else if (i_beat && hold_valid_r) begin
      row_nxt = complete ? row_base + 9'd1 : row_base;
    end else begin
      row_nxt = row_r;
    end
    row_first_nxt = i_beat ? hold_first_nxt : hold_first_r;
    row_base_nxt  = row_first_nxt ? '0 : row_nxt[7:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r <= '0;
    end else if (i_beat && hold_valid_r) begin
      fill_r <= fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= row_nxt;
  end

  // decision ring, from the codeword register
  logic [STW_RING_W-1:0] place_mask;
  logic [STW_RING_W-1:0] place_hard;
  logic [STW_RING_W-1:0] ring_hard_nxt;

  always_comb begin
    place_mask    = unit_bits(rotate_mask(slot_units(hold_slot_r), fill_base));
    place_hard    = rotate_units(STW_RING_W'(hold_hard_r), fill_base);
    ring_hard_nxt = ring_hard_r;
    if (i_beat && hold_valid_r) begin
      ring_hard_nxt = (ring_hard_r & ~place_mask) | (place_hard & place_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    ring_hard_r <= ring_hard_nxt;
  end

  // The sign ring takes a beat in the cycle that loads it into the codeword
  // register, one beat ahead of the decision ring, so that the sign tiles
  // after the beat leave from registers. Its fill pointer is the one that
  // the decision ring will use. A flush leaves the signs of a beat already
  // placed, which no waiting tile row holds.
  logic [  BEAT_BITS-1:0] beat_sign;
  logic [     FILL_W-1:0] sign_base;
  logic [ STW_RING_W-1:0] sign_mask;
  logic [ STW_RING_W-1:0] sign_place;
  logic [RING_UNITS-1:0]  sign_units;
  logic [ STW_RING_W-1:0] ring_sign_nxt;

  always_comb begin
    for (int unsigned s = 0; s < HAM_WORDS; s++) begin
      beat_sign[HAM_K*s+:HAM_K] = ham_sign[s][HAM_K-1:0];
    end
    sign_base     = ham_first ? '0 : fill_nxt;
    sign_units    = rotate_mask(slot_units(i_ham_valid), sign_base);
    sign_mask     = unit_bits(sign_units);
    sign_place    = rotate_units(STW_RING_W'(beat_sign), sign_base);
    ring_sign_nxt = ring_sign_r;
    if (i_beat && i_rst_n && !i_flush) begin
      ring_sign_nxt = (ring_sign_r & ~sign_mask) | (sign_place & sign_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    ring_sign_r <= ring_sign_nxt;
  end

  assign o_complete = i_beat && complete;

  // ===========================================================================
  // Tile rows waiting for their writes
  // ===========================================================================
  // The waiting tile row lies in the ring half of the last completed one.
  // Each tile of each field has its own copy of that half, kept apart from
  // the equal ones, so that no select net spans the 16,320 ring outputs.
  logic [STW_TILES-1:0] hard_half_r;
  logic [STW_TILES-1:0] sign_half_r;
  logic [STW_TILES-1:0] hard_half_nxt;
  logic [STW_TILES-1:0] sign_half_nxt;

  always_comb begin
    hard_half_nxt = hard_half_r;
    sign_half_nxt = sign_half_r;
    if (!i_rst_n || i_flush) begin
      hard_half_nxt = '0;
      sign_half_nxt = '0;
    end else if (i_beat && complete) begin
      hard_half_nxt = {STW_TILES{row_base[0]}};
      sign_half_nxt = {STW_TILES{row_base[0]}};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    hard_half_r <= hard_half_nxt;
    sign_half_r <= sign_half_nxt;
  end

  // Each output register loads the value of the next cycle from the next
  // values of the rings, half copies and row counter, so every output keeps
  // its cycle. The G write data are registered at the macros a beat ahead,
  // so the sign tiles are those of the waiting tile row after the beat, and
  // a tile row can be written in the beat after it completes.
  logic [STW_TILES-1:0] sign_select;
  logic [STW_ROW_W-1:0] hard_row_nxt;
  logic [STW_ROW_W-1:0] sign_row_nxt;
  logic [STW_ROW_W-1:0] hard_row_r;
  logic [STW_ROW_W-1:0] sign_row_r;
  logic [          7:0] complete_row_r;

  always_comb begin
    sign_select = complete_nxt ? {STW_TILES{row_base_nxt[0]}} : sign_half_nxt;
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      for (int unsigned c = 0; c < STC_COLUMNS; c++) begin
        int unsigned bit_index;
        logic [4:0]  tile;
        bit_index = STC_COLUMNS * i + c;
        tile      = 5'(c / STC_TILE);
        hard_row_nxt[bit_index] = hard_half_nxt[tile] ? ring_hard_nxt[STW_ROW_W+bit_index] :
                                                        ring_hard_nxt[bit_index];
        sign_row_nxt[bit_index] = sign_select[tile] ? ring_sign_nxt[STW_ROW_W+bit_index] :
                                                      ring_sign_nxt[bit_index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hard_row_r     <= hard_row_nxt;
    sign_row_r     <= sign_row_nxt;
    complete_row_r <= row_base_nxt;
  end

  assign o_hard_tiles      = row_to_tiles(hard_row_r);
  assign o_next_sign_tiles = row_to_tiles(sign_row_r);
  assign o_complete_row    = complete_row_r;

  // ===========================================================================
  // Parity and pad counts per block
  // ===========================================================================
  // slot counts summed as a tree
  function automatic logic [BEAT_COUNT_W-1:0] beat_sum(
      logic [HAM_WORDS-1:0][BEAT_COUNT_W-1:0] terms);
    logic [HAM_WORDS-1:0][BEAT_COUNT_W-1:0] level;
    level = terms;
    for (int unsigned depth = 1; depth <= $clog2(HAM_WORDS); depth++) begin
      for (int unsigned i = 0; i < (HAM_WORDS >> depth); i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // Count stage. Bits count where the decision differs from the channel
  // sign, and a pad bit carries +15, so its sign is 0.
  logic [HAM_WORDS-1:0][HAM_N-1:0] ones_bits;
  logic [HAM_WORDS-1:0][HAM_N-1:0] zeros_bits;

  always_comb begin
    for (int unsigned s = 0; s < HAM_WORDS; s++) begin
      logic [HAM_N-1:0] hard;
      logic [HAM_N-1:0] sign;
      logic [HAM_N-1:0] mask;
      hard = {hold_parity_hard_r[s], hold_hard_r[HAM_K*s+:HAM_K]};
      sign = {hold_parity_sign_r[s], hold_sign_r[HAM_K*s+:HAM_K]};
      mask = '0;
      for (int unsigned b = HAM_K; b < HAM_N; b++) begin
        mask[b] = 1'b1;
      end
      for (int unsigned b = 0; b < HAM_K; b++) begin
        if (hold_pad_all_r[s] || (hold_pad_part_r[s] && b >= STW_PAD_BIT)) begin
          mask[b] = 1'b1;
        end
      end
      if (!hold_counted_r[s]) begin
        mask = '0;
      end
      ones_bits[s]  = hard & ~sign & mask;
      zeros_bits[s] = ~hard & sign & mask;
    end
  end

  logic                                   count_valid_r;
  logic [HAM_WORDS-1:0]                   count_slot_r;
  logic [HAM_WORDS-1:0][WORD_COUNT_W-1:0] count_ones_r;
  logic [HAM_WORDS-1:0][WORD_COUNT_W-1:0] count_zeros_r;
  logic [HAM_WORDS-1:0][2:0]              count_block_r;
  logic [HAM_WORDS-1:0]                   count_opens_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_valid_r <= 1'b0;
      count_slot_r  <= '0;
    end else if (i_beat) begin
      count_valid_r <= hold_valid_r;
      count_slot_r  <= hold_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat && hold_valid_r) begin
      for (int unsigned s = 0; s < HAM_WORDS; s++) begin
        count_ones_r[s]  <= WORD_COUNT_W'($countones(ones_bits[s]));
        count_zeros_r[s] <= WORD_COUNT_W'($countones(zeros_bits[s]));
      end
      count_block_r <= hold_block_r;
      count_opens_r <= hold_opens_r;
    end
  end

  // Entry b holds block b of the frame, from its first codeword until egress
  // of tile row 31. A block's first codeword restarts its entry.
  logic [7:0][STC_TILE_COUNT_W-1:0] parity_ones_r;
  logic [7:0][STC_TILE_COUNT_W-1:0] parity_zeros_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_ones_r  <= '0;
      parity_zeros_r <= '0;
    end else if (i_beat && count_valid_r) begin
      for (int unsigned block = 0; block < STC_BLOCKS_PER_FRAME; block++) begin
        logic [HAM_WORDS-1:0][BEAT_COUNT_W-1:0] ones_terms;
        logic [HAM_WORDS-1:0][BEAT_COUNT_W-1:0] zeros_terms;
        logic [STC_TILE_COUNT_W-1:0]            ones;
        logic [STC_TILE_COUNT_W-1:0]            zeros;
        logic                                   opens;
        ones_terms  = '0;
        zeros_terms = '0;
        opens       = 1'b0;
        for (int unsigned s = 0; s < HAM_WORDS; s++) begin
          if (count_slot_r[s] && count_block_r[s] == 3'(block)) begin
            ones_terms[s]  = BEAT_COUNT_W'(count_ones_r[s]);
            zeros_terms[s] = BEAT_COUNT_W'(count_zeros_r[s]);
            opens          = opens | count_opens_r[s];
          end
        end
        ones  = STC_TILE_COUNT_W'(beat_sum(ones_terms));
        zeros = STC_TILE_COUNT_W'(beat_sum(zeros_terms));
        if (opens) begin
          parity_ones_r[block]  <= ones;
          parity_zeros_r[block] <= zeros;
        end else begin
          parity_ones_r[block]  <= parity_ones_r[block] + ones;
          parity_zeros_r[block] <= parity_zeros_r[block] + zeros;
        end
      end
    end
  end

  assign o_parity_ones  = parity_ones_r;
  assign o_parity_zeros = parity_zeros_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ham_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_beat |-> i_ham_valid == ham_valid)
  else $error("yf_stc_win_arrival: inner decoder outputs off the sign delay");

  a_slots_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> ((i_ham_valid + 1'b1) & i_ham_valid) == '0)
  else $error("yf_stc_win_arrival: codeword slots not filled from slot 0");

  a_rows_of_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete |-> row_base < 9'(STW_FRAME_ROWS))
  else $error("yf_stc_win_arrival: tile row completed past the end of the frame");

  a_complete_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete_r == completes(hold_valid_r, fill_base, hold_step_r))
  else $error("yf_stc_win_arrival: completion found ahead differs from the codeword register");

  a_half_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hard_half_r == {STW_TILES{i_hard_half}} && sign_half_r == {STW_TILES{i_sign_half}})
  else $error("yf_stc_win_arrival: ring half copies differ from the waiting tile rows");

  // output registers against the rings they were found from
  tile_line_t [1:0] check_hard_halves;
  tile_line_t [1:0] check_sign_halves;
  tile_line_t       check_hard_tiles;
  tile_line_t       check_sign_tiles;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      check_hard_halves[h] = row_to_tiles(ring_hard_r[STW_ROW_W*h+:STW_ROW_W]);
      check_sign_halves[h] = row_to_tiles(ring_sign_r[STW_ROW_W*h+:STW_ROW_W]);
    end
    for (int unsigned u = 0; u < STW_TILES; u++) begin
      check_hard_tiles[u] = check_hard_halves[hard_half_r[u]][u];
      check_sign_tiles[u] = check_sign_halves[complete ? row_base[0] : sign_half_r[u]][u];
    end
  end

  a_tiles_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hard_tiles === check_hard_tiles && o_next_sign_tiles === check_sign_tiles &&
      o_complete_row === row_base[7:0])
  else $error("yf_stc_win_arrival: output registers differ from the rings and half copies");

  // The sign ring places each beat at the units where the decision ring
  // places it one beat later.
  logic [RING_UNITS-1:0] check_units_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      check_units_r <= sign_units;
    end
  end

  a_sign_ring_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_beat && hold_valid_r |-> place_mask == unit_bits(check_units_r))
  else $error("yf_stc_win_arrival: sign ring placed a beat away from the decision ring");

`ifndef FORMAL
  a_pending_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({hold_valid_r, fill_r, row_r}))
  else $error("yf_stc_win_arrival: unknown fill pointer");
`endif
`endif

endmodule
