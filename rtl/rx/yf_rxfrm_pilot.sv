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

  // ===========================================================================
  // Windows
  // ===========================================================================
  // need_r holds what the window still lacks to reach the threshold, so the
  // count of a beat is only compared. The compare is made in the beat itself
  // and o_los leaves from a register in the cycle after it. A window of 0
  // counts 256 beats.
  logic [            BAD_W-1:0] bad_count;
  logic [   PILOT_WINDOW_W-1:0] position_r;
  logic [PILOT_THRESHOLD_W-1:0] need_r;
  logic                         los_r;
  logic                         new_window;
  logic [PILOT_THRESHOLD_W-1:0] need;

  assign bad_count  = BAD_W'($countones(bad));
  assign new_window = i_window_start || position_r == i_window - PILOT_WINDOW_W'(1);
  assign need       = new_window ? i_threshold : need_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      position_r <= '0;
      need_r     <= '0;
      los_r      <= 1'b0;
    end else begin
      los_r <= i_beat && PILOT_THRESHOLD_W'(bad_count) >= need;
      if (i_beat) begin
        position_r <= new_window ? '0 : position_r + PILOT_WINDOW_W'(1);
        need_r     <= need - PILOT_THRESHOLD_W'(bad_count);
      end
    end
  end

  assign o_los = los_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_first_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_first |-> i_beat);
  a_window_start_is_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> i_beat);
  a_los_after_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && o_los |-> $past(i_beat));
`endif

endmodule
