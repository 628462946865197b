// =============================================================================
// yf_brd_win_timing.sv : braided window slot and beat timing
// =============================================================================

module yf_brd_win_timing
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    localparam int unsigned CHUNKS  = BRD_B * BRD_N / BRD_B,
    localparam int unsigned CHUNK_W = $clog2(CHUNKS)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_beat,
    input  logic                                           i_beat_first,
    input  logic                                           i_flush,
    output logic                                           o_slot_step,
    output logic      [       CHUNK_W-1:0]                 o_fill,
    output logic                                           o_buffer,
    output win_time_t                                      o_time,
    output logic      [WIN_SLOT_BEATS-1:0]                 o_phase_next,
    output logic      [    WIN_STAGES-1:0]                 o_active_next,
    output logic      [    WIN_STAGES-1:0][WIN_TRIP_W-1:0] o_trip,
    output logic      [    WIN_STAGES-1:0][WIN_TRIP_W-1:0] o_trip_set
);

  localparam int unsigned FILL_SUM_W = CHUNK_W + 1;
  localparam int unsigned BEAT_CHUNKS = BRD_LANE_BEAT_W / BRD_B;
  localparam int unsigned FIRST_CHUNKS = BRD_LANE_FIRST_W / BRD_B;
  localparam int unsigned LEAD = back_offset(WIN_STAGES) + 1;
  localparam int unsigned LEAD_W = $clog2(LEAD + 1);

  // ===========================================================================
  // Row fill
  // ===========================================================================
  logic [   CHUNK_W-1:0] fill_r;
  logic [   CHUNK_W-1:0] fill_base;
  logic [FILL_SUM_W-1:0] fill_end;
  logic                  row_complete;
  logic                  buffer_r;

  assign fill_base = i_beat_first ? '0 : fill_r;
  assign fill_end = FILL_SUM_W'(fill_base) + FILL_SUM_W'(i_beat_first ? FIRST_CHUNKS : BEAT_CHUNKS);
  assign row_complete = fill_end[FILL_SUM_W-1];
  assign o_slot_step = i_beat && row_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r   <= '0;
      buffer_r <= 1'b0;
    end else if (i_beat) begin
      fill_r <= fill_end[CHUNK_W-1:0];
      if (row_complete) begin
        buffer_r <= !buffer_r;
      end
    end
  end

  assign o_fill   = fill_r;
  assign o_buffer = buffer_r;

  // ===========================================================================
  // Beat of the slot and slot parity
  // ===========================================================================
  // Phase bit k is set during beat k of a slot; beat 4 of a 5-beat slot has
  // no RAM access, and the phase stays there until the next slot starts.
  // The values of the next cycle also leave the module, so that the lanes
  // can load the registers at their bank macros a cycle ahead.
  logic [WIN_SLOT_BEATS-1:0] phase_r;
  logic                      parity_r;
  logic [        LEAD_W-1:0] lead_r;
  logic [WIN_SLOT_BEATS-1:0] phase_nxt;
  logic                      parity_nxt;
  logic [        LEAD_W-1:0] lead_nxt;

  always_comb begin
    phase_nxt  = phase_r;
    parity_nxt = parity_r;
    lead_nxt   = lead_r;
    if (!i_rst_n || i_flush) begin
      phase_nxt  = '0;
      parity_nxt = 1'b1;
      lead_nxt   = LEAD_W'(LEAD);
    end else if (i_beat) begin
      if (row_complete) begin
        phase_nxt  = WIN_SLOT_BEATS'(1);
        parity_nxt = !parity_r;
        if (lead_r != '0) begin
          lead_nxt = lead_r - 1'b1;
        end
      end else if (!phase_r[WIN_SLOT_BEATS-1]) begin
        phase_nxt = {phase_r[WIN_SLOT_BEATS-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    phase_r  <= phase_nxt;
    parity_r <= parity_nxt;
    lead_r   <= lead_nxt;
  end

  // a stage decodes once its own row is 0 or above
  logic [WIN_STAGES-1:0] active;
  logic [WIN_STAGES-1:0] active_nxt;

  always_comb begin
    for (int unsigned t = 1; t <= WIN_STAGES; t++) begin
      active[t-1]     = (lead_r <= LEAD_W'(LEAD - 1 - back_offset(t)));
      active_nxt[t-1] = (lead_nxt <= LEAD_W'(LEAD - 1 - back_offset(t)));
    end
  end

  assign o_phase_next = phase_nxt;
  assign o_active_next = active_nxt;

  assign o_time = '{
          beat: i_beat,
          flush: i_flush,
          phase: phase_r,
          parity: parity_r,
          active: active
      };

  // ===========================================================================
  // Decode trips
  // ===========================================================================
  // Bit d of a trip is set while a decode of that stage read d beats ago, with
  // the parity of its slot beside it to pick the result set.
  logic [WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip_r;
  logic [WIN_STAGES-1:0][WIN_TRIP_W-1:0] trip_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      trip_r     <= '0;
      trip_set_r <= '0;
    end else if (i_beat) begin
      for (int unsigned t = 1; t <= WIN_STAGES; t++) begin
        trip_r[t-1]        <= {trip_r[t-1][WIN_TRIP_W-2:0], 1'b0};
        trip_set_r[t-1]    <= {trip_set_r[t-1][WIN_TRIP_W-2:0], 1'b0};
        trip_r[t-1][1]     <= phase_r[read_beat(t)] && active[t-1];
        trip_set_r[t-1][1] <= parity_r;
      end
    end
  end

  // bit 0 is the read beat itself
  always_comb begin
    for (int unsigned t = 1; t <= WIN_STAGES; t++) begin
      o_trip[t-1]        = trip_r[t-1];
      o_trip[t-1][0]     = phase_r[read_beat(t)] && active[t-1];
      o_trip_set[t-1]    = trip_set_r[t-1];
      o_trip_set[t-1][0] = parity_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Each property is one expression, so the proofs can read it.
  a_phase_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r & (phase_r - 1'b1)) == '0)
  else $error("yf_brd_win_timing: slot phase not one-hot");

  // a slot has at least four beats
  a_slot_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_slot_step && !i_flush && phase_r != '0) || phase_r[3] || phase_r[4])
  else $error("yf_brd_win_timing: slot shorter than four beats");

  // the decodes of one stage are at least four beats apart
  for (genvar t = 0; t < WIN_STAGES; t++) begin : g_trip
    a_trip_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_trip[t][3:0] & (o_trip[t][3:0] - 1'b1)) == '0)
    else $error("yf_brd_win_timing: stage %0d decodes closer than four beats", t + 1);
  end
`endif

endmodule
