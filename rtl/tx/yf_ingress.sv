// =============================================================================
// yf_ingress.sv : host buffer, scrambler and lane gearbox
// =============================================================================

module yf_ingress
  import yf_pkg::*;
#(
    localparam int unsigned PAIR_W = 2 * STC_INFO_W  // 956
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_run,
    input  mode_e                        i_mode,
    input  logic                         i_tx_tvalid,
    output logic                         o_tx_tready,
    input  beat_t                        i_tx_tdata,
    output logic                         o_group_valid,
    input  logic                         i_group_ready,
    output brd_info_group_t              o_group_info,
    output logic                         o_group_first,
    output logic            [PAIR_W-1:0] o_pair_info,
    output logic                         o_underrun
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(BUFFER_DEPTH + 1);

  // cycles from run to the first group formed, so that a host beat
  // transferred in the first ready cycle still takes beat position 0
  localparam int unsigned START_CYCLES = 2;
  localparam int unsigned START_W = $clog2(START_CYCLES + 1);

  // Both modes split a beat into two lanes of even and odd bits. A braided
  // group takes 444 bits of each lane and a staircase row pair 478, which
  // interleave back into the 956 bits of the pair.
  localparam int unsigned LANE_BEAT_W = BEAT_W / BRD_LANES;  // 512
  localparam int unsigned STEP_W = 2;  // greatest common divisor of 444, 478 and 512
  localparam int unsigned BRD_GROUP_STEPS = BRD_GROUP_INFO_W / STEP_W;  // 222
  localparam int unsigned STC_GROUP_W = STC_INFO_W;  // 478
  localparam int unsigned STC_GROUP_STEPS = STC_GROUP_W / STEP_W;  // 239
  localparam int unsigned BEAT_STEPS = LANE_BEAT_W / STEP_W;  // 256
  localparam int unsigned FILL_W = $clog2(BEAT_STEPS);  // fill 0 .. 255 steps
  localparam int unsigned KEEP_STEPS = STC_GROUP_STEPS - 1;  // 238
  localparam int unsigned LEFTOVER_W = (BEAT_STEPS - 1) * STEP_W;  // 510
  localparam int unsigned MERGE_W = KEEP_STEPS * STEP_W + LANE_BEAT_W;  // 988
  localparam int unsigned SHIFT_STAGES = $clog2(STC_GROUP_STEPS);  // 8

  localparam int unsigned STC_FRAME_PAIRS = STC_BLOCKS_PER_FRAME * STC_ROWS / 2;  // 2048
  localparam int unsigned BEAT_INDEX_W = $clog2(STC_FRAME_HOST_BEATS);
  localparam int unsigned GROUP_INDEX_W = $clog2(STC_FRAME_PAIRS);
  localparam logic [BEAT_INDEX_W-1:0] BRD_LAST_BEAT = BEAT_INDEX_W'(BRD_FRAME_HOST_BEATS - 1);
  localparam logic [BEAT_INDEX_W-1:0] STC_LAST_BEAT = BEAT_INDEX_W'(STC_FRAME_HOST_BEATS - 1);
  localparam logic [GROUP_INDEX_W-1:0] BRD_LAST_GROUP = GROUP_INDEX_W'(BRD_GROUPS_PER_FRAME - 1);
  localparam logic [GROUP_INDEX_W-1:0] STC_LAST_GROUP = GROUP_INDEX_W'(STC_FRAME_PAIRS - 1);

  localparam int unsigned EMPTY_COPIES = 8;
  localparam int unsigned EMPTY_SPAN = BEAT_W / EMPTY_COPIES;

  localparam logic [FILL_W-1:0] BRD_FILL_GROUP = FILL_W'(BRD_GROUP_STEPS);
  localparam logic [FILL_W-1:0] BRD_FILL_GAIN = FILL_W'(BEAT_STEPS - BRD_GROUP_STEPS);
  localparam logic [FILL_W-1:0] STC_FILL_GROUP = FILL_W'(STC_GROUP_STEPS);
  localparam logic [FILL_W-1:0] STC_FILL_GAIN = FILL_W'(BEAT_STEPS - STC_GROUP_STEPS);

  // ===========================================================================
  // Scrambler tables
  // ===========================================================================
  // Row n is the set of state bits whose xor gives s[n0 + n] when the state
  // holds s[n0] .. s[n0 + 30], for two beats and one state ahead.
  localparam int unsigned MASK_ROWS = 2 * BEAT_W + SCRAMBLER_W;

  function automatic logic [MASK_ROWS-1:0][SCRAMBLER_W-1:0] scrambler_masks();
    logic [MASK_ROWS-1:0][SCRAMBLER_W-1:0] masks;
    for (int unsigned n = 0; n < MASK_ROWS; n++) begin
      if (n < SCRAMBLER_W) begin
        masks[n] = SCRAMBLER_W'(1) << n;
      end else begin
        masks[n] = masks[n-SCRAMBLER_TAP] ^ masks[n-SCRAMBLER_W];
      end
    end
    return masks;
  endfunction

  localparam logic [MASK_ROWS-1:0][SCRAMBLER_W-1:0] SCRAMBLER_MASKS = scrambler_masks();

  function automatic beat_t scrambler_key(input logic [SCRAMBLER_W-1:0] state);
    beat_t key;
    for (int unsigned k = 0; k < BEAT_W; k++) begin
      key[k] = ^(state & SCRAMBLER_MASKS[k]);
    end
    return key;
  endfunction

  function automatic logic [SCRAMBLER_W-1:0] scrambler_jump(input logic [SCRAMBLER_W-1:0] state,
                                                            input int unsigned beats);
    logic [SCRAMBLER_W-1:0] jumped;
    for (int unsigned k = 0; k < SCRAMBLER_W; k++) begin
      jumped[k] = ^(state & SCRAMBLER_MASKS[beats*BEAT_W+k]);
    end
    return jumped;
  endfunction

  // states and keys of beat positions 0 .. 3 of a frame
  localparam logic [SCRAMBLER_W-1:0] STATE_BEAT1 = scrambler_jump(SCRAMBLER_SEED, 1);
  localparam logic [SCRAMBLER_W-1:0] STATE_BEAT2 = scrambler_jump(SCRAMBLER_SEED, 2);
  localparam logic [SCRAMBLER_W-1:0] STATE_BEAT3 = scrambler_jump(STATE_BEAT1, 2);
  localparam beat_t KEY_BEAT0 = scrambler_key(SCRAMBLER_SEED);
  localparam beat_t KEY_BEAT1 = scrambler_key(STATE_BEAT1);
  localparam logic [BEAT_INDEX_W-1:0] START_STATE_INDEX = BEAT_INDEX_W'(3);

  // ===========================================================================
  // Start-up
  // ===========================================================================
  logic [START_W-1:0] start_count_r;
  logic               started;
  logic               running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      start_count_r <= '0;
    end else if (!started) begin
      start_count_r <= start_count_r + 1'b1;
    end
  end

  assign started = (start_count_r == START_W'(START_CYCLES));
  assign running = i_run && started;

  // ===========================================================================
  // Mode
  // ===========================================================================
  // The mode changes only at a start, and nothing uses it in the first cycle
  // of a run, so a registered copy keeps the input off the wide choices.
  mode_e mode_r;
  logic  staircase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_BRAIDED;
    end else begin
      mode_r <= i_mode;
    end
  end

  assign staircase = (mode_r == MODE_STAIRCASE);

  // ===========================================================================
  // Host buffer
  // ===========================================================================
  // Host beats are scrambled on the way in. A beat transferred in the cycle
  // of a zero beat takes the position after it, so it uses the second key.
  logic                tready_r;
  logic                push;
  logic                pop;
  logic                buffer_empty;
  logic                buffer_full;
  logic  [COUNT_W-1:0] buffer_count;
  logic  [COUNT_W-1:0] buffer_count_nxt;
  beat_t               push_beat;
  beat_t               head_beat;
  logic                zero_take;
  logic                zero_key;
  beat_t               key_r            [2];

  assign push      = i_tx_tvalid && tready_r && i_run;
  assign push_beat = i_tx_tdata ^ (zero_key ? key_r[1] : key_r[0]);

  yf_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(!i_run),
      .i_push (push),
      .i_data (push_beat),
      .o_full (buffer_full),
      .i_pop  (pop),
      .o_data (head_beat),
      .o_empty(buffer_empty),
      .o_count(buffer_count)
  );

  assign buffer_count_nxt = buffer_count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      tready_r <= 1'b0;
    end else begin
      tready_r <= (buffer_count_nxt < COUNT_W'(BUFFER_DEPTH));
    end
  end

  // tready_r falls a cycle after a reset or a stop, so both gate it here
  assign o_tx_tready = tready_r & i_run & i_rst_n;

  // ===========================================================================
  // Scrambler keys
  // ===========================================================================
  // key_r holds the keys of the next two free beat positions p and p + 1,
  // state_r the states of p + 2 and p + 3, state_index_r the frame position
  // of p + 3. Positions are taken by host beats on transfer and by zero beats.
  logic  [             1:0] advance;
  beat_t                    key_nxt         [2];
  logic  [ SCRAMBLER_W-1:0] state_r         [2];
  logic  [ SCRAMBLER_W-1:0] state_nxt       [2];
  logic  [ SCRAMBLER_W-1:0] state_step1;
  logic  [ SCRAMBLER_W-1:0] state_step2;
  beat_t                    key_ahead       [2];
  logic  [BEAT_INDEX_W-1:0] state_index_r;
  logic  [BEAT_INDEX_W-1:0] state_index_nxt;
  logic  [BEAT_INDEX_W-1:0] index_step1;
  logic  [BEAT_INDEX_W-1:0] index_step2;
  logic                     restart_r;
  logic  [BEAT_INDEX_W-1:0] last_beat;

  assign advance = 2'(push) + 2'(zero_key);
  assign last_beat = staircase ? STC_LAST_BEAT : BRD_LAST_BEAT;

  assign key_ahead[0] = scrambler_key(state_r[0]);
  assign key_ahead[1] = scrambler_key(state_r[1]);

  // frame restart
  always_comb begin
    state_step1 = scrambler_jump(state_r[1], 1);
    state_step2 = scrambler_jump(state_r[1], 2);

    // Both steps are formed from the register alone, ahead of the late
    // choice between them.
    index_step1 = state_index_r + 1'b1;
    index_step2 = {state_index_r[BEAT_INDEX_W-1:1] + 1'b1, state_index_r[0]};

    if (state_index_r == last_beat) begin
      state_step1 = SCRAMBLER_SEED;
      state_step2 = STATE_BEAT1;
      index_step1 = '0;
      index_step2 = BEAT_INDEX_W'(1);
    end else if (state_index_r == last_beat - 1'b1) begin
      state_step2 = SCRAMBLER_SEED;
      index_step2 = '0;
    end
  end

  always_comb begin
    key_nxt         = key_r;
    state_nxt       = state_r;
    state_index_nxt = state_index_r;

    case (advance)
      2'd1: begin
        key_nxt[0]      = key_r[1];
        key_nxt[1]      = key_ahead[0];
        state_nxt[0]    = state_r[1];
        state_nxt[1]    = state_step1;
        state_index_nxt = index_step1;
      end
      2'd2: begin
        key_nxt[0]   = key_ahead[0];
        key_nxt[1]   = key_ahead[1];
        state_nxt[0] = state_step1;
        state_nxt[1]    = state_step2;
        state_index_nxt = index_step2;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_index_r <= START_STATE_INDEX;
    end else begin
      state_index_r <= state_index_nxt;
    end
  end

  // The keys and states are loaded one cycle after a reset or a stop, which
  // keeps the reset off their wide fan-out. They are not used before then,
  // because neither a transfer nor a zero beat can take a position in the
  // first cycle after a stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      restart_r <= 1'b1;
    end else begin
      restart_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (restart_r) begin
      key_r[0]   <= KEY_BEAT0;
      key_r[1]   <= KEY_BEAT1;
      state_r[0] <= STATE_BEAT2;
      state_r[1] <= STATE_BEAT3;
    end else begin
      key_r   <= key_nxt;
      state_r <= state_nxt;
    end
  end

  // ===========================================================================
  // Beat selection
  // ===========================================================================
  // A group is formed whenever the output register is free. It takes a beat
  // when a lane holds fewer bits than a group (444 braided, 478 staircase),
  // and a zero beat when none is waiting.
  logic                                      group_valid_r;
  logic                                      form;
  logic  [      FILL_W-1:0]                  fill_group;
  logic  [      FILL_W-1:0]                  fill_gain;
  logic                                      need_beat;
  logic                                      take;
  logic  [      FILL_W-1:0]                  fill_r;
  logic  [EMPTY_COPIES-1:0]                  empty_r;
  beat_t                                     taken_beat;
  logic  [   BRD_LANES-1:0][LANE_BEAT_W-1:0] lane_beat;

  assign fill_group = staircase ? STC_FILL_GROUP : BRD_FILL_GROUP;
  assign fill_gain  = staircase ? STC_FILL_GAIN : BRD_FILL_GAIN;

  assign form       = running && (!group_valid_r || i_group_ready);
  assign need_beat  = (fill_r < fill_group);
  assign take       = form && need_beat;
  assign zero_take  = take && buffer_empty;

  // The wide key choices leave the run input out. A position taken while
  // stopped does no harm, because the buffer is cleared and the keys are
  // reloaded before the next transfer.
  assign zero_key   = started && (!group_valid_r || i_group_ready) && need_beat && buffer_empty;
  assign pop        = take && !buffer_empty;

  // A scrambled zero beat is its key. The choice is made with copies of the
  // empty flag, each for one span of the beat, to keep the load of the flag
  // off the gearbox path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      empty_r <= '1;
    end else begin
      empty_r <= {EMPTY_COPIES{buffer_count_nxt == '0}};
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < BEAT_W; k++) begin
      taken_beat[k] = empty_r[k/EMPTY_SPAN] ? key_r[0][k] : head_beat[k];
    end
  end

  // lane split
  always_comb begin
    for (int unsigned m = 0; m < LANE_BEAT_W; m++) begin
      for (int unsigned lane = 0; lane < BRD_LANES; lane++) begin
        lane_beat[lane][m] = taken_beat[BRD_LANES*m+lane];
      end
    end
  end

  // ===========================================================================
  // Gearbox
  // ===========================================================================
  logic [      BRD_LANES-1:0][    MERGE_W-1:0] shifted;
  logic [STC_GROUP_STEPS-1:0]                  use_beat_step;
  logic [      BRD_LANES-1:0][ LEFTOVER_W-1:0] leftover_r;
  logic [      BRD_LANES-1:0][ LEFTOVER_W-1:0] leftover_nxt;
  logic [      BRD_LANES-1:0][STC_GROUP_W-1:0] group_r;
  logic [      BRD_LANES-1:0][STC_GROUP_W-1:0] group_nxt;
  logic [         FILL_W-1:0]                  fill_nxt;

  // barrel shift by the fill, in steps of two bits
  always_comb begin
    for (int unsigned lane = 0; lane < BRD_LANES; lane++) begin
      shifted[lane] = MERGE_W'(lane_beat[lane]);
      for (int unsigned stage = 0; stage < SHIFT_STAGES; stage++) begin
        if (fill_r[stage]) begin
          shifted[lane] = shifted[lane] << (STEP_W << stage);
        end
      end
    end
  end

  // A group bit comes from the new beat from the fill upward and from the
  // leftover below it. Leftover bits above the fill are stale, so they are
  // never cleared.
  always_comb begin
    for (int unsigned step = 0; step < STC_GROUP_STEPS; step++) begin
      use_beat_step[step] = need_beat && (fill_r <= FILL_W'(step));
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < BRD_LANES; lane++) begin
      for (int unsigned k = 0; k < STC_GROUP_W; k++) begin
        group_nxt[lane][k] = use_beat_step[k/STEP_W] ? shifted[lane][k] : leftover_r[lane][k];
      end

      if (staircase && need_beat) begin
        leftover_nxt[lane] = LEFTOVER_W'(shifted[lane][MERGE_W-1:STC_GROUP_W]);
      end else if (staircase) begin
        leftover_nxt[lane] = LEFTOVER_W'(leftover_r[lane][LEFTOVER_W-1:STC_GROUP_W]);
      end else if (need_beat) begin
        leftover_nxt[lane] = LEFTOVER_W'(shifted[lane][MERGE_W-1:BRD_GROUP_INFO_W]);
      end else begin
        leftover_nxt[lane] = LEFTOVER_W'(leftover_r[lane][LEFTOVER_W-1:BRD_GROUP_INFO_W]);
      end
    end
  end

  assign fill_nxt = need_beat ? fill_r + fill_gain : fill_r - fill_group;

  always_ff @(posedge i_clk) begin
    if (form) begin
      leftover_r <= leftover_nxt;
      group_r    <= group_nxt;
    end
  end

  // ===========================================================================
  // Group control
  // ===========================================================================
  logic [GROUP_INDEX_W-1:0] group_index_r;
  logic                     group_first_r;
  logic [GROUP_INDEX_W-1:0] last_group;

  assign last_group = staircase ? STC_LAST_GROUP : BRD_LAST_GROUP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      group_valid_r <= 1'b0;
      group_first_r <= 1'b0;
      group_index_r <= '0;
      fill_r        <= '0;
    end else if (form) begin
      group_valid_r <= 1'b1;
      group_first_r <= (group_index_r == '0);
      group_index_r <= (group_index_r == last_group) ? '0 : group_index_r + 1'b1;
      fill_r        <= fill_nxt;
    end else if (i_group_ready) begin
      group_valid_r <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < BRD_LANES; lane++) begin
      o_group_info[lane] = group_r[lane][BRD_GROUP_INFO_W-1:0];
    end
    for (int unsigned k = 0; k < PAIR_W; k++) begin
      o_pair_info[k] = group_r[k%BRD_LANES][k/BRD_LANES];
    end
  end

  assign o_group_valid = group_valid_r;
  assign o_group_first = group_first_r;

  // ===========================================================================
  // Underrun
  // ===========================================================================
  logic host_seen_r;
  logic underrun_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      host_seen_r <= 1'b0;
      underrun_r  <= 1'b0;
    end else begin
      host_seen_r <= host_seen_r || push;
      underrun_r  <= zero_take && host_seen_r;
    end
  end

  assign o_underrun = underrun_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (BRD_FRAME_HOST_BEATS * LANE_BEAT_W != BRD_GROUPS_PER_FRAME * BRD_GROUP_INFO_W ||
      STC_FRAME_HOST_BEATS * LANE_BEAT_W != STC_FRAME_PAIRS * STC_GROUP_W) begin : g_frame
    $error("yf_ingress: a frame is not a whole number of groups");
  end

  if (BRD_GROUP_INFO_W % STEP_W != 0 || STC_GROUP_W % STEP_W != 0 || LANE_BEAT_W % STEP_W != 0)
  begin : g_step
    $error("yf_ingress: shift step does not divide the group and beat widths");
  end

  // independent counts of the gearbox, the beat grid and the group grid
  localparam int unsigned CHECK_BITS_W = $clog2(MERGE_W + 1);

  logic [                   CHECK_BITS_W-1:0] check_bits_r;
  logic [                   CHECK_BITS_W-1:0] check_bits_gain;
  logic [                   BEAT_INDEX_W-1:0] check_taken_r;
  logic [                   BEAT_INDEX_W-1:0] check_free_position;
  logic [                     BEAT_INDEX_W:0] check_position_sum;
  logic [                  GROUP_INDEX_W-1:0] check_groups_r;
  logic                                       check_host_r;
  logic                                       check_running_r;
  logic [BRD_LANES*BRD_GROUP_INFO_W+PAIR_W:0] check_group;
  logic [BRD_LANES*BRD_GROUP_INFO_W+PAIR_W:0] check_group_r;
  logic [                   CHECK_BITS_W-1:0] check_bits_group;
  logic [                     BEAT_INDEX_W:0] check_position_wrap;
  logic                                       check_held_r;
  logic [                                6:0] check_controls;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      check_bits_r <= '0;
      check_taken_r <= '0;
      check_groups_r <= '0;
      check_host_r <= 1'b0;
      check_running_r <= 1'b0;
    end else begin
      check_running_r <= started;
      if (form) begin
        check_bits_r <= check_bits_r + check_bits_gain - check_bits_group;
      end
      if (take) begin
        check_taken_r <= (check_taken_r == last_beat) ? '0 : check_taken_r + 1'b1;
      end
      if (o_group_valid && i_group_ready) begin
        check_groups_r <= (check_groups_r == last_group) ? '0 : check_groups_r + 1'b1;
      end
      if (i_tx_tvalid && o_tx_tready) begin
        check_host_r <= 1'b1;
      end
    end
  end

  assign check_group = {o_group_first, o_group_info, o_pair_info};
  assign check_bits_group = staircase ? CHECK_BITS_W'(STC_GROUP_W) : CHECK_BITS_W'(BRD_GROUP_INFO_W);
  assign check_position_wrap = (BEAT_INDEX_W + 1)'(last_beat) + 1'b1;

  // group offered and not taken, with its contents
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_held_r <= 1'b0;
    end else begin
      check_held_r <= i_run && o_group_valid && !i_group_ready;
    end
    check_group_r <= check_group;
  end
  assign check_controls = {
    i_run, i_tx_tvalid, i_group_ready, o_group_valid, o_tx_tready, o_underrun, i_mode
  };

  assign check_bits_gain = take ? CHECK_BITS_W'(LANE_BEAT_W) : '0;

  // frame position of the next free beat position, and where the buffered
  // beats say it should be
  assign check_free_position = (state_index_r >= BEAT_INDEX_W'(3)) ?
      state_index_r - BEAT_INDEX_W'(3) : state_index_r + last_beat - BEAT_INDEX_W'(2);
  assign check_position_sum = {1'b0, check_taken_r} + (BEAT_INDEX_W + 1)'(buffer_count);

  a_group_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_held_r |-> o_group_valid && check_group == check_group_r)
  else $error("yf_ingress: group changed or dropped before ready");

  a_group_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_running_r && i_run |-> o_group_valid)
  else $error("yf_ingress: no group offered while running");

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tx_tready)
  else $error("yf_ingress: tready during reset");

  a_ready_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_tx_tready)
  else $error("yf_ingress: tready while not running");

  a_no_transfer_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> !push && !o_tx_tready)
  else $error("yf_ingress: tready or host transfer in a stopped cycle");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !buffer_full)
  else $error("yf_ingress: host transfer into a full buffer");

  a_first_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && o_group_valid && i_group_ready |-> o_group_first == (check_groups_r == '0))
  else $error("yf_ingress: first flag off the group period of the frame");

  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run |-> check_bits_r == CHECK_BITS_W'(fill_r) * CHECK_BITS_W'(STEP_W)
      && check_bits_r <= CHECK_BITS_W'(LEFTOVER_W))
  else $error("yf_ingress: gearbox fill wrong or past its capacity");

  a_frame_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form && group_index_r == '0 |-> fill_r == '0 && need_beat)
  else $error("yf_ingress: gearbox not empty at a frame boundary");

  a_frame_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (check_taken_r == '0) == (group_index_r == '0))
  else $error("yf_ingress: beat grid and group grid disagree");

  a_beat_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run |-> check_free_position == ((check_position_sum >= check_position_wrap) ?
      BEAT_INDEX_W'(check_position_sum - check_position_wrap) : BEAT_INDEX_W'(check_position_sum)))
  else $error("yf_ingress: scrambler position does not follow the buffered beats");

  a_empty_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_r == {EMPTY_COPIES{buffer_empty}})
  else $error("yf_ingress: copies of the buffer empty flag disagree with the buffer");

  a_zero_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> zero_key == zero_take)
  else $error("yf_ingress: zero beat choice of the keys differs while running");

  a_no_take_on_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |-> advance == '0)
  else $error("yf_ingress: beat position taken while the keys are reloaded");

  a_underrun_after_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_underrun |-> $past(check_host_r))
  else $error("yf_ingress: underrun before the first host beat");

  a_mode_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_run
  ) && i_run |-> i_mode == mode_r)
  else $error("yf_ingress: mode changed while running");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(check_controls))
  else $error("yf_ingress: unknown handshake or control");
`endif

endmodule
