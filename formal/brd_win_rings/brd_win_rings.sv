// =============================================================================
// brd_win_rings.sv : proof harness for the braided window ring positions
// =============================================================================

module brd_win_rings
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input logic clk,
    input logic rst_n_in,
    input logic beat,
    input logic beat_first,
    input logic flush
);

  // ===========================================================================
  // Reset in the first cycle, then free
  // ===========================================================================
  // The proof starts from this value, so the flag keeps its initializer.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && rst_n_in;

  // ===========================================================================
  // Window control under test
  // ===========================================================================
  // The properties sit inside the control, so its outputs stay open here.
  /* verilator lint_off UNUSEDSIGNAL */
  win_ctrl_t ctrl;
  logic      egress_first;
  logic      egress_early;
  /* verilator lint_on UNUSEDSIGNAL */

  yf_brd_win_ctrl u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_beat        (beat),
      .i_beat_first  (beat_first),
      .i_flush       (flush),
      .o_ctrl        (ctrl),
      .o_egress_first(egress_first),
      .o_egress_early(egress_early)
  );

  // The realignment keeps the input rules that a_flush_alone and
  // a_first_at_row_start check. Beats, gaps, flushes and frame starts are
  // otherwise free, so every slot pattern of 4 and 5 beats is covered.
  always_comb begin
    assume (!flush || !beat);
    assume (!(beat && beat_first) || u_dut.fill_r == '0);
  end

  // ===========================================================================
  // History lead of every ring
  // ===========================================================================
  // Each lead counts down from its offset plus one as its time base starts
  // slots, so the history flag follows the slot count exactly. These
  // invariants let the induction step see the leads behind the flags.
  function automatic logic lead_matches(logic [7:0] lead, logic [7:0] slots, int unsigned offset);
    return (slots > 8'(offset)) ? (lead == '0) : (lead == 8'(offset + 1) - slots);
  endfunction

  for (genvar t = 1; t <= WIN_STAGES; t++) begin : g_read
    a_back_lead :
    assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
        8'(u_dut.g_read[t].u_back.lead_r), u_dut.read_slots_r, back_offset(t)
    ));

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      a_front_lead :
      assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
          8'(u_dut.g_read[t].g_column[c].u_front.lead_r), u_dut.read_slots_r, front_offset(t, c)
      ));
    end
  end

  for (genvar t = 1; t <= SOFT_STAGES; t++) begin : g_soft
    a_back_lead :
    assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
        8'(u_dut.g_soft[t].u_back.lead_r), u_dut.soft_slots_r, back_offset(t)
    ));

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      a_front_lead :
      assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
          8'(u_dut.g_soft[t].g_column[c].u_front.lead_r), u_dut.soft_slots_r, front_offset(t, c)
      ));
    end
  end

  for (genvar h = 0; h < WIN_HARD_STAGES; h++) begin : g_hard
    localparam int unsigned STAGE = SOFT_STAGES + 1 + h;

    a_back_lead :
    assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
        8'(u_dut.g_hard[h].u_back.lead_r), u_dut.hard_slots_r, back_offset(STAGE)
    ));

    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
      if (STAGE == WIN_STAGES) begin : g_final
        a_front_lead :
        assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
            8'(u_dut.g_hard[h].g_column[c].g_final.u_front.lead_r),
            u_dut.hard_slots_r,
            front_offset(
                STAGE, c)
        ));
      end else begin : g_hard_ring
        a_front_lead :
        assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
            8'(u_dut.g_hard[h].g_column[c].g_hard_ring.u_front.lead_r),
            u_dut.hard_slots_r,
            front_offset(
                STAGE, c)
        ));
      end
    end
  end

  a_egress_lead :
  assert property (@(posedge clk) disable iff (!rst_n) lead_matches(
      8'(u_dut.u_egress.lead_r), u_dut.egress_slots_r, WIN_EGRESS_LAG
  ) && lead_matches(
      8'(u_dut.u_early.lead_r), u_dut.egress_slots_r, WIN_EGRESS_LAG + BRD_HISTORY_ROWS
  ));

endmodule
