// =============================================================================
// yf_gang_rx.sv : gang receive deskew, pair lock and exchange
// =============================================================================

module yf_gang_rx
  import yf_pkg::*;
  import yf_ram_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_pair_run,
    // own line now, for the buffer write
    input  logic                             i_line_beat,
    input  brd_lane_llr_t                    i_line_llr,
    // pair view of both lines
    input  logic                             i_primary_beat,
    input  logic                             i_primary_first,
    input  logic          [GANG_COUNT_W-1:0] i_primary_count,
    input  logic                             i_primary_locked,
    input  logic                             i_primary_flush,
    input  logic                             i_secondary_beat,
    input  logic                             i_secondary_first,
    input  logic          [GANG_COUNT_W-1:0] i_secondary_count,
    input  logic                             i_secondary_locked,
    input  logic                             i_secondary_flush,
    input  logic                             i_own_is_primary,
    // exchange
    output logic                             o_xchg_valid,
    output gang_rx_xchg_t                    o_xchg_data,
    input  logic                             i_partner_xchg_valid,
    input  gang_rx_xchg_t                    i_partner_xchg_data,
    // decoder
    output logic                             o_dec_beat,
    output logic                             o_dec_first,
    output brd_lane_llr_t                    o_dec_llr,
    output logic                             o_dec_flush,
    // status and events
    output logic                             o_locked,
    output logic                             o_lead_valid,
    output logic signed   [ GANG_LEAD_W-1:0] o_lead,
    output logic                             o_lead_event,
    output logic                             o_flush_event,
    output logic                             o_lock_event
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================
  localparam int unsigned LINES = 2;
  localparam int unsigned PRIMARY = 0;
  localparam int unsigned SECONDARY = 1;
  localparam int unsigned WORD_W = $bits(brd_lane_llr_t);
  localparam int unsigned DEPTH = GANG_DESKEW_BEATS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BEAT_INDEX_W = $clog2(BRD_FRAME_BEATS);
  localparam int unsigned BEAT_DIFF_W = BEAT_INDEX_W + 1;
  localparam int unsigned UNREAD_W = $clog2(DEPTH + 1);
  localparam int unsigned LANE_UNITS = BRD_LANE_BEAT_W / GANG_UNIT_W;  // 31

  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(BRD_FRAME_BEATS - 1);
  localparam logic [BEAT_INDEX_W-1:0] NEAR_BEAT = BEAT_INDEX_W'(GANG_LEAD_MAX);

  localparam logic signed [GANG_LEAD_W-1:0] LEAD_FRAME = GANG_LEAD_W'(BRD_FRAME_BEATS);
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_FRAME_BACK = -LEAD_FRAME;
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_LIMIT = GANG_LEAD_W'(GANG_LEAD_MAX);
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_LIMIT_BACK = -LEAD_LIMIT;
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_HIGH = {1'b0, {(GANG_LEAD_W - 1) {1'b1}}};
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_LOW = {1'b1, {(GANG_LEAD_W - 1) {1'b0}}};
  localparam logic signed [GANG_LEAD_W-1:0] LEAD_ZERO = '0;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [GANG_COUNT_W-1:0] frame_count_t;
  typedef logic [UNREAD_W-1:0] unread_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic         beat;
    logic         first;
    frame_count_t count;
    logic         locked;
    logic         flush;
  } line_view_t;

  typedef struct packed {
    logic         valid;
    frame_count_t count;
    beat_index_t  beat;
  } position_t;

  // counter difference, primary minus secondary
  typedef enum logic [2:0] {
    DIFF_ZERO,
    DIFF_PLUS,
    DIFF_MINUS,
    DIFF_FAR_PLUS,
    DIFF_FAR_MINUS
  } count_diff_e;

  // a beat in the read and exchange pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic odd;
  } read_tag_t;

  // ===========================================================================
  // Pair view
  // ===========================================================================
  line_view_t [LINES-1:0] line;

  assign line[PRIMARY] = '{
          beat: i_primary_beat,
          first: i_primary_first,
          count: i_primary_count,
          locked: i_primary_locked,
          flush: i_primary_flush
      };

  assign line[SECONDARY] = '{
          beat: i_secondary_beat,
          first: i_secondary_first,
          count: i_secondary_count,
          locked: i_secondary_locked,
          flush: i_secondary_flush
      };

  // ===========================================================================
  // Line positions
  // ===========================================================================
  // A position holds the counter of the last frame start and the frame beat
  // of the last beat. A flush or a loss of lock clears it in the same cycle.
  position_t [LINES-1:0] position_r;
  position_t [LINES-1:0] position_nxt;
  logic      [LINES-1:0] start;

  always_comb begin
    for (int unsigned x = 0; x < LINES; x++) begin
      start[x]        = line[x].beat && line[x].first && line[x].locked && !line[x].flush;
      position_nxt[x] = position_r[x];
      if (start[x]) begin
        position_nxt[x].count = line[x].count;
        position_nxt[x].beat  = '0;
      end else if (line[x].beat) begin
        position_nxt[x].beat = position_r[x].beat + 1'b1;
      end
      position_nxt[x].valid = line[x].locked && !line[x].flush && (position_r[x].valid || start[x]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else begin
      position_r <= position_nxt;
    end
  end

  // ===========================================================================
  // Pair lock
  // ===========================================================================
  // The later line must start a frame with the lead within the limit. Then
  // its frame beat is 0, and the lead can only be within the limit when both
  // counters are equal and the earlier line is at most GANG_LEAD_MAX beats
  // into the frame. The rule is evaluated in this form so that the lock is
  // known at the end of the cycle, and the first read of the pair comes as
  // early after the beat as every later read. The lead pipeline checks the
  // full rule three cycles later.
  logic             both_valid;
  logic             counts_equal;
  logic [LINES-1:0] near;
  logic             lock_rule;
  logic             lock_now;
  logic             locked_r;
  logic             locked_nxt;
  logic             flush;

  assign both_valid   = position_nxt[PRIMARY].valid && position_nxt[SECONDARY].valid;
  assign counts_equal = position_nxt[PRIMARY].count == position_nxt[SECONDARY].count;

  for (genvar x = 0; x < LINES; x++) begin : g_near
    assign near[x] = position_nxt[x].beat <= NEAR_BEAT;
  end

  assign lock_rule = i_pair_run && both_valid && counts_equal &&
      ((start[SECONDARY] && near[PRIMARY]) || (start[PRIMARY] && near[SECONDARY]));
  assign lock_now = !locked_r && lock_rule;
  assign locked_nxt = !flush && (locked_r || lock_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
    end else begin
      locked_r <= locked_nxt;
    end
  end

  // ===========================================================================
  // Lead
  // ===========================================================================
  // Stage 1: differences of the positions after each beat
  frame_count_t                   count_diff;
  count_diff_e                    diff_class;
  logic signed  [BEAT_DIFF_W-1:0] beat_diff;
  count_diff_e                    diff_class_r;
  logic signed  [BEAT_DIFF_W-1:0] beat_diff_r;
  logic                           diff_valid_r;
  logic                           diff_locked_r;

  assign count_diff = position_r[PRIMARY].count - position_r[SECONDARY].count;
  assign beat_diff = BEAT_DIFF_W'(position_r[PRIMARY].beat) -
      BEAT_DIFF_W'(position_r[SECONDARY].beat);

  always_comb begin
    if (count_diff == '0) begin
      diff_class = DIFF_ZERO;
    end else if (count_diff == GANG_COUNT_W'(1)) begin
      diff_class = DIFF_PLUS;
    end else if (count_diff == '1) begin
      diff_class = DIFF_MINUS;
    end else if (count_diff[GANG_COUNT_W-1]) begin
      diff_class = DIFF_FAR_MINUS;
    end else begin
      diff_class = DIFF_FAR_PLUS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_class_r  <= DIFF_ZERO;
      beat_diff_r   <= '0;
      diff_valid_r  <= 1'b0;
      diff_locked_r <= 1'b0;
    end else begin
      diff_class_r  <= diff_class;
      beat_diff_r   <= beat_diff;
      diff_valid_r  <= position_r[PRIMARY].valid && position_r[SECONDARY].valid;
      diff_locked_r <= locked_r && !flush;
    end
  end

  // Stage 2: lead, saturation and limit
  logic signed [GANG_LEAD_W-1:0] lead_base;
  logic signed [GANG_LEAD_W-1:0] lead_offset;
  logic signed [GANG_LEAD_W-1:0] lead_sum;
  logic signed [GANG_LEAD_W-1:0] lead_value;
  logic                          lead_far;
  logic                          lead_beyond;
  logic signed [GANG_LEAD_W-1:0] lead_r;
  logic                          lead_valid_r;
  logic                          lead_locked_r;
  logic                          beyond_r;
  logic                          beyond_prev_r;

  always_comb begin
    lead_offset = '0;
    lead_far    = 1'b0;
    case (diff_class_r)
      DIFF_PLUS:      lead_offset = LEAD_FRAME;
      DIFF_MINUS:     lead_offset = LEAD_FRAME_BACK;
      DIFF_FAR_PLUS:  lead_far = 1'b1;
      DIFF_FAR_MINUS: lead_far = 1'b1;
      default:        lead_offset = '0;
    endcase

    lead_base = {{(GANG_LEAD_W - BEAT_DIFF_W) {beat_diff_r[BEAT_DIFF_W-1]}}, beat_diff_r};
    lead_sum  = lead_base + lead_offset;

    if (diff_class_r == DIFF_FAR_PLUS) begin
      lead_value = LEAD_HIGH;
    end else if (diff_class_r == DIFF_FAR_MINUS) begin
      lead_value = LEAD_LOW;
    end else begin
      lead_value = lead_sum;
    end

    lead_beyond = lead_far || lead_sum > LEAD_LIMIT || lead_sum < LEAD_LIMIT_BACK;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r        <= '0;
      lead_valid_r  <= 1'b0;
      lead_locked_r <= 1'b0;
      beyond_r      <= 1'b0;
      beyond_prev_r <= 1'b0;
    end else begin
      lead_r        <= diff_valid_r ? lead_value : '0;
      lead_valid_r  <= diff_valid_r;
      lead_locked_r <= diff_locked_r && !flush;
      beyond_r      <= diff_valid_r && lead_beyond;
      beyond_prev_r <= beyond_r;
    end
  end

  // ===========================================================================
  // Pair flush
  // ===========================================================================
  // A lead beyond the limit flushes only when the pair was already locked in
  // the cycle that the lead describes, so no lead from before a lock can end it.
  logic lead_flush;

  assign lead_flush = lead_locked_r && beyond_r;

  assign flush = locked_r && (!i_pair_run || !line[PRIMARY].locked || !line[SECONDARY].locked ||
      line[PRIMARY].flush || line[SECONDARY].flush || lead_flush);

  // ===========================================================================
  // Buffer addresses
  // ===========================================================================
  // The copy of the write address two cycles later is the address of the own
  // beat of the pair view.
  addr_t write_addr_r;
  addr_t write_addr_nxt;
  addr_t view_addr_1_r;
  addr_t view_addr_r;
  addr_t own_first_addr_r;
  logic  own_start;

  assign own_start      = i_own_is_primary ? start[PRIMARY] : start[SECONDARY];
  assign write_addr_nxt = write_addr_r + addr_t'(i_line_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r     <= '0;
      view_addr_1_r    <= '0;
      view_addr_r      <= '0;
      own_first_addr_r <= '0;
    end else begin
      write_addr_r  <= write_addr_nxt;
      view_addr_1_r <= write_addr_r;
      view_addr_r   <= view_addr_1_r;
      if (own_start) begin
        own_first_addr_r <= view_addr_r;
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  // Both instances count the unread beats of both lines from the pair view,
  // so they read in the same cycles. The lock loads the beats of the first
  // frame of the pair delivered so far.
  unread_t     [LINES-1:0] unread_r;
  unread_t     [LINES-1:0] unread_nxt;
  logic                    read;
  logic                    read_nxt;
  addr_t                   read_addr_r;
  addr_t                   read_addr_nxt;
  beat_index_t             read_beat_r;
  beat_index_t             read_beat_nxt;

  assign read     = locked_r && unread_r[PRIMARY] != '0 && unread_r[SECONDARY] != '0;
  assign read_nxt = locked_nxt && unread_nxt[PRIMARY] != '0 && unread_nxt[SECONDARY] != '0;

  always_comb begin
    for (int unsigned x = 0; x < LINES; x++) begin
      if (lock_now) begin
        unread_nxt[x] = UNREAD_W'(position_nxt[x].beat) + 1'b1;
      end else if (locked_nxt) begin
        unread_nxt[x] = unread_r[x] + UNREAD_W'(line[x].beat) - UNREAD_W'(read);
      end else begin
        unread_nxt[x] = '0;
      end
    end

    read_addr_nxt = read_addr_r;
    read_beat_nxt = read_beat_r;
    if (lock_now) begin
      read_addr_nxt = own_start ? view_addr_r : own_first_addr_r;
      read_beat_nxt = '0;
    end else if (read) begin
      read_addr_nxt = read_addr_r + 1'b1;
      read_beat_nxt = (read_beat_r == LAST_BEAT) ? '0 : read_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unread_r    <= '0;
      read_addr_r <= '0;
      read_beat_r <= '0;
    end else begin
      unread_r    <= unread_nxt;
      read_addr_r <= read_addr_nxt;
      read_beat_r <= read_beat_nxt;
    end
  end

  // ===========================================================================
  // Deskew buffer
  // ===========================================================================
  // One wrapper per macro column, each with its own registers for the
  // addresses and the read enable, loaded a cycle ahead, so that no gate
  // drives the pins of all 78 macros. Out of reset the buffer is written in
  // every cycle at the slot of the next own beat, so the own beat reaches
  // only the address registers. A cycle without a beat leaves a word in that
  // free slot, which the next beat overwrites. The column registers carry
  // keep, because synthesis otherwise joins registers that are equal from
  // reset on and hangs every macro on one of them again.
  localparam ram_shape_e SHAPE = choose_shape(1'b0, WORD_W, DEPTH);
  localparam int unsigned COLUMN_W = shape_bits(SHAPE);
  localparam int unsigned COLUMNS = shape_columns(SHAPE, WORD_W);
  localparam int unsigned TILED_W = COLUMNS * COLUMN_W;

  (* keep *) logic  [COLUMNS-1:0] column_read_r;
  (* keep *) logic  [COLUMNS-1:0] column_write_r;
  (* keep *) addr_t [COLUMNS-1:0] column_read_addr_r;
  (* keep *) addr_t [COLUMNS-1:0] column_write_addr_r;

  logic          [TILED_W-1:0] write_tiled;
  logic          [TILED_W-1:0] read_tiled;
  brd_lane_llr_t               read_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_read_r       <= '0;
      column_write_r      <= '0;
      column_read_addr_r  <= '0;
      column_write_addr_r <= '0;
    end else begin
      column_read_r       <= {COLUMNS{read_nxt}};
      column_write_r      <= '1;
      column_read_addr_r  <= {COLUMNS{read_addr_nxt}};
      column_write_addr_r <= {COLUMNS{write_addr_nxt}};
    end
  end

  assign write_tiled = TILED_W'(i_line_llr);

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    yf_ram_1r1w #(
        .WIDTH(COLUMN_W),
        .DEPTH(DEPTH),
        .SHAPE(SHAPE)
    ) u_ram (
        .i_clk       (i_clk),
        .i_read      (column_read_r[c]),
        .i_read_addr (column_read_addr_r[c]),
        .o_read_data (read_tiled[c*COLUMN_W+:COLUMN_W]),
        .i_write     (column_write_r[c]),
        .i_write_addr(column_write_addr_r[c]),
        .i_write_data(write_tiled[c*COLUMN_W+:COLUMN_W])
    );
  end

  assign read_word = read_tiled[WORD_W-1:0];

  if (TILED_W > WORD_W) begin : g_pad
    logic pad_unused;
    assign pad_unused = ^read_tiled[TILED_W-1:WORD_W];
  end

  // ===========================================================================
  // Exchange slots
  // ===========================================================================
  // Unit u of a lane goes to the partner when u plus the frame beat is odd.
  // Slot s then holds unit 2s or 2s+1, and the kept unit of the same pair
  // sits in kept slot s. Unit 31 does not exist.
  read_tag_t     read_tag_r;
  gang_rx_xchg_t xchg_slots;
  gang_rx_xchg_t kept_slots;

  for (genvar s = 0; s < GANG_SLOTS; s++) begin : g_slot
    for (genvar l = 0; l < BRD_LANES; l++) begin : g_lane
      localparam int unsigned EVEN_UNIT = 2 * s;
      localparam int unsigned ODD_UNIT = 2 * s + 1;

      logic [GANG_UNIT_W-1:0][LLR_W-1:0] even_llr;
      logic [GANG_UNIT_W-1:0][LLR_W-1:0] odd_llr;

      assign even_llr = read_word[l][EVEN_UNIT*GANG_UNIT_W+:GANG_UNIT_W];

      if (ODD_UNIT < LANE_UNITS) begin : g_odd
        assign odd_llr = read_word[l][ODD_UNIT*GANG_UNIT_W+:GANG_UNIT_W];
      end else begin : g_none
        assign odd_llr = '0;
      end

      assign xchg_slots[s][l] = read_tag_r.odd ? even_llr : odd_llr;
      assign kept_slots[s][l] = read_tag_r.odd ? odd_llr : even_llr;
    end
  end

  assign o_xchg_valid = read_tag_r.valid;
  assign o_xchg_data  = xchg_slots;

  // ===========================================================================
  // Kept units
  // ===========================================================================
  // Two registers match the path of the slots through both link registers.
  read_tag_t     kept_1_tag_r;
  read_tag_t     kept_2_tag_r;
  gang_rx_xchg_t kept_1_r;
  gang_rx_xchg_t kept_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_tag_r   <= '0;
      kept_1_tag_r <= '0;
      kept_2_tag_r <= '0;
    end else begin
      read_tag_r   <= '{valid: read && !flush, first: read_beat_r == '0, odd: read_beat_r[0]};
      kept_1_tag_r <= read_tag_r;
      kept_2_tag_r <= kept_1_tag_r;
      if (flush) begin
        kept_1_tag_r.valid <= 1'b0;
        kept_2_tag_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_tag_r.valid) begin
      kept_1_r <= kept_slots;
    end
    if (kept_1_tag_r.valid) begin
      kept_2_r <= kept_1_r;
    end
  end

  // ===========================================================================
  // Merge and decoder outputs
  // ===========================================================================
  brd_lane_llr_t merged;

  for (genvar u = 0; u < LANE_UNITS; u++) begin : g_unit
    localparam int unsigned SLOT = u / 2;
    localparam bit ODD_UNIT = (u % 2) == 1;

    for (genvar l = 0; l < BRD_LANES; l++) begin : g_lane
      assign merged[l][u*GANG_UNIT_W+:GANG_UNIT_W] = (kept_2_tag_r.odd != ODD_UNIT) ?
          i_partner_xchg_data[SLOT][l] : kept_2_r[SLOT][l];
    end
  end

  // The flush leaves in the cycle after it with no beat beside it, and every
  // beat still in the pipeline is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_beat  <= 1'b0;
      o_dec_first <= 1'b0;
      o_dec_flush <= 1'b0;
    end else begin
      o_dec_beat  <= kept_2_tag_r.valid && !flush;
      o_dec_first <= kept_2_tag_r.valid && kept_2_tag_r.first && !flush;
      o_dec_flush <= flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (kept_2_tag_r.valid) begin
      o_dec_llr <= merged;
    end
  end

  // ===========================================================================
  // Status and events
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lead_event  <= 1'b0;
      o_flush_event <= 1'b0;
      o_lock_event  <= 1'b0;
    end else begin
      o_lead_event  <= beyond_r && !beyond_prev_r;
      o_flush_event <= flush;
      o_lock_event  <= lock_now;
    end
  end

  assign o_locked     = locked_r;
  assign o_lead_valid = lead_valid_r;
  assign o_lead       = lead_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (SHAPE != FAKEREGFILE_64X64) begin : g_shape
    $error("yf_gang_rx: the deskew buffer is not built from fakeregfile_64x64");
  end

  a_column_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      column_read_r == {COLUMNS{read}} && column_write_r == {COLUMNS{column_write_r[0]}} &&
      column_read_addr_r == {COLUMNS{read_addr_r}} &&
      column_write_addr_r == {COLUMNS{write_addr_r}})
  else $error("yf_gang_rx: macro column registers differ from the buffer state");

  // bookkeeping for the checks
  localparam int unsigned LEAD_DELAY = 3;  // pair view to lead_r

  logic                                     line_beat_1_r;
  logic                                     line_beat_2_r;
  unread_t                                  own_unread;
  logic         [    UNREAD_W:0]            stored_unread;
  frame_count_t                             read_count_r;
  logic         [           2:0]            since_stop_r;
  logic         [LEAD_DELAY-1:0]            lock_now_d_r;
  logic         [LEAD_DELAY-1:0]            open_d_r;
  logic         [LEAD_DELAY-1:0][LINES-1:0] start_d_r;
  logic                                     lead_lock_due;
  logic                                     later_start;
  logic                                     own_beat;

  assign own_beat = i_own_is_primary ? line[PRIMARY].beat : line[SECONDARY].beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_beat_1_r <= 1'b0;
      line_beat_2_r <= 1'b0;
      read_count_r  <= '0;
      since_stop_r  <= '0;
      lock_now_d_r  <= '0;
      open_d_r      <= '0;
      start_d_r     <= '0;
    end else begin
      line_beat_1_r <= i_line_beat;
      line_beat_2_r <= line_beat_1_r;
      if (lock_now) begin
        read_count_r <= position_nxt[PRIMARY].count;
      end else if (read && read_beat_r == LAST_BEAT) begin
        read_count_r <= read_count_r + 1'b1;
      end
      if (flush) begin
        since_stop_r <= 3'd2;
      end else if (since_stop_r != '1) begin
        since_stop_r <= since_stop_r + 1'b1;
      end
      lock_now_d_r <= {lock_now_d_r[LEAD_DELAY-2:0], lock_now};
      open_d_r     <= {open_d_r[LEAD_DELAY-2:0], i_pair_run && !locked_r};
      start_d_r    <= {start_d_r[LEAD_DELAY-2:0], start};
    end
  end

  // own beats in the buffer not yet read, those not yet in the pair view included
  assign own_unread = i_own_is_primary ? unread_r[PRIMARY] : unread_r[SECONDARY];
  assign stored_unread = (UNREAD_W + 1)'(own_unread) + (UNREAD_W + 1)'(line_beat_1_r) +
      (UNREAD_W + 1)'(line_beat_2_r);

  // the later line by the sign of the lead, either at 0
  always_comb begin
    if (lead_r > LEAD_ZERO) begin
      later_start = start_d_r[LEAD_DELAY-1][SECONDARY];
    end else if (lead_r < LEAD_ZERO) begin
      later_start = start_d_r[LEAD_DELAY-1][PRIMARY];
    end else begin
      later_start = start_d_r[LEAD_DELAY-1] != '0;
    end
  end

  assign lead_lock_due = lead_valid_r && !beyond_r && open_d_r[LEAD_DELAY-1] && later_start;

  a_own_view_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_run |-> own_beat == line_beat_2_r)
  else $error("yf_gang_rx: own beat of the pair view is not the line beat of two cycles before");

  a_buffer_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked_r |-> stored_unread < (UNREAD_W + 1)'(DEPTH) ||
      (read && stored_unread == (UNREAD_W + 1)'(DEPTH)))
  else $error("yf_gang_rx: own line overwrites an unread beat of the deskew buffer");

  a_read_both_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read |-> unread_r[PRIMARY] != '0 && unread_r[SECONDARY] != '0)
  else $error("yf_gang_rx: read without an unread beat of both lines");

  // the beat read has been delivered by both lines, by their positions
  for (genvar x = 0; x < LINES; x++) begin : g_delivered
    a_read_delivered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read |-> position_r[x].valid && (position_r[x].count - read_count_r == GANG_COUNT_W'(1) ||
        (position_r[x].count == read_count_r && read_beat_r <= position_r[x].beat)))
    else $error("yf_gang_rx: read of a beat that line %0d has not delivered", x);
  end

  for (genvar x = 0; x < LINES; x++) begin : g_period
    a_position_period :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        position_r[x].valid && line[x].beat && !line[x].first |-> position_r[x].beat != LAST_BEAT)
    else $error("yf_gang_rx: line %0d delivered more beats than a frame without a start", x);
  end

  // the lock rule in its short form against the lead of the same cycle
  a_lock_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_now_d_r[LEAD_DELAY-1] |-> lead_valid_r && !beyond_r)
  else $error("yf_gang_rx: pair lock with the lead beyond the limit");

  a_lock_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead_lock_due |-> lock_now_d_r[LEAD_DELAY-1])
  else $error("yf_gang_rx: no pair lock where the rule gives one");

  // The lead of the positions, taken by the formula of the interface and not
  // from the lead pipeline, must flush a locked pair within LEAD_DELAY cycles
  // of the pair view that it describes.
  logic [GANG_COUNT_W-1:0] check_count_diff;
  int                      check_lead;
  logic                    check_beyond;

  always_comb begin
    check_count_diff = position_r[PRIMARY].count - position_r[SECONDARY].count;
    check_lead = int'(position_r[PRIMARY].beat) - int'(position_r[SECONDARY].beat);
    check_beyond = 1'b0;
    if (check_count_diff == GANG_COUNT_W'(1)) begin
      check_lead = check_lead + int'(BRD_FRAME_BEATS);
    end else if (check_count_diff == '1) begin
      check_lead = check_lead - int'(BRD_FRAME_BEATS);
    end else if (check_count_diff != '0) begin
      check_beyond = 1'b1;
    end
    check_beyond = position_r[PRIMARY].valid && position_r[SECONDARY].valid &&
        (check_beyond || check_lead > int'(GANG_LEAD_MAX) || check_lead < -int'(GANG_LEAD_MAX));
  end

  a_lead_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && locked_r && check_beyond |-> ##[0:LEAD_DELAY-1] flush)
  else $error("yf_gang_rx: lead beyond the limit without a flush of the pair");

  a_partner_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept_2_tag_r.valid && !flush |-> i_partner_xchg_valid)
  else $error("yf_gang_rx: partner slots missing for a kept beat");

  // The partner slots already on the link still arrive for two cycles after
  // a flush and for four after a reset of this instance.
  a_partner_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_partner_xchg_valid && !kept_2_tag_r.valid |-> since_stop_r < 3'd4)
  else $error("yf_gang_rx: partner slots without a kept beat");

  a_no_beat_with_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_flush |-> !o_dec_beat)
  else $error("yf_gang_rx: decoder beat in the cycle of a flush");

  a_first_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_first |-> o_dec_beat)
  else $error("yf_gang_rx: first flag without a beat");

  a_flush_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_flush_event |-> $past(locked_r))
  else $error("yf_gang_rx: flush of a pair that was not locked");
`endif

endmodule
