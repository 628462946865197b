// =============================================================================
// yf_gang.sv : one half of an 800G gang pair
// =============================================================================

module yf_gang
  import yf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // gang registers
    input  logic                  i_apb_access,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // own configuration
    input config_t i_config,
    input logic    i_tx_run,
    input logic    i_rx_run,

    // direction runs and path select
    output logic o_gang,
    output logic o_secondary,
    output logic o_tx_run,
    output logic o_rx_line_run,
    output logic o_rx_run,

    // transmit exchange
    input  logic  i_tx_valid,
    input  logic  i_tx_first,
    input  logic  i_tx_odd,
    input  beat_t i_tx_line,
    output logic  o_tx_valid,
    output logic  o_tx_first,
    output beat_t o_tx_line,

    // receive framer
    input logic                             i_line_beat,
    input logic                             i_line_first,
    input brd_lane_llr_t                    i_line_llr,
    input logic          [GANG_COUNT_W-1:0] i_line_count,
    input logic                             i_line_locked,
    input logic                             i_line_flush,

    // braided decoder input
    output logic          o_dec_beat,
    output logic          o_dec_first,
    output brd_lane_llr_t o_dec_llr,
    output logic          o_dec_flush,

    // decoder counts
    input  logic                    i_row_valid,
    input  logic [ ROW_COUNT_W-1:0] i_row_ones,
    input  logic [ ROW_COUNT_W-1:0] i_row_zeros,
    input  logic [ ROW_COUNT_W-1:0] i_row_ones_odd,
    input  logic [ ROW_COUNT_W-1:0] i_row_zeros_odd,
    input  logic [SLOT_COUNT_W-1:0] i_row_uncorrectable,
    output logic                    o_row_valid,
    output logic [ ROW_COUNT_W-1:0] o_row_ones,
    output logic [ ROW_COUNT_W-1:0] o_row_zeros,
    output logic [SLOT_COUNT_W-1:0] o_row_uncorrectable,

    // egress
    output logic o_count_clear,

    // partner
    output gang_link_t o_link,
    input  gang_link_t i_link
);

  localparam int unsigned LINE_QUARTER_W = BEAT_W / PILOTS_PER_BEAT;  // 256

  // line bit of data bit d
  function automatic int unsigned line_bit(input int unsigned d);
    return LINE_QUARTER_W * (d / DATA_PER_QUARTER) + SYMBOL_W + d % DATA_PER_QUARTER;
  endfunction

  // pair fields of one instance
  typedef struct packed {
    logic                    beat;
    logic                    first;
    logic [GANG_COUNT_W-1:0] count;
    logic                    locked;
    logic                    flush;
  } line_record_t;

  typedef struct packed {
    logic         present;
    logic         primary;
    logic         braided;
    logic         tx;
    logic         rx;
    line_record_t line;
  } pair_record_t;

  // ===========================================================================
  // Gang registers
  // ===========================================================================
  logic                               gang_enable;
  logic                               gang_enable_next;
  logic                               gang_primary;
  logic                               formed;
  logic                               pair_tx_run;
  logic                               pair_rx_run;
  logic                               pair_locked;
  logic                               lead_valid;
  logic signed  [    GANG_LEAD_W-1:0] lead;
  logic                               lead_event;
  logic                               flush_event;
  logic                               lock_event;
  logic         [GANG_INT_CAUSES-1:0] cause_event;
  pair_record_t                       own_2_r;
  pair_record_t                       partner_r;

  // PARTNER cause
  logic                               alone;
  logic                               alone_r;

  assign alone = own_2_r.present && !formed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alone_r <= 1'b0;
    end else begin
      alone_r <= alone;
    end
  end

  always_comb begin
    cause_event                   = '0;
    cause_event[GANG_INT_PARTNER] = alone && !alone_r;
    cause_event[GANG_INT_LEAD]    = lead_event;
    cause_event[GANG_INT_FLUSH]   = flush_event;
    cause_event[GANG_INT_LOCK]    = lock_event;
  end

  yf_gang_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_access (i_apb_access),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq        (o_irq),
      .o_enable     (gang_enable),
      .o_enable_next(gang_enable_next),
      .o_primary    (gang_primary),
      .i_partner    (partner_r.present),
      .i_formed     (formed),
      .i_locked     (pair_locked),
      .i_lead_valid (lead_valid),
      .i_lead       (lead),
      .i_tx_run     (pair_tx_run),
      .i_rx_run     (pair_rx_run),
      .i_event      (cause_event)
  );

  // ===========================================================================
  // Link sender and receiver
  // ===========================================================================
  gang_link_t                      link_nxt;
  gang_tx_xchg_t                   tx_slots;
  logic                            xchg_valid;
  gang_rx_xchg_t                   xchg_data;

  pair_record_t                    own_nxt;
  pair_record_t                    own_1_r;
  pair_record_t                    partner_nxt;
  logic                            partner_tx_valid_r;
  gang_tx_xchg_t                   partner_tx_data_r;
  logic                            partner_rx_valid_r;
  gang_rx_xchg_t                   partner_rx_data_r;
  logic                            partner_row_valid_r;

  // only CTRL.MODE of the configuration is a pair field
  logic                            unused_config;
  assign unused_config = ^i_config;

  always_comb begin
    own_nxt.present     = gang_enable;
    own_nxt.primary     = gang_primary;
    own_nxt.braided     = (i_config.mode == MODE_BRAIDED);
    own_nxt.tx          = i_tx_run;
    own_nxt.rx          = i_rx_run;
    own_nxt.line.beat   = i_line_beat;
    own_nxt.line.first  = i_line_first;
    own_nxt.line.count  = i_line_count;
    own_nxt.line.locked = i_line_locked;
    own_nxt.line.flush  = i_line_flush;
  end

  // Wide data holds while its valid is low, and only the valid fields are reset
  // at the receiver.
  always_comb begin
    link_nxt             = o_link;
    link_nxt.present     = own_nxt.present;
    link_nxt.primary     = own_nxt.primary;
    link_nxt.braided     = own_nxt.braided;
    link_nxt.tx          = own_nxt.tx;
    link_nxt.rx          = own_nxt.rx;
    link_nxt.tx_valid    = i_tx_valid;
    link_nxt.line_beat   = own_nxt.line.beat;
    link_nxt.line_first  = own_nxt.line.first;
    link_nxt.line_count  = own_nxt.line.count;
    link_nxt.line_locked = own_nxt.line.locked;
    link_nxt.line_flush  = own_nxt.line.flush;
    link_nxt.rx_valid    = xchg_valid;
    link_nxt.row_valid   = i_row_valid;

    if (i_tx_valid) begin
      link_nxt.tx_data = tx_slots;
    end
    if (xchg_valid) begin
      link_nxt.rx_data = xchg_data;
    end
    if (i_row_valid) begin
      link_nxt.row_ones  = i_row_ones_odd;
      link_nxt.row_zeros = i_row_zeros_odd;
    end
  end

  always_comb begin
    partner_nxt.present     = i_link.present;
    partner_nxt.primary     = i_link.primary;
    partner_nxt.braided     = i_link.braided;
    partner_nxt.tx          = i_link.tx;
    partner_nxt.rx          = i_link.rx;
    partner_nxt.line.beat   = i_link.line_beat;
    partner_nxt.line.first  = i_link.line_first;
    partner_nxt.line.count  = i_link.line_count;
    partner_nxt.line.locked = i_link.line_locked;
    partner_nxt.line.flush  = i_link.line_flush;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link              <= '0;
      own_1_r             <= '0;
      own_2_r             <= '0;
      partner_r           <= '0;
      partner_tx_valid_r  <= 1'b0;
      partner_rx_valid_r  <= 1'b0;
      partner_row_valid_r <= 1'b0;
    end else begin
      o_link              <= link_nxt;
      own_1_r             <= own_nxt;
      own_2_r             <= own_1_r;
      partner_r           <= partner_nxt;
      partner_tx_valid_r  <= i_link.tx_valid;
      partner_rx_valid_r  <= i_link.rx_valid;
      partner_row_valid_r <= i_link.row_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    partner_tx_data_r <= i_link.tx_data;
    partner_rx_data_r <= i_link.rx_data;
  end

  // ===========================================================================
  // Pair state
  // ===========================================================================
  // A role change of a formed pair breaks it for a cycle, so that no direction
  // runs across a change of o_secondary, even when both roles swap at once.
  typedef struct packed {
    logic formed;
    logic tx_run;
    logic rx_run;
  } pair_state_t;

  // flags of a pair record, without its line fields
  typedef struct packed {
    logic present;
    logic primary;
    logic braided;
    logic tx;
    logic rx;
  } pair_flags_t;

  localparam int unsigned RECORD_W = $bits(pair_record_t);
  localparam int unsigned LINE_W   = $bits(line_record_t);

  function automatic pair_state_t pair_state(input pair_flags_t own, input pair_flags_t partner,
                                             input logic formed_before,
                                             input logic own_primary_before,
                                             input logic partner_primary_before);
    logic ready;
    logic role_change;

    ready = own.present && partner.present && own.braided && partner.braided &&
        (own.primary != partner.primary);
    role_change = formed_before &&
        ((own.primary != own_primary_before) || (partner.primary != partner_primary_before));
    pair_state.formed = ready && !role_change;
    pair_state.tx_run = pair_state.formed && own.tx && partner.tx;
    pair_state.rx_run = pair_state.formed && own.rx && partner.rx;
  endfunction

  // The state is registered from the values that the pair records load, so
  // that it equals the rule on own_2_r and partner_r in every cycle and the
  // direction runs leave the unit through a few gates only.
  pair_state_t pair_state_nxt;
  pair_state_t pair_state_r;
  logic        formed_r;
  logic        own_primary_r;
  logic        partner_primary_r;

  assign pair_state_nxt = pair_state(own_1_r[RECORD_W-1:LINE_W], partner_nxt[RECORD_W-1:LINE_W],
                                     formed, own_2_r.primary, partner_r.primary);
  assign formed         = pair_state_r.formed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_state_r      <= '0;
      formed_r          <= 1'b0;
      own_primary_r     <= 1'b0;
      partner_primary_r <= 1'b0;
    end else begin
      pair_state_r      <= pair_state_nxt;
      formed_r          <= formed;
      own_primary_r     <= own_2_r.primary;
      partner_primary_r <= partner_r.primary;
    end
  end

  // ===========================================================================
  // Direction runs
  // ===========================================================================
  // A change of GANG.ENABLE stops both directions from the cycle in which the
  // new value shows, so neither runs across a change of o_gang. A change to 0
  // stops them for four cycles, because the encoders on their gated clock were
  // never built for a stop shorter than the two cycles that two APB writes
  // take. A change to 1 needs no more, because the pair view forms the pair
  // two cycles later at the earliest, and a longer stop there would start
  // this instance after its partner.
  localparam int unsigned ENABLE_STOP_CYCLES = 4;

  // The stop is registered from the next values of GANG.ENABLE, enable_r and
  // the stop counter, so that it equals their rule in every cycle.
  logic                                    enable_r;
  logic                                    enable_stop_r;
  logic [$clog2(ENABLE_STOP_CYCLES+1)-1:0] enable_count_r;
  logic [$clog2(ENABLE_STOP_CYCLES+1)-1:0] enable_count_nxt;

  always_comb begin
    enable_count_nxt = enable_count_r;
    if (enable_r && !gang_enable) begin
      enable_count_nxt = ($bits(enable_count_r))'(ENABLE_STOP_CYCLES - 1);
    end else if (enable_count_r != '0) begin
      enable_count_nxt = enable_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      enable_count_r <= '0;
      enable_stop_r  <= 1'b0;
    end else begin
      enable_r       <= gang_enable;
      enable_count_r <= enable_count_nxt;
      enable_stop_r  <= (gang_enable_next != gang_enable) || (enable_count_nxt != '0);
    end
  end

  // A break of a formed pair stops both pair directions for four cycles as
  // well, counted in the pair view and so alike in both instances. A role
  // swap of both instances breaks the pair view for one cycle only, and a
  // stop that short sent a stray beat on both lines.
  localparam int unsigned BREAK_STOP_CYCLES = ENABLE_STOP_CYCLES;

  // The pair runs are registered from the next pair state and stop count, so
  // that they equal their rule in every cycle.
  logic [$clog2(BREAK_STOP_CYCLES+1)-1:0] break_count_r;
  logic [$clog2(BREAK_STOP_CYCLES+1)-1:0] break_count_nxt;
  logic                                   break_clear;
  logic                                   pair_open_r;
  logic                                   pair_tx_run_r;
  logic                                   pair_rx_run_r;

  always_comb begin
    break_count_nxt = break_count_r;
    if (formed_r && !formed) begin
      break_count_nxt = ($bits(break_count_r))'(BREAK_STOP_CYCLES - 1);
    end else if (break_count_r != '0) begin
      break_count_nxt = break_count_r - 1'b1;
    end
  end

  assign break_clear = (break_count_nxt == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      break_count_r <= '0;
      pair_open_r   <= 1'b0;
      pair_tx_run_r <= 1'b0;
      pair_rx_run_r <= 1'b0;
    end else begin
      break_count_r <= break_count_nxt;
      pair_open_r   <= pair_state_nxt.formed && break_clear;
      pair_tx_run_r <= pair_state_nxt.tx_run && break_clear;
      pair_rx_run_r <= pair_state_nxt.rx_run && break_clear;
    end
  end

  assign pair_tx_run   = pair_tx_run_r;
  assign pair_rx_run   = pair_rx_run_r;
  assign o_gang        = gang_enable;
  assign o_secondary   = !own_2_r.primary;
  assign o_tx_run      = !enable_stop_r && (o_gang ? pair_tx_run : i_tx_run);
  assign o_rx_line_run = !enable_stop_r && i_rx_run && (!o_gang || pair_open_r);
  assign o_rx_run      = !enable_stop_r && (o_gang ? pair_rx_run : i_rx_run);
  assign o_count_clear = o_gang;

  // ===========================================================================
  // Transmit exchange
  // ===========================================================================
  logic  tx_valid_1_r;
  logic  tx_first_1_r;
  logic  tx_odd_1_r;
  beat_t tx_line_1_r;
  logic  tx_valid_2_r;
  logic  tx_first_2_r;
  logic  tx_odd_2_r;
  beat_t tx_line_2_r;

  // Slot s carries group 2s+1 of an even frame beat and group 2s of an odd one.
  always_comb begin
    for (int unsigned s = 0; s < GANG_SLOTS; s++) begin
      for (int unsigned b = 0; b < GANG_GROUP_W; b++) begin
        tx_slots[s][b] = i_tx_line[line_bit(GANG_GROUP_W*2*s+b)];
        if (!i_tx_odd) begin
          tx_slots[s][b] = 1'b0;
          if (2 * s + 1 < GANG_GROUPS) begin
            tx_slots[s][b] = i_tx_line[line_bit(GANG_GROUP_W*(2*s+1)+b)];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_valid_1_r <= 1'b0;
      tx_first_1_r <= 1'b0;
      tx_odd_1_r   <= 1'b0;
      tx_valid_2_r <= 1'b0;
      tx_first_2_r <= 1'b0;
      tx_odd_2_r   <= 1'b0;
    end else begin
      tx_valid_1_r <= i_tx_valid;
      tx_first_1_r <= i_tx_first;
      tx_odd_1_r   <= i_tx_odd;
      tx_valid_2_r <= tx_valid_1_r;
      tx_first_2_r <= tx_first_1_r;
      tx_odd_2_r   <= tx_odd_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tx_valid) begin
      tx_line_1_r <= i_tx_line;
    end
    if (tx_valid_1_r) begin
      tx_line_2_r <= tx_line_1_r;
    end
  end

  // Group j is exchanged when j and the frame beat differ in parity, apart
  // from the FAW and pad groups of the first beat. Both halves use the slot
  // floor(j/2).
  function automatic logic [GANG_GROUPS-1:0] exchanged_groups(input logic odd, input logic first);
    for (int unsigned j = 0; j < GANG_GROUPS; j++) begin
      exchanged_groups[j] = (odd != j[0]) && !(first && j < GANG_PAD_GROUPS);
    end
  endfunction

  // The group flags are registered from the first stage, so that they equal
  // the rule on tx_odd_2_r and tx_first_2_r in every cycle and each drives
  // only the selects of its own group. They carry keep, because synthesis
  // joins the flags of groups that share a rule.
  (* keep *) logic [GANG_GROUPS-1:0] tx_exchanged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_exchanged_r <= exchanged_groups(1'b0, 1'b0);
    end else begin
      tx_exchanged_r <= exchanged_groups(tx_odd_1_r, tx_first_1_r);
    end
  end

  always_comb begin
    o_tx_line = tx_line_2_r;
    for (int unsigned j = 0; j < GANG_GROUPS; j++) begin
      for (int unsigned b = 0; b < GANG_GROUP_W; b++) begin
        if (tx_exchanged_r[j]) begin
          o_tx_line[line_bit(GANG_GROUP_W*j+b)] = partner_tx_data_r[j/2][b];
        end
      end
    end
  end

  assign o_tx_valid = tx_valid_2_r;
  assign o_tx_first = tx_first_2_r;

  // ===========================================================================
  // Receive deskew, exchange and merge
  // ===========================================================================
  line_record_t  primary_line;
  line_record_t  secondary_line;
  logic          gang_dec_beat;
  logic          gang_dec_first;
  brd_lane_llr_t gang_dec_llr;
  logic          gang_dec_flush;

  assign primary_line   = own_2_r.primary ? own_2_r.line : partner_r.line;
  assign secondary_line = own_2_r.primary ? partner_r.line : own_2_r.line;

  yf_gang_rx u_rx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_pair_run          (pair_rx_run),
      .i_line_beat         (i_line_beat),
      .i_line_llr          (i_line_llr),
      .i_primary_beat      (primary_line.beat),
      .i_primary_first     (primary_line.first),
      .i_primary_count     (primary_line.count),
      .i_primary_locked    (primary_line.locked),
      .i_primary_flush     (primary_line.flush),
      .i_secondary_beat    (secondary_line.beat),
      .i_secondary_first   (secondary_line.first),
      .i_secondary_count   (secondary_line.count),
      .i_secondary_locked  (secondary_line.locked),
      .i_secondary_flush   (secondary_line.flush),
      .i_own_is_primary    (own_2_r.primary),
      .o_xchg_valid        (xchg_valid),
      .o_xchg_data         (xchg_data),
      .i_partner_xchg_valid(partner_rx_valid_r),
      .i_partner_xchg_data (partner_rx_data_r),
      .o_dec_beat          (gang_dec_beat),
      .o_dec_first         (gang_dec_first),
      .o_dec_llr           (gang_dec_llr),
      .o_dec_flush         (gang_dec_flush),
      .o_locked            (pair_locked),
      .o_lead_valid        (lead_valid),
      .o_lead              (lead),
      .o_lead_event        (lead_event),
      .o_flush_event       (flush_event),
      .o_lock_event        (lock_event)
  );

  // The decoder is flushed when the gang is enabled, because the framer flush
  // of that stop no longer reaches it. The pair cannot be locked then, so the
  // flush never meets a beat.
  logic enable_flush;

  assign enable_flush = gang_enable && !enable_r && !gang_dec_beat;

  assign o_dec_beat   = o_gang ? gang_dec_beat : i_line_beat;
  assign o_dec_first  = o_gang ? gang_dec_first : i_line_first;
  assign o_dec_flush  = o_gang ? (gang_dec_flush || enable_flush) : i_line_flush;

  // ===========================================================================
  // Decoder input select
  // ===========================================================================
  // The LLR select is held in copies of GANG.ENABLE, one per 8 output bits,
  // which load the next value of the field and so equal o_gang in every
  // cycle. The field register alone drove all 4,960 selects through a buffer
  // tree that left the output budget short. The copies carry keep, because
  // synthesis joins registers that are equal from reset on.
  localparam int unsigned DEC_LLR_W     = $bits(brd_lane_llr_t);
  localparam int unsigned SELECT_SPAN   = 8;
  localparam int unsigned SELECT_COPIES = (DEC_LLR_W + SELECT_SPAN - 1) / SELECT_SPAN;

  (* keep *) logic [SELECT_COPIES-1:0] dec_select_r;

  logic [DEC_LLR_W-1:0] gang_llr_bits;
  logic [DEC_LLR_W-1:0] line_llr_bits;
  logic [DEC_LLR_W-1:0] dec_llr_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_select_r <= '0;
    end else begin
      dec_select_r <= {SELECT_COPIES{gang_enable_next}};
    end
  end

  assign gang_llr_bits = gang_dec_llr;
  assign line_llr_bits = i_line_llr;

  always_comb begin
    for (int unsigned b = 0; b < DEC_LLR_W; b++) begin
      dec_llr_bits[b] = dec_select_r[b/SELECT_SPAN] ? gang_llr_bits[b] : line_llr_bits[b];
    end
  end

  assign o_dec_llr = dec_llr_bits;

  // ===========================================================================
  // Counts by line
  // ===========================================================================
  logic                    row_valid_1_r;
  logic                    row_valid_2_r;
  logic [ ROW_COUNT_W-1:0] row_ones_1_r;
  logic [ ROW_COUNT_W-1:0] row_ones_2_r;
  logic [ ROW_COUNT_W-1:0] row_zeros_1_r;
  logic [ ROW_COUNT_W-1:0] row_zeros_2_r;
  logic [SLOT_COUNT_W-1:0] row_uncorrectable_1_r;
  logic [SLOT_COUNT_W-1:0] row_uncorrectable_2_r;
  logic [ ROW_COUNT_W-1:0] row_ones_2_nxt;
  logic [ ROW_COUNT_W-1:0] row_zeros_2_nxt;
  logic [ ROW_COUNT_W-1:0] partner_ones;
  logic [ ROW_COUNT_W-1:0] partner_zeros;
  logic [ ROW_COUNT_W-1:0] pair_ones_r;
  logic [ ROW_COUNT_W-1:0] pair_zeros_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_1_r <= 1'b0;
      row_valid_2_r <= 1'b0;
    end else begin
      row_valid_1_r <= i_row_valid;
      row_valid_2_r <= row_valid_1_r;
    end
  end

  // own line: the even block columns of the own decoder
  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      row_ones_1_r          <= i_row_ones - i_row_ones_odd;
      row_zeros_1_r         <= i_row_zeros - i_row_zeros_odd;
      row_uncorrectable_1_r <= i_row_uncorrectable;
    end
    if (row_valid_1_r) begin
      row_ones_2_r          <= row_ones_1_r;
      row_zeros_2_r         <= row_zeros_1_r;
      row_uncorrectable_2_r <= row_uncorrectable_1_r;
    end
  end

  // The pair sums are registered from the values that the own and partner
  // count registers load, so that they equal the sums of those registers in
  // every cycle and no adder lies in front of the outputs. A reset clears the
  // partner flag, so it drops the partner count here too.
  assign row_ones_2_nxt  = row_valid_1_r ? row_ones_1_r : row_ones_2_r;
  assign row_zeros_2_nxt = row_valid_1_r ? row_zeros_1_r : row_zeros_2_r;
  assign partner_ones    = (i_rst_n && i_link.row_valid) ? i_link.row_ones : '0;
  assign partner_zeros   = (i_rst_n && i_link.row_valid) ? i_link.row_zeros : '0;

  always_ff @(posedge i_clk) begin
    pair_ones_r  <= row_ones_2_nxt + partner_ones;
    pair_zeros_r <= row_zeros_2_nxt + partner_zeros;
  end

  // The counts follow o_gang only after five cycles without a row pair, so a
  // change of GANG.ENABLE neither drops a row pair nor brings two closer than
  // the four cycles of the decoder. Going to the direct path takes back the
  // two cycles of the delay.
  localparam int unsigned COUNT_QUIET = 4;

  logic [COUNT_QUIET-1:0] row_recent_r;
  logic                   count_gang_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_recent_r <= '0;
      count_gang_r <= 1'b0;
    end else begin
      row_recent_r <= {row_recent_r[COUNT_QUIET-2:0], i_row_valid};
      if (!i_row_valid && row_recent_r == '0) begin
        count_gang_r <= o_gang;
      end
    end
  end

  assign o_row_valid         = count_gang_r ? row_valid_2_r : i_row_valid;
  assign o_row_ones          = count_gang_r ? pair_ones_r : i_row_ones;
  assign o_row_zeros         = count_gang_r ? pair_zeros_r : i_row_zeros;
  assign o_row_uncorrectable = count_gang_r ? row_uncorrectable_2_r : i_row_uncorrectable;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_link_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_link == '0)
  else $error("yf_gang: link fields not zero after a reset cycle");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_gang, o_secondary, o_tx_run, o_rx_line_run, o_rx_run, o_dec_beat, o_dec_flush, o_row_valid}
  ))
  else $error("yf_gang: unknown run, beat or flush");

  logic gang_r;
  logic secondary_r;
  logic tx_run_r;
  logic rx_line_run_r;
  logic rx_run_r;
  logic tx_valid_r;
  logic tx_odd_r;
  logic run_across;

  always_ff @(posedge i_clk) begin
    gang_r        <= o_gang;
    secondary_r   <= o_secondary;
    tx_run_r      <= o_tx_run;
    rx_line_run_r <= o_rx_line_run;
    rx_run_r      <= o_rx_run;
    tx_valid_r    <= i_tx_valid;
    tx_odd_r      <= i_tx_odd;
  end

  assign run_across = (o_tx_run && tx_run_r) || (o_rx_line_run && rx_line_run_r) ||
      (o_rx_run && rx_run_r);

  a_gang_change_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gang != gang_r |-> !o_tx_run && !o_rx_line_run && !o_rx_run)
  else $error("yf_gang: path select changed while a direction runs");

  a_role_change_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gang && o_secondary != secondary_r |-> !run_across)
  else $error("yf_gang: a direction runs across a role change");

  a_dec_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dec_flush && o_dec_beat))
  else $error("yf_gang: decoder flush with a beat");

  a_pair_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_state_r == pair_state(
      own_2_r[RECORD_W-1:LINE_W], partner_r[RECORD_W-1:LINE_W], formed_r, own_primary_r,
      partner_primary_r
  ))
  else $error("yf_gang: registered pair state differs from the pair records");

  a_pair_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {pair_open_r, pair_tx_run_r, pair_rx_run_r} ==
      ({formed, pair_state_r.tx_run, pair_state_r.rx_run} & {3{break_count_r == '0}}))
  else $error("yf_gang: registered pair runs differ from the pair state and break stop");

  a_break_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && formed_r && !formed |->
      (!pair_open_r && !pair_tx_run && !pair_rx_run) [* BREAK_STOP_CYCLES])
  else $error("yf_gang: a pair direction runs within the stop after a break");

  a_enable_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enable_stop_r == ((gang_enable != enable_r) || (enable_count_r != '0)))
  else $error("yf_gang: registered stop differs from GANG.ENABLE and its counter");

  a_select_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_select_r == {SELECT_COPIES{gang_enable}})
  else $error("yf_gang: decoder select copies differ from GANG.ENABLE");

  a_enable_flush_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gang_enable && !enable_r |-> !gang_dec_beat)
  else $error("yf_gang: pair beat when the gang is enabled, decoder flush lost");

  a_tx_exchanged_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_exchanged_r == exchanged_groups(tx_odd_2_r, tx_first_2_r))
  else $error("yf_gang: exchanged group flags differ from the frame beat");

  a_tx_first_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gang && i_tx_valid && i_tx_first |-> !i_tx_odd)
  else $error("yf_gang: first frame beat marked odd");

  a_tx_parity_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gang && i_tx_valid && tx_valid_r |-> i_tx_odd != tx_odd_r)
  else $error("yf_gang: frame beat parity did not alternate");

  a_tx_partner_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_tx_run |-> partner_tx_valid_r == tx_valid_2_r)
  else $error("yf_gang: partner transmit beat out of step");

  // A partner in reset sends a link word of zeros, which drops its row flag,
  // and the pair is still locked in the cycle in which that word arrives.
  a_row_partner_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_locked && partner_r != '0 |-> partner_row_valid_r == row_valid_2_r)
  else $error("yf_gang: partner row counts out of step");

  a_row_odd_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gang && i_row_valid |-> i_row_ones_odd <= i_row_ones && i_row_zeros_odd <= i_row_zeros)
  else $error("yf_gang: odd column count above the row count");
`endif

endmodule
