// =============================================================================
// yf_txfrm.sv : transmit framer of both modes
// =============================================================================

module yf_txfrm
  import yf_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_run,
    input  mode_e            i_mode,
    input  logic             i_coded_valid,
    output logic             o_coded_ready,
    input  brd_coded_group_t i_coded,
    input  logic             i_coded_first,
    input  inject_config_t   i_inject,
    output logic             o_line_tx_valid,
    output beat_t            o_line_tx_data,
    output symbol_mask_t     o_line_tx_pilot,
    // gang
    input  logic             i_gang,
    input  logic             i_secondary,
    output logic             o_gang_valid,
    output logic             o_gang_first,
    output logic             o_gang_odd,
    output beat_t            o_gang_line,
    input  logic             i_gang_valid,
    input  logic             i_gang_first,
    input  beat_t            i_gang_line
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Lane buffers move in units of 16 bits, because a group, a beat and the
  // first beat of a frame all carry whole units of every lane. A staircase
  // word is split into the lanes in alternate units, so that both modes
  // take 31 units of each lane per beat.
  localparam int unsigned UNIT_W = 16;
  localparam int unsigned GROUP_UNITS = BRD_GROUP_CODED_W / UNIT_W;  // 32
  localparam int unsigned LANE_BEAT_W = DATA_PER_BEAT / BRD_LANES;  // 496
  localparam int unsigned LANE_FIRST_W = BRD_FIRST_FEC_W / BRD_LANES;  // 80
  localparam int unsigned BEAT_UNITS = LANE_BEAT_W / UNIT_W;  // 31
  localparam int unsigned FIRST_UNITS = LANE_FIRST_W / UNIT_W;  // 5
  localparam int unsigned STC_FIRST_UNITS = STC_FIRST_FEC_W / (BRD_LANES * UNIT_W);  // 27
  localparam int unsigned STC_WORDS_PER_FRAME = HAM_WORDS_PER_FRAME / HAM_WORDS;  // 2197
  localparam int unsigned STC_UNIT_W = BRD_LANES * UNIT_W;  // 32
  localparam int unsigned FEC_FIRST_BIT = FAW_W + BRD_PAD_W;  // 832
  localparam int unsigned LINE_QUARTER_W = BEAT_W / PILOTS_PER_BEAT;  // 256

  // sign bits of a pilot symbol
  localparam int unsigned X_I_SIGN = 0;
  localparam int unsigned X_Q_SIGN = 2;
  localparam int unsigned Y_I_SIGN = 4;
  localparam int unsigned Y_Q_SIGN = 6;

  // Four slots keep three beats or more buffered in steady state, so a single
  // missing group in the coded stream does not starve the line.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned CAPACITY = SLOTS * GROUP_UNITS;  // 128
  localparam int unsigned START_UNITS = GROUP_UNITS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OFFSET_W = $clog2(GROUP_UNITS);
  localparam int unsigned POINTER_W = SLOT_W + OFFSET_W;
  localparam int unsigned LEVEL_W = $clog2(CAPACITY + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(STC_FRAME_BEATS);
  localparam int unsigned GROUP_COUNT_W = $clog2(STC_WORDS_PER_FRAME);

  localparam logic [LEVEL_W-1:0] LEVEL_CAPACITY = LEVEL_W'(CAPACITY);
  localparam logic [LEVEL_W-1:0] LEVEL_ROOM = LEVEL_W'(CAPACITY - GROUP_UNITS);
  localparam logic [LEVEL_W-1:0] LEVEL_START = LEVEL_W'(START_UNITS);
  localparam logic [LEVEL_W-1:0] LEVEL_GROUP = LEVEL_W'(GROUP_UNITS);
  localparam logic [LEVEL_W-1:0] LEVEL_BEAT = LEVEL_W'(BEAT_UNITS);
  localparam logic [LEVEL_W-1:0] BRD_LEVEL_FIRST = LEVEL_W'(FIRST_UNITS);
  localparam logic [LEVEL_W-1:0] STC_LEVEL_FIRST = LEVEL_W'(STC_FIRST_UNITS);

  localparam logic [BEAT_COUNT_W-1:0] BRD_LAST_BEAT = BEAT_COUNT_W'(BRD_FRAME_BEATS - 1);
  localparam logic [BEAT_COUNT_W-1:0] STC_LAST_BEAT = BEAT_COUNT_W'(STC_FRAME_BEATS - 1);
  localparam logic [GROUP_COUNT_W-1:0] BRD_LAST_GROUP = GROUP_COUNT_W'(BRD_GROUPS_PER_FRAME - 1);
  localparam logic [GROUP_COUNT_W-1:0] STC_LAST_GROUP = GROUP_COUNT_W'(STC_WORDS_PER_FRAME - 1);

  // ===========================================================================
  // Mode
  // ===========================================================================
  // The mode and the gang setting change only while the direction is
  // stopped, and nothing uses them before the first word arrives, so
  // registered copies keep the inputs off the wide choices. The beat
  // assembly works a cycle ahead of these copies and takes the inputs.
  mode_e                     mode_r;
  logic                      gang_r;
  logic                      staircase;
  logic                      staircase_nxt;
  logic  [      LEVEL_W-1:0] level_first;
  logic  [ BEAT_COUNT_W-1:0] last_beat;
  logic  [GROUP_COUNT_W-1:0] last_group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_BRAIDED;
      gang_r <= 1'b0;
    end else begin
      mode_r <= i_mode;
      gang_r <= i_gang;
    end
  end

  assign staircase     = (mode_r == MODE_STAIRCASE);
  assign staircase_nxt = (i_mode == MODE_STAIRCASE);
  assign level_first   = staircase ? STC_LEVEL_FIRST : BRD_LEVEL_FIRST;
  assign last_beat     = staircase ? STC_LAST_BEAT : BRD_LAST_BEAT;
  assign last_group    = staircase ? STC_LAST_GROUP : BRD_LAST_GROUP;

  // ===========================================================================
  // Buffer control
  // ===========================================================================
  logic                     accept;
  logic [      LEVEL_W-1:0] consume;
  logic [      LEVEL_W-1:0] consume_next;

  logic                     ready_r;
  logic                     ready_nxt;
  logic                     emit_r;
  logic                     emit_nxt;
  logic [      LEVEL_W-1:0] level_r;
  logic [      LEVEL_W-1:0] level_nxt;
  logic [       SLOT_W-1:0] write_slot_r;
  logic [       SLOT_W-1:0] write_slot_nxt;
  logic [    POINTER_W-1:0] read_pointer_r;
  logic [    POINTER_W-1:0] read_pointer_nxt;
  logic [    POINTER_W-1:0] read_pointer_step;
  logic [ BEAT_COUNT_W-1:0] beat_r;
  logic [ BEAT_COUNT_W-1:0] beat_nxt;
  logic                     first_beat_r;
  logic                     first_beat_nxt;
  logic                     last_beat_r;
  logic                     last_beat_nxt;
  logic [GROUP_COUNT_W-1:0] group_r;
  logic [GROUP_COUNT_W-1:0] group_nxt;

  assign accept = ready_r && i_coded_valid;
  assign read_pointer_step = read_pointer_r + POINTER_W'(consume);

  always_comb begin
    consume = '0;
    if (emit_r) begin
      consume = first_beat_r ? level_first : LEVEL_BEAT;
    end
  end

  // Ready looks ahead with the take of the next cycle, which follows from state
  // alone. Before the first beat it counts as zero, because the buffer then
  // holds one group at most.
  always_comb begin
    consume_next = '0;
    if (emit_r) begin
      consume_next = last_beat_r ? level_first : LEVEL_BEAT;
    end
  end

  // Ready stays high while stopped, so the first group is taken as soon as the
  // upstream offers it. A group taken while stopped is dropped.
  always_comb begin
    ready_nxt        = 1'b1;
    emit_nxt         = 1'b0;
    level_nxt        = '0;
    write_slot_nxt   = '0;
    read_pointer_nxt = '0;
    beat_nxt         = '0;
    first_beat_nxt   = 1'b1;
    last_beat_nxt    = 1'b0;
    group_nxt        = '0;

    if (i_run) begin
      write_slot_nxt   = write_slot_r;
      read_pointer_nxt = read_pointer_r;
      beat_nxt         = beat_r;
      first_beat_nxt   = first_beat_r;
      last_beat_nxt    = last_beat_r;
      group_nxt        = group_r;

      level_nxt        = level_r - consume + (accept ? LEVEL_GROUP : '0);
      emit_nxt         = emit_r || (level_nxt >= LEVEL_START);
      ready_nxt        = (level_nxt <= LEVEL_ROOM + consume_next);

      if (accept) begin
        write_slot_nxt = write_slot_r + 1'b1;
        group_nxt      = (group_r == last_group) ? '0 : group_r + 1'b1;
      end

      if (emit_r) begin
        read_pointer_nxt = read_pointer_step;
        beat_nxt         = last_beat_r ? '0 : beat_r + 1'b1;
        first_beat_nxt   = last_beat_r;
        last_beat_nxt    = (beat_r == last_beat - 1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r        <= 1'b0;
      emit_r         <= 1'b0;
      level_r        <= '0;
      write_slot_r   <= '0;
      read_pointer_r <= '0;
      beat_r         <= '0;
      first_beat_r   <= 1'b1;
      last_beat_r    <= 1'b0;
      group_r        <= '0;
    end else begin
      ready_r        <= ready_nxt;
      emit_r         <= emit_nxt;
      level_r        <= level_nxt;
      write_slot_r   <= write_slot_nxt;
      read_pointer_r <= read_pointer_nxt;
      beat_r         <= beat_nxt;
      first_beat_r   <= first_beat_nxt;
      last_beat_r    <= last_beat_nxt;
      group_r        <= group_nxt;
    end
  end

  assign o_coded_ready = ready_r;

  // ===========================================================================
  // Gang frame counter
  // ===========================================================================
  logic [GANG_COUNT_W-1:0] frame_count_r;
  logic [GANG_COUNT_W-1:0] frame_count_nxt;

  always_comb begin
    frame_count_nxt = frame_count_r;
    if (!i_run) begin
      frame_count_nxt = '0;
    end else if (emit_r && last_beat_r) begin
      frame_count_nxt = frame_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_count_r <= '0;
    end else begin
      frame_count_r <= frame_count_nxt;
    end
  end

  // ===========================================================================
  // Lane buffers
  // ===========================================================================
  logic             [BRD_LANES-1:0][LANE_BEAT_W-1:0] lane_bits_nxt;
  brd_coded_group_t                                  lane_write;

  // staircase word units alternate between the lanes
  always_comb begin
    lane_write = i_coded;
    if (staircase) begin
      for (int unsigned k = 0; k < BRD_GROUP_CODED_W * BRD_LANES; k++) begin
        lane_write[(k/UNIT_W)%BRD_LANES][UNIT_W*(k/STC_UNIT_W)+k%UNIT_W] =
            i_coded[k/BRD_GROUP_CODED_W][k%BRD_GROUP_CODED_W];
      end
    end
  end

  // The lanes read at the pointer of the next cycle without the stop, which
  // keeps the run input off their selects. After a stop that read is wrong
  // for one cycle, in which nothing is emitted.

  for (genvar lane = 0; lane < BRD_LANES; lane++) begin : g_lane
    yf_txfrm_lane #(
        .SLOTS (SLOTS),
        .UNIT_W(UNIT_W),
        .READ_W(LANE_BEAT_W)
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_write          (accept && i_run),
        .i_write_slot     (write_slot_r),
        .i_write_data     (lane_write[lane]),
        .i_read_slot_nxt  (read_pointer_step[POINTER_W-1:OFFSET_W]),
        .i_read_offset_nxt(read_pointer_step[OFFSET_W-1:0]),
        .o_read_data_nxt  (lane_bits_nxt[lane])
    );
  end

  // ===========================================================================
  // Pilots
  // ===========================================================================
  logic [PILOT_BITS_PER_BEAT-1:0] pilot_x;
  logic [PILOT_BITS_PER_BEAT-1:0] pilot_y;

  yf_txfrm_pilot u_pilot (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(!i_run || (emit_r && last_beat_r)),
      .i_advance(emit_r),
      .o_bits_x (pilot_x),
      .o_bits_y (pilot_y)
  );

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  logic  [DATA_PER_BEAT-1:0] data_nxt;
  logic  [DATA_PER_BEAT-1:0] data_r;
  logic  [DATA_PER_BEAT-1:0] brd_bits;
  logic  [DATA_PER_BEAT-1:0] stc_bits;
  logic  [        FAW_W-1:0] faw;
  logic  [    BRD_PAD_W-1:0] pad;
  beat_t                     line_bits;

  // In a gang the secondary sends the complement FAW and every braided pad
  // carries the frame counter, repeated.
  assign faw = (i_gang && i_secondary) ? FAW_SECONDARY : FAW;
  assign pad = i_gang ? {GANG_COUNT_COPIES{frame_count_nxt}} : '0;

  // Braided lanes swap on odd bit pairs, so each lane gets half of the sign
  // bits. Staircase FEC data follows the FAW directly.
  always_comb begin
    for (int d = 0; d < DATA_PER_BEAT; d++) begin
      brd_bits[d] = lane_bits_nxt[(d^(d/2))%2][d/2];
      stc_bits[d] = lane_bits_nxt[(d/UNIT_W)%BRD_LANES][UNIT_W*(d/STC_UNIT_W)+d%UNIT_W];
    end

    if (first_beat_nxt) begin
      brd_bits[FAW_W-1:0]             = faw;
      brd_bits[FEC_FIRST_BIT-1:FAW_W] = pad;
      for (int f = 0; f < BRD_FIRST_FEC_W; f++) begin
        brd_bits[FEC_FIRST_BIT+f] = lane_bits_nxt[(f^(f/2))%2][f/2];
      end

      stc_bits[FAW_W-1:0] = faw;
      for (int f = 0; f < STC_FIRST_FEC_W; f++) begin
        stc_bits[FAW_W+f] = lane_bits_nxt[(f/UNIT_W)%BRD_LANES][UNIT_W*(f/STC_UNIT_W)+f%UNIT_W];
      end
    end

    data_nxt = staircase_nxt ? stc_bits : brd_bits;
  end

  // The data of a beat is assembled in the cycle before and leaves from a
  // register, because an output has too little of the period left for the
  // ring read and the lane exchange. It is not reset, as it is sent only in
  // beats that follow a cycle out of reset.
  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  // data positions and pilot symbols
  always_comb begin
    line_bits = '0;

    for (int d = 0; d < DATA_PER_BEAT; d++) begin
      line_bits[LINE_QUARTER_W*(d/DATA_PER_QUARTER)+SYMBOL_W+(d%DATA_PER_QUARTER)] = data_r[d];
    end

    for (int q = 0; q < PILOTS_PER_BEAT; q++) begin
      line_bits[LINE_QUARTER_W*q+X_I_SIGN] = pilot_x[2*q];
      line_bits[LINE_QUARTER_W*q+X_Q_SIGN] = pilot_x[2*q+1];
      line_bits[LINE_QUARTER_W*q+Y_I_SIGN] = pilot_y[2*q];
      line_bits[LINE_QUARTER_W*q+Y_Q_SIGN] = pilot_y[2*q+1];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic  line_valid_nxt;
  logic  send_valid;
  logic  send_first;
  beat_t send_line;
  beat_t line_sent;

  assign line_valid_nxt = i_run && emit_r;

  // A gang takes the beat out before the injector and returns it after the
  // exchange with the partner, two cycles later.
  assign o_gang_valid = line_valid_nxt;
  assign o_gang_first = first_beat_r;
  assign o_gang_odd   = beat_r[0];
  assign o_gang_line  = line_bits;

  assign send_valid = gang_r ? i_gang_valid && i_run : line_valid_nxt;
  assign send_first = gang_r ? i_gang_first : first_beat_r;
  assign send_line  = gang_r ? i_gang_line : line_bits;

  yf_txfrm_inject u_inject (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_config    (i_inject),
      .i_beat      (send_valid),
      .i_first_beat(send_first),
      .i_line      (send_line),
      .o_line      (line_sent)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line_tx_valid <= 1'b0;
      o_line_tx_pilot <= '0;
      o_line_tx_data  <= '0;
    end else begin
      o_line_tx_valid <= send_valid;
      o_line_tx_pilot <= send_valid ? PILOT_MASK : '0;
      o_line_tx_data  <= send_valid ? line_sent : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (LANE_BEAT_W % UNIT_W != 0 || LANE_FIRST_W % UNIT_W != 0 ||
      BRD_GROUP_CODED_W % UNIT_W != 0) begin : g_units
    $error("yf_txfrm: lane takes are not whole units");
  end

  if (FIRST_UNITS + (BRD_FRAME_BEATS - 1) * BEAT_UNITS != BRD_GROUPS_PER_FRAME * GROUP_UNITS ||
      STC_FIRST_UNITS + (STC_FRAME_BEATS - 1) * BEAT_UNITS != STC_WORDS_PER_FRAME * GROUP_UNITS ||
      STC_FIRST_UNITS * STC_UNIT_W != STC_FIRST_FEC_W) begin : g_frame
    $error("yf_txfrm: frame does not hold a whole number of groups");
  end

  if (PILOT_BITS_PER_BEAT != 2 * PILOTS_PER_BEAT || LINE_QUARTER_W != PILOT_PERIOD * SYMBOL_W ||
      LINE_QUARTER_W != DATA_PER_QUARTER + SYMBOL_W) begin : g_line
    $error("yf_txfrm: beat layout does not match the pilot grid");
  end

  // coded stream handshake
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_mode, i_coded_valid}
  ))
  else $error("yf_txfrm: unknown run or coded valid");

  a_coded_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_run && i_coded_valid && !o_coded_ready |=>
      !i_run || (i_coded_valid && $stable(
      i_coded
  ) && $stable(
      i_coded_first
  )))
  else $error("yf_txfrm: coded group changed while stalled");

  a_mode_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_run
  ) && i_run |-> i_mode == mode_r)
  else $error("yf_txfrm: mode changed while running");

  a_gang_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_run
  ) && i_run |-> $stable(
      {i_gang, i_secondary}
  ))
  else $error("yf_txfrm: gang setting changed while running");

  a_first_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run && accept |-> (i_coded_first == (group_r == '0)))
  else $error("yf_txfrm: coded first flag off the frame grid");

  // buffer occupancy
  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_CAPACITY)
  else $error("yf_txfrm: lane buffer past its capacity");

  a_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && emit_r |-> level_r >= consume)
  else $error("yf_txfrm: lane buffer ran dry while running");

  a_level_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (level_r == LEVEL_CAPACITY) ||
      (POINTER_W'(level_r) == POINTER_W'({write_slot_r, OFFSET_W'(0)} - read_pointer_r)))
  else $error("yf_txfrm: buffer level disagrees with the pointers");

  // frame grid
  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r <= last_beat)
  else $error("yf_txfrm: beat count past the frame");

  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_r <= last_group)
  else $error("yf_txfrm: group count past the frame");

  a_beat_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (first_beat_r == (beat_r == '0)) && (last_beat_r == (beat_r == last_beat)))
  else $error("yf_txfrm: beat flags disagree with the beat count");

  a_frame_on_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run && emit_r && first_beat_r |-> read_pointer_r[OFFSET_W-1:0] == '0)
  else $error("yf_txfrm: frame does not start on a group boundary");

  // lane read pointer of the next beat
  for (genvar lane = 0; lane < BRD_LANES; lane++) begin : g_lane_check
    localparam int unsigned FINE_W = OFFSET_W / 2;

    a_lane_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emit_nxt |-> g_lane[lane].u_lane.read_select ==
        SLOTS'(1) << read_pointer_nxt[POINTER_W-1:OFFSET_W]
        && g_lane[lane].u_lane.coarse_select ==
        (2 ** (OFFSET_W - FINE_W))'(1) << read_pointer_nxt[OFFSET_W-1:FINE_W]
        && g_lane[lane].u_lane.fine_select == (2 ** FINE_W)'(1) << read_pointer_nxt[FINE_W-1:0])
    else $error("yf_txfrm: lane %0d read pointer differs from the framer", lane);
  end

  // line output
  a_line_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_line_tx_valid && i_run |=> o_line_tx_valid)
  else $error("yf_txfrm: line valid dropped while running");

  a_line_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_line_tx_valid)
  else $error("yf_txfrm: line valid after a stop");

  a_pilot_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_tx_pilot == (o_line_tx_valid ? PILOT_MASK : '0))
  else $error("yf_txfrm: pilot mask disagrees with line valid");

  a_data_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_line_tx_valid |-> o_line_tx_data == '0)
  else $error("yf_txfrm: line data while line valid is low");

  a_data_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_line_tx_data == '0)
  else $error("yf_txfrm: line data after a reset cycle");
`endif

endmodule
