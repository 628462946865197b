// =============================================================================
// yf_stc_enc.sv : staircase encoder with Hamming inner code
// =============================================================================

module yf_stc_enc
  import yf_pkg::*;
#(
    localparam int unsigned PAIR_INFO_W = 2 * STC_INFO_W,    // 956
    localparam int unsigned CODED_W     = HAM_WORDS * HAM_N  // 1024
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_run,
    input  logic                   i_info_valid,
    output logic                   o_info_ready,
    input  logic [PAIR_INFO_W-1:0] i_info,
    output logic                   o_coded_valid,
    input  logic                   i_coded_ready,
    output logic [    CODED_W-1:0] o_coded,
    output logic                   o_coded_first
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PAIR_W = 2 * STC_COLUMNS;  // 1020
  localparam int unsigned PAIR_PARITY_W = 2 * STC_PARITY_W;
  localparam int unsigned WORD_W = HAM_WORDS * HAM_K;  // 952

  // gearbox units of 68 bits, the greatest common divisor of 1020 and 952
  localparam int unsigned UNIT_W = 68;
  localparam int unsigned PAIR_UNITS = PAIR_W / UNIT_W;  // 15
  localparam int unsigned WORD_UNITS = WORD_W / UNIT_W;  // 14
  localparam int unsigned MERGE_UNITS = 2 * WORD_UNITS;  // 28
  localparam int unsigned MERGE_W = MERGE_UNITS * UNIT_W;
  localparam int unsigned FILL_W = $clog2(WORD_UNITS + 1);
  localparam int unsigned SHIFT_STAGES = $clog2(WORD_UNITS);

  localparam int unsigned ROW_PAIRS = STC_ROWS / 2;  // 256 per block
  localparam int unsigned FRAME_PAIRS = STC_BLOCKS_PER_FRAME * ROW_PAIRS;  // 2048
  localparam int unsigned PAD_SLOTS = 3;
  localparam int unsigned ROW_PAIR_W = $clog2(ROW_PAIRS);
  localparam int unsigned PAIR_INDEX_W = $clog2(FRAME_PAIRS);
  localparam int unsigned PAD_W = $clog2(PAD_SLOTS + 1);

  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(WORD_UNITS);
  localparam logic [ROW_PAIR_W-1:0] LAST_ROW_PAIR = ROW_PAIR_W'(ROW_PAIRS - 1);
  localparam logic [PAIR_INDEX_W-1:0] LAST_PAIR = PAIR_INDEX_W'(FRAME_PAIRS - 1);

  // ===========================================================================
  // Hamming(128,119) check matrix
  // ===========================================================================
  // Column j < 119 is the j-th smallest 9-bit value with bit 8 set and an odd
  // weight of at least three, and columns 119 to 127 are the unit vectors.
  typedef logic [HAM_PARITY_W-1:0][HAM_K-1:0] ham_masks_t;

  function automatic ham_masks_t build_ham_masks();
    ham_masks_t                     masks;
    int unsigned                    column;
    logic        [HAM_PARITY_W-1:0] value;

    masks  = '0;
    column = 0;
    for (int unsigned candidate = 0; candidate < 2 ** HAM_PARITY_W; candidate++) begin
      value = HAM_PARITY_W'(candidate);
      if (column < HAM_K && value[HAM_PARITY_W-1] && $countones(value) inside {3, 5, 7, 9}) begin
        for (int unsigned i = 0; i < HAM_PARITY_W; i++) begin
          masks[i][column] = value[i];
        end
        column++;
      end
    end
    return masks;
  endfunction

  localparam ham_masks_t HAM_MASKS = build_ham_masks();

  // ===========================================================================
  // Pipeline enable
  // ===========================================================================
  // Every stage moves while the spare register is empty.
  logic spare_valid_r;
  logic advance;

  assign advance = !spare_valid_r;

  // ===========================================================================
  // Slot schedule
  // ===========================================================================
  // fill_r is the gearbox fill that the slot offered now will find, in units.
  logic [      FILL_W-1:0] fill_r;
  logic [PAIR_INDEX_W-1:0] pair_index_r;
  logic [       PAD_W-1:0] pad_r;
  logic                    block0_r;
  logic                    slot_pad;
  logic                    slot_full;
  logic                    slot_pair;
  logic                    take;
  logic                    slot_go;
  logic                    frame_end;

  assign slot_pad = (pad_r != '0);
  assign slot_full = !slot_pad && (fill_r == FILL_FULL);
  assign slot_pair = !slot_pad && !slot_full;

  assign o_info_ready = i_run && advance && slot_pair;
  assign take = i_info_valid && o_info_ready;
  assign slot_go = i_run && advance && (take || !slot_pair);
  assign frame_end = (pair_index_r == LAST_PAIR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fill_r       <= '0;
      pair_index_r <= '0;
      pad_r        <= '0;
      block0_r     <= 1'b1;
    end else if (slot_go) begin
      if (slot_pair) begin
        fill_r       <= fill_r + 1'b1;
        pair_index_r <= frame_end ? '0 : pair_index_r + 1'b1;
        if (frame_end) begin
          pad_r <= PAD_W'(PAD_SLOTS);
        end
        if (pair_index_r[ROW_PAIR_W-1:0] == LAST_ROW_PAIR) begin
          block0_r <= 1'b0;
        end
      end else begin
        fill_r <= '0;
        if (slot_pad) begin
          pad_r <= pad_r - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 0: row pair in
  // ===========================================================================
  logic                   s0_valid_r;
  logic                   s0_pair_r;
  logic                   s0_first_r;
  logic [     FILL_W-1:0] s0_fill_r;
  logic [ ROW_PAIR_W-1:0] s0_row_pair_r;
  logic                   s0_zero_left_r;
  logic [PAIR_INFO_W-1:0] s0_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s0_valid_r <= 1'b0;
    end else if (advance) begin
      s0_valid_r <= slot_go;
    end
  end

  // The fields load with every move and s0_valid_r alone marks a slot that
  // was taken, which keeps the handshake inputs off the wide enables.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      s0_pair_r      <= slot_pair;
      s0_first_r     <= slot_pair && (pair_index_r == '0);
      s0_fill_r      <= fill_r;
      s0_row_pair_r  <= pair_index_r[ROW_PAIR_W-1:0];
      s0_zero_left_r <= block0_r || (pair_index_r[ROW_PAIR_W-1:0] == '0);
    end
    if (advance && slot_pair) begin
      s0_info_r <= i_info;
    end
  end

  // ===========================================================================
  // Stage 1: coded row pair
  // ===========================================================================
  // Enables of the wide banks are registered, computed from the stage
  // contents that the next cycle will hold.
  logic                     s1_valid_r;
  logic                     s1_pair_r;
  logic                     s1_first_r;
  logic [       FILL_W-1:0] s1_fill_r;
  logic [       PAIR_W-1:0] s1_rows_r;
  logic                     s1_restart_r;
  logic                     s1_last_r;
  logic [PAIR_PARITY_W-1:0] parity;
  logic                     s0_move;
  logic                     s1_move;
  logic                     shift_r;
  logic                     fold_r;
  logic                     spare_valid_nxt;
  logic                     advance_nxt;
  logic                     s0_valid_nxt;
  logic                     s0_pair_nxt;
  logic [   ROW_PAIR_W-1:0] s0_row_pair_nxt;
  logic                     s1_valid_nxt;
  logic                     s1_pair_nxt;

  assign s0_move = advance && s0_valid_r;
  assign s1_move = advance && s1_valid_r;

  yf_stc_enc_parity u_parity (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_info        (s0_info_r),
      .i_zero_left   (s0_zero_left_r),
      .i_shift       (shift_r),
      .o_parity      (parity),
      .i_fold        (fold_r),
      .i_fold_restart(s1_restart_r),
      .i_fold_last   (s1_last_r),
      .i_fold_rows   (s1_rows_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_move) begin
      s1_pair_r    <= s0_pair_r;
      s1_first_r   <= s0_first_r;
      s1_fill_r    <= s0_fill_r;
      s1_restart_r <= (s0_row_pair_r == '0);
      s1_last_r    <= (s0_row_pair_r == LAST_ROW_PAIR);
    end
    if (s0_move && s0_pair_r) begin
      s1_rows_r <= {
        parity[PAIR_PARITY_W-1:STC_PARITY_W],
        s0_info_r[PAIR_INFO_W-1:STC_INFO_W],
        parity[STC_PARITY_W-1:0],
        s0_info_r[STC_INFO_W-1:0]
      };
    end
  end

  // stage contents of the next cycle, for the bank enables
  always_comb begin
    s0_valid_nxt    = s0_valid_r;
    s0_pair_nxt     = s0_pair_r;
    s0_row_pair_nxt = s0_row_pair_r;
    s1_valid_nxt    = s1_valid_r;
    s1_pair_nxt     = s1_pair_r;
    if (advance) begin
      s0_valid_nxt = slot_go;
      s1_valid_nxt = s0_valid_r;
    end
    if (advance) begin
      s0_pair_nxt     = slot_pair;
      s0_row_pair_nxt = pair_index_r[ROW_PAIR_W-1:0];
    end
    if (s0_move) begin
      s1_pair_nxt = s0_pair_r;
    end
  end

  assign advance_nxt = !spare_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      shift_r <= 1'b0;
      fold_r  <= 1'b0;
    end else begin
      shift_r <= advance_nxt && s0_valid_nxt && s0_pair_nxt && (s0_row_pair_nxt != '0);
      fold_r  <= advance_nxt && s1_valid_nxt && s1_pair_nxt;
    end
  end

  // ===========================================================================
  // Stage 2: gearbox
  // ===========================================================================
  // A row pair slot places the pair above the fill and keeps the units past
  // the word. Any other slot sends the fill and zeros above it.
  logic [MERGE_W-1:0] shifted;
  logic [ WORD_W-1:0] word_nxt;
  logic [ WORD_W-1:0] leftover_r;
  logic [ WORD_W-1:0] s2_word_r;
  logic               s2_valid_r;
  logic               s2_first_r;

  always_comb begin
    shifted = MERGE_W'(s1_rows_r);
    for (int unsigned stage = 0; stage < SHIFT_STAGES; stage++) begin
      if (s1_fill_r[stage]) begin
        shifted = shifted << ((UNIT_W << stage));
      end
    end
  end

  always_comb begin
    for (int unsigned unit = 0; unit < WORD_UNITS; unit++) begin
      if (FILL_W'(unit) < s1_fill_r) begin
        word_nxt[UNIT_W*unit+:UNIT_W] = leftover_r[UNIT_W*unit+:UNIT_W];
      end else if (s1_pair_r) begin
        word_nxt[UNIT_W*unit+:UNIT_W] = shifted[UNIT_W*unit+:UNIT_W];
      end else begin
        word_nxt[UNIT_W*unit+:UNIT_W] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      s2_word_r  <= word_nxt;
      s2_first_r <= s1_first_r;
    end
    if (s1_move && s1_pair_r) begin
      leftover_r <= shifted[MERGE_W-1:WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // ===========================================================================
  // Stage 3: inner code, output and spare
  // ===========================================================================
  logic [CODED_W-1:0] coded;
  logic               produce;
  logic               out_valid_r;
  logic               out_free;
  logic               out_load;
  logic [CODED_W-1:0] out_r;
  logic               out_first_r;
  logic [CODED_W-1:0] spare_r;
  logic               spare_first_r;

  always_comb begin
    for (int unsigned w = 0; w < HAM_WORDS; w++) begin
      coded[HAM_N*w+:HAM_K] = s2_word_r[HAM_K*w+:HAM_K];
      for (int unsigned i = 0; i < HAM_PARITY_W; i++) begin
        coded[HAM_N*w+HAM_K+i] = ^(s2_word_r[HAM_K*w+:HAM_K] & HAM_MASKS[i]);
      end
    end
  end

  assign produce  = advance && s2_valid_r;
  assign out_free = !out_valid_r || i_coded_ready;
  assign out_load = out_free && (spare_valid_r || produce);

  always_comb begin
    spare_valid_nxt = spare_valid_r;
    if (out_free) begin
      spare_valid_nxt = 1'b0;
    end else if (produce) begin
      spare_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      spare_valid_r <= spare_valid_nxt;
      if (out_free) begin
        out_valid_r <= spare_valid_r || produce;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r       <= spare_valid_r ? spare_r : coded;
      out_first_r <= spare_valid_r ? spare_first_r : s2_first_r;
    end
    if (!out_free && produce) begin
      spare_r       <= coded;
      spare_first_r <= s2_first_r;
    end
  end

  assign o_coded_valid = out_valid_r;
  assign o_coded       = out_r;
  assign o_coded_first = out_first_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (PAIR_W % UNIT_W != 0 || WORD_W % UNIT_W != 0 || PAIR_UNITS != WORD_UNITS + 1) begin : g_units
    $error("yf_stc_enc: gearbox units do not divide the pair and the word");
  end

  if ((FRAME_PAIRS * PAIR_W + STC_PAD_W) != (FRAME_PAIRS + FRAME_PAIRS / WORD_UNITS + PAD_SLOTS)
      * WORD_W || HAM_WORDS_PER_FRAME * HAM_K != FRAME_PAIRS * PAIR_W + STC_PAD_W) begin : g_frame
    $error("yf_stc_enc: frame is not the slots of the schedule");
  end

  if ((FRAME_PAIRS % WORD_UNITS) * UNIT_W + STC_PAD_W != PAD_SLOTS * WORD_W) begin : g_pad
    $error("yf_stc_enc: leftover and pad do not fill the three pad slots");
  end

  localparam int unsigned FRAME_WORDS = HAM_WORDS_PER_FRAME / HAM_WORDS;  // 2197
  localparam int unsigned WORD_COUNT_W = $clog2(FRAME_WORDS + 1);
  localparam logic [WORD_COUNT_W-1:0] LAST_WORD = WORD_COUNT_W'(FRAME_WORDS - 1);

  logic                    coded_take;
  logic [WORD_COUNT_W-1:0] word_count_r;
  logic                    seen_word_r;
  logic [             2:0] in_flight_r;
  logic [             2:0] stage_count;
  logic [      FILL_W-1:0] check_fill_r;

  assign coded_take = o_coded_valid && i_coded_ready;
  assign stage_count = 3'(s0_valid_r) + 3'(s1_valid_r) + 3'(s2_valid_r) + 3'(out_valid_r) +
      3'(spare_valid_r);

  // words since the start, slots inside, and the fill seen by the gearbox
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      word_count_r <= '0;
      seen_word_r  <= 1'b0;
      in_flight_r  <= '0;
      check_fill_r <= '0;
    end else begin
      if (coded_take) begin
        word_count_r <= (word_count_r == LAST_WORD) ? '0 : word_count_r + 1'b1;
        seen_word_r  <= 1'b1;
      end
      in_flight_r <= in_flight_r + 3'(slot_go) - 3'(coded_take);
      if (s1_move) begin
        check_fill_r <= s1_pair_r ? s1_fill_r + 1'b1 : '0;
      end
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_info_valid, i_coded_ready, o_info_ready, o_coded_valid}
  ))
  else $error("yf_stc_enc: unknown handshake signal");

  a_info_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !$isunknown(i_info))
  else $error("yf_stc_enc: unknown information row pair taken");

  a_coded_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coded_valid |-> !$isunknown(
      {o_coded, o_coded_first}
  ))
  else $error("yf_stc_enc: unknown coded word");

  a_coded_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_rst_n && i_run && o_coded_valid && !i_coded_ready |=> o_coded_valid && $stable(
      o_coded
  ) && $stable(
      o_coded_first
  ))
  else $error("yf_stc_enc: coded word changed while held");

  a_no_input_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> !o_info_ready)
  else $error("yf_stc_enc: ready while not running");

  a_no_output_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_coded_valid)
  else $error("yf_stc_enc: coded word while not running");

  a_spare_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r)
  else $error("yf_stc_enc: spare holds a word ahead of the output");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) in_flight_r == stage_count)
  else $error("yf_stc_enc: slots lost or duplicated inside");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_FULL)
  else $error("yf_stc_enc: slot schedule out of range");

  a_gearbox_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      s1_valid_r |-> s1_fill_r == check_fill_r && (s1_pair_r ? s1_fill_r < FILL_FULL :
      (s1_fill_r == FILL_FULL || s1_fill_r <= FILL_W'(FRAME_PAIRS % WORD_UNITS))))
  else $error("yf_stc_enc: gearbox fill off the schedule");

  a_pad_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      slot_go && slot_pad && pad_r == PAD_W'(PAD_SLOTS) |-> fill_r == FILL_W'(
      FRAME_PAIRS % WORD_UNITS
  ))
  else $error("yf_stc_enc: frame does not end with the expected fill");

  a_first_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      coded_take |-> o_coded_first == (word_count_r == '0))
  else $error("yf_stc_enc: first flag not 2197 words after the previous one");

  a_first_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      coded_take && !seen_word_r |-> o_coded_first)
  else $error("yf_stc_enc: first word after a start is not word 0 of a frame");
`endif

endmodule
