// =============================================================================
// tb_yf_regs.sv : counters, interrupts and status of yf_regs
// =============================================================================

module tb_yf_regs;
  import yf_pkg::*;

  localparam int unsigned ROW_COUNT_MAX = BRD_LANES * BRD_B * BRD_N;
  localparam int unsigned ROW_SPACING = 4;
  localparam int unsigned TILE_COUNT_MAX = 2 ** STC_TILE_COUNT_W - 1;
  localparam int unsigned TILE_FAIL_MAX = 16;
  localparam int unsigned TILE_CARRY_CYCLES = 20_000;
  localparam int unsigned PART_W = COUNTER_W / 4;
  localparam int unsigned RX_CAUSES = 4;
  localparam logic [INT_CAUSES-1:0] CAUSES_BUILT = 7'b111_1111;
  // The alarm causes follow the interval decisions, which the top-level
  // tests compare with the model, so their W1C races are not counted here.
  localparam logic [INT_CAUSES-1:0] CAUSES_COVERED = 7'b001_1111;
  localparam logic [31:0] CTRL_FIELDS = 32'h0000_1331;
  localparam logic [31:0] SNAPSHOT = 32'h1;
  localparam logic [31:0] SNAPSHOT_CLEAR = 32'h3;
  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned watchdog_cycles = 200_000;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic    [  APB_ADDR_W-1:0] paddr;
  logic    [  APB_DATA_W-1:0] pwdata;
  logic    [             3:0] pstrb;
  logic    [             2:0] pprot;
  logic    [  APB_DATA_W-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  config_t                    config_q;
  inject_config_t             inject_q;
  logic                       tx_run;
  logic                       rx_run;

  logic                       tx_active;
  logic                       tx_underrun;
  logic                       rx_locked;
  logic                       lock_event;
  logic                       lock_loss_event;
  logic                       los_event;
  logic                       frame_event;
  logic                       drop_event;
  logic                       failed_beat_event;
  logic                       row_valid;
  logic    [ ROW_COUNT_W-1:0] row_ones;
  logic    [ ROW_COUNT_W-1:0] row_zeros;
  logic    [SLOT_COUNT_W-1:0] row_uncorrectable;
  logic                           tile_valid;
  logic    [STC_TILE_COUNT_W-1:0] tile_ones;
  logic    [STC_TILE_COUNT_W-1:0] tile_zeros;
  logic    [ STC_TILE_FAIL_W-1:0] tile_uncorrectable;

  yf_regs u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_apb_psel          (psel),
      .i_apb_penable       (penable),
      .i_apb_pwrite        (pwrite),
      .i_apb_paddr         (paddr),
      .i_apb_pwdata        (pwdata),
      .i_apb_pstrb         (pstrb),
      .i_apb_pprot         (pprot),
      .o_apb_prdata        (prdata),
      .o_apb_pready        (pready),
      .o_apb_pslverr       (pslverr),
      .o_irq               (irq),
      .o_config            (config_q),
      .o_inject            (inject_q),
      .o_tx_run            (tx_run),
      .i_tx_active         (tx_active),
      .i_tx_underrun       (tx_underrun),
      .i_rx_locked         (rx_locked),
      .i_rx_lock_event     (lock_event),
      .i_rx_lock_loss_event(lock_loss_event),
      .i_rx_los_event      (los_event),
      .i_rx_frame_event    (frame_event),
      .i_fifo_drop_event   (drop_event),
      .i_failed_beat_event (failed_beat_event),
      .i_row_valid         (row_valid),
      .i_row_ones          (row_ones),
      .i_row_zeros         (row_zeros),
      .i_row_uncorrectable (row_uncorrectable),
      .i_tile_valid        (tile_valid),
      .i_tile_ones         (tile_ones),
      .i_tile_zeros        (tile_zeros),
      .i_tile_uncorrectable(tile_uncorrectable),
      .o_rx_run            (rx_run)
  );

  // ===========================================================================
  // Stimulus settings
  // ===========================================================================
  // Events are drawn on the falling edge with these odds in percent. Rows
  // come with a gap of ROW_SPACING plus a random extra of up to row_slack.
  // Tile rows may come in consecutive cycles, with a random gap of up to
  // tile_slack. They keep ROW_SPACING from row pairs both ways, because the
  // two decoders never hand over close together.
  int unsigned event_percent      [ COUNTERS];
  int unsigned cause_percent      [RX_CAUSES];
  int unsigned row_percent = 0;
  int unsigned row_slack = 4;
  int unsigned tile_percent = 0;
  int unsigned tile_slack = 2;
  int unsigned large_percent = 50;
  bit          rows_full = 1'b0;
  bit          tiles_full = 1'b0;
  bit          hold_lock = 1'b0;
  int unsigned row_gap;
  int unsigned tile_gap;
  int unsigned after_tile;

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [ROW_COUNT_W-1:0] row_count();
    if (rows_full || draw(large_percent)) begin
      return ROW_COUNT_W'(ROW_COUNT_MAX - $urandom_range(rows_full ? 0 : 3));
    end
    return ROW_COUNT_W'($urandom_range(ROW_COUNT_MAX));
  endfunction

  function automatic logic [STC_TILE_COUNT_W-1:0] tile_count();
    if (tiles_full || draw(large_percent)) begin
      return STC_TILE_COUNT_W'(TILE_COUNT_MAX - $urandom_range(tiles_full ? 0 : 3));
    end
    return STC_TILE_COUNT_W'($urandom_range(TILE_COUNT_MAX));
  endfunction

  always @(negedge clk) begin
    bit row_now;
    tx_underrun       <= draw(event_percent[CNT_TX_UNDERRUNS]);
    frame_event       <= draw(event_percent[CNT_RX_FRAMES]);
    failed_beat_event <= draw(event_percent[CNT_FAILED_BEATS]);
    drop_event        <= draw(event_percent[CNT_FIFO_DROPS]);
    lock_loss_event   <= draw(event_percent[CNT_LOCK_LOSSES]);
    lock_event        <= draw(cause_percent[0]);
    los_event         <= draw(cause_percent[1]);
    if (hold_lock) rx_locked <= 1'b1;
    else if (draw(3)) rx_locked <= ~rx_locked;
    if (draw(3)) tx_active <= ~tx_active;

    // counts also change while row valid is low, where they must be ignored
    row_ones          <= ROW_COUNT_W'($urandom);
    row_zeros         <= ROW_COUNT_W'($urandom);
    row_uncorrectable <= SLOT_COUNT_W'($urandom);
    row_valid         <= 1'b0;
    row_now = 1'b0;
    if (row_gap > 0) row_gap <= row_gap - 1;
    if (after_tile > 0) after_tile <= after_tile - 1;
    if (rst_n && row_gap <= 1 && after_tile <= 1 && (rows_full || draw(row_percent))) begin
      row_now = 1'b1;
      row_valid         <= 1'b1;
      row_ones          <= row_count();
      row_zeros         <= row_count();
      row_uncorrectable <= rows_full ? '1 : SLOT_COUNT_W'($urandom);
      row_gap           <= ROW_SPACING + $urandom_range(row_slack);
    end

    // tile rows, whose counts also change while their valid is low
    tile_ones          <= STC_TILE_COUNT_W'($urandom);
    tile_zeros         <= STC_TILE_COUNT_W'($urandom);
    tile_uncorrectable <= STC_TILE_FAIL_W'($urandom);
    tile_valid         <= 1'b0;
    if (tile_gap > 0) tile_gap <= tile_gap - 1;
    if (rst_n && !row_now && row_gap <= 1 && tile_gap == 0 &&
        (tiles_full || draw(tile_percent))) begin
      tile_valid         <= 1'b1;
      tile_ones          <= tile_count();
      tile_zeros         <= tile_count();
      tile_uncorrectable <= STC_TILE_FAIL_W'(tiles_full ? TILE_FAIL_MAX :
                                             $urandom_range(TILE_FAIL_MAX));
      tile_gap           <= tiles_full ? 0 : $urandom_range(tile_slack);
      after_tile         <= ROW_SPACING;
    end
  end

  // start values
  initial begin
    clk = 1'b0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tx_active = 1'b0;
    tx_underrun = 1'b0;
    rx_locked = 1'b0;
    lock_event = 1'b0;
    lock_loss_event = 1'b0;
    los_event = 1'b0;
    frame_event = 1'b0;
    drop_event = 1'b0;
    failed_beat_event = 1'b0;
    row_valid = 1'b0;
    row_ones = '0;
    row_zeros = '0;
    row_uncorrectable = '0;
    row_gap = 0;
    tile_valid = 1'b0;
    tile_ones = '0;
    tile_zeros = '0;
    tile_uncorrectable = '0;
    tile_gap = 0;
    after_tile = 0;
  end

  // ===========================================================================
  // Port-level model
  // ===========================================================================
  logic        [ COUNTER_W-1:0] model_count        [  COUNTERS];
  logic        [ COUNTER_W-1:0] model_snapshot     [  COUNTERS];
  logic        [INT_CAUSES-1:0] model_status;
  logic        [INT_CAUSES-1:0] model_enable;
  logic        [          31:0] model_ctrl;
  logic                         model_tx_mode;
  logic                         model_irq;
  bit                           model_ready;

  // coverage of the cases that meet in one cycle
  int unsigned                  snapshot_with_event[  COUNTERS];
  int unsigned                  clear_with_event   [  COUNTERS];
  int unsigned                  counter_reads      [  COUNTERS];
  int unsigned                  high_word_reads    [  COUNTERS];
  int unsigned                  part_carries       [  COUNTERS] [4];
  int unsigned                  w1c_with_event     [INT_CAUSES];
  int unsigned                  cause_cleared      [INT_CAUSES];
  int unsigned                  locked_reads       [         2];
  int unsigned                  irq_levels         [         2];
  int unsigned                  tiles_counted;
  int unsigned                  tiles_back_to_back;
  int unsigned                  snapshot_with_tile;
  int unsigned                  clear_with_tile;
  int unsigned                  tile_carries       [         4];
  bit                           tile_before;

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic bit counter_address(input logic [APB_ADDR_W-1:0] addr);
    return int'(addr) >= int'(REG_CNT_BASE) && int'(addr) < int'(REG_CNT_BASE) + 8 * COUNTERS &&
        addr[1:0] == 2'b00;
  endfunction

  function automatic bit mapped(input logic [APB_ADDR_W-1:0] addr);
    if (counter_address(addr)) return 1'b1;
    return addr inside {REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_INT_STATUS,
        REG_INT_ENABLE, REG_ALIGN, REG_PILOT_CHECK, REG_LOS_TIMEOUT, REG_EXT_SCALE, REG_CNT_CTRL,
        REG_INJECT_CTRL, REG_INJECT_RATE, REG_INJECT_SEED, REG_ALARM_INTERVAL, REG_SD_SET,
        REG_SD_CLEAR, REG_SF_SET};
  endfunction

  // Only the registers this test writes have an expected value. The others
  // are read only for their response.
  function automatic bit expected_word(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] word);
    counter_e n;
    word = '0;
    if (counter_address(addr)) begin
      n    = counter_e'(addr[5:3]);
      word = addr[2] ? 32'(model_snapshot[n][COUNTER_W-1:32]) : model_snapshot[n][31:0];
      return 1'b1;
    end
    case (addr)
      REG_ID:         word = ID_VALUE;
      REG_VERSION:    word = VERSION_VALUE;
      REG_CTRL:       word = model_ctrl;
      REG_STATUS: begin
        word[STATUS_TX_ACTIVE] = tx_active;
        word[STATUS_TX_MODE]   = model_tx_mode;
        word[4]                = rx_locked;
        word[STATUS_SD]        = u_dut.alarm_sd;
        word[STATUS_SF]        = u_dut.alarm_sf;
      end
      REG_INT_STATUS: word = 32'(model_status);
      REG_INT_ENABLE: word = 32'(model_enable);
      REG_CNT_CTRL:   word = '0;
      default:        return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // The test writes only CTRL, so the other fields keep their reset values.
  function automatic config_t expected_config();
    config_t value;
    value.mode            = mode_e'(model_ctrl[CTRL_MODE]);
    value.tx_enable       = model_ctrl[CTRL_TX_ENABLE];
    value.rx_enable       = model_ctrl[CTRL_RX_ENABLE];
    value.tx_soft_reset   = model_ctrl[CTRL_TX_SOFT_RESET];
    value.rx_soft_reset   = model_ctrl[CTRL_RX_SOFT_RESET];
    value.loopback        = model_ctrl[CTRL_LOOPBACK];
    value.lock_count      = LOCK_COUNT_W'(2);
    value.loss_count      = LOSS_COUNT_W'(3);
    value.faw_tolerance   = FAW_TOLERANCE_W'(12);
    value.pilot_window    = PILOT_WINDOW_W'(16);
    value.pilot_threshold = PILOT_THRESHOLD_W'(128);
    value.los_timeout     = LOS_TIMEOUT_W'(256);
    value.ext_scale       = {EXT_SCALE_W'(12), EXT_SCALE_W'(10), EXT_SCALE_W'(8)};
    return value;
  endfunction

  function automatic logic [COUNTER_W-1:0] add_saturating(input logic [COUNTER_W-1:0] count,
                                                          input int unsigned increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? COUNT_MAX : sum[COUNTER_W-1:0];
  endfunction

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // The model takes the inputs of a cycle at its rising edge, after the
  // outputs of the DUT have been compared with the model state.
  task automatic model_step();
    int unsigned                  increment  [COUNTERS];
    logic        [INT_CAUSES-1:0] events;
    logic        [INT_CAUSES-1:0] clear;
    logic        [          31:0] word;
    logic        [          31:0] ctrl_next;
    bit                           snapshot;
    bit                           restart;
    bit                           run_before;
    bit                           run_after;
    counter_e                     n;

    if (!rst_n) begin
      foreach (model_count[i]) begin
        model_count[i]    = '0;
        model_snapshot[i] = '0;
      end
      model_status  = '0;
      model_enable  = '0;
      model_ctrl    = '0;
      model_tx_mode = MODE_BRAIDED;
      model_irq     = 1'b0;
      model_ready   = 1'b0;
      tile_before   = 1'b0;
    end else begin
      // outputs against the model
      check(irq === model_irq, $sformatf("o_irq %b, expected %b", irq, model_irq));
      check(pready === model_ready, $sformatf("o_apb_pready %b", pready));
      check(tx_run === (model_ctrl[CTRL_TX_ENABLE] && !model_ctrl[CTRL_TX_SOFT_RESET]),
            "o_tx_run differs from CTRL");
      check(rx_run === (model_ctrl[CTRL_RX_ENABLE] && !model_ctrl[CTRL_RX_SOFT_RESET]),
            "o_rx_run differs from CTRL");
      check(config_q === expected_config(), "o_config differs from CTRL and the reset values");
      irq_levels[irq]++;

      // access phase
      snapshot  = 1'b0;
      restart   = 1'b0;
      clear     = '0;
      ctrl_next = model_ctrl;
      if (psel && penable && pready) begin
        check(pslverr === !mapped(paddr), $sformatf("o_apb_pslverr %b at 0x%03h", pslverr, paddr));
        if (!pwrite) begin
          if (expected_word(paddr, word)) begin
            check(prdata === word, $sformatf(
                  "read 0x%03h gave 0x%08h, expected 0x%08h", paddr, prdata, word));
          end
          if (counter_address(paddr)) begin
            n = counter_e'(paddr[5:3]);
            counter_reads[n]++;
            if (paddr[2] && word != 0) high_word_reads[n]++;
          end
          if (paddr == REG_STATUS) locked_reads[rx_locked]++;
        end else begin
          word = strobe_mask(pstrb);
          case (paddr)
            REG_CTRL:
            ctrl_next = (model_ctrl & ~(word & CTRL_FIELDS)) | (pwdata & word & CTRL_FIELDS);
            REG_INT_ENABLE:
            model_enable = (model_enable & ~INT_CAUSES'(word)) | INT_CAUSES'(pwdata & word);
            REG_INT_STATUS: clear = INT_CAUSES'(pwdata & word);
            REG_CNT_CTRL: begin
              snapshot = pstrb[0] && pwdata[0];
              restart  = snapshot && pwdata[1];
            end
            default: ;
          endcase
        end
      end
      model_ready = 1'b1;

      // transmit mode follows CTRL.MODE at a start
      run_before  = model_ctrl[CTRL_TX_ENABLE] && !model_ctrl[CTRL_TX_SOFT_RESET];
      run_after   = ctrl_next[CTRL_TX_ENABLE] && !ctrl_next[CTRL_TX_SOFT_RESET];
      if (run_after && !run_before) model_tx_mode = ctrl_next[CTRL_MODE];
      model_ctrl               = ctrl_next;

      // interrupt causes, an event wins over its clear
      events                   = '0;
      events[INT_TX_UNDERRUN]  = tx_underrun;
      events[INT_RX_LOCK]      = lock_event;
      events[INT_RX_LOCK_LOSS] = lock_loss_event;
      events[INT_RX_LOS]       = los_event;
      events[INT_FIFO_DROP]    = drop_event;
      events[INT_SD]           = u_dut.alarm_sd_event;
      events[INT_SF]           = u_dut.alarm_sf_event;
      for (int c = 0; c < INT_CAUSES; c++) begin
        if (clear[c] && events[c] && CAUSES_BUILT[c]) w1c_with_event[c]++;
        if (clear[c] && !events[c] && model_status[c]) cause_cleared[c]++;
      end
      model_status                   = ((model_status & ~clear) | events) & CAUSES_BUILT;
      model_enable                   = model_enable & CAUSES_BUILT;
      model_irq                      = |(model_status & model_enable);

      // counters
      increment                      = '{default: 0};
      increment[CNT_CORRECTED_ONES]  = row_valid ? int'(row_ones) : 0;
      increment[CNT_CORRECTED_ZEROS] = row_valid ? int'(row_zeros) : 0;
      increment[CNT_UNCORRECTABLE]   = row_valid ? int'(row_uncorrectable) : 0;
      if (tile_valid) begin
        increment[CNT_CORRECTED_ONES]  += int'(tile_ones);
        increment[CNT_CORRECTED_ZEROS] += int'(tile_zeros);
        increment[CNT_UNCORRECTABLE]   += int'(tile_uncorrectable);
        tiles_counted++;
        if (tile_before) tiles_back_to_back++;
        if (snapshot) snapshot_with_tile++;
        if (restart) clear_with_tile++;
      end
      tile_before = tile_valid;
      increment[CNT_FAILED_BEATS]    = int'(failed_beat_event);
      increment[CNT_RX_FRAMES]       = int'(frame_event);
      increment[CNT_LOCK_LOSSES]     = int'(lock_loss_event);
      increment[CNT_FIFO_DROPS]      = int'(drop_event);
      increment[CNT_TX_UNDERRUNS]    = int'(tx_underrun);
      for (int c = 0; c < COUNTERS; c++) begin
        logic [COUNTER_W-1:0] previous;
        previous = model_count[c];
        if (snapshot) begin
          model_snapshot[c] = model_count[c];
          if (increment[c] != 0) snapshot_with_event[c]++;
        end
        if (restart) begin
          model_count[c] = COUNTER_W'(increment[c]);
          if (increment[c] != 0) clear_with_event[c]++;
        end else begin
          model_count[c] = add_saturating(model_count[c], increment[c]);
          for (int p = 1; p < 4; p++) begin
            if ((model_count[c] >> (PART_W * p)) != (previous >> (PART_W * p))) begin
              part_carries[c][p]++;
              if (tile_valid && c == int'(CNT_CORRECTED_ONES)) tile_carries[p]++;
            end
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $finish;
    end
    model_step();
  end

  // ===========================================================================
  // APB
  // ===========================================================================
  // Requests change on the falling edge. The bus drops to idle after an
  // access unless the next transfer begins at once.
  bit busy = 1'b0;

  always @(negedge clk) begin
    if (!busy) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    busy = 1'b0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
    busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = $urandom;
    pstrb   = '0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    busy = 1'b0;
  endtask

  task automatic read_counters();
    apb_write(REG_CNT_CTRL, SNAPSHOT);
    for (int n = 0; n < COUNTERS; n++) begin
      apb_read(REG_CNT_BASE + APB_ADDR_W'(8 * n));
      apb_read(REG_CNT_BASE + APB_ADDR_W'(8 * n + 4));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic set_odds(input int unsigned percent);
    foreach (event_percent[i]) event_percent[i] = percent;
    foreach (cause_percent[i]) cause_percent[i] = percent;
    row_percent  = percent;
    tile_percent = percent;
  endtask

  task automatic random_odds();
    int unsigned choices[4] = '{0, 5, 50, 100};
    foreach (event_percent[i]) event_percent[i] = choices[$urandom_range(3)];
    foreach (cause_percent[i]) cause_percent[i] = choices[$urandom_range(3)];
    row_percent   = choices[$urandom_range(3)];
    row_slack     = $urandom_range(1) == 0 ? 0 : 6;
    tile_percent  = choices[$urandom_range(3)];
    tile_slack    = $urandom_range(1) == 0 ? 0 : 6;
    large_percent = $urandom_range(100);
  endtask

  // random register traffic against random events
  task automatic random_traffic(input int unsigned accesses);
    logic [APB_ADDR_W-1:0] addr;
    for (int a = 0; a < accesses; a++) begin
      if (a % 40 == 0) random_odds();
      case ($urandom_range(
          11
      ))
        0: apb_write(REG_CNT_CTRL, SNAPSHOT);
        1: apb_write(REG_CNT_CTRL, SNAPSHOT_CLEAR, 4'($urandom));
        2: apb_write(REG_CNT_CTRL, $urandom, 4'($urandom));
        3: apb_write(REG_INT_STATUS, $urandom, 4'($urandom));
        4: apb_write(REG_INT_ENABLE, $urandom, 4'($urandom));
        5: apb_write(REG_CTRL, $urandom, 4'($urandom));
        6: apb_read(REG_STATUS);
        7: apb_read(REG_INT_STATUS);
        8: apb_read(REG_INT_ENABLE);
        9: apb_read(REG_CTRL);
        default: begin
          addr = REG_CNT_BASE + APB_ADDR_W'($urandom_range(8 * COUNTERS - 1) & ~3);
          apb_read(addr);
        end
      endcase
      wait_cycles($urandom_range(1) == 0 ? 0 : $urandom_range(4));
    end
  endtask

  // Full rows every ROW_SPACING cycles and events in every cycle carry into
  // the second and third parts, with snapshots and clears on the way.
  task automatic carry_run(input int unsigned cycles);
    int unsigned stop;
    set_odds(100);
    tile_percent = 0;
    rows_full    = 1'b1;
    row_slack    = 0;
    stop         = cycle + cycles;
    while (cycle < stop) begin
      wait_cycles(32);
      if ($urandom_range(3) == 0) apb_write(REG_INT_STATUS, '1);
      read_counters();
    end
    rows_full = 1'b0;
  endtask

  // Full tile rows in every cycle carry into the second and third parts
  // within a few hundred cycles.
  task automatic tile_carry_run(input int unsigned cycles);
    int unsigned stop;
    set_odds(100);
    row_percent = 0;
    tiles_full  = 1'b1;
    stop        = cycle + cycles;
    while (cycle < stop) begin
      wait_cycles($urandom_range(40));
      if ($urandom_range(3) == 0) apb_write(REG_CNT_CTRL, SNAPSHOT_CLEAR);
      read_counters();
    end
    tiles_full = 1'b0;
  endtask

  // Corrected bits early in an interval that a write of ALARM_INTERVAL then
  // restarts are dropped, so SD stays low until bits come in a later interval.
  localparam int unsigned ALARM_CYCLES = 1000;

  task automatic corrected_rows(input int unsigned cycles);
    row_percent = 100;
    wait_cycles(cycles);
    row_percent = 0;
  endtask

  task automatic alarm_restart();
    int unsigned restart;

    hold_lock = 1'b1;
    apb_write(REG_ALARM_INTERVAL, ALARM_CYCLES);
    apb_write(REG_SD_SET, 0);
    apb_write(REG_SD_CLEAR, 0);
    wait_cycles(4);
    apb_write(REG_CTRL, 32'h1 << CTRL_RX_ENABLE);
    wait_cycles(200);
    corrected_rows(50);
    wait_cycles(350);
    apb_write(REG_ALARM_INTERVAL, ALARM_CYCLES);
    restart = cycle;

    while (cycle < restart + ALARM_CYCLES + 200) begin
      @(posedge clk);
      check(!u_dut.alarm_sd, $sformatf("SD raised %0d cycles after the interval restart",
                                       cycle - restart));
    end
    apb_read(REG_STATUS);

    corrected_rows(50);
    wait_cycles(ALARM_CYCLES);
    apb_read(REG_STATUS);
    check(u_dut.alarm_sd, "SD not raised by corrected bits in the interval after the restart");
    apb_write(REG_CTRL, 0);
    wait_cycles(4);
    hold_lock = 1'b0;
  endtask

  initial begin
    int unsigned carry_cycles;
    int unsigned accesses;
    int unsigned top_part;
    int unsigned high_word;
    int unsigned alarm_only;
    bit covered;

    carry_cycles = 20_000;
    accesses     = 3000;
    top_part     = 0;
    high_word    = 0;
    alarm_only   = 0;
    void'($value$plusargs("alarm_only=%d", alarm_only));
    void'($value$plusargs("carry_cycles=%d", carry_cycles));
    void'($value$plusargs("accesses=%d", accesses));
    void'($value$plusargs("top_part=%d", top_part));
    void'($value$plusargs("high_word=%d", high_word));
    watchdog_cycles = carry_cycles + TILE_CARRY_CYCLES + 100 * accesses + 50_000;
    set_odds(0);

    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);

    if (alarm_only != 0) begin
      alarm_restart();
      $display("%0d checks, %0d errors in %0d cycles", checks, errors, cycle);
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // reset values and the response of every counter address
    read_counters();
    for (int a = 0; a < 4 * 64; a += 4) apb_read(APB_ADDR_W'(a));
    apb_read(12'h0C0);
    apb_read(12'h082);
    apb_write(12'h0C4, '1);

    // enables, then random traffic
    apb_write(REG_INT_ENABLE, '1);
    random_traffic(accesses);

    // carries with back-to-back snapshots, then a clear in mid count
    carry_run(carry_cycles);
    apb_write(REG_CNT_CTRL, SNAPSHOT_CLEAR);
    random_traffic(accesses / 4);

    // staircase tile rows back to back
    tile_carry_run(TILE_CARRY_CYCLES);
    random_traffic(accesses / 4);

    // a reset in the middle of traffic
    set_odds(50);
    rst_n <= 1'b0;
    wait_cycles(2);
    rst_n <= 1'b1;
    wait_cycles(2);
    read_counters();
    apb_read(REG_INT_STATUS);
    random_traffic(accesses / 4);

    set_odds(0);
    wait_cycles(8);
    read_counters();

    // verdict with coverage of the cases that meet in one cycle
    covered = 1'b1;
    for (int n = 0; n < COUNTERS; n++) begin
      $display(
          "counter %0d: %0d reads (%0d high nonzero), %0d snapshots and %0d clears with an event, carries %0d %0d %0d",
          n, counter_reads[n], high_word_reads[n], snapshot_with_event[n], clear_with_event[n],
          part_carries[n][1], part_carries[n][2], part_carries[n][3]);
      if (counter_reads[n] == 0 || snapshot_with_event[n] == 0 || clear_with_event[n] == 0 ||
          part_carries[n][1] == 0) begin
        covered = 1'b0;
      end
      if (n < int'(CNT_FAILED_BEATS) && n != int'(CNT_UNCORRECTABLE) && part_carries[n][2] == 0)
        covered = 1'b0;
      if (top_part != 0 && n < int'(CNT_UNCORRECTABLE) && part_carries[n][3] == 0) covered = 1'b0;
      if (high_word != 0 && n < int'(CNT_UNCORRECTABLE) && high_word_reads[n] == 0) covered = 1'b0;
    end
    for (int c = 0; c < INT_CAUSES; c++) begin
      if (!CAUSES_COVERED[c]) continue;
      $display("cause %0d: W1C with an event %0d times, cleared %0d times", c, w1c_with_event[c],
               cause_cleared[c]);
      if (w1c_with_event[c] == 0 || cause_cleared[c] == 0) covered = 1'b0;
    end
    $display("tile rows: %0d counted, %0d back to back, %0d with a snapshot, %0d with a clear, carries %0d %0d %0d",
             tiles_counted, tiles_back_to_back, snapshot_with_tile, clear_with_tile,
             tile_carries[1], tile_carries[2], tile_carries[3]);
    if (tiles_counted == 0 || tiles_back_to_back == 0 || snapshot_with_tile == 0 ||
        clear_with_tile == 0 || tile_carries[1] == 0 || tile_carries[2] == 0)
      covered = 1'b0;
    $display("STATUS read with RX_LOCKED 0 and 1: %0d %0d, o_irq low and high: %0d %0d",
             locked_reads[0], locked_reads[1], irq_levels[0], irq_levels[1]);
    if (locked_reads[0] == 0 || locked_reads[1] == 0 || irq_levels[0] == 0 || irq_levels[1] == 0)
      covered = 1'b0;
    $display("%0d checks, %0d errors in %0d cycles", checks, errors, cycle);

    if (errors == 0 && covered && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      if (!covered) $error("a case was not reached");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
