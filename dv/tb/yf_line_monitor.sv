// =============================================================================
// yf_line_monitor.sv : TX line capture and valid continuity
// =============================================================================

module yf_line_monitor
  import yf_pkg::*;
  import yf_tb_pkg::*;
#(
    parameter string FILE_SUFFIX = ""
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input longint       i_cycle,
    input int           i_segment,
    input logic         i_valid,
    input beat_t        i_data,
    input symbol_mask_t i_pilot
);

  // ===========================================================================
  // Controls set by the test
  // ===========================================================================
  // A fall of valid is an error unless the test has announced a stop.
  bit          stop_allowed;
  // cycle of the first cycle in which the transmit direction runs
  longint      start_cycle;

  int unsigned segment_beats;
  longint      first_valid_cycle;
  int          last_segment;
  int unsigned falls;

  int          file;
  logic        valid_q;
  logic        rst_n_q;
  bit          armed;

  initial begin
    string path;
    stop_allowed = 1'b0;
    start_cycle = -1;
    segment_beats = 0;
    first_valid_cycle = -1;
    last_segment = -1;
    falls = 0;
    valid_q = 1'b0;
    rst_n_q = 1'b0;
    armed = 1'b0;
    if (!$value$plusargs("LINE_FILE=%s", path)) path = "line.hex";
    path = suffixed(path, FILE_SUFFIX);
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot open %s", path);
  end

  // ===========================================================================
  // Capture
  // ===========================================================================
  always @(posedge i_clk) rst_n_q <= i_rst_n;

  always @(posedge i_clk) begin
    int unsigned beats;
    longint      first;

    armed <= 1'b1;
    if (armed) valid_q <= i_valid;

    beats = i_segment == last_segment ? segment_beats : 0;
    first = i_segment == last_segment ? first_valid_cycle : -1;

    if (armed && i_valid === 1'b1) begin
      $fdisplay(file, "%0d %0d %h %h", i_segment, i_cycle, i_data, i_pilot);
      beats++;
      if (first < 0) begin
        first = i_cycle;
        $display("line valid rose in cycle %0d, %0d cycles after the start", i_cycle,
                 i_cycle - start_cycle);
        check(start_cycle >= 0 && i_cycle - start_cycle <= 16, $sformatf(
              "o_line_tx_valid rose %0d cycles after the start", i_cycle - start_cycle));
      end
    end

    last_segment      <= i_segment;
    segment_beats     <= beats;
    first_valid_cycle <= first;

    if (armed && valid_q === 1'b1 && i_valid !== 1'b1) begin
      falls <= falls + 1;
      check(stop_allowed, $sformatf("o_line_tx_valid fell in cycle %0d without a stop", i_cycle));
    end
  end

  final $fclose(file);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_valid_known :
  assert property (@(posedge i_clk) armed |-> !$isunknown(i_valid))
  else check(1'b0, $sformatf("o_line_tx_valid is unknown in cycle %0d", i_cycle));

  a_pilot_mask :
  assert property (@(posedge i_clk) armed && i_valid |-> i_pilot == PILOT_MASK)
  else
    check(1'b0, $sformatf(
          "o_line_tx_pilot is not the pilot mask in a valid beat in cycle %0d", i_cycle));

  a_pilot_idle :
  assert property (@(posedge i_clk) armed && !i_valid |-> i_pilot == '0)
  else
    check(1'b0, $sformatf(
          "o_line_tx_pilot is not zero while o_line_tx_valid is low in cycle %0d", i_cycle));

  a_data_idle :
  assert property (@(posedge i_clk) armed && !i_valid |-> i_data == '0)
  else
    check(1'b0, $sformatf(
          "o_line_tx_data is not zero while o_line_tx_valid is low in cycle %0d", i_cycle));

  // valid is a register, so it may still be high in the first reset cycle
  a_idle_in_reset :
  assert property (@(posedge i_clk) armed && !i_rst_n && !rst_n_q |-> !i_valid)
  else check(1'b0, $sformatf("o_line_tx_valid high in reset in cycle %0d", i_cycle));

  a_data_known :
  assert property (@(posedge i_clk) armed && i_valid |-> !$isunknown(i_data))
  else
    check(1'b0, $sformatf("o_line_tx_data has unknown bits in a valid beat in cycle %0d", i_cycle));

endmodule
