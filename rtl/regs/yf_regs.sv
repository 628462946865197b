// =============================================================================
// yf_regs.sv : APB4 registers, interrupts and counters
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
    output config_t o_config,
    output logic    o_tx_run,
    input  logic    i_tx_active,
    input  logic    i_tx_underrun,

    // receive state and events
    input  logic                    i_rx_locked,
    input  logic                    i_rx_lock_event,
    input  logic                    i_rx_lock_loss_event,
    input  logic                    i_rx_los_event,
    input  logic                    i_rx_frame_event,
    input  logic                    i_fifo_drop_event,
    input  logic                    i_failed_beat_event,
    input  logic                    i_row_valid,
    input  logic [ ROW_COUNT_W-1:0] i_row_ones,
    input  logic [ ROW_COUNT_W-1:0] i_row_zeros,
    input  logic [SLOT_COUNT_W-1:0] i_row_uncorrectable,
    output logic                    o_rx_run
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

  localparam int unsigned STROBES = APB_DATA_W / 8;
  localparam int unsigned COUNTER_STRIDE = 8;
  localparam int unsigned COUNTER_HI_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned COUNT_PARTS = 4;
  localparam int unsigned COUNT_PART_W = COUNTER_W / COUNT_PARTS;
  localparam int unsigned INCREMENT_W = ROW_COUNT_W;
  localparam int unsigned FIRST_UNIT_COUNTER = int'(CNT_FAILED_BEATS);

  // corrected bits of one row pair, both lanes
  localparam int unsigned ROW_COUNT_MAX = BRD_LANES * BRD_B * BRD_N;
  localparam int unsigned ROW_SPACING = 4;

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
  logic                sel_cnt_ctrl;
  logic [COUNTERS-1:0] sel_count_lo;
  logic [COUNTERS-1:0] sel_count_hi;
  logic                mapped;

  assign sel_id          = (i_apb_paddr == REG_ID);
  assign sel_version     = (i_apb_paddr == REG_VERSION);
  assign sel_ctrl        = (i_apb_paddr == REG_CTRL);
  assign sel_status      = (i_apb_paddr == REG_STATUS);
  assign sel_int_status  = (i_apb_paddr == REG_INT_STATUS);
  assign sel_int_enable  = (i_apb_paddr == REG_INT_ENABLE);
  assign sel_align       = (i_apb_paddr == REG_ALIGN);
  assign sel_pilot_check = (i_apb_paddr == REG_PILOT_CHECK);
  assign sel_los_timeout = (i_apb_paddr == REG_LOS_TIMEOUT);
  assign sel_ext_scale   = (i_apb_paddr == REG_EXT_SCALE);
  assign sel_cnt_ctrl    = (i_apb_paddr == REG_CNT_CTRL);

  for (genvar n = 0; n < COUNTERS; n++) begin : g_count_sel
    localparam logic [APB_ADDR_W-1:0] LO_ADDR = REG_CNT_BASE + APB_ADDR_W'(COUNTER_STRIDE * n);
    localparam logic [APB_ADDR_W-1:0] HI_ADDR = LO_ADDR + APB_ADDR_W'(4);

    assign sel_count_lo[n] = (i_apb_paddr == LO_ADDR);
    assign sel_count_hi[n] = (i_apb_paddr == HI_ADDR);
  end

  assign mapped = sel_id | sel_version | sel_ctrl | sel_status | sel_int_status |
      sel_int_enable | sel_align | sel_pilot_check | sel_los_timeout | sel_ext_scale |
      sel_cnt_ctrl | (|sel_count_lo) | (|sel_count_hi);

  // ===========================================================================
  // Register images
  // ===========================================================================
  config_t                  config_r;
  logic                     tx_mode_r;
  logic    [INT_CAUSES-1:0] int_status_r;
  logic    [INT_CAUSES-1:0] int_enable_r;

  logic    [APB_DATA_W-1:0] ctrl_word;
  logic    [APB_DATA_W-1:0] status_word;
  logic    [APB_DATA_W-1:0] int_status_word;
  logic    [APB_DATA_W-1:0] int_enable_word;
  logic    [APB_DATA_W-1:0] align_word;
  logic    [APB_DATA_W-1:0] pilot_check_word;
  logic    [APB_DATA_W-1:0] los_timeout_word;
  logic    [APB_DATA_W-1:0] ext_scale_word;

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
  end

  assign int_status_word = APB_DATA_W'(int_status_r);
  assign int_enable_word = APB_DATA_W'(int_enable_r);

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

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  config_t config_nxt;
  logic    tx_run_nxt;
  logic    tx_mode_nxt;

  always_comb begin
    logic [APB_DATA_W-1:0] word;

    word       = '0;
    config_nxt = config_r;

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
  end

  // The line mode follows CTRL.MODE only at a start of the transmit direction,
  // which can happen only at a CTRL write.
  assign tx_run_nxt  = config_nxt.tx_enable & ~config_nxt.tx_soft_reset;
  assign tx_mode_nxt = (tx_run_nxt && !o_tx_run) ? config_nxt.mode : tx_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r  <= CONFIG_RESET;
      tx_mode_r <= MODE_BRAIDED;
    end else begin
      config_r  <= config_nxt;
      tx_mode_r <= tx_mode_nxt;
    end
  end

  assign o_config = config_r;
  assign o_tx_run = config_r.tx_enable & ~config_r.tx_soft_reset;
  assign o_rx_run = config_r.rx_enable & ~config_r.rx_soft_reset;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [INT_CAUSES-1:0] cause_event;
  logic [INT_CAUSES-1:0] cause_clear;
  logic [INT_CAUSES-1:0] int_status_nxt;
  logic [INT_CAUSES-1:0] int_enable_nxt;
  logic                  irq_r;
  logic                  irq_nxt;

  always_comb begin
    cause_event                   = '0;
    cause_event[INT_TX_UNDERRUN]  = i_tx_underrun;
    cause_event[INT_RX_LOCK]      = i_rx_lock_event;
    cause_event[INT_RX_LOCK_LOSS] = i_rx_lock_loss_event;
    cause_event[INT_RX_LOS]       = i_rx_los_event;
    cause_event[INT_FIFO_DROP]    = i_fifo_drop_event;
  end

  always_comb begin
    cause_clear = '0;
    if (write_access && sel_int_status) begin
      cause_clear = i_apb_pwdata[INT_CAUSES-1:0] & write_mask[INT_CAUSES-1:0];
    end

    int_enable_nxt = int_enable_r;
    if (write_access && sel_int_enable) begin
      int_enable_nxt = INT_CAUSES'(merge_write(int_enable_word, i_apb_pwdata, write_mask));
      int_enable_nxt = int_enable_nxt & INT_IMPLEMENTED;
    end
  end

  // An event wins over a clear of the same cycle.
  assign int_status_nxt = ((int_status_r & ~cause_clear) | cause_event) & INT_IMPLEMENTED;
  assign irq_nxt        = |(int_status_nxt & int_enable_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      int_status_r <= int_status_nxt;
      int_enable_r <= int_enable_nxt;
      irq_r        <= irq_nxt;
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Increments, snapshot and clear are registered before they act, so they
  // keep their order and the snapshot rules hold for the event cycle at the
  // port. A counter is split into parts, and each part takes the carry of the
  // part below it one cycle later. The value seen by a snapshot adds the
  // carry still pending.
  logic                                 count_snapshot;
  logic                                 count_clear;
  logic                                 snapshot_r;
  logic                                 clear_r;
  logic [COUNTERS-1:0][INCREMENT_W-1:0] count_increment;
  logic [COUNTERS-1:0][  COUNTER_W-1:0] count_value;
  logic [COUNTERS-1:0][  COUNTER_W-1:0] snapshot_word_r;

  assign count_snapshot = write_access & sel_cnt_ctrl & i_apb_pstrb[0] &
      i_apb_pwdata[CNT_CTRL_SNAPSHOT];
  assign count_clear = count_snapshot & i_apb_pwdata[CNT_CTRL_CLEAR];

  // event sources
  always_comb begin
    count_increment = '0;
    if (i_row_valid) begin
      count_increment[CNT_CORRECTED_ONES]  = i_row_ones;
      count_increment[CNT_CORRECTED_ZEROS] = i_row_zeros;
      count_increment[CNT_UNCORRECTABLE]   = INCREMENT_W'(i_row_uncorrectable);
    end
    count_increment[CNT_FAILED_BEATS] = INCREMENT_W'(i_failed_beat_event);
    count_increment[CNT_RX_FRAMES]    = INCREMENT_W'(i_rx_frame_event);
    count_increment[CNT_LOCK_LOSSES]  = INCREMENT_W'(i_rx_lock_loss_event);
    count_increment[CNT_FIFO_DROPS]   = INCREMENT_W'(i_fifo_drop_event);
    count_increment[CNT_TX_UNDERRUNS] = INCREMENT_W'(i_tx_underrun);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r <= 1'b0;
      clear_r    <= 1'b0;
    end else begin
      snapshot_r <= count_snapshot;
      clear_r    <= count_clear;
    end
  end

  // The snapshot takes the count before this cycle's increment. A clear
  // restarts from that increment, so it is not lost.
  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter
    logic [INCREMENT_W-1:0]                   increment_r;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_r;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_nxt;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_value;
    logic [COUNT_PARTS-1:1]                   part_full;
    logic [COUNT_PARTS-1:1]                   upper_full_r;
    logic [COUNT_PARTS-1:1]                   upper_full_nxt;
    logic [COUNT_PARTS-1:0]                   value_in;
    logic [COUNT_PARTS-2:0]                   carry_r;
    logic [COUNT_PARTS-2:0]                   carry_nxt;
    logic [ COUNT_PART_W:0]                   first_sum;
    logic                                     overflow;

    always_comb begin
      for (int i = 1; i < COUNT_PARTS; i++) begin
        part_full[i] = &part_r[i];
      end
    end

    // The full flags of the upper parts are taken one cycle late. A part
    // changes only with the carry from below, and the next carry from the
    // first part comes at least COUNT_PARTS cycles after the last, so the
    // flags above a pending carry are always current. Clear and overflow
    // set the parts, and the flags follow at once.
    assign upper_full_nxt = clear_r ? '0 : overflow ? '1 : part_full;

    // A pending carry that would pass every part above it means the count
    // has passed its maximum. The parts are set to all ones in the next
    // cycle, and until then the value reads as the maximum.
    always_comb begin
      overflow = 1'b0;
      for (int j = 0; j < COUNT_PARTS - 1; j++) begin
        logic passes;
        passes = 1'b1;
        for (int k = j + 1; k < COUNT_PARTS; k++) begin
          passes &= upper_full_r[k];
        end
        overflow |= carry_r[j] & passes;
      end
    end

    // counting
    always_comb begin
      first_sum    = (clear_r ? '0 : {1'b0, part_r[0]}) + (COUNT_PART_W + 1)'(increment_r);
      part_nxt[0]  = first_sum[COUNT_PART_W-1:0];
      carry_nxt[0] = first_sum[COUNT_PART_W];
      for (int i = 1; i < COUNT_PARTS; i++) begin
        part_nxt[i] = part_r[i] + COUNT_PART_W'(carry_r[i-1]);
      end
      for (int i = 1; i < COUNT_PARTS - 1; i++) begin
        carry_nxt[i] = carry_r[i-1] & part_full[i];
      end

      if (clear_r) begin
        for (int i = 1; i < COUNT_PARTS; i++) begin
          part_nxt[i] = '0;
        end
        carry_nxt[COUNT_PARTS-2:1] = '0;
      end else if (overflow) begin
        part_nxt  = '1;
        carry_nxt = '0;
      end
    end

    // Value with the pending carry added. At most one carry is pending, and
    // it reaches every part above it that is full.
    always_comb begin
      for (int i = 0; i < COUNT_PARTS; i++) begin
        value_in[i] = 1'b0;
        for (int j = 0; j < i; j++) begin
          logic passes;
          passes = 1'b1;
          for (int k = j + 1; k < i; k++) begin
            passes &= upper_full_r[k];
          end
          value_in[i] |= carry_r[j] & passes;
        end
        part_value[i] = part_r[i] + COUNT_PART_W'(value_in[i]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        increment_r        <= '0;
        part_r             <= '0;
        carry_r            <= '0;
        upper_full_r       <= '0;
        snapshot_word_r[n] <= '0;
      end else begin
        increment_r  <= count_increment[n];
        part_r       <= part_nxt;
        carry_r      <= carry_nxt;
        upper_full_r <= upper_full_nxt;
        if (snapshot_r) begin
          snapshot_word_r[n] <= count_value[n];
        end
      end
    end

    assign count_value[n] = overflow ? '1 : part_value;
  end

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
        | ({APB_DATA_W{sel_ext_scale}} & ext_scale_word);

    for (int n = 0; n < COUNTERS; n++) begin
      read_word |= {APB_DATA_W{sel_count_lo[n]}} & snapshot_word_r[n][APB_DATA_W-1:0];
      read_word |= {APB_DATA_W{sel_count_hi[n]}}
          & APB_DATA_W'(snapshot_word_r[n][APB_DATA_W+:COUNTER_HI_W]);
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
  logic [                                                          9:0] controls;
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
    i_row_valid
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $past(setup_or_wait))
  else $error("yf_regs: access phase without setup phase");

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $stable(request))
  else $error("yf_regs: address or control changed in access phase");

  a_idle_after_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |=> !i_apb_penable)
  else $error("yf_regs: penable held after a completed access");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(controls))
  else $error("yf_regs: unknown psel, penable or event");

  a_row_counts_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> !$isunknown(
      {i_row_ones, i_row_zeros, i_row_uncorrectable}
  ))
  else $error("yf_regs: unknown row counts");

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

  a_irq_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("yf_regs: irq differs from status and enable");

  a_causes_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((int_status_r | int_enable_r) & ~INT_IMPLEMENTED) == '0)
  else $error("yf_regs: cause without a source is set");

  if (COUNTER_W % COUNT_PARTS != 0 || COUNT_PART_W < 3) begin : g_count_parts
    $error("yf_regs: counter parts do not split the counter evenly");
  end

  // A row increment must leave a single carry out of the first part.
  if (ROW_COUNT_MAX > 2 ** COUNT_PART_W || INCREMENT_W > COUNT_PART_W + 1) begin : g_count_increment
    $error("yf_regs: row increment too wide for the first counter part");
  end

  if (ROW_SPACING < COUNT_PARTS) begin : g_count_spacing
    $error("yf_regs: rows closer than the carry chain is long");
  end

  function automatic logic [COUNTER_W-1:0] saturating_add(input logic [COUNTER_W-1:0] count,
                                                          input logic [INCREMENT_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  for (genvar n = 0; n < COUNTERS; n++) begin : g_count_check
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !clear_r |=> count_value[n] == saturating_add(
        $past(count_value[n]), $past(g_counter[n].increment_r)
    ))
    else $error("yf_regs: counter %0d did not add its increment", n);

    a_count_after_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_r |=> count_value[n] == COUNTER_W'($past(
        g_counter[n].increment_r
    )))
    else $error("yf_regs: counter %0d not cleared to its increment", n);

    a_one_carry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(g_counter[n].carry_r))
    else $error("yf_regs: counter %0d has two carries pending", n);

    for (genvar j = 0; j < COUNT_PARTS - 1; j++) begin : g_flags
      a_full_flags_current :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_counter[n].carry_r[j] |->
          g_counter[n].upper_full_r[COUNT_PARTS-1:j+1] == g_counter[n].part_full[COUNT_PARTS-1:j+1])
      else $error("yf_regs: counter %0d full flag stale above a carry", n);
    end

    // Only the first part of a row counter can keep a remainder beside its
    // carry.
    for (genvar i = (n < FIRST_UNIT_COUNTER) ? 1 : 0; i < COUNT_PARTS - 1; i++) begin : g_part
      a_carry_part_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_counter[n].carry_r[i] |-> g_counter[n].part_r[i] == '0)
      else $error("yf_regs: counter %0d has a carry pending above a nonzero part", n);
    end
  end
`endif

endmodule
