// =============================================================================
// yf_regs_alarm.sv : signal degrade and signal fail alarms
// =============================================================================

module yf_regs_alarm
  import yf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_restart,

    // settings, the interval taken with the write that changes it
    input logic [ALARM_INTERVAL_W-1:0] i_interval,
    input logic [  SD_THRESHOLD_W-1:0] i_sd_set,
    input logic [  SD_THRESHOLD_W-1:0] i_sd_clear,
    input logic [  SF_THRESHOLD_W-1:0] i_sf_set,

    // receive events
    input logic                        i_count_valid,
    input logic [STC_TILE_COUNT_W-1:0] i_count_ones,
    input logic [STC_TILE_COUNT_W-1:0] i_count_zeros,
    input logic                        i_failed_beat,
    input logic                        i_locked,
    input logic                        i_los,

    output logic o_sd,
    output logic o_sf,
    output logic o_sd_event,
    output logic o_sf_event
);

  localparam int unsigned CORRECTED_W = STC_TILE_COUNT_W + 1;

  // ===========================================================================
  // Registered events
  // ===========================================================================
  logic [CORRECTED_W-1:0] corrected_r;
  logic                   failed_r;
  logic                   bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_r <= '0;
      failed_r    <= 1'b0;
      bad_r       <= 1'b0;
    end else begin
      corrected_r <= i_count_valid ? CORRECTED_W'(i_count_ones) + CORRECTED_W'(i_count_zeros) : '0;
      failed_r    <= i_failed_beat;
      bad_r       <= !i_locked || i_los;
    end
  end

  // ===========================================================================
  // Interval
  // ===========================================================================
  // A CYCLES value of 0 loads all ones, an interval of 2^24 cycles.
  logic [ALARM_INTERVAL_W-1:0] remaining_r;
  logic [ALARM_INTERVAL_W-1:0] remaining_nxt;
  logic                        interval_end;

  assign interval_end = i_run && !i_restart && (remaining_r == '0);

  always_comb begin
    remaining_nxt = remaining_r - 1'b1;
    if (!i_run || i_restart || interval_end) begin
      remaining_nxt = i_interval - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= '0;
    end else begin
      remaining_r <= remaining_nxt;
    end
  end

  // ===========================================================================
  // Interval counts
  // ===========================================================================
  logic [SD_THRESHOLD_W-1:0] corrected_sum;
  logic [SF_THRESHOLD_W-1:0] failed_sum;
  logic                      bad_sum;
  logic [SD_THRESHOLD_W-1:0] corrected_acc_r;
  logic [SF_THRESHOLD_W-1:0] failed_acc_r;
  logic                      bad_acc_r;
  logic [SD_THRESHOLD_W-1:0] corrected_closed_r;
  logic [SF_THRESHOLD_W-1:0] failed_closed_r;
  logic                      bad_closed_r;
  logic                      decide_r;

  // saturating sums with this cycle's events
  always_comb begin
    logic [SD_THRESHOLD_W:0] corrected_wide;
    logic [SF_THRESHOLD_W:0] failed_wide;

    corrected_wide = {1'b0, corrected_acc_r} + (SD_THRESHOLD_W + 1)'(corrected_r);
    failed_wide    = {1'b0, failed_acc_r} + (SF_THRESHOLD_W + 1)'(failed_r);
    corrected_sum  = corrected_wide[SD_THRESHOLD_W] ? '1 : corrected_wide[SD_THRESHOLD_W-1:0];
    failed_sum     = failed_wide[SF_THRESHOLD_W] ? '1 : failed_wide[SF_THRESHOLD_W-1:0];
    bad_sum        = bad_acc_r || bad_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_acc_r    <= '0;
      failed_acc_r       <= '0;
      bad_acc_r          <= 1'b0;
      corrected_closed_r <= '0;
      failed_closed_r    <= '0;
      bad_closed_r       <= 1'b0;
      decide_r           <= 1'b0;
    end else begin
      decide_r <= interval_end;
      if (!i_run || i_restart || interval_end) begin
        corrected_acc_r <= '0;
        failed_acc_r    <= '0;
        bad_acc_r       <= 1'b0;
      end else begin
        corrected_acc_r <= corrected_sum;
        failed_acc_r    <= failed_sum;
        bad_acc_r       <= bad_sum;
      end
      if (interval_end) begin
        corrected_closed_r <= corrected_sum;
        failed_closed_r    <= failed_sum;
        bad_closed_r       <= bad_sum;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  logic sd_r;
  logic sd_nxt;
  logic sf_r;
  logic sf_nxt;

  // An interval that raises SF says nothing about the line, so SD keeps its
  // state through it.
  always_comb begin
    sd_nxt = sd_r;
    sf_nxt = sf_r;
    if (decide_r) begin
      sf_nxt = bad_closed_r || (failed_closed_r > i_sf_set);
      if (!sf_nxt && corrected_closed_r > i_sd_set) begin
        sd_nxt = 1'b1;
      end else if (!sf_nxt && corrected_closed_r <= i_sd_clear) begin
        sd_nxt = 1'b0;
      end
    end
    if (!i_run) begin
      sd_nxt = 1'b0;
      sf_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sd_r <= 1'b0;
      sf_r <= 1'b0;
    end else begin
      sd_r <= sd_nxt;
      sf_r <= sf_nxt;
    end
  end

  assign o_sd       = sd_r;
  assign o_sf       = sf_r;
  assign o_sd_event = i_run && (sd_nxt != sd_r);
  assign o_sf_event = i_run && (sf_nxt != sf_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_restart, i_count_valid, i_failed_beat, i_locked, i_los}
  ))
  else $error("yf_regs_alarm: unknown control or event");

  a_clear_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sd && !o_sf)
  else $error("yf_regs_alarm: alarm raised after a reset cycle");

  a_idle_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_run |=> !o_sd && !o_sf)
  else $error("yf_regs_alarm: alarm raised while the receive direction is stopped");

  a_change_only_on_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sd_event || o_sf_event) |-> decide_r && i_run)
  else $error("yf_regs_alarm: alarm changed outside a decision");

  a_sd_held_through_sf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_r && sf_nxt && i_run |-> sd_nxt == sd_r)
  else $error("yf_regs_alarm: SD changed by an interval that raised SF");

  a_outage_raises_sf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_r && bad_closed_r && i_run |-> sf_nxt)
  else $error("yf_regs_alarm: interval with unlocked time or LOS left SF clear");
`endif

endmodule
