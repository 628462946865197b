// =============================================================================
// yf_rxfrm_pilot.sv : pilot check and loss of signal
// =============================================================================

module yf_rxfrm_pilot
  import yf_pkg::*;
#(
    localparam int unsigned PILOT_LLRS = PILOTS_PER_BEAT * SYMBOL_W
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_clear,
    input  logic                                    i_beat,
    input  logic                                    i_beat_first,
    input  logic                                    i_window_start,
    input  logic [       PILOT_LLRS-1:0][LLR_W-1:0] i_pilot_llr,
    input  logic [   PILOT_WINDOW_W-1:0]            i_window,
    input  logic [PILOT_THRESHOLD_W-1:0]            i_threshold,
    output logic                                    o_los
);

  localparam int unsigned BAD_W = $clog2(PILOT_LLRS + 1);

  typedef logic [PILOT_LFSR_W-1:0] lfsr_t;

  // p[n] = p[n-2] ^ p[n-6] ^ p[n-7] ^ p[n-10], bit i of the state is p[n+i]
  function automatic lfsr_t advance(input lfsr_t state);
    logic [PILOT_LFSR_W+PILOT_BITS_PER_BEAT-1:0] sequence_bits;
    sequence_bits[PILOT_LFSR_W-1:0] = state;
    for (int n = PILOT_LFSR_W; n < PILOT_LFSR_W + PILOT_BITS_PER_BEAT; n++) begin
      sequence_bits[n] = sequence_bits[n-2] ^ sequence_bits[n-6] ^ sequence_bits[n-7] ^
          sequence_bits[n-10];
    end
    return sequence_bits[PILOT_LFSR_W+PILOT_BITS_PER_BEAT-1:PILOT_BITS_PER_BEAT];
  endfunction

  // ===========================================================================
  // Pilot generators
  // ===========================================================================
  lfsr_t x_r;
  lfsr_t y_r;
  lfsr_t x_now;
  lfsr_t y_now;

  assign x_now = i_beat_first ? PILOT_SEED_X : x_r;
  assign y_now = i_beat_first ? PILOT_SEED_Y : y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      x_r <= PILOT_SEED_X;
      y_r <= PILOT_SEED_Y;
    end else if (i_beat) begin
      x_r <= advance(x_now);
      y_r <= advance(y_now);
    end
  end

  // ===========================================================================
  // Bad pilot LLRs
  // ===========================================================================
  // Sign bits carry the sequence and amplitude bits are 0. A zero LLR is bad
  // for either value.
  logic [PILOT_LLRS-1:0] expected;
  logic [PILOT_LLRS-1:0] bad;

  for (genvar s = 0; s < PILOTS_PER_BEAT; s++) begin : g_symbol
    assign expected[s*SYMBOL_W+0] = x_now[2*s];
    assign expected[s*SYMBOL_W+2] = x_now[2*s+1];
    assign expected[s*SYMBOL_W+4] = y_now[2*s];
    assign expected[s*SYMBOL_W+6] = y_now[2*s+1];
    for (genvar b = 1; b < SYMBOL_W; b += 2) begin : g_amplitude
      assign expected[s*SYMBOL_W+b] = 1'b0;
    end
  end

  for (genvar i = 0; i < PILOT_LLRS; i++) begin : g_bad
    logic negative;
    logic zero;
    assign negative = i_pilot_llr[i][LLR_W-1];
    assign zero     = i_pilot_llr[i] == '0;
    assign bad[i]   = expected[i] ? !negative : negative || zero;
  end

  logic [BAD_W-1:0] bad_count_r;
  logic             beat_r;
  logic             window_start_r;

  always_ff @(posedge i_clk) begin
    bad_count_r <= BAD_W'($countones(bad));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      beat_r         <= 1'b0;
      window_start_r <= 1'b0;
    end else begin
      beat_r         <= i_beat;
      window_start_r <= i_window_start;
    end
  end

  // ===========================================================================
  // Windows
  // ===========================================================================
  // need_r holds what the window still lacks to reach the threshold, which
  // keeps the adder out of the path to o_los. A window of 0 counts 256 beats.
  logic [   PILOT_WINDOW_W-1:0] position_r;
  logic [PILOT_THRESHOLD_W-1:0] need_r;
  logic                         new_window;
  logic [PILOT_THRESHOLD_W-1:0] need;

  assign new_window = window_start_r || position_r == i_window - PILOT_WINDOW_W'(1);
  assign need       = new_window ? i_threshold : need_r;
  assign o_los      = beat_r && PILOT_THRESHOLD_W'(bad_count_r) >= need;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      position_r <= '0;
      need_r     <= '0;
    end else if (beat_r) begin
      position_r <= new_window ? '0 : position_r + PILOT_WINDOW_W'(1);
      need_r     <= need - PILOT_THRESHOLD_W'(bad_count_r);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_first_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_first |-> i_beat);
  a_window_start_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> i_beat);
  a_need_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r && !o_los && !new_window |->
      need_r != '0);
`endif

endmodule
