// =============================================================================
// yf_egress_descrambler.sv : frame-synchronous host beat descrambler
// =============================================================================

module yf_egress_descrambler
  import yf_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_beat_valid,
    input  logic  i_beat_first,
    input  beat_t i_beat_data,
    output beat_t o_host_data
);

  // ===========================================================================
  // Sequence tables
  // ===========================================================================
  // Row n holds the state bits whose xor gives s[n0 + n] when the state holds
  // s[n0] .. s[n0 + 30]. Rows 0 to 1023 give a host beat, and rows 1024 to
  // 1054 the state one host beat later.
  localparam int unsigned TERM_ROWS = BEAT_W + SCRAMBLER_W;

  typedef logic [SCRAMBLER_W-1:0] state_t;
  typedef logic [TERM_ROWS-1:0][SCRAMBLER_W-1:0] terms_t;

  function automatic terms_t sequence_terms();
    terms_t terms;
    for (int n = 0; n < TERM_ROWS; n++) begin
      if (n < SCRAMBLER_W) begin
        terms[n] = state_t'(1) << n;
      end else begin
        terms[n] = terms[n-SCRAMBLER_TAP] ^ terms[n-SCRAMBLER_W];
      end
    end
    return terms;
  endfunction

  localparam terms_t TERMS = sequence_terms();

  function automatic beat_t beat_mask(state_t state);
    beat_t mask;
    for (int j = 0; j < BEAT_W; j++) begin
      mask[j] = ^(TERMS[j] & state);
    end
    return mask;
  endfunction

  function automatic state_t beat_jump(state_t state);
    state_t next;
    for (int i = 0; i < SCRAMBLER_W; i++) begin
      next[i] = ^(TERMS[BEAT_W+i] & state);
    end
    return next;
  endfunction

  // masks of host beats 0 and 1 of a frame, and the state of host beat 2
  localparam state_t SECOND_STATE = beat_jump(SCRAMBLER_SEED);
  localparam state_t THIRD_STATE = beat_jump(SECOND_STATE);
  localparam beat_t FIRST_MASK = beat_mask(SCRAMBLER_SEED);
  localparam beat_t SECOND_MASK = beat_mask(SECOND_STATE);

  // ===========================================================================
  // Mask of the next host beat
  // ===========================================================================
  // mask_r serves the host beat after the one at the input, and state_r is
  // the sequence state of the host beat after that. Beat 0 of a frame takes
  // its constant mask, so neither register needs a reset.
  beat_t  mask_r;
  state_t state_r;

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      if (i_beat_first) begin
        mask_r  <= SECOND_MASK;
        state_r <= THIRD_STATE;
      end else begin
        mask_r  <= beat_mask(state_r);
        state_r <= beat_jump(state_r);
      end
    end
  end

  // ===========================================================================
  // Descramble
  // ===========================================================================
  assign o_host_data = i_beat_data ^ (i_beat_first ? FIRST_MASK : mask_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_beat_valid))
  else $error("yf_egress_descrambler: unknown beat valid");

  a_first_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> !$isunknown(
      i_beat_first
  ))
  else $error("yf_egress_descrambler: unknown first flag");

  a_state_not_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !i_beat_first |-> state_r != '0)
  else $error("yf_egress_descrambler: sequence state is zero");
`endif

endmodule
