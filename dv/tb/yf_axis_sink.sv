// =============================================================================
// yf_axis_sink.sv : AXI4-Stream host sink with random backpressure
// =============================================================================

module yf_axis_sink
  import yf_pkg::*;
  import yf_tb_pkg::*;
#(
    parameter int unsigned INSTANCE = 2,
    parameter int unsigned HALVES   = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  longint                   i_cycle,
    input  int                       i_segment,
    input  logic                     i_tvalid,
    output logic                     o_tready,
    input  logic [HALVES*BEAT_W-1:0] i_tdata,
    input  logic [HALVES-1:0]        i_tuser
);

  // ===========================================================================
  // Controls set by the test
  // ===========================================================================
  int unsigned ready_percent;
  // A stop of the receive direction empties the output FIFO, so valid may
  // fall without a transfer while the test allows it.
  bit          drop_allowed;

  int unsigned received;
  int unsigned flagged;
  int unsigned stall_cycles;

  int          files   [HALVES];
  bit          armed;
  int unsigned random_state = bfm_seed(INSTANCE);

  initial begin
    string path;
    ready_percent = 100;
    drop_allowed = 1'b0;
    received = 0;
    flagged = 0;
    stall_cycles = 0;
    armed = 1'b0;
    o_tready = 1'b0;
    void'($value$plusargs("RX_READY_PCT=%d", ready_percent));
    if (!$value$plusargs("HOST_RX_FILE=%s", path)) path = "host_rx.hex";
    for (int half = 0; half < HALVES; half++) begin
      files[half] = $fopen(suffixed(path, half_suffix(HALVES, half)), "w");
      if (files[half] == 0) $fatal(1, "cannot open %s", suffixed(path, half_suffix(HALVES, half)));
    end
  end

  function automatic int unsigned draw();
    random_state = bfm_next(random_state);
    return random_state;
  endfunction

  // Ready changes on the falling edge, so the DUT samples it without a race.
  // Nothing is drawn before the first rising edge, because a four-state
  // simulator sees the clock start from X as a falling edge and Verilator
  // does not, which would shift the pattern by one cycle.
  always @(negedge i_clk) begin
    if (armed) o_tready <= (draw() % 100) < ready_percent;
  end

  // ===========================================================================
  // Capture
  // ===========================================================================
  always @(posedge i_clk) begin
    armed <= 1'b1;
    if (armed && i_rst_n && i_tvalid === 1'b1) begin
      if (o_tready) begin
        for (int half = 0; half < HALVES; half++)
          $fdisplay(files[half], "%0d %0d %b %h", i_segment, i_cycle, i_tuser[half],
                    i_tdata[half*BEAT_W+:BEAT_W]);
        received <= received + 1;
        if (|i_tuser) flagged <= flagged + 1;
      end else begin
        stall_cycles <= stall_cycles + 1;
      end
    end
  end

  final foreach (files[half]) $fclose(files[half]);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_valid_known :
  assert property (@(posedge i_clk) armed && i_rst_n |-> !$isunknown(i_tvalid))
  else check(1'b0, $sformatf("o_rx_tvalid is unknown in cycle %0d", i_cycle));

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop_allowed)
    i_rst_n && !drop_allowed && i_tvalid && !o_tready |=> i_tvalid)
  else check(1'b0, $sformatf("o_rx_tvalid dropped before the transfer in cycle %0d", i_cycle));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop_allowed)
    i_rst_n && !drop_allowed && i_tvalid && !o_tready |=> $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ))
  else
    check(1'b0, $sformatf("o_rx_tdata or tuser changed before the transfer in cycle %0d", i_cycle));

  a_data_known :
  assert property (@(posedge i_clk) armed && i_rst_n && i_tvalid |-> !$isunknown(
      {i_tdata, i_tuser}
  ))
  else check(1'b0, $sformatf("unknown o_rx_tdata or o_rx_tuser in cycle %0d", i_cycle));

endmodule
