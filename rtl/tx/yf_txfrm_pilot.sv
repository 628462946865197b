// =============================================================================
// yf_txfrm_pilot.sv : pilot sign sequences for both polarizations
// =============================================================================

module yf_txfrm_pilot
  import yf_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_restart,
    input  logic                           i_advance,
    output logic [PILOT_BITS_PER_BEAT-1:0] o_bits_x,
    output logic [PILOT_BITS_PER_BEAT-1:0] o_bits_y
);

  typedef logic [PILOT_LFSR_W-1:0] state_t;
  typedef state_t [PILOT_LFSR_W-1:0] jump_t;

  // ===========================================================================
  // Jump of one beat
  // ===========================================================================
  // Row i holds the seed bits whose sum is p[n + PILOT_BITS_PER_BEAT + i] when
  // the state holds p[n] to p[n + PILOT_LFSR_W - 1].
  function automatic jump_t beat_jump();
    state_t term [PILOT_LFSR_W + PILOT_BITS_PER_BEAT];
    jump_t  rows;

    for (int n = 0; n < PILOT_LFSR_W; n++) begin
      term[n] = state_t'(1) << n;
    end

    for (int n = PILOT_LFSR_W; n < PILOT_LFSR_W + PILOT_BITS_PER_BEAT; n++) begin
      term[n] = term[n-2] ^ term[n-6] ^ term[n-7] ^ term[n-10];
    end

    for (int i = 0; i < PILOT_LFSR_W; i++) begin
      rows[i] = term[PILOT_BITS_PER_BEAT+i];
    end

    return rows;
  endfunction

  localparam jump_t BEAT_JUMP = beat_jump();

  function automatic state_t advance(state_t state);
    state_t next;

    for (int i = 0; i < PILOT_LFSR_W; i++) begin
      next[i] = ^(BEAT_JUMP[i] & state);
    end

    return next;
  endfunction

  // ===========================================================================
  // Generators
  // ===========================================================================
  state_t state_x_r;
  state_t state_x_nxt;
  state_t state_y_r;
  state_t state_y_nxt;

  always_comb begin
    state_x_nxt = state_x_r;
    state_y_nxt = state_y_r;

    if (i_restart) begin
      state_x_nxt = PILOT_SEED_X;
      state_y_nxt = PILOT_SEED_Y;
    end else if (i_advance) begin
      state_x_nxt = advance(state_x_r);
      state_y_nxt = advance(state_y_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_x_r <= PILOT_SEED_X;
      state_y_r <= PILOT_SEED_Y;
    end else begin
      state_x_r <= state_x_nxt;
      state_y_r <= state_y_nxt;
    end
  end

  assign o_bits_x = state_x_r[PILOT_BITS_PER_BEAT-1:0];
  assign o_bits_y = state_y_r[PILOT_BITS_PER_BEAT-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (PILOT_BITS_PER_BEAT > PILOT_LFSR_W) begin : g_width
    $error("yf_txfrm_pilot: a beat takes more bits than the state holds");
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_restart, i_advance}))
  else $error("yf_txfrm_pilot: unknown restart or advance");

  // The recurrence is invertible, so a seeded state never becomes zero.
  a_state_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_x_r != '0) && (state_y_r != '0))
  else $error("yf_txfrm_pilot: generator state is zero");
`endif

endmodule
