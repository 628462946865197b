// =============================================================================
// yf_brd_enc.sv : braided encoder, two lanes of eBCH(256,239)
// =============================================================================

module yf_brd_enc
  import yf_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_run,
    input  logic             i_info_valid,
    output logic             o_info_ready,
    input  brd_info_group_t  i_info,
    input  logic             i_info_first,
    output logic             o_coded_valid,
    input  logic             i_coded_ready,
    output brd_coded_group_t o_coded,
    output logic             o_coded_first
);

  localparam int unsigned GROUP_W = $clog2(BRD_GROUPS_PER_ROW);

  // ===========================================================================
  // Input stage
  // ===========================================================================
  logic                            info_valid_r;
  logic                            info_valid_nxt;
  brd_info_group_t                 info_r;
  logic                            info_first_r;
  logic            [  GROUP_W-1:0] group_r;
  logic                            info_take;
  logic                            advance;
  logic                            spare_valid_r;
  logic            [BRD_LANES-1:0] lane_spare_r;
  logic            [BRD_LANES-1:0] lane_advance;

  // The input stage moves on whenever the spare register is free, so ready
  // depends on registers only.
  assign o_info_ready = i_run && (!info_valid_r || !spare_valid_r);
  assign info_take    = i_info_valid && o_info_ready;
  assign advance      = info_valid_r && !spare_valid_r;
  assign lane_advance = {BRD_LANES{info_valid_r}} & ~lane_spare_r;

  always_comb begin
    info_valid_nxt = info_valid_r;
    if (info_take) begin
      info_valid_nxt = 1'b1;
    end else if (advance) begin
      info_valid_nxt = 1'b0;
    end
  end

  // group_r is the position in its block row of the group in this stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      info_valid_r <= 1'b0;
      group_r      <= '0;
    end else begin
      info_valid_r <= info_valid_nxt;
      if (advance) begin
        group_r <= group_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_take) begin
      info_r       <= i_info;
      info_first_r <= i_info_first;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  brd_coded_group_t coded;

  for (genvar lane = 0; lane < BRD_LANES; lane++) begin : g_lane
    yf_brd_enc_lane #(
        .GROUP_W(GROUP_W)
    ) u_lane (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (!i_run),
        .i_info   (info_r[lane]),
        .i_group  (group_r),
        .i_advance(lane_advance[lane]),
        .o_coded  (coded[lane])
    );
  end

  // ===========================================================================
  // Output stage and spare
  // ===========================================================================
  // The spare catches the group that advances while the output is held, and
  // its valid closes the input stage one cycle later. Every lane has its own
  // copy of the spare valid, because the advance it gives reaches every
  // accumulator bit of the lane.
  logic             out_valid_r;
  logic             out_free;
  logic             out_load;
  brd_coded_group_t out_r;
  logic             out_first_r;
  brd_coded_group_t spare_r;
  logic             spare_first_r;

  assign out_free = !out_valid_r || i_coded_ready;
  assign out_load = out_free && (spare_valid_r || advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
      lane_spare_r  <= '0;
    end else begin
      if (out_free) begin
        out_valid_r   <= spare_valid_r || advance;
        spare_valid_r <= 1'b0;
        lane_spare_r  <= '0;
      end else if (advance) begin
        spare_valid_r <= 1'b1;
        lane_spare_r  <= '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r       <= spare_valid_r ? spare_r : coded;
      out_first_r <= spare_valid_r ? spare_first_r : info_first_r;
    end
    if (!out_free && advance) begin
      spare_r       <= coded;
      spare_first_r <= info_first_r;
    end
  end

  assign o_coded_valid = out_valid_r;
  assign o_coded       = out_r;
  assign o_coded_first = out_first_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int unsigned FRAME_COUNT_W = $clog2(BRD_GROUPS_PER_FRAME + 1);
  localparam int unsigned PAIR_COUNT_W = $clog2(BRD_GROUPS_PER_ROW * 2);
  localparam logic [FRAME_COUNT_W-1:0] FRAME_GROUPS = FRAME_COUNT_W'(BRD_GROUPS_PER_FRAME);

  logic                     coded_take;
  logic [ PAIR_COUNT_W-1:0] in_count_r;
  logic [              1:0] in_flight_r;
  logic                     seen_first_r;
  logic [FRAME_COUNT_W-1:0] frame_count_r;

  assign coded_take = o_coded_valid && i_coded_ready;

  // groups accepted, groups inside and groups since the last first flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      in_count_r    <= '0;
      in_flight_r   <= '0;
      seen_first_r  <= 1'b0;
      frame_count_r <= '0;
    end else begin
      if (info_take) begin
        in_count_r <= in_count_r + 1'b1;
      end
      if (info_take && !coded_take) begin
        in_flight_r <= in_flight_r + 1'b1;
      end else if (coded_take && !info_take) begin
        in_flight_r <= in_flight_r - 1'b1;
      end
      if (coded_take) begin
        seen_first_r  <= seen_first_r || o_coded_first;
        frame_count_r <= o_coded_first ? FRAME_COUNT_W'(1) : frame_count_r + 1'b1;
      end
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_info_valid, i_coded_ready, o_info_ready, o_coded_valid}
  ))
  else $error("yf_brd_enc: unknown handshake signal");

  a_info_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_rst_n && i_run && i_info_valid && !o_info_ready |=> i_info_valid && $stable(
      i_info
  ) && $stable(
      i_info_first
  ))
  else $error("yf_brd_enc: information group changed while held");

  a_coded_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_rst_n && i_run && o_coded_valid && !i_coded_ready |=> o_coded_valid && $stable(
      o_coded
  ) && $stable(
      o_coded_first
  ))
  else $error("yf_brd_enc: coded group changed while held");

  a_coded_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coded_valid |-> !$isunknown(
      {o_coded, o_coded_first}
  ))
  else $error("yf_brd_enc: unknown coded group");

  a_no_input_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> !o_info_ready)
  else $error("yf_brd_enc: ready while not running");

  a_no_output_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_coded_valid)
  else $error("yf_brd_enc: coded group while not running");

  a_spare_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r)
  else $error("yf_brd_enc: spare holds a group ahead of the output");

  a_lane_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_spare_r == {BRD_LANES{spare_valid_r}})
  else $error("yf_brd_enc: lane copies of the spare valid disagree");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      in_flight_r == 2'(info_valid_r) + 2'(out_valid_r) + 2'(spare_valid_r))
  else $error("yf_brd_enc: groups lost or duplicated inside");

  a_group_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      info_valid_r |-> group_r == GROUP_W'(in_count_r - 1'b1))
  else $error("yf_brd_enc: group position out of step with accepted groups");

  // frames start on a block pair
  a_first_on_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      info_take && i_info_first |-> in_count_r == '0)
  else $error("yf_brd_enc: first flag off a block pair boundary");

  a_first_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      coded_take && seen_first_r |-> o_coded_first == (frame_count_r == FRAME_GROUPS))
  else $error("yf_brd_enc: first flag not 1152 groups after the previous one");
`endif

endmodule
