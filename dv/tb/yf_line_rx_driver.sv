// =============================================================================
// yf_line_rx_driver.sv : line RX LLR replay with gaps, slips and outages
// =============================================================================

module yf_line_rx_driver
  import yf_pkg::*;
  import yf_tb_pkg::*;
#(
    parameter int unsigned INSTANCE = 3
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  longint    i_cycle,
    output logic      o_valid,
    output llr_beat_t o_llr
);

  typedef enum int {
    OUTAGE_NONE   = 0,
    OUTAGE_ZERO   = 1,
    OUTAGE_RANDOM = 2,
    OUTAGE_VALID  = 3
  } outage_e;

  // ===========================================================================
  // Controls set by the test
  // ===========================================================================
  bit          enable;
  int unsigned gap_percent;
  int unsigned gap_max;
  int unsigned outage_kind;
  int unsigned outage_beat;
  int unsigned outage_length;
  // From beat slip_beat on, every beat is delayed by slip_amount LLRs (1 to
  // 1023), so the line repeats the last slip_amount LLRs once.
  int unsigned slip_beat;
  int unsigned slip_amount;

  int unsigned beats_read;
  int unsigned beats_driven;
  bit          done;

  int          source;
  int          log_file;
  llr_beat_t   current;
  llr_beat_t   previous;
  int unsigned gap_run;
  int unsigned idle_left;
  int unsigned random_state = bfm_seed(INSTANCE);
  bit          armed;

  initial begin
    enable = 1'b0;
    gap_percent = 0;
    gap_max = 3;
    outage_kind = OUTAGE_NONE;
    outage_beat = 0;
    outage_length = 0;
    slip_beat = 0;
    slip_amount = 0;
    beats_read = 0;
    beats_driven = 0;
    done = 1'b0;
    previous = '0;
    gap_run = 0;
    idle_left = 0;
    o_valid = 1'b0;
    o_llr = '0;
    source = 0;
    log_file = 0;
    void'($value$plusargs("RX_GAP_PCT=%d", gap_percent));
    void'($value$plusargs("RX_GAP_MAX=%d", gap_max));
    void'($value$plusargs("RX_OUTAGE=%d", outage_kind));
    void'($value$plusargs("RX_OUTAGE_BEAT=%d", outage_beat));
    void'($value$plusargs("RX_OUTAGE_LENGTH=%d", outage_length));
    void'($value$plusargs("RX_SLIP_BEAT=%d", slip_beat));
    void'($value$plusargs("RX_SLIP=%d", slip_amount));
  end

  // The files are opened only by a receive test, so the other tests need none.
  // A paired testbench names both files itself.
  task automatic open_files(input string source_path = "", input string log_path = "");
    string path;
    path = source_path;
    if (path == "" && !$value$plusargs("LINE_RX_FILE=%s", path)) path = "line_llr.hex";
    source = $fopen(path, "r");
    if (source == 0) $fatal(1, "cannot open %s", path);
    path = log_path;
    if (path == "" && !$value$plusargs("LINE_RX_LOG=%s", path)) path = "line_rx.log";
    log_file = $fopen(path, "w");
    if (log_file == 0) $fatal(1, "cannot open %s", path);
  endtask

  function automatic int unsigned draw();
    random_state = bfm_next(random_state);
    return random_state;
  endfunction

  function automatic llr_beat_t random_llrs();
    llr_beat_t value;
    for (int word = 0; word < $bits(llr_beat_t) / 32; word++) value[32*word+:32] = draw();
    return value;
  endfunction

  function automatic bit take_gap();
    if (gap_run < gap_max && (draw() % 100) < gap_percent) begin
      gap_run++;
      return 1'b1;
    end
    gap_run = 0;
    return 1'b0;
  endfunction

  function automatic llr_beat_t slipped(input llr_beat_t now_beat, input llr_beat_t last_beat);
    logic [2*$bits(llr_beat_t)-1:0] both;
    both = {now_beat, last_beat};
    return llr_beat_t'(both >> (LLR_W * (BEAT_W - slip_amount)));
  endfunction

  // ===========================================================================
  // Replay
  // ===========================================================================
  // Inputs change on the falling edge, so the DUT samples them without a race.
  // Nothing is drawn before the first rising edge (see yf_axis_sink).
  always @(posedge i_clk) armed <= 1'b1;

  always @(negedge i_clk) begin
    llr_beat_t next;
    int        items;
    o_valid <= 1'b0;
    o_llr   <= armed ? random_llrs() : '0;
    if (enable && source != 0 && !done && i_rst_n) begin
      if (outage_kind == OUTAGE_VALID && beats_read == outage_beat && outage_length > 0 &&
          idle_left == 0 && beats_driven == beats_read) begin
        idle_left = outage_length;
        outage_length = 0;
      end
      if (idle_left > 0) begin
        idle_left--;
      end else if (!take_gap()) begin
        items = $fscanf(source, "%h\n", next);
        if (items != 1) begin
          done = 1'b1;
        end else begin
          current = next;
          if (slip_amount != 0 && beats_read >= slip_beat) next = slipped(current, previous);
          previous = current;
          if (beats_read >= outage_beat && beats_read < outage_beat + outage_length) begin
            if (outage_kind == OUTAGE_ZERO) next = '0;
            if (outage_kind == OUTAGE_RANDOM) next = random_llrs();
          end
          beats_read++;
          beats_driven++;
          o_valid <= 1'b1;
          o_llr   <= next;
          $fdisplay(log_file, "%0d %h", i_cycle, next);
        end
      end
    end
  end

  final begin
    if (source != 0) $fclose(source);
    if (log_file != 0) $fclose(log_file);
  end

endmodule
