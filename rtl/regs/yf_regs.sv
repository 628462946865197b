// =============================================================================
// yf_regs.sv : APB4 registers, interrupts, counters and alarms
// =============================================================================

module yf_regs
  import yf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // configuration and transmit state
    output config_t        o_config,
    output inject_config_t o_inject,
    output logic           o_tx_run,
    input  logic           i_tx_active,
    input  logic           i_tx_underrun,

    // receive state and events
    input  logic                    i_rx_locked,
    input  logic                    i_rx_lock_event,
    input  logic                    i_rx_lock_loss_event,
    input  logic                    i_rx_los_event,
    input  logic                    i_rx_frame_event,
    input  logic                    i_fifo_drop_event,
    input  logic                    i_failed_beat_event,
    input  logic                        i_row_valid,
    input  logic [     ROW_COUNT_W-1:0] i_row_ones,
    input  logic [     ROW_COUNT_W-1:0] i_row_zeros,
    input  logic [    SLOT_COUNT_W-1:0] i_row_uncorrectable,
    // staircase counts, zero where a build leaves them open
    input  logic                        i_tile_valid         = 1'b0,
    input  logic [STC_TILE_COUNT_W-1:0] i_tile_ones          = '0,
    input  logic [STC_TILE_COUNT_W-1:0] i_tile_zeros         = '0,
    input  logic [ STC_TILE_FAIL_W-1:0] i_tile_uncorrectable = '0,
    output logic                        o_rx_run
);

  // ===========================================================================
  // Field positions and reset values
  // ===========================================================================
  localparam int unsigned ALIGN_LOCK_COUNT = 0;
  localparam int unsigned ALIGN_LOSS_COUNT = 8;
  localparam int unsigned ALIGN_FAW_TOLERANCE = 16;
  localparam int unsigned PILOT_CHECK_WINDOW = 0;
  localparam int unsigned PILOT_CHECK_THRESHOLD = 16;
  localparam int unsigned LOS_TIMEOUT_CYCLES = 0;
  localparam int unsigned EXT_SCALE_STRIDE = 8;
  localparam int unsigned CNT_CTRL_SNAPSHOT = 0;
  localparam int unsigned CNT_CTRL_CLEAR = 1;
  localparam int unsigned INJECT_CTRL_ENABLE = 0;
  localparam int unsigned INJECT_RATE_BASE = 0;
  localparam int unsigned INJECT_RATE_SPREAD = 24;

  localparam int unsigned STROBES = APB_DATA_W / 8;
  localparam int unsigned COUNTER_STRIDE = 8;
  localparam int unsigned COUNTER_HI_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned INCREMENT_W = STC_TILE_COUNT_W;

  // corrected bits of one row pair, both lanes
  localparam int unsigned ROW_COUNT_MAX = BRD_LANES * BRD_B * BRD_N;
  localparam int unsigned ROW_SPACING = 4;

  // Tile rows can arrive in every cycle, so the counters are split into two
  // parts of 24 bits, whose carries are at least 256 tile rows apart.
  localparam int unsigned INCREMENT_MAX = 2 ** STC_TILE_COUNT_W - 1;
  localparam int unsigned COUNT_PARTS = 2;

  localparam config_t CONFIG_RESET = '{
      mode: MODE_BRAIDED,
      tx_enable: 1'b0,
      rx_enable: 1'b0,
      tx_soft_reset: 1'b0,
      rx_soft_reset: 1'b0,
      loopback: 1'b0,
      lock_count: LOCK_COUNT_W'(2),
      loss_count: LOSS_COUNT_W'(3),
      faw_tolerance: FAW_TOLERANCE_W'(12),
      pilot_window: PILOT_WINDOW_W'(16),
      pilot_threshold: PILOT_THRESHOLD_W'(128),
      los_timeout: LOS_TIMEOUT_W'(256),
      ext_scale: {EXT_SCALE_W'(12), EXT_SCALE_W'(10), EXT_SCALE_W'(8)}
  };

  localparam monitor_config_t MONITOR_RESET = '{
      inject_enable: 1'b0,
      inject_base: INJECT_BASE_W'(737_856),
      inject_spread: INJECT_SPREAD_W'(19),
      inject_seed: INJECT_SEED_W'(1),
      alarm_interval: ALARM_INTERVAL_W'(575_000),
      sd_set: SD_THRESHOLD_W'(5_888),
      sd_clear: SD_THRESHOLD_W'(589),
      sf_set: SF_THRESHOLD_W'(483)
  };

  // ===========================================================================
  // APB access
  // ===========================================================================
  logic                  pready_r;
  logic                  access;
  logic                  write_access;
  logic [APB_DATA_W-1:0] write_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  assign access       = i_apb_psel & i_apb_penable & o_apb_pready;
  assign write_access = access & i_apb_pwrite;

  always_comb begin
    for (int b = 0; b < STROBES; b++) begin
      write_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge_write(input logic [APB_DATA_W-1:0] old_word,
                                                        input logic [APB_DATA_W-1:0] wdata,
                                                        input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (wdata & mask);
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic                sel_id;
  logic                sel_version;
  logic                sel_ctrl;
  logic                sel_status;
  logic                sel_int_status;
  logic                sel_int_enable;
  logic                sel_align;
  logic                sel_pilot_check;
  logic                sel_los_timeout;
  logic                sel_ext_scale;
  logic                sel_inject_ctrl;
  logic                sel_inject_rate;
  logic                sel_inject_seed;
  logic                sel_alarm_interval;
  logic                sel_sd_set;
  logic                sel_sd_clear;
  logic                sel_sf_set;
  logic                sel_cnt_ctrl;
  logic [COUNTERS-1:0] sel_count_lo;
  logic [COUNTERS-1:0] sel_count_hi;
  logic                mapped;

  assign sel_id             = (i_apb_paddr == REG_ID);
  assign sel_version        = (i_apb_paddr == REG_VERSION);
  assign sel_ctrl           = (i_apb_paddr == REG_CTRL);
  assign sel_status         = (i_apb_paddr == REG_STATUS);
  assign sel_int_status     = (i_apb_paddr == REG_INT_STATUS);
  assign sel_int_enable     = (i_apb_paddr == REG_INT_ENABLE);
  assign sel_align          = (i_apb_paddr == REG_ALIGN);
  assign sel_pilot_check    = (i_apb_paddr == REG_PILOT_CHECK);
  assign sel_los_timeout    = (i_apb_paddr == REG_LOS_TIMEOUT);
  assign sel_ext_scale      = (i_apb_paddr == REG_EXT_SCALE);
  assign sel_inject_ctrl    = (i_apb_paddr == REG_INJECT_CTRL);
  assign sel_inject_rate    = (i_apb_paddr == REG_INJECT_RATE);
  assign sel_inject_seed    = (i_apb_paddr == REG_INJECT_SEED);
  assign sel_alarm_interval = (i_apb_paddr == REG_ALARM_INTERVAL);
  assign sel_sd_set         = (i_apb_paddr == REG_SD_SET);
  assign sel_sd_clear       = (i_apb_paddr == REG_SD_CLEAR);
  assign sel_sf_set         = (i_apb_paddr == REG_SF_SET);
  assign sel_cnt_ctrl       = (i_apb_paddr == REG_CNT_CTRL);

  for (genvar n = 0; n < COUNTERS; n++) begin : g_count_sel
    localparam logic [APB_ADDR_W-1:0] LO_ADDR = REG_CNT_BASE + APB_ADDR_W'(COUNTER_STRIDE * n);
    localparam logic [APB_ADDR_W-1:0] HI_ADDR = LO_ADDR + APB_ADDR_W'(4);

    assign sel_count_lo[n] = (i_apb_paddr == LO_ADDR);
    assign sel_count_hi[n] = (i_apb_paddr == HI_ADDR);
  end

  assign mapped = sel_id | sel_version | sel_ctrl | sel_status | sel_int_status |
      sel_int_enable | sel_align | sel_pilot_check | sel_los_timeout | sel_ext_scale |
      sel_inject_ctrl | sel_inject_rate | sel_inject_seed | sel_alarm_interval | sel_sd_set |
      sel_sd_clear | sel_sf_set | sel_cnt_ctrl | (|sel_count_lo) | (|sel_count_hi);

  // ===========================================================================
  // Register images
  // ===========================================================================
  config_t                          config_r;
  monitor_config_t                  monitor_r;
  logic                             tx_mode_r;
  logic            [INT_CAUSES-1:0] int_status;
  logic            [INT_CAUSES-1:0] int_enable;

  logic            [APB_DATA_W-1:0] ctrl_word;
  logic            [APB_DATA_W-1:0] status_word;
  logic            [APB_DATA_W-1:0] int_status_word;
  logic            [APB_DATA_W-1:0] int_enable_word;
  logic            [APB_DATA_W-1:0] align_word;
  logic            [APB_DATA_W-1:0] pilot_check_word;
  logic            [APB_DATA_W-1:0] los_timeout_word;
  logic            [APB_DATA_W-1:0] ext_scale_word;
  logic            [APB_DATA_W-1:0] inject_ctrl_word;
  logic            [APB_DATA_W-1:0] inject_rate_word;
  logic                             alarm_sd;
  logic                             alarm_sf;

  always_comb begin
    ctrl_word                     = '0;
    ctrl_word[CTRL_MODE]          = config_r.mode;
    ctrl_word[CTRL_TX_ENABLE]     = config_r.tx_enable;
    ctrl_word[CTRL_RX_ENABLE]     = config_r.rx_enable;
    ctrl_word[CTRL_TX_SOFT_RESET] = config_r.tx_soft_reset;
    ctrl_word[CTRL_RX_SOFT_RESET] = config_r.rx_soft_reset;
    ctrl_word[CTRL_LOOPBACK]      = config_r.loopback;
  end

  always_comb begin
    status_word                   = '0;
    status_word[STATUS_TX_ACTIVE] = i_tx_active;
    status_word[STATUS_TX_MODE]   = tx_mode_r;
    status_word[STATUS_RX_LOCKED] = i_rx_locked;
    status_word[STATUS_SD]        = alarm_sd;
    status_word[STATUS_SF]        = alarm_sf;
  end

  assign int_status_word = APB_DATA_W'(int_status);
  assign int_enable_word = APB_DATA_W'(int_enable);

  always_comb begin
    align_word                                       = '0;
    align_word[ALIGN_LOCK_COUNT+:LOCK_COUNT_W]       = config_r.lock_count;
    align_word[ALIGN_LOSS_COUNT+:LOSS_COUNT_W]       = config_r.loss_count;
    align_word[ALIGN_FAW_TOLERANCE+:FAW_TOLERANCE_W] = config_r.faw_tolerance;
  end

  always_comb begin
    pilot_check_word                                           = '0;
    pilot_check_word[PILOT_CHECK_WINDOW+:PILOT_WINDOW_W]       = config_r.pilot_window;
    pilot_check_word[PILOT_CHECK_THRESHOLD+:PILOT_THRESHOLD_W] = config_r.pilot_threshold;
  end

  always_comb begin
    los_timeout_word                                    = '0;
    los_timeout_word[LOS_TIMEOUT_CYCLES+:LOS_TIMEOUT_W] = config_r.los_timeout;
  end

  always_comb begin
    ext_scale_word = '0;
    for (int s = 0; s < SOFT_STAGES; s++) begin
      ext_scale_word[EXT_SCALE_STRIDE*s+:EXT_SCALE_W] = config_r.ext_scale[s];
    end
  end

  always_comb begin
    inject_ctrl_word                     = '0;
    inject_ctrl_word[INJECT_CTRL_ENABLE] = monitor_r.inject_enable;
  end

  always_comb begin
    inject_rate_word                                      = '0;
    inject_rate_word[INJECT_RATE_BASE+:INJECT_BASE_W]     = monitor_r.inject_base;
    inject_rate_word[INJECT_RATE_SPREAD+:INJECT_SPREAD_W] = monitor_r.inject_spread;
  end

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  config_t         config_nxt;
  monitor_config_t monitor_nxt;
  logic            tx_run_nxt;
  logic            tx_mode_nxt;

  always_comb begin
    logic [APB_DATA_W-1:0] word;

    word        = '0;
    config_nxt  = config_r;
    monitor_nxt = monitor_r;

    if (write_access && sel_ctrl) begin
      word                     = merge_write(ctrl_word, i_apb_pwdata, write_mask);
      config_nxt.mode          = mode_e'(word[CTRL_MODE]);
      config_nxt.tx_enable     = word[CTRL_TX_ENABLE];
      config_nxt.rx_enable     = word[CTRL_RX_ENABLE];
      config_nxt.tx_soft_reset = word[CTRL_TX_SOFT_RESET];
      config_nxt.rx_soft_reset = word[CTRL_RX_SOFT_RESET];
      config_nxt.loopback      = word[CTRL_LOOPBACK];
    end

    if (write_access && sel_align) begin
      word                     = merge_write(align_word, i_apb_pwdata, write_mask);
      config_nxt.lock_count    = word[ALIGN_LOCK_COUNT+:LOCK_COUNT_W];
      config_nxt.loss_count    = word[ALIGN_LOSS_COUNT+:LOSS_COUNT_W];
      config_nxt.faw_tolerance = word[ALIGN_FAW_TOLERANCE+:FAW_TOLERANCE_W];
    end

    if (write_access && sel_pilot_check) begin
      word                       = merge_write(pilot_check_word, i_apb_pwdata, write_mask);
      config_nxt.pilot_window    = word[PILOT_CHECK_WINDOW+:PILOT_WINDOW_W];
      config_nxt.pilot_threshold = word[PILOT_CHECK_THRESHOLD+:PILOT_THRESHOLD_W];
    end

    if (write_access && sel_los_timeout) begin
      word                   = merge_write(los_timeout_word, i_apb_pwdata, write_mask);
      config_nxt.los_timeout = word[LOS_TIMEOUT_CYCLES+:LOS_TIMEOUT_W];
    end

    if (write_access && sel_ext_scale) begin
      word = merge_write(ext_scale_word, i_apb_pwdata, write_mask);
      for (int s = 0; s < SOFT_STAGES; s++) begin
        config_nxt.ext_scale[s] = word[EXT_SCALE_STRIDE*s+:EXT_SCALE_W];
      end
    end

    if (write_access && sel_inject_ctrl) begin
      word                      = merge_write(inject_ctrl_word, i_apb_pwdata, write_mask);
      monitor_nxt.inject_enable = word[INJECT_CTRL_ENABLE];
    end

    if (write_access && sel_inject_rate) begin
      word                      = merge_write(inject_rate_word, i_apb_pwdata, write_mask);
      monitor_nxt.inject_base   = word[INJECT_RATE_BASE+:INJECT_BASE_W];
      monitor_nxt.inject_spread = word[INJECT_RATE_SPREAD+:INJECT_SPREAD_W];
    end

    if (write_access && sel_inject_seed) begin
      monitor_nxt.inject_seed = merge_write(monitor_r.inject_seed, i_apb_pwdata, write_mask);
    end

    if (write_access && sel_alarm_interval) begin
      word = merge_write(APB_DATA_W'(monitor_r.alarm_interval), i_apb_pwdata, write_mask);
      monitor_nxt.alarm_interval = word[ALARM_INTERVAL_W-1:0];
    end

    if (write_access && sel_sd_set) begin
      monitor_nxt.sd_set = merge_write(monitor_r.sd_set, i_apb_pwdata, write_mask);
    end

    if (write_access && sel_sd_clear) begin
      monitor_nxt.sd_clear = merge_write(monitor_r.sd_clear, i_apb_pwdata, write_mask);
    end

    if (write_access && sel_sf_set) begin
      word               = merge_write(APB_DATA_W'(monitor_r.sf_set), i_apb_pwdata, write_mask);
      monitor_nxt.sf_set = word[SF_THRESHOLD_W-1:0];
    end
  end

  // The line mode follows CTRL.MODE only at a start of the transmit direction,
  // which can happen only at a CTRL write.
  assign tx_run_nxt  = config_nxt.tx_enable & ~config_nxt.tx_soft_reset;
  assign tx_mode_nxt = (tx_run_nxt && !o_tx_run) ? config_nxt.mode : tx_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r  <= CONFIG_RESET;
      monitor_r <= MONITOR_RESET;
      tx_mode_r <= MODE_BRAIDED;
    end else begin
      config_r  <= config_nxt;
      monitor_r <= monitor_nxt;
      tx_mode_r <= tx_mode_nxt;
    end
  end

  assign o_config = config_r;

  always_comb begin
    o_inject        = '0;
    o_inject.enable = monitor_r.inject_enable;
    o_inject.mode   = mode_e'(tx_mode_r);
    o_inject.base   = monitor_r.inject_base;
    o_inject.spread = monitor_r.inject_spread;
    o_inject.seed   = monitor_r.inject_seed;
  end
  assign o_tx_run = config_r.tx_enable & ~config_r.tx_soft_reset;
  assign o_rx_run = config_r.rx_enable & ~config_r.rx_soft_reset;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [INT_CAUSES-1:0] cause_event;
  logic [INT_CAUSES-1:0] cause_clear;
  logic [INT_CAUSES-1:0] enable_word;
  logic                  alarm_sd_event;
  logic                  alarm_sf_event;

  always_comb begin
    cause_event                   = '0;
    cause_event[INT_TX_UNDERRUN]  = i_tx_underrun;
    cause_event[INT_RX_LOCK]      = i_rx_lock_event;
    cause_event[INT_RX_LOCK_LOSS] = i_rx_lock_loss_event;
    cause_event[INT_RX_LOS]       = i_rx_los_event;
    cause_event[INT_FIFO_DROP]    = i_fifo_drop_event;
    cause_event[INT_SD]           = alarm_sd_event;
    cause_event[INT_SF]           = alarm_sf_event;
  end

  always_comb begin
    cause_clear = '0;
    if (write_access && sel_int_status) begin
      cause_clear = i_apb_pwdata[INT_CAUSES-1:0] & write_mask[INT_CAUSES-1:0];
    end
  end

  assign enable_word = INT_CAUSES'(merge_write(int_enable_word, i_apb_pwdata, write_mask));

  yf_regs_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event       (cause_event),
      .i_clear       (cause_clear),
      .i_enable_write(write_access && sel_int_enable),
      .i_enable      (enable_word),
      .o_status      (int_status),
      .o_enable      (int_enable),
      .o_irq         (o_irq)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic                                 count_snapshot;
  logic                                 count_clear;
  logic [COUNTERS-1:0][INCREMENT_W-1:0] count_increment;
  logic [COUNTERS-1:0][  COUNTER_W-1:0] snapshot_word;

  assign count_snapshot = write_access & sel_cnt_ctrl & i_apb_pstrb[0] &
      i_apb_pwdata[CNT_CTRL_SNAPSHOT];
  assign count_clear = count_snapshot & i_apb_pwdata[CNT_CTRL_CLEAR];

  // Code counts
  // A row pair and a tile row never arrive in one cycle, because the decoder
  // of the other mode hands over only for a few cycles after a mode change
  // and then waits for a lock. Either is taken when it arrives, so the counts
  // read out before a mode change are kept.
  logic                   code_valid;
  logic [INCREMENT_W-1:0] code_ones;
  logic [INCREMENT_W-1:0] code_zeros;
  logic [INCREMENT_W-1:0] code_uncorrectable;

  always_comb begin
    code_valid         = i_row_valid || i_tile_valid;
    code_ones          = INCREMENT_W'(i_tile_ones);
    code_zeros         = INCREMENT_W'(i_tile_zeros);
    code_uncorrectable = INCREMENT_W'(i_tile_uncorrectable);
    if (i_row_valid) begin
      code_ones          = INCREMENT_W'(i_row_ones);
      code_zeros         = INCREMENT_W'(i_row_zeros);
      code_uncorrectable = INCREMENT_W'(i_row_uncorrectable);
    end
  end

  // event sources
  always_comb begin
    count_increment = '0;
    if (code_valid) begin
      count_increment[CNT_CORRECTED_ONES]  = code_ones;
      count_increment[CNT_CORRECTED_ZEROS] = code_zeros;
      count_increment[CNT_UNCORRECTABLE]   = code_uncorrectable;
    end
    count_increment[CNT_FAILED_BEATS] = INCREMENT_W'(i_failed_beat_event);
    count_increment[CNT_RX_FRAMES]    = INCREMENT_W'(i_rx_frame_event);
    count_increment[CNT_LOCK_LOSSES]  = INCREMENT_W'(i_rx_lock_loss_event);
    count_increment[CNT_FIFO_DROPS]   = INCREMENT_W'(i_fifo_drop_event);
    count_increment[CNT_TX_UNDERRUNS] = INCREMENT_W'(i_tx_underrun);
  end

  yf_regs_count #(
      .INCREMENT_W      (INCREMENT_W),
      .INCREMENT_MAX    (INCREMENT_MAX),
      .INCREMENT_SPACING(1),
      .COUNT_PARTS      (COUNT_PARTS)
  ) u_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_snapshot (count_snapshot),
      .i_clear    (count_clear),
      .i_increment(count_increment),
      .o_snapshot (snapshot_word)
  );

  // ===========================================================================
  // Alarms
  // ===========================================================================
  yf_regs_alarm u_alarm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (o_rx_run),
      .i_restart    (write_access && sel_alarm_interval),
      .i_interval   (monitor_nxt.alarm_interval),
      .i_sd_set     (monitor_r.sd_set),
      .i_sd_clear   (monitor_r.sd_clear),
      .i_sf_set     (monitor_r.sf_set),
      .i_count_valid(code_valid),
      .i_count_ones (code_ones),
      .i_count_zeros(code_zeros),
      .i_failed_beat(i_failed_beat_event),
      .i_locked     (i_rx_locked),
      .i_los        (i_rx_los_event),
      .o_sd         (alarm_sd),
      .o_sf         (alarm_sf),
      .o_sd_event   (alarm_sd_event),
      .o_sf_event   (alarm_sf_event)
  );

  // ===========================================================================
  // Read data and response
  // ===========================================================================
  logic [APB_DATA_W-1:0] read_word;

  // The selects are one-hot, so the words are simply gated and ORed.
  always_comb begin
    read_word = ({APB_DATA_W{sel_id}} & ID_VALUE)
        | ({APB_DATA_W{sel_version}} & VERSION_VALUE)
        | ({APB_DATA_W{sel_ctrl}} & ctrl_word)
        | ({APB_DATA_W{sel_status}} & status_word)
        | ({APB_DATA_W{sel_int_status}} & int_status_word)
        | ({APB_DATA_W{sel_int_enable}} & int_enable_word)
        | ({APB_DATA_W{sel_align}} & align_word)
        | ({APB_DATA_W{sel_pilot_check}} & pilot_check_word)
        | ({APB_DATA_W{sel_los_timeout}} & los_timeout_word)
        | ({APB_DATA_W{sel_ext_scale}} & ext_scale_word)
        | ({APB_DATA_W{sel_inject_ctrl}} & inject_ctrl_word)
        | ({APB_DATA_W{sel_inject_rate}} & inject_rate_word)
        | ({APB_DATA_W{sel_inject_seed}} & monitor_r.inject_seed)
        | ({APB_DATA_W{sel_alarm_interval}} & APB_DATA_W'(monitor_r.alarm_interval))
        | ({APB_DATA_W{sel_sd_set}} & monitor_r.sd_set)
        | ({APB_DATA_W{sel_sd_clear}} & monitor_r.sd_clear)
        | ({APB_DATA_W{sel_sf_set}} & APB_DATA_W'(monitor_r.sf_set));

    for (int n = 0; n < COUNTERS; n++) begin
      read_word |= {APB_DATA_W{sel_count_lo[n]}} & snapshot_word[n][APB_DATA_W-1:0];
      read_word |= {APB_DATA_W{sel_count_hi[n]}}
          & APB_DATA_W'(snapshot_word[n][APB_DATA_W+:COUNTER_HI_W]);
    end
  end

  assign o_apb_prdata  = (i_apb_psel && !i_apb_pwrite) ? read_word : '0;
  // Gated with the reset so that no access completes in the first reset cycle
  assign o_apb_pready  = pready_r & i_rst_n;
  assign o_apb_pslverr = access & ~mapped;

  logic prot_unused;
  assign prot_unused = ^i_apb_pprot;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic                                                                 access_phase;
  logic                                                                 setup_or_wait;
  logic [APB_ADDR_W+APB_DATA_W+$bits(i_apb_pstrb)+$bits(i_apb_pprot):0] request;
  logic [                                                         10:0] controls;
  logic [                                              ROW_SPACING-2:0] rows_recent;

  assign access_phase = i_apb_psel & i_apb_penable;
  assign setup_or_wait = i_apb_psel & (~i_apb_penable | ~o_apb_pready);
  assign request = {
    i_apb_pwrite, i_apb_paddr, i_apb_pwdata & {APB_DATA_W{i_apb_pwrite}}, i_apb_pstrb, i_apb_pprot
  };
  assign controls = {
    i_apb_psel,
    i_apb_penable,
    i_tx_underrun,
    i_rx_lock_event,
    i_rx_lock_loss_event,
    i_rx_los_event,
    i_rx_frame_event,
    i_fifo_drop_event,
    i_failed_beat_event,
    i_row_valid,
    i_tile_valid
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_recent <= '0;
    end else begin
      rows_recent <= {rows_recent[ROW_SPACING-3:0], i_row_valid};
    end
  end

  a_enable_with_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel)
  else $error("yf_regs: penable without psel");

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && access_phase |-> $past(setup_or_wait))
  else $error("yf_regs: access phase without setup phase");

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && access_phase |-> $stable(request))
  else $error("yf_regs: address or control changed in access phase");

  a_idle_after_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && access |=> !i_apb_penable)
  else $error("yf_regs: penable held after a completed access");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(controls))
  else $error("yf_regs: unknown psel, penable or event");

  a_row_counts_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> !$isunknown(
      {i_row_ones, i_row_zeros, i_row_uncorrectable}
  ))
  else $error("yf_regs: unknown row counts");

  a_tile_counts_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> !$isunknown(
      {i_tile_ones, i_tile_zeros, i_tile_uncorrectable}
  ))
  else $error("yf_regs: unknown tile row counts");

  a_one_code_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_row_valid && i_tile_valid))
  else $error("yf_regs: row pair and tile row counts in one cycle");

  a_row_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> rows_recent == '0)
  else $error("yf_regs: row counts closer than %0d cycles", ROW_SPACING);

  a_row_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid |-> int'(i_row_ones) <= ROW_COUNT_MAX && int'(i_row_zeros) <= ROW_COUNT_MAX)
  else $error("yf_regs: row count above %0d", ROW_COUNT_MAX);

  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_tx_active, i_rx_locked}))
  else $error("yf_regs: unknown status input");

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready)
  else $error("yf_regs: pready high during reset");
`endif

endmodule
