// =============================================================================
// gang_rx.sv : proof harness for two joined gang receive units
// =============================================================================

module gang_rx
  import yf_pkg::*;
#(
    localparam int unsigned LINES = 2
) (
    input logic                               clk,
    input logic                               pair_run,
    input logic [LINES-1:0]                   beat,
    input logic [LINES-1:0]                   first,
    input logic [LINES-1:0][GANG_COUNT_W-1:0] count,
    input logic [LINES-1:0]                   locked,
    input logic [LINES-1:0]                   flush
);

  localparam int unsigned SEQ_W = 8;
  localparam int unsigned TAG_W = 2 + SEQ_W;
  localparam int unsigned TAG_LLRS = TAG_W / LLR_W;
  localparam int unsigned UNREAD_W = $clog2(GANG_DESKEW_BEATS + 1);
  localparam int unsigned STORED_W = UNREAD_W + 1;
  localparam int unsigned ADDR_W = $clog2(GANG_DESKEW_BEATS);
  localparam int unsigned BEAT_INDEX_W = $clog2(BRD_FRAME_BEATS);
  localparam int unsigned LEAD_DELAY = 3;
  localparam int unsigned WORDS = GANG_DESKEW_BEATS;
  localparam int unsigned SPREAD_MAX = 40;
  localparam int unsigned FAR_LEAD = 1000;

  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(BRD_FRAME_BEATS - 1);
  localparam logic signed [GANG_LEAD_W-1:0] FRAME = GANG_LEAD_W'(BRD_FRAME_BEATS);
  localparam logic signed [GANG_LEAD_W-1:0] LIMIT = GANG_LEAD_W'(GANG_LEAD_MAX);
  localparam logic signed [GANG_LEAD_W-1:0] SPREAD_LIMIT = GANG_LEAD_W'(SPREAD_MAX);
  localparam logic signed [GANG_LEAD_W-1:0] FAR_LIMIT = GANG_LEAD_W'(FAR_LEAD);

  // Column 0 holds LLRs 0 and 1 of unit 0 in its low bits, and column 1 the
  // same LLRs of unit 1 from bit 16.
  localparam int unsigned TAG_0_BIT = 0;
  localparam int unsigned TAG_1_BIT = GANG_UNIT_W * LLR_W - 64;

  // marker, line and sequence number of a line beat
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SEQ_W-1:0] seq_t;

  function automatic tag_t beat_tag(input int unsigned line, input seq_t seq);
    return {1'b1, line[0], seq};
  endfunction

  // frame beat of the beat after the last one delivered, less the unread ones
  function automatic logic [BEAT_INDEX_W-1:0] beat_back(input logic [BEAT_INDEX_W-1:0] beat,
                                                        input logic [UNREAD_W-1:0] unread);
    logic signed [BEAT_INDEX_W+1:0] back;
    back = $signed({2'b00, beat}) + 2'sd1 - $signed({{(BEAT_INDEX_W + 2 - UNREAD_W) {1'b0}}, unread});
    if (back < 0) begin
      back = back + (BEAT_INDEX_W + 2)'(BRD_FRAME_BEATS);
    end else if (back >= (BEAT_INDEX_W + 2)'(BRD_FRAME_BEATS)) begin
      back = back - (BEAT_INDEX_W + 2)'(BRD_FRAME_BEATS);
    end
    return BEAT_INDEX_W'(back);
  endfunction

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The proof starts from these values, so the flags keep their initializers.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  logic settled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  assign rst_n = started;

  // ===========================================================================
  // Line rules
  // ===========================================================================
  // Line 0 is the primary line and line 1 the secondary line. After a flush
  // or a lock the next beat starts a frame, and later starts come exactly one
  // frame apart. A line is quiet in the reset cycle and the cycle after it,
  // because the buffer takes its first write then and the framer needs far
  // longer to lock.
  logic [LINES-1:0]                   line_locked_r;
  logic [LINES-1:0]                   need_first_r;
  logic [LINES-1:0][BEAT_INDEX_W-1:0] frame_beat_r;
  seq_t [LINES-1:0]                   seq_r;
  logic [LINES-1:0][ADDR_W:0]         filled_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_locked_r <= '0;
      need_first_r  <= '1;
      frame_beat_r  <= '0;
      seq_r         <= '0;
      filled_r      <= '0;
    end else begin
      line_locked_r <= locked;
      for (int unsigned x = 0; x < LINES; x++) begin
        if (flush[x]) begin
          need_first_r[x] <= 1'b1;
        end else if (beat[x]) begin
          need_first_r[x] <= 1'b0;
        end
        if (beat[x]) begin
          frame_beat_r[x] <= first[x] ? '0 : frame_beat_r[x] + 1'b1;
          seq_r[x]        <= seq_r[x] + 1'b1;
          if (filled_r[x] != (ADDR_W + 1)'(WORDS)) begin
            filled_r[x] <= filled_r[x] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < LINES; x++) begin
      assume (settled || !(beat[x] || locked[x] || flush[x]));
      assume (!first[x] || beat[x]);
      assume (!beat[x] || locked[x]);
      assume (!beat[x] || !flush[x]);
      assume (line_locked_r[x] || !locked[x] || first[x]);
      assume (!line_locked_r[x] || locked[x] || flush[x]);
      assume (!beat[x] || first[x] == (need_first_r[x] || frame_beat_r[x] == LAST_BEAT));
    end
  end

  // Every LLR is 0 but for the tag of a beat in LLRs 0 and 1 of units 0 and 1
  // of lane 0.
  brd_lane_llr_t [LINES-1:0] line_llr;

  always_comb begin
    for (int unsigned x = 0; x < LINES; x++) begin
      line_llr[x] = '0;
      if (beat[x]) begin
        line_llr[x][0][0+:TAG_LLRS]           = beat_tag(x, seq_r[x]);
        line_llr[x][0][GANG_UNIT_W+:TAG_LLRS] = beat_tag(x, seq_r[x]);
      end
    end
  end

  // ===========================================================================
  // Pair view
  // ===========================================================================
  // Both units see both lines two cycles late, as the link registers of the
  // shell give them.
  typedef struct packed {
    logic                    beat;
    logic                    first;
    logic [GANG_COUNT_W-1:0] count;
    logic                    locked;
    logic                    flush;
  } view_t;

  view_t [LINES-1:0] view_1_r;
  view_t [LINES-1:0] view_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_1_r <= '0;
      view_r   <= '0;
    end else begin
      for (int unsigned x = 0; x < LINES; x++) begin
        view_1_r[x] <= '{beat[x], first[x], count[x], locked[x], flush[x]};
      end
      view_r <= view_1_r;
    end
  end

  // ===========================================================================
  // Units and link
  // ===========================================================================
  // Unit 0 is the primary and owns line 0. The slots of each unit cross a
  // sender and a receiver register to the other.
  logic          [LINES-1:0] xchg_valid;
  gang_rx_xchg_t [LINES-1:0] xchg_data;
  logic          [LINES-1:0] send_valid_r;
  gang_rx_xchg_t [LINES-1:0] send_data_r;
  logic          [LINES-1:0] receive_valid_r;
  gang_rx_xchg_t [LINES-1:0] receive_data_r;
  logic          [LINES-1:0] dec_beat;
  logic          [LINES-1:0] dec_first;
  brd_lane_llr_t [LINES-1:0] dec_llr;
  logic          [LINES-1:0] dec_flush;
  logic          [LINES-1:0] pair_locked;
  logic          [LINES-1:0] lock_event;

  for (genvar x = 0; x < LINES; x++) begin : g_unit
    logic                          lead_valid;
    logic signed [GANG_LEAD_W-1:0] lead;
    logic                          lead_event;
    logic                          flush_event;

    yf_gang_rx u_rx (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_pair_run          (pair_run),
        .i_line_beat         (beat[x]),
        .i_line_llr          (line_llr[x]),
        .i_primary_beat      (view_r[0].beat),
        .i_primary_first     (view_r[0].first),
        .i_primary_count     (view_r[0].count),
        .i_primary_locked    (view_r[0].locked),
        .i_primary_flush     (view_r[0].flush),
        .i_secondary_beat    (view_r[1].beat),
        .i_secondary_first   (view_r[1].first),
        .i_secondary_count   (view_r[1].count),
        .i_secondary_locked  (view_r[1].locked),
        .i_secondary_flush   (view_r[1].flush),
        .i_own_is_primary    (x == 0),
        .o_xchg_valid        (xchg_valid[x]),
        .o_xchg_data         (xchg_data[x]),
        .i_partner_xchg_valid(receive_valid_r[x]),
        .i_partner_xchg_data (receive_data_r[x]),
        .o_dec_beat          (dec_beat[x]),
        .o_dec_first         (dec_first[x]),
        .o_dec_llr           (dec_llr[x]),
        .o_dec_flush         (dec_flush[x]),
        .o_locked            (pair_locked[x]),
        .o_lead_valid        (lead_valid),
        .o_lead              (lead),
        .o_lead_event        (lead_event),
        .o_flush_event       (flush_event),
        .o_lock_event        (lock_event[x])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        send_valid_r[x]    <= 1'b0;
        send_data_r[x]     <= '0;
        receive_valid_r[x] <= 1'b0;
      end else begin
        send_valid_r[x]    <= xchg_valid[x];
        receive_valid_r[x] <= send_valid_r[1-x];
        if (xchg_valid[x]) begin
          send_data_r[x] <= xchg_data[x];
        end
      end
      receive_data_r[x] <= send_data_r[1-x];
    end
  end

  // ===========================================================================
  // Frame starts of the pair view
  // ===========================================================================
  // Sequence number of the next beat of each line in the pair view, and the
  // sequence number and counter of its last frame start.
  seq_t [LINES-1:0]                   view_seq_r;
  seq_t [LINES-1:0]                   start_seq_r;
  logic [LINES-1:0][GANG_COUNT_W-1:0] start_count_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_seq_r    <= '0;
      start_seq_r   <= '0;
      start_count_r <= '0;
    end else begin
      for (int unsigned x = 0; x < LINES; x++) begin
        if (view_r[x].beat) begin
          view_seq_r[x] <= view_seq_r[x] + 1'b1;
        end
        if (view_r[x].beat && view_r[x].first) begin
          start_seq_r[x]   <= view_seq_r[x];
          start_count_r[x] <= view_r[x].count;
        end
      end
    end
  end

  // ===========================================================================
  // Decoder beats
  // ===========================================================================
  // The kept unit of a frame beat is unit 0 when the beat is even. A stream
  // starts with a first beat and ends with a flush.
  tag_t [LINES-1:0] kept_tag;
  tag_t [LINES-1:0] partner_tag;
  logic [LINES-1:0] odd;
  logic [LINES-1:0] stream_r;
  logic [LINES-1:0] next_odd_r;
  seq_t [LINES-1:0] kept_seq_r;
  seq_t [LINES-1:0] partner_seq_r;

  always_comb begin
    for (int unsigned x = 0; x < LINES; x++) begin
      odd[x]         = !dec_first[x] && next_odd_r[x];
      kept_tag[x]    = odd[x] ? dec_llr[x][0][GANG_UNIT_W+:TAG_LLRS] : dec_llr[x][0][0+:TAG_LLRS];
      partner_tag[x] = odd[x] ? dec_llr[x][0][0+:TAG_LLRS] : dec_llr[x][0][GANG_UNIT_W+:TAG_LLRS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_r      <= '0;
      next_odd_r    <= '0;
      kept_seq_r    <= '0;
      partner_seq_r <= '0;
    end else begin
      for (int unsigned x = 0; x < LINES; x++) begin
        if (dec_flush[x]) begin
          stream_r[x] <= 1'b0;
        end else if (dec_beat[x]) begin
          stream_r[x]      <= 1'b1;
          next_odd_r[x]    <= !odd[x];
          kept_seq_r[x]    <= kept_tag[x][SEQ_W-1:0];
          partner_seq_r[x] <= partner_tag[x][SEQ_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Lead of the pair view
  // ===========================================================================
  // Positions and lead as the interface defines them, after the beats of the
  // pair view of the cycle before.
  logic        [LINES-1:0]                   position_valid_r;
  logic        [LINES-1:0][GANG_COUNT_W-1:0] position_count_r;
  logic        [LINES-1:0][BEAT_INDEX_W-1:0] position_beat_r;
  logic        [GANG_COUNT_W-1:0]            count_difference;
  logic signed [ GANG_LEAD_W-1:0]            lead;
  logic                                      lead_far;
  logic                                      lead_beyond;
  logic                                      locked_1_r;
  logic        [  LEAD_DELAY-1:0]            due_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_valid_r <= '0;
      position_count_r <= '0;
      position_beat_r  <= '0;
    end else begin
      for (int unsigned x = 0; x < LINES; x++) begin
        if (!view_r[x].locked || view_r[x].flush) begin
          position_valid_r[x] <= 1'b0;
        end else if (view_r[x].beat && view_r[x].first) begin
          position_valid_r[x] <= 1'b1;
          position_count_r[x] <= view_r[x].count;
          position_beat_r[x]  <= '0;
        end else if (view_r[x].beat) begin
          position_beat_r[x] <= position_beat_r[x] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    count_difference = position_count_r[0] - position_count_r[1];
    lead = GANG_LEAD_W'(position_beat_r[0]) - GANG_LEAD_W'(position_beat_r[1]);
    lead_far = 1'b0;
    if (count_difference == GANG_COUNT_W'(1)) begin
      lead = lead + FRAME;
    end else if (count_difference == '1) begin
      lead = lead - FRAME;
    end else if (count_difference != '0) begin
      lead_far = 1'b1;
    end
    lead_beyond = position_valid_r == '1 && (lead_far || lead > LIMIT || lead < -LIMIT);
  end

  // A lead beyond the limit in a cycle in which the pair was locked must
  // flush the pair within LEAD_DELAY cycles, which o_dec_flush shows a cycle
  // later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_1_r <= 1'b0;
      due_r      <= '0;
    end else begin
      locked_1_r <= pair_locked[0];
      due_r      <= dec_flush[0] ? '0 : {due_r[LEAD_DELAY-2:0], locked_1_r && lead_beyond};
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  // Sequence number of the next own beat that each unit reads, and of the
  // beats in its read data and its two kept registers.
  seq_t [LINES-1:0] read_seq_r;
  seq_t [LINES-1:0] read_1_seq_r;
  seq_t [LINES-1:0] kept_1_seq_r;
  seq_t [LINES-1:0] kept_2_seq_r;

  for (genvar x = 0; x < LINES; x++) begin : g_read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_seq_r[x]   <= '0;
        read_1_seq_r[x] <= '0;
        kept_1_seq_r[x] <= '0;
        kept_2_seq_r[x] <= '0;
      end else begin
        if (g_unit[x].u_rx.lock_now) begin
          read_seq_r[x] <= g_unit[x].u_rx.own_start ? view_seq_r[x] : start_seq_r[x];
        end else if (g_unit[x].u_rx.read) begin
          read_seq_r[x] <= read_seq_r[x] + 1'b1;
        end
        read_1_seq_r[x] <= read_seq_r[x];
        if (g_unit[x].u_rx.read_tag_r.valid) begin
          kept_1_seq_r[x] <= read_1_seq_r[x];
        end
        if (g_unit[x].u_rx.kept_1_tag_r.valid) begin
          kept_2_seq_r[x] <= kept_1_seq_r[x];
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_beat[0] == dec_beat[1] && dec_first[0] == dec_first[1] && dec_flush[0] == dec_flush[1]);

  a_lead_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !due_r[LEAD_DELAY-1] || dec_flush[0]);

  for (genvar x = 0; x < LINES; x++) begin : g_check
    localparam int unsigned PARTNER = 1 - x;

    logic [STORED_W-1:0] stored_unread;

    assign stored_unread = STORED_W'(g_unit[x].u_rx.unread_r[x]) + STORED_W'(view_1_r[x].beat) +
        STORED_W'(view_r[x].beat);

    // the first beat of a stream is the last frame start of both lines
    a_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dec_first[x] || (kept_tag[x] == beat_tag(x, start_seq_r[x]) &&
        partner_tag[x] == beat_tag(PARTNER, start_seq_r[PARTNER]) &&
        start_count_r[x] == start_count_r[PARTNER]));

    // every later beat is the next one of both lines
    a_next_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dec_beat[x] || dec_first[x] || (stream_r[x] &&
        kept_tag[x] == beat_tag(x, kept_seq_r[x] + 1'b1) &&
        partner_tag[x] == beat_tag(PARTNER, partner_seq_r[x] + 1'b1)));

    // a_buffer_overflow of yf_gang_rx
    a_buffer_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        !g_unit[x].u_rx.locked_r || stored_unread < STORED_W'(WORDS) ||
        (g_unit[x].u_rx.read && stored_unread == STORED_W'(WORDS)));
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // These hold in every reachable state and make the properties inductive.
  // Each names the state of the units that it ties to the harness.
`include "gang_rx_invariants.svh"

  // ===========================================================================
  // Reach
  // ===========================================================================
  c_pair_lock :
  cover property (@(posedge clk) disable iff (!rst_n) lock_event[0]);

  c_decoder_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_beat[0] && !dec_first[0] && next_odd_r[0]);

  c_lead_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_locked[0] && position_valid_r == '1 && lead == LIMIT);

  c_lead_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_locked[0] && position_valid_r == '1 && lead == -LIMIT);

  c_lead_flush :
  cover property (@(posedge clk) disable iff (!rst_n) due_r != '0 && dec_flush[0]);

  c_line_flush :
  cover property (@(posedge clk) disable iff (!rst_n) due_r == '0 && dec_flush[0]);

endmodule
