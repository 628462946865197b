// =============================================================================
// tb_yf_gang.sv : pair state, runs and exchanges of two yf_gang
// =============================================================================

module tb_yf_gang;
  import yf_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned A = 0;
  localparam int unsigned B = 1;
  localparam int unsigned HISTORY = 5;
  localparam int unsigned LINE_QUARTER_W = BEAT_W / PILOTS_PER_BEAT;

  // The stand-in framer starts a few cycles after its run and has short
  // frames of an even length, so first beats come often.
  localparam int unsigned TX_START = 3;
  localparam int unsigned TX_FRAME_BEATS = 6;
  localparam int unsigned LLR_BITS = $bits(brd_lane_llr_t);
  localparam int unsigned LLR_WORDS = LLR_BITS / 32;

  // ===========================================================================
  // Clock, resets and the two halves
  // ===========================================================================
  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned cycles = 6000;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  logic          [HALVES-1:0]                   rst_n = '0;
  logic          [HALVES-1:0]                   access = '0;
  logic          [HALVES-1:0]                   pwrite = '0;
  logic          [HALVES-1:0][  APB_ADDR_W-1:0] paddr = '{default: GANG_BASE};
  logic          [HALVES-1:0][  APB_DATA_W-1:0] pwdata = '0;
  logic          [HALVES-1:0][  APB_DATA_W-1:0] prdata;
  logic          [HALVES-1:0]                   pslverr;
  logic          [HALVES-1:0]                   irq;
  config_t       [HALVES-1:0]                   config_q;
  logic          [HALVES-1:0]                   tx_run_in = '0;
  logic          [HALVES-1:0]                   rx_run_in = '0;
  logic          [HALVES-1:0]                   gang;
  logic          [HALVES-1:0]                   secondary;
  logic          [HALVES-1:0]                   tx_run;
  logic          [HALVES-1:0]                   rx_line_run;
  logic          [HALVES-1:0]                   rx_run;
  logic          [HALVES-1:0]                   tx_valid_in = '0;
  logic          [HALVES-1:0]                   tx_first_in = '0;
  logic          [HALVES-1:0]                   tx_odd_in = '0;
  beat_t         [HALVES-1:0]                   tx_line_in;
  logic          [HALVES-1:0]                   tx_valid;
  logic          [HALVES-1:0]                   tx_first;
  beat_t         [HALVES-1:0]                   tx_line;
  logic          [HALVES-1:0]                   line_beat = '0;
  logic          [HALVES-1:0]                   line_first = '0;
  logic          [HALVES-1:0][    LLR_BITS-1:0] line_llr;
  logic          [HALVES-1:0][GANG_COUNT_W-1:0] line_count = '0;
  logic          [HALVES-1:0]                   line_locked = '0;
  logic          [HALVES-1:0]                   line_flush = '0;
  logic          [HALVES-1:0]                   dec_beat;
  logic          [HALVES-1:0]                   dec_first;
  brd_lane_llr_t [HALVES-1:0]                   dec_llr;
  logic          [HALVES-1:0]                   dec_flush;
  logic          [HALVES-1:0]                   row_valid_in = '0;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_ones_in = '0;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_zeros_in = '0;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_ones_odd_in = '0;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_zeros_odd_in = '0;
  logic          [HALVES-1:0][SLOT_COUNT_W-1:0] row_uncorrectable_in = '0;
  logic          [HALVES-1:0]                   row_valid;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_ones;
  logic          [HALVES-1:0][ ROW_COUNT_W-1:0] row_zeros;
  logic          [HALVES-1:0][SLOT_COUNT_W-1:0] row_uncorrectable;
  logic          [HALVES-1:0]                   count_clear;
  gang_link_t    [HALVES-1:0]                   link;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    yf_gang u_dut (
        .i_clk              (clk),
        .i_rst_n            (rst_n[h]),
        .i_apb_access       (access[h]),
        .i_apb_pwrite       (pwrite[h]),
        .i_apb_paddr        (paddr[h]),
        .i_apb_pwdata       (pwdata[h]),
        .i_apb_pstrb        (4'hF),
        .o_apb_prdata       (prdata[h]),
        .o_apb_pslverr      (pslverr[h]),
        .o_irq              (irq[h]),
        .i_config           (config_q[h]),
        .i_tx_run           (tx_run_in[h]),
        .i_rx_run           (rx_run_in[h]),
        .o_gang             (gang[h]),
        .o_secondary        (secondary[h]),
        .o_tx_run           (tx_run[h]),
        .o_rx_line_run      (rx_line_run[h]),
        .o_rx_run           (rx_run[h]),
        .i_tx_valid         (tx_valid_in[h]),
        .i_tx_first         (tx_first_in[h]),
        .i_tx_odd           (tx_odd_in[h]),
        .i_tx_line          (tx_line_in[h]),
        .o_tx_valid         (tx_valid[h]),
        .o_tx_first         (tx_first[h]),
        .o_tx_line          (tx_line[h]),
        .i_line_beat        (line_beat[h]),
        .i_line_first       (line_first[h]),
        .i_line_llr         (brd_lane_llr_t'(line_llr[h])),
        .i_line_count       (line_count[h]),
        .i_line_locked      (line_locked[h]),
        .i_line_flush       (line_flush[h]),
        .o_dec_beat         (dec_beat[h]),
        .o_dec_first        (dec_first[h]),
        .o_dec_llr          (dec_llr[h]),
        .o_dec_flush        (dec_flush[h]),
        .i_row_valid        (row_valid_in[h]),
        .i_row_ones         (row_ones_in[h]),
        .i_row_zeros        (row_zeros_in[h]),
        .i_row_ones_odd     (row_ones_odd_in[h]),
        .i_row_zeros_odd    (row_zeros_odd_in[h]),
        .i_row_uncorrectable(row_uncorrectable_in[h]),
        .o_row_valid        (row_valid[h]),
        .o_row_ones         (row_ones[h]),
        .o_row_zeros        (row_zeros[h]),
        .o_row_uncorrectable(row_uncorrectable[h]),
        .o_count_clear      (count_clear[h]),
        .o_link             (link[h]),
        .i_link             (link[HALVES-1-h])
    );
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // knobs of the sequence
  int unsigned                  run_toggle_percent = 0;
  int unsigned                  mode_toggle_percent = 0;
  int unsigned                  row_percent = 10;
  bit                           line_activity = 1'b1;

  // GANG writes queued by the sequence, one per half and cycle
  logic        [APB_DATA_W-1:0] gang_write              [HALVES][$];

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int w = 0; w < BEAT_W / 32; w++) beat[32*w+:32] = $urandom;
    return beat;
  endfunction

  // own model of the GANG register, which takes a write at the end of its access
  bit [HALVES-1:0] model_enable;
  bit [HALVES-1:0] model_primary;

  always @(negedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      access[h] <= 1'b0;
      pwrite[h] <= 1'b0;
      if (rst_n[h] && gang_write[h].size() > 0) begin
        access[h] <= 1'b1;
        pwrite[h] <= 1'b1;
        paddr[h]  <= REG_GANG;
        pwdata[h] <= gang_write[h].pop_front();
      end else if (rst_n[h] && draw(30)) begin
        access[h] <= 1'b1;
        pwrite[h] <= draw(15);
        paddr[h]  <= draw(50) ? REG_GANG_STATUS : REG_GANG_INT_STATUS;
        pwdata[h] <= $urandom;
      end

      if (draw(run_toggle_percent)) tx_run_in[h] <= ~tx_run_in[h];
      if (draw(run_toggle_percent)) rx_run_in[h] <= ~rx_run_in[h];
      if (draw(mode_toggle_percent)) config_q[h].mode <= mode_e'(~config_q[h].mode);

      // Line events come only while no half is in the gang, and no line is ever
      // locked, so the deskew has no position and stays idle.
      line_beat[h]  <= 1'b0;
      line_first[h] <= 1'b0;
      line_flush[h] <= 1'b0;
      if (line_activity && model_enable == '0) begin
        line_beat[h]  <= draw(40);
        line_first[h] <= draw(10);
        line_count[h] <= GANG_COUNT_W'($urandom);
        if (draw(3)) begin
          line_beat[h]  <= 1'b0;
          line_flush[h] <= 1'b1;
        end
        for (int w = 0; w < 8; w++) begin
          line_llr[h][32*$urandom_range(LLR_WORDS-1)+:32] <= $urandom;
        end
      end
    end

    // decoders of a pair hand over rows in the same cycle
    row_valid_in <= '0;
    if (draw(row_percent)) begin
      row_valid_in <= '1;
      for (int h = 0; h < HALVES; h++) begin
        int unsigned even_ones;
        int unsigned even_zeros;
        int unsigned odd_ones;
        int unsigned odd_zeros;
        even_ones  = $urandom_range(BRD_B * BRD_N);
        even_zeros = $urandom_range(BRD_B * BRD_N);
        odd_ones   = $urandom_range(BRD_B * BRD_N);
        odd_zeros  = $urandom_range(BRD_B * BRD_N);
        row_ones_in[h]          <= ROW_COUNT_W'(even_ones + odd_ones);
        row_zeros_in[h]         <= ROW_COUNT_W'(even_zeros + odd_zeros);
        row_ones_odd_in[h]      <= ROW_COUNT_W'(odd_ones);
        row_zeros_odd_in[h]     <= ROW_COUNT_W'(odd_zeros);
        row_uncorrectable_in[h] <= SLOT_COUNT_W'($urandom_range(2 * BRD_B));
      end
    end
  end

  // Stand-in for the framer: a beat in every cycle of a run once it has run
  // for TX_START cycles, taken after the runs of this cycle have settled.
  int unsigned tx_running[HALVES];
  int unsigned tx_beat[HALVES];

  always @(negedge clk) begin
    #1;
    for (int h = 0; h < HALVES; h++) begin
      tx_valid_in[h] = tx_run[h] && tx_running[h] >= TX_START;
      tx_first_in[h] = (tx_beat[h] % TX_FRAME_BEATS) == 0;
      tx_odd_in[h]   = tx_beat[h] % 2;
      tx_line_in[h]  = random_beat();
    end
  end

  always @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      tx_running[h] <= tx_run[h] ? tx_running[h] + 1 : 0;
      tx_beat[h]    <= !tx_run[h] ? 0 : tx_valid_in[h] ? tx_beat[h] + 1 : tx_beat[h];
    end
  end

  // ===========================================================================
  // Model
  // ===========================================================================
  typedef struct packed {
    logic present;
    logic primary;
    logic braided;
    logic tx;
    logic rx;
  } fields_t;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    odd;
    beat_t                   line;
    logic                    row_valid;
    logic [ROW_COUNT_W-1:0]  row_even_ones;
    logic [ROW_COUNT_W-1:0]  row_even_zeros;
    logic [ROW_COUNT_W-1:0]  row_odd_ones;
    logic [ROW_COUNT_W-1:0]  row_odd_zeros;
    logic [SLOT_COUNT_W-1:0] row_uncorrectable;
  } sent_t;

  // index 0 is the cycle before this one
  fields_t     fields_history     [HALVES] [HISTORY];
  sent_t       sent_history       [HALVES] [HISTORY];
  bit          reset_history      [HALVES] [HISTORY];
  bit          enable_history     [HALVES];
  int unsigned stop_hold          [HALVES];
  bit          count_select       [HALVES];
  bit          alone_history      [HALVES];
  bit          primary_history    [HALVES] [HISTORY];
  bit          model_partner_cause[HALVES];

  // coverage
  int unsigned formed_cycles;
  int unsigned tx_checks;
  int unsigned first_checks;
  int unsigned row_checks;
  int unsigned stop_cycles;
  int unsigned partner_events;
  int unsigned release_cycles;

  function automatic int unsigned line_bit(int unsigned d);
    return LINE_QUARTER_W * (d / DATA_PER_QUARTER) + SYMBOL_W + d % DATA_PER_QUARTER;
  endfunction

  // The fields a half formed two cycles ago as seen now, zero where a reset
  // cleared the registers on the way.
  function automatic fields_t seen_fields(int unsigned half, int unsigned viewer);
    if (!reset_history[half][1] || !reset_history[viewer][0]) return '0;
    if (half == viewer && !reset_history[half][0]) return '0;
    return fields_history[half][1];
  endfunction

  function automatic sent_t seen_sent(int unsigned half, int unsigned viewer);
    if (!reset_history[half][1] || !reset_history[viewer][0]) return '0;
    return sent_history[half][1];
  endfunction

  function automatic beat_t merged_beat(beat_t own, beat_t partner, bit odd, bit first);
    beat_t beat;
    beat = own;
    for (int j = 0; j < GANG_GROUPS; j++) begin
      if (((j % 2) != odd) && !(first && j < 26)) begin
        for (int b = 0; b < GANG_GROUP_W; b++) begin
          beat[line_bit(GANG_GROUP_W*j+b)] = partner[line_bit(GANG_GROUP_W*j+b)];
        end
      end
    end
    return beat;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    fields_t own_seen    [HALVES];
    fields_t partner_seen[HALVES];
    bit      formed      [HALVES];
    bit      pair_tx     [HALVES];
    bit      pair_rx     [HALVES];
    bit      alone       [HALVES];
    fields_t fields_now  [HALVES];
    sent_t   sent_now    [HALVES];

    cycle <= cycle + 1;

    for (int h = 0; h < HALVES; h++) begin
      own_seen[h] = seen_fields(h, h);
      partner_seen[h] = seen_fields(HALVES - 1 - h, h);
      formed[h] = own_seen[h].present && partner_seen[h].present && own_seen[h].braided &&
          partner_seen[h].braided && own_seen[h].primary != partner_seen[h].primary;
      pair_tx[h] = formed[h] && own_seen[h].tx && partner_seen[h].tx;
      pair_rx[h] = formed[h] && own_seen[h].rx && partner_seen[h].rx;
      alone[h] = own_seen[h].present && !formed[h];
    end

    for (int h = 0; h < HALVES; h++) begin
      int unsigned p;
      bit stop;
      bit exp_tx;
      bit exp_rx_line;
      bit exp_rx;
      sent_t own_sent;
      sent_t partner_sent;

      p = HALVES - 1 - h;
      if (!rst_n[h]) continue;

      // runs and path select (interface 11.2)
      stop = model_enable[h] != enable_history[h] || stop_hold[h] != 0;
      exp_tx = !stop && (model_enable[h] ? pair_tx[h] : tx_run_in[h]);
      exp_rx_line = !stop && rx_run_in[h] && (!model_enable[h] || formed[h]);
      exp_rx = !stop && (model_enable[h] ? pair_rx[h] : rx_run_in[h]);
      if (stop) stop_cycles++;
      if (formed[h]) formed_cycles++;
      check(gang[h] == model_enable[h], $sformatf("half %0d: gang %0b", h, gang[h]));
      check(count_clear[h] == model_enable[h], $sformatf("half %0d: count clear", h));
      check({tx_run[h], rx_line_run[h], rx_run[h]} == {exp_tx, exp_rx_line, exp_rx}, $sformatf(
            "half %0d: runs tx %0b line %0b rx %0b, expected %0b %0b %0b",
            h,
            tx_run[h],
            rx_line_run[h],
            rx_run[h],
            exp_tx,
            exp_rx_line,
            exp_rx
            ));
      if (tx_run[h] || rx_line_run[h] || rx_run[h]) begin
        if (model_enable[h] && primary_history[h][0] == model_primary[h] &&
            primary_history[h][1] == model_primary[h] && primary_history[h][2] == model_primary[h]) begin
          check(secondary[h] == !model_primary[h], $sformatf("half %0d: role", h));
        end
      end

      // release paths
      if (!model_enable[h]) begin
        release_cycles++;
        check(
            dec_beat[h] == line_beat[h] && dec_first[h] == line_first[h] &&
                  dec_flush[h] == line_flush[h] && dec_llr[h] == line_llr[h],
            $sformatf("half %0d: decoder input differs from the framer", h));
      end else begin
        check(!dec_beat[h], $sformatf("half %0d: decoder beat without a pair lock", h));
      end

      // The counts change path only where no row pair is on either path.
      if (!count_select[h]) begin
        check(
            row_valid[h] == row_valid_in[h] && (!row_valid_in[h] || (
              row_ones[h] == row_ones_in[h] && row_zeros[h] == row_zeros_in[h] &&
              row_uncorrectable[h] == row_uncorrectable_in[h])),
            $sformatf("half %0d: row counts differ from the decoder", h));
      end

      // transmit exchange and counts by line, two cycles late (11.3, 11.7)
      own_sent = reset_history[h][0] && reset_history[h][1] ? sent_history[h][1] : '0;
      partner_sent = seen_sent(p, h);
      check(tx_valid[h] == own_sent.valid && (!tx_valid[h] || tx_first[h] == own_sent.first),
            $sformatf("half %0d: transmit valid or first", h));
      if (pair_tx[h] && own_sent.valid && partner_sent.valid) begin
        tx_checks++;
        if (own_sent.first) first_checks++;
        check(tx_line[h] == merged_beat(
              own_sent.line, partner_sent.line, own_sent.odd, own_sent.first), $sformatf(
              "half %0d: exchanged beat, odd %0b first %0b", h, own_sent.odd, own_sent.first));
      end
      if (count_select[h]) begin
        logic [ROW_COUNT_W-1:0] ones;
        logic [ROW_COUNT_W-1:0] zeros;
        ones = own_sent.row_even_ones + (partner_sent.row_valid ? partner_sent.row_odd_ones : 0);
        zeros = own_sent.row_even_zeros + (partner_sent.row_valid ? partner_sent.row_odd_zeros : 0);
        check(row_valid[h] == own_sent.row_valid, $sformatf("half %0d: row valid", h));
        if (own_sent.row_valid) begin
          row_checks++;
          check(
              row_ones[h] == ones && row_zeros[h] == zeros &&
                    row_uncorrectable[h] == own_sent.row_uncorrectable,
              $sformatf(
              "half %0d: row counts %0d %0d, expected %0d %0d",
              h,
              row_ones[h],
              row_zeros[h],
              ones,
              zeros
              ));
        end
      end

      // registers of the pair view (11.8)
      if (access[h] && !pwrite[h] && paddr[h] == REG_GANG_STATUS) begin
        logic [APB_DATA_W-1:0] expected;
        expected = '0;
        expected[GANG_STATUS_PARTNER] = partner_seen[h].present;
        expected[GANG_STATUS_FORMED] = formed[h];
        expected[GANG_STATUS_TX_RUN] = pair_tx[h];
        expected[GANG_STATUS_RX_RUN] = pair_rx[h];
        check(prdata[h] == expected, $sformatf(
              "half %0d: GANG_STATUS 0x%h, expected 0x%h", h, prdata[h], expected));
      end
      if (access[h] && !pwrite[h] && paddr[h] == REG_GANG_INT_STATUS) begin
        check(prdata[h] == APB_DATA_W'(model_partner_cause[h]), $sformatf(
              "half %0d: GANG_INT_STATUS 0x%h, expected 0x%h", h, prdata[h], model_partner_cause[h]
              ));
      end
    end

    // model registers and histories
    for (int h = 0; h < HALVES; h++) begin
      bit event_now;

      fields_now[h].present = model_enable[h];
      fields_now[h].primary = model_primary[h];
      fields_now[h].braided = config_q[h].mode == MODE_BRAIDED;
      fields_now[h].tx = tx_run_in[h];
      fields_now[h].rx = rx_run_in[h];
      sent_now[h].valid = tx_valid_in[h];
      sent_now[h].first = tx_first_in[h];
      sent_now[h].odd = tx_odd_in[h];
      sent_now[h].line = tx_line_in[h];
      sent_now[h].row_valid = row_valid_in[h];
      sent_now[h].row_even_ones = row_ones_in[h] - row_ones_odd_in[h];
      sent_now[h].row_even_zeros = row_zeros_in[h] - row_zeros_odd_in[h];
      sent_now[h].row_odd_ones = row_ones_odd_in[h];
      sent_now[h].row_odd_zeros = row_zeros_odd_in[h];
      sent_now[h].row_uncorrectable = row_uncorrectable_in[h];

      event_now = alone[h] && !alone_history[h];
      if (event_now && rst_n[h]) partner_events++;

      for (int k = HISTORY - 1; k > 0; k--) begin
        fields_history[h][k] = fields_history[h][k-1];
        sent_history[h][k] = sent_history[h][k-1];
        reset_history[h][k] = reset_history[h][k-1];
        primary_history[h][k] = primary_history[h][k-1];
      end
      fields_history[h][0] = fields_now[h];
      sent_history[h][0] = sent_now[h];
      reset_history[h][0] = rst_n[h];
      primary_history[h][0] = model_primary[h];
      if (!row_valid_in[h] && !sent_history[h][1].row_valid && !sent_history[h][2].row_valid &&
          !sent_history[h][3].row_valid && !sent_history[h][4].row_valid) begin
        count_select[h] = model_enable[h];
      end
      if (enable_history[h] && !model_enable[h]) begin
        stop_hold[h] = 3;
      end else if (stop_hold[h] != 0) begin
        stop_hold[h]--;
      end
      enable_history[h] = model_enable[h];
      alone_history[h] = rst_n[h] && alone[h];

      if (!rst_n[h]) begin
        model_enable[h] = 1'b0;
        model_primary[h] = 1'b0;
        model_partner_cause[h] = 1'b0;
        enable_history[h] = 1'b0;
        stop_hold[h] = 0;
        count_select[h] = 1'b0;
      end else begin
        if (access[h] && pwrite[h] && paddr[h] == REG_GANG_INT_STATUS && pwdata[h][0]) begin
          model_partner_cause[h] = 1'b0;
        end
        if (event_now) model_partner_cause[h] = 1'b1;
        if (access[h] && pwrite[h] && paddr[h] == REG_GANG) begin
          model_enable[h]  = pwdata[h][GANG_ENABLE];
          model_primary[h] = pwdata[h][GANG_PRIMARY];
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_gang(int unsigned half, bit enable, bit primary);
    gang_write[half].push_back(APB_DATA_W'({primary, enable}));
  endtask

  initial begin
    bit covered;

    void'($value$plusargs("cycles=%d", cycles));
    for (int h = 0; h < HALVES; h++) begin
      config_q[h]      = '0;
      config_q[h].mode = MODE_BRAIDED;
      line_llr[h]      = '0;
      tx_line_in[h]    = '0;
      for (int k = 0; k < HISTORY; k++) begin
        fields_history[h][k] = '0;
        sent_history[h][k] = '0;
        reset_history[h][k] = 1'b0;
        primary_history[h][k] = 1'b0;
      end
    end

    wait_cycles(3);
    rst_n <= '1;

    // release paths with random runs
    run_toggle_percent = 5;
    wait_cycles(cycles / 10);

    // one half alone, then the pair forms
    line_activity = 1'b0;
    tx_run_in <= '1;
    rx_run_in <= '1;
    run_toggle_percent = 0;
    set_gang(A, 1'b1, 1'b1);
    wait_cycles(20);
    set_gang(B, 1'b1, 1'b0);
    wait_cycles(cycles / 10);

    // direction and mode changes of either half
    run_toggle_percent  = 1;
    mode_toggle_percent = 1;
    wait_cycles(cycles / 5);
    mode_toggle_percent = 0;
    for (int h = 0; h < HALVES; h++) config_q[h].mode <= MODE_BRAIDED;
    run_toggle_percent = 0;
    tx_run_in <= '1;
    rx_run_in <= '1;
    wait_cycles(cycles / 10);

    // a role change of one half breaks the pair, the change back forms it
    set_gang(B, 1'b1, 1'b1);
    wait_cycles(40);
    set_gang(B, 1'b1, 1'b0);
    wait_cycles(cycles / 10);

    // GANG.ENABLE off and on again while both run
    set_gang(A, 1'b0, 1'b1);
    wait_cycles(40);
    set_gang(A, 1'b1, 1'b1);
    wait_cycles(cycles / 10);

    // reset of one half, which must be configured again
    rst_n[B] <= 1'b0;
    wait_cycles(4);
    rst_n[B] <= 1'b1;
    wait_cycles(30);
    set_gang(B, 1'b1, 1'b0);
    wait_cycles(cycles / 10);

    // roles exchanged
    set_gang(A, 1'b1, 1'b0);
    wait_cycles(10);
    set_gang(B, 1'b1, 1'b1);
    run_toggle_percent = 1;
    wait_cycles(cycles / 10);

    covered = formed_cycles > 0 && tx_checks > 0 && first_checks > 0 && row_checks > 0 &&
        stop_cycles >= 4 && partner_events >= 2 && release_cycles > 0;
    $display("%0d formed cycles, %0d exchanged beats (%0d first), %0d row pairs by line",
             formed_cycles, tx_checks, first_checks, row_checks);
    $display("%0d stop cycles, %0d PARTNER events, %0d release cycles", stop_cycles,
             partner_events, release_cycles);
    $display("%0d checks, %0d errors in %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0 && covered) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
