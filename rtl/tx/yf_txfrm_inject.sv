// =============================================================================
// yf_txfrm_inject.sv : line bit error injector
// =============================================================================

module yf_txfrm_inject
  import yf_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_run,
    input  inject_config_t i_config,
    input  logic           i_beat,
    input  logic           i_first_beat,
    input  beat_t          i_line,
    output beat_t          o_line
);

  // ===========================================================================
  // Sizes and protected bits
  // ===========================================================================
  localparam int unsigned OFFSET_W = $clog2(INJECT_LANE_W);
  // A lane is at most one gap plus one beat ahead of a hit.
  localparam int unsigned DISTANCE_W = INJECT_BASE_W + 1;
  localparam int unsigned LINE_QUARTER_W = BEAT_W / PILOTS_PER_BEAT;

  localparam logic [DISTANCE_W-1:0] LANE_STEP = DISTANCE_W'(INJECT_LANE_W);
  localparam logic [INJECT_BASE_W-1:0] BASE_MIN = INJECT_BASE_W'(INJECT_BASE_MIN);

  function automatic beat_t data_bits_below(input int unsigned count);
    beat_t bits;
    bits = '0;
    for (int d = 0; d < count; d++) begin
      bits[LINE_QUARTER_W*(d/DATA_PER_QUARTER)+SYMBOL_W+(d%DATA_PER_QUARTER)] = 1'b1;
    end
    return bits;
  endfunction

  function automatic beat_t pilot_bits();
    beat_t bits;
    bits = '0;
    for (int q = 0; q < PILOTS_PER_BEAT; q++) begin
      bits[LINE_QUARTER_W*q+:SYMBOL_W] = '1;
    end
    return bits;
  endfunction

  localparam beat_t PILOT_BITS = pilot_bits();
  localparam beat_t HEADER_BRAIDED = data_bits_below(FAW_W + BRD_PAD_W);
  localparam beat_t HEADER_STAIRCASE = data_bits_below(FAW_W);

  function automatic logic [INJECT_SEED_W-1:0] xorshift(input logic [INJECT_SEED_W-1:0] x);
    logic [INJECT_SEED_W-1:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    return y ^ (y << 5);
  endfunction

  // ===========================================================================
  // Settings taken at a restart
  // ===========================================================================
  logic                     restart;
  logic [INJECT_BASE_W-1:0] base_start;
  logic [INJECT_SEED_W-1:0] mask_start;
  logic [INJECT_BASE_W-1:0] base_r;
  logic [INJECT_SEED_W-1:0] mask_r;

  assign restart    = !i_config.enable || !i_run;
  assign base_start = (i_config.base < BASE_MIN) ? BASE_MIN : i_config.base;

  always_comb begin
    for (int b = 0; b < INJECT_SEED_W; b++) begin
      mask_start[b] = (b < int'(i_config.spread)) && (b < INJECT_SPREAD_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= BASE_MIN;
      mask_r <= '0;
    end else if (restart) begin
      base_r <= base_start;
      mask_r <= mask_start;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  beat_t flips;

  for (genvar l = 0; l < INJECT_LANES; l++) begin : g_lane
    localparam logic [INJECT_SEED_W-1:0] LANE_SEED_KEY = INJECT_SEED_W'(INJECT_LANE_KEY * l);

    logic [INJECT_SEED_W-1:0] seed;
    logic [INJECT_SEED_W-1:0] state_r;
    logic [INJECT_SEED_W-1:0] state_nxt;
    logic [   DISTANCE_W-1:0] distance_r;
    logic [   DISTANCE_W-1:0] distance_nxt;
    logic [   DISTANCE_W-1:0] gap;
    logic                     hit;

    assign seed = i_config.seed ^ LANE_SEED_KEY;
    assign hit  = (distance_r[DISTANCE_W-1:OFFSET_W] == '0);
    assign gap  = DISTANCE_W'(base_r) + DISTANCE_W'(state_r & mask_r);

    always_comb begin
      state_nxt    = state_r;
      distance_nxt = distance_r;

      if (restart) begin
        state_nxt    = xorshift(seed);
        distance_nxt = DISTANCE_W'(base_start) + DISTANCE_W'(seed & mask_start);
      end else if (i_beat && hit) begin
        state_nxt    = xorshift(state_r);
        distance_nxt = distance_r - LANE_STEP + gap;
      end else if (i_beat) begin
        distance_nxt = distance_r - LANE_STEP;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r    <= '0;
        distance_r <= '1;
      end else begin
        state_r    <= state_nxt;
        distance_r <= distance_nxt;
      end
    end

    assign flips[INJECT_LANE_W*l+:INJECT_LANE_W] =
        (!restart && i_beat && hit) ? INJECT_LANE_W'(1) << distance_r[OFFSET_W-1:0] : '0;
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  beat_t keep;

  always_comb begin
    keep = ~PILOT_BITS;
    if (i_first_beat) begin
      keep &= (i_config.mode == MODE_STAIRCASE) ? ~HEADER_STAIRCASE : ~HEADER_BRAIDED;
    end
  end

  assign o_line = i_line ^ (flips & keep);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (BEAT_W % INJECT_LANES != 0 || 2 ** OFFSET_W != INJECT_LANE_W) begin : g_lanes
    $error("yf_txfrm_inject: lanes do not split the beat into powers of two");
  end

  if (INJECT_BASE_MIN < INJECT_LANE_W || INJECT_SPREAD_MAX >= INJECT_BASE_W) begin : g_gaps
    $error("yf_txfrm_inject: a gap can be shorter than a lane or wider than the distance");
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_config.enable, i_beat, i_first_beat}
  ))
  else $error("yf_txfrm_inject: unknown run, enable or beat flag");

  // The line bits are known only in the beats that are sent.
  a_pilots_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> ((o_line ^ i_line) & PILOT_BITS) == '0)
  else $error("yf_txfrm_inject: pilot bit inverted");

  a_header_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat && i_first_beat |-> ((o_line ^ i_line) & HEADER_STAIRCASE) == '0)
  else $error("yf_txfrm_inject: FAW bit inverted");

  a_idle_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_beat || restart |-> flips == '0)
  else $error("yf_txfrm_inject: bit inverted without an injected beat");

  for (genvar l = 0; l < INJECT_LANES; l++) begin : g_lane_check
    a_one_hit_per_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !restart && i_beat && g_lane[l].hit |-> (DISTANCE_W + 1)'(g_lane[l].distance_r) +
        (DISTANCE_W + 1)'(g_lane[l].gap) >= (DISTANCE_W + 1)'(LANE_STEP))
    else $error("yf_txfrm_inject: lane %0d has two inversions in one beat", l);

    a_distance_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && restart |=>
        g_lane[l].distance_r < DISTANCE_W'(base_r) + DISTANCE_W'(mask_r) + LANE_STEP)
    else $error("yf_txfrm_inject: lane %0d starts beyond its first gap", l);
  end
`endif

endmodule
