// =============================================================================
// yf_axis_source.sv : AXI4-Stream host source with random gaps
// =============================================================================

module yf_axis_source
  import yf_pkg::*;
  import yf_tb_pkg::*;
#(
    parameter int unsigned INSTANCE = 1,
    parameter int unsigned HALVES   = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  longint                     i_cycle,
    input  int                         i_segment,
    output logic                       o_tvalid,
    input  logic                       i_tready,
    output logic [HALVES*BEAT_W-1:0]   o_tdata
);

  // ===========================================================================
  // Controls set by the test
  // ===========================================================================
  bit          enable;
  int unsigned gap_percent;
  int unsigned gap_max;
  int          beat_limit;
  // With gap_when_full set, idle cycles come from a budget of gap_max that
  // refills whenever ready is seen low after a transfer of the current run.
  // A full buffer holds at least four beats, so the budget alone can never
  // empty it. The test clears run_started at every start.
  bit          gap_when_full;
  bit          run_started;
  // While suppress_gaps is set, no idle cycle is taken and nothing is drawn
  // for one. Set it with a nonblocking write, so that the offer at the edge
  // of the write does not depend on the order of the processes.
  bit          suppress_gaps;

  int unsigned offered;
  int unsigned accepted;
  int unsigned stall_cycles;
  int unsigned valid_cycles;

  int          files   [HALVES];
  logic        holding;
  int unsigned gap_run;
  int unsigned gap_budget;
  bit          armed;
  int unsigned random_state = bfm_seed(INSTANCE);

  // Valid is dropped while the reset is low, as the protocol asks of a master.
  assign o_tvalid = holding & i_rst_n;

  initial begin
    string path;
    int unsigned value;
    enable = 1'b0;
    gap_percent = 10;
    gap_max = 2;
    beat_limit = -1;
    gap_when_full = 1'b0;
    run_started = 1'b0;
    suppress_gaps = 1'b0;
    offered = 0;
    accepted = 0;
    stall_cycles = 0;
    valid_cycles = 0;
    holding = 1'b0;
    gap_run = 0;
    gap_budget = 0;
    armed = 1'b0;
    if ($value$plusargs("TX_GAP_PCT=%d", value)) gap_percent = value;
    if ($value$plusargs("TX_GAP_MAX=%d", value)) gap_max = value;
    if ($value$plusargs("TX_GAP_FULL=%d", value)) gap_when_full = value != 0;
    if (!$value$plusargs("HOST_FILE=%s", path)) path = "host.hex";
    for (int half = 0; half < HALVES; half++) begin
      files[half] = $fopen(suffixed(path, half_suffix(HALVES, half)), "w");
      if (files[half] == 0) $fatal(1, "cannot open %s", suffixed(path, half_suffix(HALVES, half)));
    end
  end

  function automatic int unsigned draw();
    random_state = bfm_next(random_state);
    return random_state;
  endfunction

  function automatic logic [HALVES*BEAT_W-1:0] random_beat();
    logic [HALVES*BEAT_W-1:0] beat;
    for (int word = 0; word < HALVES * BEAT_W / 32; word++) beat[32*word+:32] = draw();
    return beat;
  endfunction

  function automatic bit take_gap();
    if (suppress_gaps || (gap_when_full && gap_budget == 0)) return 1'b0;
    if (gap_run < gap_max && (draw() % 100) < gap_percent) begin
      gap_run++;
      if (gap_when_full) gap_budget--;
      return 1'b1;
    end
    gap_run = 0;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Transfers and the next offer
  // ===========================================================================
  always @(posedge i_clk) begin
    bit transfer;
    transfer = o_tvalid && i_tready;
    if (o_tvalid) valid_cycles <= valid_cycles + 1;

    if (transfer) begin
      for (int half = 0; half < HALVES; half++)
        $fdisplay(files[half], "%0d %0d %h", i_segment, i_cycle, o_tdata[half*BEAT_W+:BEAT_W]);
      accepted <= accepted + 1;
      run_started <= 1'b1;
    end else if (o_tvalid) begin
      stall_cycles <= stall_cycles + 1;
      if (run_started) gap_budget <= gap_max;
    end

    if (transfer || !holding) begin
      if (enable && (beat_limit < 0 || offered < beat_limit) && !take_gap()) begin
        holding <= 1'b1;
        o_tdata <= random_beat();
        offered <= offered + 1;
      end else begin
        holding <= 1'b0;
      end
    end
  end

  always @(posedge i_clk) armed <= 1'b1;

  final foreach (files[half]) $fclose(files[half]);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tvalid && !i_tready |=> o_tvalid)
  else
    check(1'b0, $sformatf("host source dropped valid before the transfer in cycle %0d", i_cycle));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tvalid && !i_tready |=> $stable(
      o_tdata
  ))
  else check(1'b0, $sformatf("host source changed data before the transfer in cycle %0d", i_cycle));

  a_ready_known :
  assert property (@(posedge i_clk) armed |-> !$isunknown(i_tready))
  else check(1'b0, $sformatf("o_tx_tready is unknown in cycle %0d", i_cycle));

  a_ready_in_reset :
  assert property (@(posedge i_clk) armed && !i_rst_n |-> !i_tready)
  else check(1'b0, $sformatf("o_tx_tready high while i_rst_n is low in cycle %0d", i_cycle));

endmodule
