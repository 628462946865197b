// =============================================================================
// yf_gang_check.sv : pair checks of two joined gang receive units
// =============================================================================

module yf_gang_check
  import yf_pkg::*;
#(
    localparam int unsigned HALVES = 2
) (
    input logic                                i_clk,
    input logic          [HALVES-1:0]          i_rst_n,
    input logic          [HALVES-1:0]          i_line_beat,
    input brd_lane_llr_t [HALVES-1:0]          i_line_llr,
    input logic          [HALVES-1:0]          i_primary_beat,
    input logic          [HALVES-1:0]          i_primary_first,
    input logic          [HALVES-1:0][GANG_COUNT_W-1:0] i_primary_count,
    input logic          [HALVES-1:0]          i_secondary_beat,
    input logic          [HALVES-1:0]          i_secondary_first,
    input logic          [HALVES-1:0][GANG_COUNT_W-1:0] i_secondary_count,
    input logic          [HALVES-1:0]          i_own_is_primary,
    input logic          [HALVES-1:0]          i_dec_beat,
    input logic          [HALVES-1:0]          i_dec_first,
    input brd_lane_llr_t [HALVES-1:0]          i_dec_llr,
    input logic          [HALVES-1:0]          i_dec_flush
);

  localparam int unsigned RING = 128;
  localparam int unsigned LANE_UNITS = BRD_LANE_BEAT_W / GANG_UNIT_W;
  // The halves may differ for a few cycles after either reset, because each
  // sees the other's reset two cycles late.
  localparam int unsigned RESET_SKEW = 4;

  // ===========================================================================
  // Reset window
  // ===========================================================================
  int unsigned since_reset;
  logic        settled;

  always_ff @(posedge i_clk) begin
    if (i_rst_n != '1) begin
      since_reset <= 0;
    end else if (since_reset <= RESET_SKEW) begin
      since_reset <= since_reset + 1;
    end
  end

  assign settled = (i_rst_n == '1) && since_reset > RESET_SKEW;

  // ===========================================================================
  // Line beats and frame starts
  // ===========================================================================
  // Each half stores the beats of its own line by sequence number, and counts
  // them again in its pair view, where it notes the last frame start.
  brd_lane_llr_t               ring      [HALVES][RING];
  int unsigned                 ring_seq  [HALVES][RING];
  int unsigned                 line_seq  [HALVES];
  int unsigned                 view_seq  [HALVES];
  int unsigned                 start_seq [HALVES];
  logic     [GANG_COUNT_W-1:0] start_count[HALVES];
  logic        [HALVES-1:0]    own_beat;
  logic        [HALVES-1:0]    own_first;
  logic     [HALVES-1:0][GANG_COUNT_W-1:0] own_count;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      own_beat[h]  = i_own_is_primary[h] ? i_primary_beat[h] : i_secondary_beat[h];
      own_first[h] = i_own_is_primary[h] ? i_primary_first[h] : i_secondary_first[h];
      own_count[h] = i_own_is_primary[h] ? i_primary_count[h] : i_secondary_count[h];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (!i_rst_n[h]) begin
        line_seq[h]    <= 0;
        view_seq[h]    <= 0;
        start_seq[h]   <= 0;
        start_count[h] <= '0;
      end else begin
        if (i_line_beat[h]) begin
          ring[h][line_seq[h]%RING]     <= i_line_llr[h];
          ring_seq[h][line_seq[h]%RING] <= line_seq[h];
          line_seq[h]                   <= line_seq[h] + 1;
        end
        if (own_beat[h]) begin
          view_seq[h] <= view_seq[h] + 1;
          if (own_first[h]) begin
            start_seq[h]   <= view_seq[h];
            start_count[h] <= own_count[h];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Decoder beats
  // ===========================================================================
  // The first beat of a stream takes the last frame start of both lines, and
  // every later beat the next beat of both. Unit u of frame beat k comes from
  // the partner's line when u + k is odd.
  logic        [HALVES-1:0] stream;
  logic        [HALVES-1:0] next_odd;
  int unsigned              own_last     [HALVES];
  int unsigned              partner_last [HALVES];
  int unsigned              own_want     [HALVES];
  int unsigned              partner_want [HALVES];
  logic        [HALVES-1:0] beat_odd;
  logic        [HALVES-1:0] beat_known;
  logic        [HALVES-1:0] beat_matches;
  logic        [HALVES-1:0] counts_match;

  always_comb begin
    brd_lane_llr_t expected;
    for (int h = 0; h < HALVES; h++) begin
      if (i_dec_first[h]) begin
        own_want[h]     = start_seq[h];
        partner_want[h] = start_seq[1-h];
        beat_odd[h]     = 1'b0;
      end else begin
        own_want[h]     = own_last[h] + 1;
        partner_want[h] = partner_last[h] + 1;
        beat_odd[h]     = next_odd[h];
      end
      beat_known[h] = ring_seq[h][own_want[h]%RING] == own_want[h] &&
          ring_seq[1-h][partner_want[h]%RING] == partner_want[h];
      for (int l = 0; l < BRD_LANES; l++) begin
        for (int u = 0; u < LANE_UNITS; u++) begin
          expected[l][u*GANG_UNIT_W+:GANG_UNIT_W] = ((u % 2 == 1) != beat_odd[h]) ?
              ring[1-h][partner_want[h]%RING][l][u*GANG_UNIT_W+:GANG_UNIT_W] :
              ring[h][own_want[h]%RING][l][u*GANG_UNIT_W+:GANG_UNIT_W];
        end
      end
      beat_matches[h] = beat_known[h] && i_dec_llr[h] == expected;
      counts_match[h] = start_count[h] == start_count[1-h];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (!settled || i_dec_flush[h]) begin
        stream[h] <= 1'b0;
      end else if (i_dec_beat[h]) begin
        stream[h]       <= 1'b1;
        next_odd[h]     <= !beat_odd[h];
        own_last[h]     <= own_want[h];
        partner_last[h] <= partner_want[h];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_lockstep :
  assert property (@(posedge i_clk) disable iff (!settled)
      i_dec_beat[0] == i_dec_beat[1] && i_dec_first[0] == i_dec_first[1] &&
      i_dec_flush[0] == i_dec_flush[1])
  else $error("yf_gang_check: decoder strobes of the halves differ");

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_first_beat_paired :
    assert property (@(posedge i_clk) disable iff (!settled) i_dec_first[h] |-> counts_match[h])
    else $error("yf_gang_check: half %0d starts a stream on frames of different counters", h);

    a_beat_in_stream :
    assert property (@(posedge i_clk) disable iff (!settled)
        i_dec_beat[h] && !i_dec_first[h] |-> stream[h])
    else $error("yf_gang_check: half %0d delivers a beat outside a stream", h);

    a_beat_in_order :
    assert property (@(posedge i_clk) disable iff (!settled) i_dec_beat[h] |-> beat_matches[h])
    else $error("yf_gang_check: half %0d beat is not own beat %0d with partner beat %0d", h,
                own_want[h], partner_want[h]);
  end

endmodule
