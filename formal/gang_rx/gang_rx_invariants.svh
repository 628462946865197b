// =============================================================================
// gang_rx_invariants.svh : invariants of the gang receive pair proof
// =============================================================================

  // ---------------------------------------------------------------------------
  // Both units hold the same pair state
  // ---------------------------------------------------------------------------
  i_same_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_unit[1].u_rx.locked_r == g_unit[0].u_rx.locked_r &&
      g_unit[1].u_rx.unread_r == g_unit[0].u_rx.unread_r &&
      g_unit[1].u_rx.position_r == g_unit[0].u_rx.position_r &&
      g_unit[1].u_rx.read_beat_r == g_unit[0].u_rx.read_beat_r &&
      g_unit[1].u_rx.read_tag_r == g_unit[0].u_rx.read_tag_r &&
      g_unit[1].u_rx.kept_1_tag_r == g_unit[0].u_rx.kept_1_tag_r &&
      g_unit[1].u_rx.kept_2_tag_r == g_unit[0].u_rx.kept_2_tag_r &&
      g_unit[1].u_rx.diff_class_r == g_unit[0].u_rx.diff_class_r &&
      g_unit[1].u_rx.beat_diff_r == g_unit[0].u_rx.beat_diff_r &&
      g_unit[1].u_rx.diff_valid_r == g_unit[0].u_rx.diff_valid_r &&
      g_unit[1].u_rx.diff_locked_r == g_unit[0].u_rx.diff_locked_r &&
      g_unit[1].u_rx.lead_locked_r == g_unit[0].u_rx.lead_locked_r &&
      g_unit[1].u_rx.beyond_r == g_unit[0].u_rx.beyond_r &&
      g_unit[1].u_rx.o_dec_beat == g_unit[0].u_rx.o_dec_beat &&
      g_unit[1].u_rx.o_dec_first == g_unit[0].u_rx.o_dec_first &&
      g_unit[1].u_rx.o_dec_flush == g_unit[0].u_rx.o_dec_flush &&
      stream_r[1] == stream_r[0] && next_odd_r[1] == next_odd_r[0]);

  // ---------------------------------------------------------------------------
  // Spread of the unread beats while the pair is locked
  // ---------------------------------------------------------------------------
  logic        [UNREAD_W-1:0] unread_0;
  logic        [UNREAD_W-1:0] unread_1;
  logic signed [GANG_LEAD_W-1:0] spread;
  logic                          lead_huge;

  assign unread_0  = g_unit[0].u_rx.unread_r[0];
  assign unread_1  = g_unit[0].u_rx.unread_r[1];
  assign spread    = $signed(GANG_LEAD_W'(unread_0)) - $signed(GANG_LEAD_W'(unread_1));
  assign lead_huge = lead_far || lead > FAR_LIMIT || lead < -FAR_LIMIT;

  // ---------------------------------------------------------------------------
  // Lead pipeline of the units against the positions of the cycles before
  // ---------------------------------------------------------------------------
  logic                    pipe_valid_1_r;
  logic [GANG_COUNT_W-1:0] pipe_count_1_r;
  logic [BEAT_INDEX_W:0]   pipe_beat_1_r;
  logic                    beyond_1_r;
  logic                    beyond_2_r;
  logic                    pipe_locked_1_r;
  logic                    pipe_locked_2_r;
  logic [2:0]              pipe_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_1_r  <= 1'b0;
      pipe_count_1_r  <= '0;
      pipe_beat_1_r   <= '0;
      beyond_1_r      <= 1'b0;
      beyond_2_r      <= 1'b0;
      pipe_locked_1_r <= 1'b0;
      pipe_locked_2_r <= 1'b0;
    end else begin
      pipe_valid_1_r  <= position_valid_r == '1;
      pipe_count_1_r  <= count_difference;
      pipe_beat_1_r   <= (BEAT_INDEX_W + 1)'(position_beat_r[0]) -
          (BEAT_INDEX_W + 1)'(position_beat_r[1]);
      beyond_1_r      <= lead_beyond;
      beyond_2_r      <= beyond_1_r;
      pipe_locked_1_r <= g_unit[0].u_rx.locked_r && !g_unit[0].u_rx.flush;
      pipe_locked_2_r <= pipe_locked_1_r && !g_unit[0].u_rx.flush;
    end
  end

  always_comb begin
    if (pipe_count_1_r == '0) begin
      pipe_class = 3'd0;
    end else if (pipe_count_1_r == GANG_COUNT_W'(1)) begin
      pipe_class = 3'd1;
    end else if (pipe_count_1_r == '1) begin
      pipe_class = 3'd2;
    end else if (pipe_count_1_r[GANG_COUNT_W-1]) begin
      pipe_class = 3'd4;
    end else begin
      pipe_class = 3'd3;
    end
  end

  i_lead_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_unit[0].u_rx.diff_valid_r == pipe_valid_1_r && (!pipe_valid_1_r ||
      (g_unit[0].u_rx.beat_diff_r == pipe_beat_1_r &&
      3'(g_unit[0].u_rx.diff_class_r) == pipe_class)) &&
      g_unit[0].u_rx.diff_locked_r == pipe_locked_1_r &&
      g_unit[0].u_rx.lead_locked_r == pipe_locked_2_r && g_unit[0].u_rx.beyond_r == beyond_2_r);

  // a pending lead flush is on its way through the pipeline
  i_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!due_r[0] || dec_flush[0] || (beyond_1_r && g_unit[0].u_rx.diff_locked_r)) &&
      (!due_r[1] || dec_flush[0] || g_unit[0].u_rx.flush));

  i_unread_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_unit[0].u_rx.locked_r || (unread_0 == '0 && unread_1 == '0));

  i_locked_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
      !g_unit[0].u_rx.locked_r || position_valid_r == '1);

  i_unread_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      !g_unit[0].u_rx.locked_r || unread_0 <= UNREAD_W'(1) || unread_1 <= UNREAD_W'(1));

  i_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !g_unit[0].u_rx.locked_r || (spread <= SPREAD_LIMIT && spread >= -SPREAD_LIMIT && (lead_huge || spread == lead)));

  i_lead_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      !g_unit[0].u_rx.locked_r || lead_huge ||
      (lead <= SPREAD_LIMIT && lead >= -SPREAD_LIMIT));

  // ---------------------------------------------------------------------------
  // Each line against its positions and sequence numbers
  // ---------------------------------------------------------------------------
  for (genvar x = 0; x < LINES; x++) begin : g_line
    logic [BEAT_INDEX_W-1:0] frame_expected;
    logic                    frame_known;

    always_comb begin
      if (view_1_r[x].first) begin
        frame_expected = '0;
      end else if (view_r[x].first) begin
        frame_expected = BEAT_INDEX_W'(view_1_r[x].beat);
      end else begin
        frame_expected = position_beat_r[x] + BEAT_INDEX_W'(view_r[x].beat) +
            BEAT_INDEX_W'(view_1_r[x].beat);
      end
      frame_known = !view_r[x].flush && !view_1_r[x].flush &&
          (position_valid_r[x] || view_r[x].first || view_1_r[x].first);
    end

    i_view :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!view_r[x].first || view_r[x].beat) && (!view_r[x].beat || view_r[x].locked) &&
        (!view_r[x].beat || !view_r[x].flush) && (!view_1_r[x].first || view_1_r[x].beat) &&
        (!view_1_r[x].beat || view_1_r[x].locked) && (!view_1_r[x].beat || !view_1_r[x].flush) &&
        view_1_r[x].locked == line_locked_r[x] &&
        (view_r[x].locked || !view_1_r[x].locked || view_1_r[x].first) &&
        (!view_r[x].locked || view_1_r[x].locked || view_1_r[x].flush) &&
        (!position_valid_r[x] || view_r[x].locked || view_r[x].flush));

    i_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_unit[0].u_rx.position_r[x].valid == position_valid_r[x] && (!position_valid_r[x] ||
        (g_unit[0].u_rx.position_r[x].count == position_count_r[x] &&
        g_unit[0].u_rx.position_r[x].beat == position_beat_r[x] &&
        position_beat_r[x] <= LAST_BEAT && start_count_r[x] == position_count_r[x] &&
        start_seq_r[x] == view_seq_r[x] - seq_t'(position_beat_r[x]) - 1'b1)));

    i_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_beat_r[x] <= LAST_BEAT && (!frame_known ||
        (!need_first_r[x] && frame_beat_r[x] == frame_expected)) && (need_first_r[x] ||
        view_r[x].flush || view_1_r[x].flush || position_valid_r[x] || view_r[x].first ||
        view_1_r[x].first));

    // frame starts in the pair view keep the frame length
    i_view_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!view_r[x].beat || position_valid_r[x] || view_r[x].first) &&
        (!(view_r[x].beat && position_valid_r[x]) ||
        view_r[x].first == (position_beat_r[x] == LAST_BEAT)) &&
        (!(view_1_r[x].beat && view_r[x].beat) || view_1_r[x].first ==
        (!view_r[x].first && position_beat_r[x] + 1'b1 == LAST_BEAT)) &&
        (!(view_1_r[x].beat && !view_r[x].beat) || view_r[x].flush || !position_valid_r[x] ||
        view_1_r[x].first == (position_beat_r[x] == LAST_BEAT)) &&
        (!(view_1_r[x].beat && !view_r[x].beat && !position_valid_r[x]) || view_1_r[x].first));

    i_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_r[x] == view_seq_r[x] + seq_t'(view_r[x].beat) + seq_t'(view_1_r[x].beat) &&
        (filled_r[x] == (ADDR_W + 1)'(WORDS) || (filled_r[x] < (ADDR_W + 1)'(WORDS) &&
        seq_t'(filled_r[x]) == seq_r[x] &&
        (!position_valid_r[x] || seq_t'(position_beat_r[x]) < view_seq_r[x]))));
  end

  // ---------------------------------------------------------------------------
  // Buffer, reads and the pipeline of each unit
  // ---------------------------------------------------------------------------
  for (genvar x = 0; x < LINES; x++) begin : g_buffer
    localparam int unsigned PARTNER = 1 - x;

    logic [WORDS-1:0][25:0] word_0;
    logic [WORDS-1:0][25:0] word_1;
    logic [25:0]            read_data_0;
    logic [25:0]            read_data_1;
    logic                   words_hold;
    seq_t                   slot_seq;
    logic [ADDR_W-1:0]      distance;
    logic [STORED_W-1:0]    stored;
    logic                   read_tag_valid;
    logic                   kept_1_valid;
    logic                   kept_2_valid;
    logic [2:0]             ahead_read;
    logic [2:0]             ahead_kept_1;
    logic [2:0]             ahead_kept_2;
    logic [2:0]             ahead_out;
    logic                   oldest_first;
    logic                   oldest_odd;
    seq_t                   oldest_seq;
    logic                   oldest_any;

    assign word_0 = g_unit[x].u_rx.g_column[0].u_ram.g_macros.g_row[0].g_column[0].u_tile.g_fakeregfile_64x64.u_macro.word_r;
    assign word_1 = g_unit[x].u_rx.g_column[1].u_ram.g_macros.g_row[0].g_column[0].u_tile.g_fakeregfile_64x64.u_macro.word_r;
    assign read_data_0 = g_unit[x].u_rx.g_column[0].u_ram.g_macros.g_row[0].g_column[0].u_tile.g_fakeregfile_64x64.u_macro.read_r;
    assign read_data_1 = g_unit[x].u_rx.g_column[1].u_ram.g_macros.g_row[0].g_column[0].u_tile.g_fakeregfile_64x64.u_macro.read_r;

    assign stored = g_check[x].stored_unread;
    assign read_tag_valid = g_unit[x].u_rx.read_tag_r.valid;
    assign kept_1_valid = g_unit[x].u_rx.kept_1_tag_r.valid;
    assign kept_2_valid = g_unit[x].u_rx.kept_2_tag_r.valid;

    // beats between each stage and the next read, the stage included
    assign ahead_read   = 3'(read_tag_valid);
    assign ahead_kept_1 = ahead_read + 3'(kept_1_valid);
    assign ahead_kept_2 = ahead_kept_1 + 3'(kept_2_valid);
    assign ahead_out    = ahead_kept_2 + 3'(dec_beat[x]);

    // the last 63 beats of the line sit before the write address
    always_comb begin
      words_hold = 1'b1;
      for (int unsigned a = 0; a < WORDS; a++) begin
        distance = seq_r[x][ADDR_W-1:0] - ADDR_W'(a);
        slot_seq = seq_r[x] - seq_t'(distance);
        if (distance != '0 && filled_r[x] >= (ADDR_W + 1)'(distance)) begin
          words_hold &= word_0[a][TAG_0_BIT+:TAG_W] == beat_tag(x, slot_seq) &&
              word_1[a][TAG_1_BIT+:TAG_W] == beat_tag(x, slot_seq);
        end
      end
    end

    // oldest beat on its way to the decoder, or the next read
    always_comb begin
      oldest_any = 1'b1;
      if (dec_beat[x]) begin
        oldest_first = dec_first[x];
        oldest_seq   = kept_tag[x][SEQ_W-1:0];
        oldest_odd   = odd[x];
      end else if (kept_2_valid) begin
        oldest_first = g_unit[x].u_rx.kept_2_tag_r.first;
        oldest_seq   = kept_2_seq_r[x];
        oldest_odd   = g_unit[x].u_rx.kept_2_tag_r.odd;
      end else if (kept_1_valid) begin
        oldest_first = g_unit[x].u_rx.kept_1_tag_r.first;
        oldest_seq   = kept_1_seq_r[x];
        oldest_odd   = g_unit[x].u_rx.kept_1_tag_r.odd;
      end else if (read_tag_valid) begin
        oldest_first = g_unit[x].u_rx.read_tag_r.first;
        oldest_seq   = read_1_seq_r[x];
        oldest_odd   = g_unit[x].u_rx.read_tag_r.odd;
      end else begin
        oldest_first = g_unit[x].u_rx.read_beat_r == '0;
        oldest_seq   = read_seq_r[x];
        oldest_odd   = g_unit[x].u_rx.read_beat_r[0];
        oldest_any   = g_unit[x].u_rx.locked_r;
        oldest_first = oldest_first && g_unit[x].u_rx.unread_r[x] != '0;
      end
    end

    i_addresses :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_unit[x].u_rx.write_addr_r == seq_r[x][ADDR_W-1:0] &&
        g_unit[x].u_rx.view_addr_r == view_seq_r[x][ADDR_W-1:0] &&
        g_unit[x].u_rx.view_addr_1_r == ADDR_W'(view_seq_r[x] + seq_t'(view_r[x].beat)) &&
        g_unit[x].u_rx.own_first_addr_r == start_seq_r[x][ADDR_W-1:0]);

    i_columns :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_unit[x].u_rx.column_write_addr_r[1:0] == {2{g_unit[x].u_rx.write_addr_r}} &&
        g_unit[x].u_rx.column_read_addr_r[1:0] == {2{g_unit[x].u_rx.read_addr_r}} &&
        g_unit[x].u_rx.column_read_r[1:0] == {2{g_unit[x].u_rx.read}} &&
        (!settled || g_unit[x].u_rx.column_write_r[1:0] == 2'b11));

    i_words :
    assert property (@(posedge clk) disable iff (!rst_n) words_hold);

    i_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !g_unit[x].u_rx.locked_r || (g_unit[x].u_rx.read_addr_r == read_seq_r[x][ADDR_W-1:0] &&
        read_seq_r[x] == view_seq_r[x] - seq_t'(g_unit[x].u_rx.unread_r[x]) &&
        stored <= STORED_W'(SPREAD_MAX + 3) && stored <= STORED_W'(filled_r[x])));

    i_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !read_tag_valid || (g_unit[x].u_rx.locked_r &&
        read_1_seq_r[x] == read_seq_r[x] - seq_t'(ahead_read) &&
        read_data_0[TAG_0_BIT+:TAG_W] == beat_tag(x, read_1_seq_r[x]) &&
        read_data_1[TAG_1_BIT+:TAG_W] == beat_tag(x, read_1_seq_r[x])));

    i_kept_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        !kept_1_valid || (g_unit[x].u_rx.locked_r &&
        kept_1_seq_r[x] == read_seq_r[x] - seq_t'(ahead_kept_1) &&
        g_unit[x].u_rx.kept_1_r[0][0][0+:TAG_LLRS] == beat_tag(x, kept_1_seq_r[x]) &&
        send_valid_r[x] && send_data_r[x][0][0][0+:TAG_LLRS] == beat_tag(x, kept_1_seq_r[x])));

    i_kept_2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        !kept_2_valid || (g_unit[x].u_rx.locked_r &&
        kept_2_seq_r[x] == read_seq_r[x] - seq_t'(ahead_kept_2) &&
        g_unit[x].u_rx.kept_2_r[0][0][0+:TAG_LLRS] == beat_tag(x, kept_2_seq_r[x]) &&
        receive_valid_r[PARTNER] &&
        receive_data_r[PARTNER][0][0][0+:TAG_LLRS] == beat_tag(x, kept_2_seq_r[x])));

    // frame beat flags of every stage from the read beat
    i_stage_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!read_tag_valid || (g_unit[x].u_rx.read_tag_r.first ==
        (g_unit[x].u_rx.read_beat_r == BEAT_INDEX_W'(ahead_read)) &&
        g_unit[x].u_rx.read_tag_r.odd == (g_unit[x].u_rx.read_beat_r[0] ^ ahead_read[0]))) &&
        (!kept_1_valid || (g_unit[x].u_rx.kept_1_tag_r.first ==
        (g_unit[x].u_rx.read_beat_r == BEAT_INDEX_W'(ahead_kept_1)) &&
        g_unit[x].u_rx.kept_1_tag_r.odd == (g_unit[x].u_rx.read_beat_r[0] ^ ahead_kept_1[0]))) &&
        (!kept_2_valid || (g_unit[x].u_rx.kept_2_tag_r.first ==
        (g_unit[x].u_rx.read_beat_r == BEAT_INDEX_W'(ahead_kept_2)) &&
        g_unit[x].u_rx.kept_2_tag_r.odd == (g_unit[x].u_rx.read_beat_r[0] ^ ahead_kept_2[0]))) &&
        (!dec_beat[x] || (dec_first[x] == (g_unit[x].u_rx.read_beat_r == BEAT_INDEX_W'(ahead_out)) &&
        (dec_first[x] || next_odd_r[x] == (g_unit[x].u_rx.read_beat_r[0] ^ ahead_out[0])))));

    i_flush_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dec_flush[x] || (!g_unit[x].u_rx.locked_r && !read_tag_valid && !kept_1_valid &&
        !kept_2_valid && !dec_beat[x]));

    // frame starts of different counters never pass the lead check
    i_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_count_r[x] == start_count_r[PARTNER] || ((!(g_unit[x].u_rx.read &&
        g_unit[x].u_rx.read_beat_r == '0) || lead_beyond) &&
        (!(read_tag_valid && g_unit[x].u_rx.read_tag_r.first) ||
        (beyond_1_r && g_unit[x].u_rx.diff_locked_r)) &&
        (!(kept_1_valid && g_unit[x].u_rx.kept_1_tag_r.first) || g_unit[x].u_rx.flush)));

    i_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dec_beat[x] || (kept_tag[x][SEQ_W-1:0] == read_seq_r[x] - seq_t'(ahead_out) &&
        partner_tag[x][SEQ_W-1:0] == read_seq_r[PARTNER] - seq_t'(ahead_out)));

    // the read beat is the one after the last delivered beat less the unread ones
    i_read_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        !g_unit[x].u_rx.locked_r ||
        g_unit[x].u_rx.read_beat_r == beat_back(position_beat_r[x], g_unit[x].u_rx.unread_r[x]));

    // a first beat is the last frame start of its line, with the counters equal
    // once the beat is past the lead check
    i_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        !oldest_any || !oldest_first || (oldest_seq == start_seq_r[x] &&
        (!(kept_2_valid || dec_beat[x]) || start_count_r[x] == start_count_r[PARTNER])));

    // a later beat follows the last decoder beat
    i_follow :
    assert property (@(posedge clk) disable iff (!rst_n)
        !oldest_any || oldest_first || (stream_r[x] && oldest_seq == kept_seq_r[x] + 1'b1 &&
        oldest_odd == next_odd_r[x] && partner_seq_r[x] == kept_seq_r[PARTNER]));
  end
