// =============================================================================
// tb_gang.sv : testbench of the 800G pair
// =============================================================================

module tb_gang;
  import yf_pkg::*;
  import yf_tb_pkg::*;

  localparam int unsigned PRIMARY   = 0;
  localparam int unsigned SECONDARY = 1;
  localparam int unsigned SIDES     = 2;
  localparam int unsigned PAIR_W    = SIDES * BEAT_W;

  // A register change reaches the pair view two cycles later (interface
  // 11.1), and the exchange delays line TX by two more (11.3). A break of a
  // formed pair stops both directions for four cycles (11.2).
  localparam int unsigned PAIR_VIEW_CYCLES  = 2;
  localparam int unsigned EXCHANGE_CYCLES   = 2;
  localparam int unsigned BREAK_STOP_CYCLES = 4;
  localparam int unsigned RESET_SKEW_CYCLES = 3;
  localparam int unsigned RESET_CYCLES      = 4;

  // ===========================================================================
  // Clock, resets and cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  logic   rst_n_secondary;
  longint cycle;
  int     segment;
  longint watchdog_limit;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The pair top has no reset of the primary alone. The primary is reset by
  // i_rst_n while the reset port of the secondary is forced high, because a
  // force on the port of the primary reaches the common reset net.
  logic hold_secondary;
  logic side_rst_n[SIDES];
  logic pair_rst_n;
  assign side_rst_n[PRIMARY]   = rst_n;
  assign side_rst_n[SECONDARY] = (rst_n | hold_secondary) & rst_n_secondary;
  assign pair_rst_n            = side_rst_n[PRIMARY] & side_rst_n[SECONDARY];

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                  apb_psel     [SIDES];
  logic                  apb_penable  [SIDES];
  logic                  apb_pwrite   [SIDES];
  logic [APB_ADDR_W-1:0] apb_paddr    [SIDES];
  logic [APB_DATA_W-1:0] apb_pwdata   [SIDES];
  logic [           3:0] apb_pstrb    [SIDES];
  logic [           2:0] apb_pprot    [SIDES];
  logic [APB_DATA_W-1:0] apb_prdata   [SIDES];
  logic                  apb_pready   [SIDES];
  logic                  apb_pslverr  [SIDES];
  logic                  irq          [SIDES];
  logic                  tx_tvalid;
  logic                  tx_tready;
  logic [    PAIR_W-1:0] tx_tdata;
  logic                  rx_tvalid;
  logic                  rx_tready;
  logic [    PAIR_W-1:0] rx_tdata;
  logic [     SIDES-1:0] rx_tuser;
  logic                  line_tx_valid[SIDES];
  beat_t                 line_tx_data [SIDES];
  symbol_mask_t          line_tx_pilot[SIDES];
  logic                  line_rx_valid[SIDES];
  llr_beat_t             line_rx_llr  [SIDES];

  yf_gang_pair u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rst_n_secondary (rst_n_secondary),
      .i_apb_psel        (apb_psel[PRIMARY]),
      .i_apb_penable     (apb_penable[PRIMARY]),
      .i_apb_pwrite      (apb_pwrite[PRIMARY]),
      .i_apb_paddr       (apb_paddr[PRIMARY]),
      .i_apb_pwdata      (apb_pwdata[PRIMARY]),
      .i_apb_pstrb       (apb_pstrb[PRIMARY]),
      .i_apb_pprot       (apb_pprot[PRIMARY]),
      .o_apb_prdata      (apb_prdata[PRIMARY]),
      .o_apb_pready      (apb_pready[PRIMARY]),
      .o_apb_pslverr     (apb_pslverr[PRIMARY]),
      .i_apb2_psel       (apb_psel[SECONDARY]),
      .i_apb2_penable    (apb_penable[SECONDARY]),
      .i_apb2_pwrite     (apb_pwrite[SECONDARY]),
      .i_apb2_paddr      (apb_paddr[SECONDARY]),
      .i_apb2_pwdata     (apb_pwdata[SECONDARY]),
      .i_apb2_pstrb      (apb_pstrb[SECONDARY]),
      .i_apb2_pprot      (apb_pprot[SECONDARY]),
      .o_apb2_prdata     (apb_prdata[SECONDARY]),
      .o_apb2_pready     (apb_pready[SECONDARY]),
      .o_apb2_pslverr    (apb_pslverr[SECONDARY]),
      .o_irq             (irq[PRIMARY]),
      .o_irq2            (irq[SECONDARY]),
      .i_tx_tvalid       (tx_tvalid),
      .o_tx_tready       (tx_tready),
      .i_tx_tdata        (tx_tdata),
      .o_rx_tvalid       (rx_tvalid),
      .i_rx_tready       (rx_tready),
      .o_rx_tdata        (rx_tdata),
      .o_rx_tuser        (rx_tuser),
      .o_line_tx_valid   (line_tx_valid[PRIMARY]),
      .o_line_tx_data    (line_tx_data[PRIMARY]),
      .o_line_tx_pilot   (line_tx_pilot[PRIMARY]),
      .o_line2_tx_valid  (line_tx_valid[SECONDARY]),
      .o_line2_tx_data   (line_tx_data[SECONDARY]),
      .o_line2_tx_pilot  (line_tx_pilot[SECONDARY]),
      .i_line_rx_valid   (line_rx_valid[PRIMARY]),
      .i_line_rx_llr     (line_rx_llr[PRIMARY]),
      .i_line2_rx_valid  (line_rx_valid[SECONDARY]),
      .i_line2_rx_llr    (line_rx_llr[SECONDARY])
  );

  // host ports of each instance, for the checks of the pair
  logic  half_tx_tready[SIDES];
  logic  half_rx_tvalid[SIDES];
  logic  half_rx_tuser [SIDES];
  beat_t half_rx_tdata [SIDES];

  assign half_tx_tready[PRIMARY]   = u_dut.u_primary.o_tx_tready;
  assign half_tx_tready[SECONDARY] = u_dut.u_secondary.o_tx_tready;
  assign half_rx_tvalid[PRIMARY]   = u_dut.u_primary.o_rx_tvalid;
  assign half_rx_tvalid[SECONDARY] = u_dut.u_secondary.o_rx_tvalid;
  assign half_rx_tuser[PRIMARY]    = u_dut.u_primary.o_rx_tuser;
  assign half_rx_tuser[SECONDARY]  = u_dut.u_secondary.o_rx_tuser;
  assign half_rx_tdata[PRIMARY]    = u_dut.u_primary.o_rx_tdata;
  assign half_rx_tdata[SECONDARY]  = u_dut.u_secondary.o_rx_tdata;

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  yf_apb_master #(
      .INSTANCE(4)
  ) u_apb_p (
      .i_clk    (clk),
      .i_rst_n  (side_rst_n[PRIMARY]),
      .i_cycle  (cycle),
      .o_psel   (apb_psel[PRIMARY]),
      .o_penable(apb_penable[PRIMARY]),
      .o_pwrite (apb_pwrite[PRIMARY]),
      .o_paddr  (apb_paddr[PRIMARY]),
      .o_pwdata (apb_pwdata[PRIMARY]),
      .o_pstrb  (apb_pstrb[PRIMARY]),
      .o_pprot  (apb_pprot[PRIMARY]),
      .i_prdata (apb_prdata[PRIMARY]),
      .i_pready (apb_pready[PRIMARY]),
      .i_pslverr(apb_pslverr[PRIMARY])
  );

  yf_apb_master #(
      .INSTANCE(6)
  ) u_apb_s (
      .i_clk    (clk),
      .i_rst_n  (side_rst_n[SECONDARY]),
      .i_cycle  (cycle),
      .o_psel   (apb_psel[SECONDARY]),
      .o_penable(apb_penable[SECONDARY]),
      .o_pwrite (apb_pwrite[SECONDARY]),
      .o_paddr  (apb_paddr[SECONDARY]),
      .o_pwdata (apb_pwdata[SECONDARY]),
      .o_pstrb  (apb_pstrb[SECONDARY]),
      .o_pprot  (apb_pprot[SECONDARY]),
      .i_prdata (apb_prdata[SECONDARY]),
      .i_pready (apb_pready[SECONDARY]),
      .i_pslverr(apb_pslverr[SECONDARY])
  );

  yf_axis_source #(
      .INSTANCE(1),
      .HALVES  (SIDES)
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (pair_rst_n),
      .i_cycle  (cycle),
      .i_segment(segment),
      .o_tvalid (tx_tvalid),
      .i_tready (tx_tready),
      .o_tdata  (tx_tdata)
  );

  yf_axis_sink #(
      .INSTANCE(2),
      .HALVES  (SIDES)
  ) u_host_rx (
      .i_clk    (clk),
      .i_rst_n  (pair_rst_n),
      .i_cycle  (cycle),
      .i_segment(segment),
      .i_tvalid (rx_tvalid),
      .o_tready (rx_tready),
      .i_tdata  (rx_tdata),
      .i_tuser  (rx_tuser)
  );

  yf_line_monitor #(
      .FILE_SUFFIX("_p")
  ) u_line_p (
      .i_clk    (clk),
      .i_rst_n  (side_rst_n[PRIMARY]),
      .i_cycle  (cycle),
      .i_segment(segment),
      .i_valid  (line_tx_valid[PRIMARY]),
      .i_data   (line_tx_data[PRIMARY]),
      .i_pilot  (line_tx_pilot[PRIMARY])
  );

  yf_line_monitor #(
      .FILE_SUFFIX("_s")
  ) u_line_s (
      .i_clk    (clk),
      .i_rst_n  (side_rst_n[SECONDARY]),
      .i_cycle  (cycle),
      .i_segment(segment),
      .i_valid  (line_tx_valid[SECONDARY]),
      .i_data   (line_tx_data[SECONDARY]),
      .i_pilot  (line_tx_pilot[SECONDARY])
  );

  // The far end keeps sending while one instance is in reset, so the lines
  // pause only for the reset of both.
  yf_line_rx_driver #(
      .INSTANCE(3)
  ) u_line_rx_p (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .o_valid(line_rx_valid[PRIMARY]),
      .o_llr  (line_rx_llr[PRIMARY])
  );

  yf_line_rx_driver #(
      .INSTANCE(5)
  ) u_line_rx_s (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .o_valid(line_rx_valid[SECONDARY]),
      .o_llr  (line_rx_llr[SECONDARY])
  );

  // ===========================================================================
  // Register values
  // ===========================================================================
  localparam logic [31:0] GANG_PRIMARY_ON   = (32'h1 << GANG_ENABLE) | (32'h1 << GANG_PRIMARY);
  localparam logic [31:0] GANG_SECONDARY_ON = 32'h1 << GANG_ENABLE;

  localparam logic [31:0] CTRL_TX_RUN  = 32'h1 << CTRL_TX_ENABLE;
  localparam logic [31:0] CTRL_RX_RUN  = 32'h1 << CTRL_RX_ENABLE;
  localparam logic [31:0] CTRL_BOTH    = CTRL_TX_RUN | CTRL_RX_RUN;
  localparam logic [31:0] CTRL_LOOP    = CTRL_BOTH | (32'h1 << CTRL_LOOPBACK);
  localparam logic [31:0] CTRL_TX_SOFT = 32'h1 << CTRL_TX_SOFT_RESET;
  localparam logic [31:0] CTRL_RX_SOFT = 32'h1 << CTRL_RX_SOFT_RESET;
  localparam logic [31:0] CTRL_STC     = 32'h1 << CTRL_MODE;

  localparam logic [31:0] STATUS_PARTNER    = 32'h1 << GANG_STATUS_PARTNER;
  localparam logic [31:0] STATUS_FORMED     = 32'h1 << GANG_STATUS_FORMED;
  localparam logic [31:0] STATUS_LOCKED     = 32'h1 << GANG_STATUS_LOCKED;
  localparam logic [31:0] STATUS_LEAD_VALID = 32'h1 << GANG_STATUS_LEAD_VALID;
  localparam logic [31:0] STATUS_TX_RUN     = 32'h1 << GANG_STATUS_TX_RUN;
  localparam logic [31:0] STATUS_RX_RUN     = 32'h1 << GANG_STATUS_RX_RUN;
  localparam logic [31:0] STATUS_PAIR_ALL   = 32'h3F;

  localparam logic [31:0] CAUSE_PARTNER = 32'h1 << GANG_INT_PARTNER;
  localparam logic [31:0] CAUSE_LEAD    = 32'h1 << GANG_INT_LEAD;
  localparam logic [31:0] CAUSE_FLUSH   = 32'h1 << GANG_INT_FLUSH;
  localparam logic [31:0] CAUSE_LOCK    = 32'h1 << GANG_INT_LOCK;
  localparam logic [31:0] CAUSES_ALL    = (32'h1 << GANG_INT_CAUSES) - 1;

  localparam logic [31:0] INT_ALL       = (32'h1 << INT_CAUSES) - 1;
  localparam logic [31:0] INT_ALARMS    = (32'h1 << INT_SD) | (32'h1 << INT_SF);
  localparam logic [31:0] CNT_SNAPSHOT  = 32'h1;
  localparam logic [31:0] CNT_CLEAR     = 32'h3;
  localparam logic [31:0] INJECT_2E3    = (32'd8 << 24) | 32'd372;

  localparam logic [APB_ADDR_W-1:0] ADDR_FIFO_DROPS_LO = REG_CNT_BASE + 8 * CNT_FIFO_DROPS;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNDERRUNS_LO  = REG_CNT_BASE + 8 * CNT_TX_UNDERRUNS;

  int results;
  int runs;

  // ===========================================================================
  // Register access of either instance
  // ===========================================================================
  function automatic string side_suffix(input int side);
    return side == PRIMARY ? "_p" : "_s";
  endfunction

  function automatic string side_name(input int side);
    return side == PRIMARY ? "primary" : "secondary";
  endfunction

  function automatic longint access_cycle(input int side);
    return side == PRIMARY ? u_apb_p.access_cycle : u_apb_s.access_cycle;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_read(input int side, input logic [APB_ADDR_W-1:0] addr,
                          output logic [31:0] data);
    if (side == PRIMARY) u_apb_p.read(addr, data);
    else u_apb_s.read(addr, data);
  endtask

  task automatic reg_expect(input int side, input string name, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] expected);
    logic [31:0] data;
    reg_read(side, addr, data);
    check_equal($sformatf("%s %s", name, side_name(side)), data, expected);
  endtask

  // Every write goes to the results with its access phase, and CTRL and GANG
  // also to the shadow from which the pair state is followed.
  logic [31:0] ctrl_shadow[SIDES];
  logic [31:0] gang_shadow[SIDES];

  task automatic reg_write(input int side, input logic [APB_ADDR_W-1:0] addr,
                           input logic [31:0] data);
    if (side == PRIMARY) u_apb_p.write(addr, data);
    else u_apb_s.write(addr, data);
    $fdisplay(results, "apb_write%s %0d 0x%03h 0x%0h", side_suffix(side), access_cycle(side), addr,
              data);
    if (addr == REG_CTRL) ctrl_shadow[side] = data;
    if (addr == REG_GANG) gang_shadow[side] = data & 32'h3;
    pair_update(side, addr == REG_GANG, access_cycle(side) + 1);
  endtask

  task automatic write_both(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] primary_data,
                            input logic [31:0] secondary_data);
    fork
      reg_write(PRIMARY, addr, primary_data);
      reg_write(SECONDARY, addr, secondary_data);
    join
  endtask

  // Both reads start together, so their access phases fall in one cycle and
  // both see the same pair view.
  task automatic read_both(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data[SIDES]);
    logic [31:0] primary_data;
    logic [31:0] secondary_data;
    fork
      reg_read(PRIMARY, addr, primary_data);
      reg_read(SECONDARY, addr, secondary_data);
    join
    check(u_apb_p.access_cycle == u_apb_s.access_cycle, $sformatf(
          "reads of 0x%03h on both ports ended in cycles %0d and %0d", addr, u_apb_p.access_cycle,
          u_apb_s.access_cycle));
    data[PRIMARY]   = primary_data;
    data[SECONDARY] = secondary_data;
  endtask

  task automatic log_register(input string key, input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data[SIDES];
    read_both(addr, data);
    for (int side = 0; side < SIDES; side++)
      $fdisplay(results, "%s%s %0d 0x%0h", key, side_suffix(side), access_cycle(side), data[side]);
  endtask

  task automatic log_gang_registers();
    log_register("gang", REG_GANG);
    log_register("gang_status", REG_GANG_STATUS);
    log_register("gang_lead", REG_GANG_LEAD);
    log_register("gang_int_status", REG_GANG_INT_STATUS);
    log_register("gang_int_enable", REG_GANG_INT_ENABLE);
    log_register("status", REG_STATUS);
    log_register("int_status", REG_INT_STATUS);
  endtask

  typedef longint counts_t[COUNTERS];

  task automatic log_counters(input int side, input string label, input logic [31:0] control,
                              output counts_t values);
    logic  [31:0] low;
    logic  [31:0] high;
    string        line;
    reg_write(side, REG_CNT_CTRL, control);
    line = $sformatf("counters%s %s %0d %0d", side_suffix(side), label, access_cycle(side),
                     control[1]);
    for (int n = 0; n < COUNTERS; n++) begin
      reg_read(side, REG_CNT_BASE + APB_ADDR_W'(8 * n), low);
      reg_read(side, REG_CNT_BASE + APB_ADDR_W'(8 * n + 4), high);
      check(high[31:16] == '0, $sformatf("counter %0d of the %s: high word bits 31:16 are not zero",
                                         n, side_name(side)));
      values[n] = longint'({high[15:0], low});
      line = {line, $sformatf(" %0d", values[n])};
    end
    $fdisplay(results, "%s", line);
  endtask

  task automatic log_counters_both(input string label, input logic [31:0] control,
                                   output counts_t values[SIDES]);
    counts_t primary_values;
    counts_t secondary_values;
    fork
      log_counters(PRIMARY, label, control, primary_values);
      log_counters(SECONDARY, label, control, secondary_values);
    join
    values[PRIMARY]   = primary_values;
    values[SECONDARY] = secondary_values;
  endtask

  task automatic clear_causes();
    fork
      begin
        reg_write(PRIMARY, REG_GANG_INT_STATUS, CAUSES_ALL);
        reg_write(PRIMARY, REG_INT_STATUS, INT_ALL);
      end
      begin
        reg_write(SECONDARY, REG_GANG_INT_STATUS, CAUSES_ALL);
        reg_write(SECONDARY, REG_INT_STATUS, INT_ALL);
      end
    join
    for (int side = 0; side < SIDES; side++) begin
      $fdisplay(results, "gang_int_clear%s %0d 0x%0h", side_suffix(side), access_cycle(side) - 2,
                CAUSES_ALL);
      $fdisplay(results, "int_clear%s %0d", side_suffix(side), access_cycle(side));
    end
  endtask

  // GANG_STATUS of both instances read in one cycle, equal and as expected
  // under the mask
  task automatic expect_pair_status(input string when, input logic [31:0] mask,
                                    input logic [31:0] expected, output logic [31:0] status);
    logic [31:0] data[SIDES];
    read_both(REG_GANG_STATUS, data);
    for (int side = 0; side < SIDES; side++) begin
      $fdisplay(results, "gang_status%s %0d 0x%0h", side_suffix(side), access_cycle(side),
                data[side]);
      check((data[side] & mask) == expected, $sformatf(
            "GANG_STATUS of the %s %s: read 0x%0h, expected 0x%0h under mask 0x%0h",
            side_name(side), when, data[side], expected, mask));
    end
    status = data[PRIMARY];
  endtask

  // ===========================================================================
  // Pair state followed from the register writes
  // ===========================================================================
  // rx_runs.txt holds the cycles in which the pair receive direction starts
  // and stops, two cycles of the pair view after the cycle in which the
  // write takes effect, and the resets.
  bit     side_up    [SIDES];
  bit     alone      [SIDES];
  bit     single_reset;
  bit     pair_tx;
  bit     pair_rx;
  bit     pair_was_formed;
  longint break_end;
  longint skew_until;

  task automatic rx_log(input string what, input longint at);
    if (runs != 0) $fdisplay(runs, "%s %0d", what, at);
  endtask

  longint rx_drop_until;

  task automatic allow_rx_drop(input longint last_cycle);
    u_host_rx.drop_allowed = 1'b1;
    if (last_cycle > rx_drop_until) rx_drop_until = last_cycle;
  endtask

  always @(posedge clk) if (cycle > rx_drop_until) u_host_rx.drop_allowed = 1'b0;

  function automatic bit side_present(input int side);
    return side_up[side] && gang_shadow[side][GANG_ENABLE];
  endfunction

  function automatic bit pair_formed();
    return side_present(PRIMARY) && side_present(SECONDARY) &&
        !ctrl_shadow[PRIMARY][CTRL_MODE] && !ctrl_shadow[SECONDARY][CTRL_MODE] &&
        gang_shadow[PRIMARY][GANG_PRIMARY] != gang_shadow[SECONDARY][GANG_PRIMARY];
  endfunction

  function automatic bit side_tx(input int side);
    return ctrl_shadow[side][CTRL_TX_ENABLE] && !ctrl_shadow[side][CTRL_TX_SOFT_RESET];
  endfunction

  function automatic bit side_rx(input int side);
    return ctrl_shadow[side][CTRL_RX_ENABLE] && !ctrl_shadow[side][CTRL_RX_SOFT_RESET];
  endfunction

  // An instance without GANG.ENABLE runs alone, so the halves are compared
  // only while each is a half of the pair or idle alone.
  function automatic bit halves_alike();
    for (int side = 0; side < SIDES; side++)
      if (!side_present(side) && (side_tx(side) || side_rx(side))) return 1'b0;
    return 1'b1;
  endfunction

  // The line of an instance that joins the pair may fall for a few cycles
  // before the pair line starts, and is checked for gaps after that.
  task automatic rejoin_line(input int side);
    if (side == PRIMARY) u_line_p.stop_allowed <= 1'b1;
    else u_line_s.stop_allowed <= 1'b1;
    @(posedge clk);
    for (int wait_count = 0; wait_count < 8 && line_tx_valid[side] === 1'b1; wait_count++)
      @(posedge clk);
    @(posedge clk);
    if (side == PRIMARY) u_line_p.stop_allowed <= 1'b0;
    else u_line_s.stop_allowed <= 1'b0;
  endtask

  // A start at the end of the stop of a break is applied in its own cycle,
  // because the lines still run until the break reaches the pair view, and
  // the line monitors must see them fall first.
  task automatic tx_start(input longint start, input bit delayed);
    if (delayed) while (cycle < start) @(posedge clk);
    u_host.run_started = 1'b0;
    u_host.gap_budget  = 0;
    segment <= segment + 1;
    u_line_p.stop_allowed <= 1'b0;
    u_line_s.stop_allowed <= 1'b0;
    u_line_p.start_cycle <= start + EXCHANGE_CYCLES;
    u_line_s.start_cycle <= start + EXCHANGE_CYCLES;
  endtask

  task automatic pair_update(input int side, input bit gang_written, input longint at);
    bit     tx_now;
    bit     rx_now;
    bit     alone_now;
    bit     formed_now;
    longint tx_view;

    formed_now = pair_formed();
    tx_now = formed_now && side_tx(PRIMARY) && side_tx(SECONDARY);
    rx_now = formed_now && side_rx(PRIMARY) && side_rx(SECONDARY);
    alone_now = side_up[side] && !side_present(side) && side_tx(side);

    // A break of a formed pair stops both directions for four cycles of the
    // pair view, or until the pair forms again if later.
    if (pair_was_formed && !formed_now) break_end = at + PAIR_VIEW_CYCLES + BREAK_STOP_CYCLES;
    pair_was_formed = formed_now;
    tx_view = at + PAIR_VIEW_CYCLES;

    if (rx_now != pair_rx) rx_log(rx_now ? "start" : "stop", at + PAIR_VIEW_CYCLES);
    if (!rx_now && pair_rx) allow_rx_drop(at + PAIR_VIEW_CYCLES + 4);
    if (tx_now && !pair_tx) begin
      if (break_end > tx_view) begin
        tx_view = break_end;
        fork
          tx_start(tx_view, 1'b1);
        join_none
      end else begin
        tx_start(tx_view, 1'b0);
      end
    end
    if (!tx_now && pair_tx) begin
      u_line_p.stop_allowed <= 1'b1;
      u_line_s.stop_allowed <= 1'b1;
    end

    // An instance without GANG.ENABLE transmits alone, so its line may stop
    // and start again, and it stops once more when it joins the pair.
    if (alone_now) begin
      if (side == PRIMARY) u_line_p.stop_allowed <= 1'b1;
      else u_line_s.stop_allowed <= 1'b1;
    end
    if (alone[side] && !alone_now && tx_now) fork
      rejoin_line(side);
    join_none
    alone[side] = alone_now;

    // A change of GANG.ENABLE stops the directions of that instance for a
    // cycle, so the halves are compared again only after it settles.
    if (gang_written) skew_until = at + RESET_SKEW_CYCLES;
    pair_tx = tx_now;
    pair_rx = rx_now;
  endtask

  // ===========================================================================
  // Pair outputs
  // ===========================================================================
  // Outside the cycles after a reset or a GANG.ENABLE change, and while both
  // instances are halves of the pair, the two instances show the same host
  // handshakes and line valid, and the pair ports are built from them.
  // Messages are formatted only on a failure, because these checks run in
  // every cycle.
  bit     released;
  logic   side_rst_n_q[SIDES];
  longint checked_cycles;

  always @(posedge clk) begin
    if (rst_n === 1'b1) released <= 1'b1;
    for (int side = 0; side < SIDES; side++) begin
      if (side_rst_n_q[side] === 1'b1 && side_rst_n[side] !== 1'b1)
        skew_until = cycle + RESET_SKEW_CYCLES;
      side_rst_n_q[side] <= side_rst_n[side];
    end

    if (released) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(
              {tx_tready, rx_tvalid, half_tx_tready[PRIMARY], half_tx_tready[SECONDARY],
               half_rx_tvalid[PRIMARY], half_rx_tvalid[SECONDARY], line_tx_valid[PRIMARY],
               line_tx_valid[SECONDARY], apb_pready[PRIMARY], apb_pready[SECONDARY],
               irq[PRIMARY], irq[SECONDARY]}))
        check(1'b0, $sformatf("control output unknown in cycle %0d", cycle));
      if (rx_tvalid === 1'b1 && $isunknown({rx_tuser, rx_tdata}))
        check(1'b0, $sformatf("o_rx_tdata or o_rx_tuser unknown with o_rx_tvalid in cycle %0d",
                              cycle));

      if (tx_tready !== (half_tx_tready[PRIMARY] & half_tx_tready[SECONDARY]))
        check(1'b0, $sformatf("o_tx_tready %b is not the AND of the halves %b %b in cycle %0d",
                              tx_tready, half_tx_tready[PRIMARY], half_tx_tready[SECONDARY],
                              cycle));
      if (rx_tvalid !== (half_rx_tvalid[PRIMARY] & half_rx_tvalid[SECONDARY]))
        check(1'b0, $sformatf("o_rx_tvalid %b is not the AND of the halves %b %b in cycle %0d",
                              rx_tvalid, half_rx_tvalid[PRIMARY], half_rx_tvalid[SECONDARY],
                              cycle));
      if (rx_tvalid === 1'b1 &&
          (rx_tdata !== {half_rx_tdata[SECONDARY], half_rx_tdata[PRIMARY]} ||
           rx_tuser !== {half_rx_tuser[SECONDARY], half_rx_tuser[PRIMARY]}))
        check(1'b0, $sformatf("o_rx_tdata or o_rx_tuser is not the pair of the halves in cycle %0d",
                              cycle));

      if (halves_alike() && cycle >= skew_until) begin
        if (half_tx_tready[PRIMARY] !== half_tx_tready[SECONDARY])
          check(1'b0, $sformatf(
                "o_tx_tready of the halves differ in cycle %0d: primary %b, secondary %b", cycle,
                half_tx_tready[PRIMARY], half_tx_tready[SECONDARY]));
        if (half_rx_tvalid[PRIMARY] !== half_rx_tvalid[SECONDARY])
          check(1'b0, $sformatf(
                "o_rx_tvalid of the halves differ in cycle %0d: primary %b, secondary %b", cycle,
                half_rx_tvalid[PRIMARY], half_rx_tvalid[SECONDARY]));
        if (line_tx_valid[PRIMARY] !== line_tx_valid[SECONDARY])
          check(1'b0, $sformatf(
                "line TX valid differs between the lines in cycle %0d: primary %b, secondary %b",
                cycle, line_tx_valid[PRIMARY], line_tx_valid[SECONDARY]));
      end
    end
  end

  // ===========================================================================
  // Halves of each host RX beat
  // ===========================================================================
  // Where the host stream loops back, every unflagged 2048-bit beat must be
  // one that was sent, both halves from the same beat, in the order sent. A
  // zero pair is an underrun fill of both lines.
  bit          pairing_check;
  int          sent_index    [string];
  beat_t       sent_secondary[$];
  int          last_index;
  int unsigned pairs_matched;
  int unsigned zero_pairs;

  always @(posedge clk) begin
    string key;
    if (pairing_check && pair_rst_n) begin
      if (tx_tvalid && tx_tready) begin
        key = $sformatf("%h", tx_tdata[0+:BEAT_W]);
        sent_index[key] = sent_secondary.size();
        sent_secondary.push_back(tx_tdata[BEAT_W+:BEAT_W]);
      end
      if (rx_tvalid === 1'b1 && rx_tready && rx_tuser === '0) begin
        key = $sformatf("%h", rx_tdata[0+:BEAT_W]);
        if (rx_tdata === '0) begin
          zero_pairs++;
        end else if (!sent_index.exists(key)) begin
          check(1'b0, $sformatf(
                "unflagged host RX beat in cycle %0d: primary half was never sent", cycle));
        end else begin
          check(sent_secondary[sent_index[key]] === rx_tdata[BEAT_W+:BEAT_W], $sformatf(
                "unflagged host RX beat in cycle %0d: secondary half is not that of host beat %0d",
                cycle, sent_index[key]));
          check(sent_index[key] > last_index, $sformatf(
                "host RX beat in cycle %0d is host beat %0d, after beat %0d", cycle,
                sent_index[key], last_index));
          last_index = sent_index[key];
          pairs_matched++;
        end
      end
    end
  end

  // ===========================================================================
  // Receive output in steady state
  // ===========================================================================
  // With both lines valid in every cycle and the sink always ready, every host
  // beat position leaves at a fixed cycle of its frame, so the pair RX valid
  // repeats with the frame period. A TX event must leave that pattern and the
  // flags alone.
  bit          rx_history   [BRD_FRAME_BEATS];
  longint      steady_from;
  longint      steady_to;
  int unsigned steady_cycles;

  always @(posedge clk) begin
    int slot;
    slot = int'(cycle % BRD_FRAME_BEATS);
    if (cycle >= steady_from && cycle <= steady_to) begin
      steady_cycles <= steady_cycles + 1;
      check(rx_tvalid === rx_history[slot], $sformatf(
            "o_rx_tvalid %b in cycle %0d, %b one frame earlier", rx_tvalid, cycle,
            rx_history[slot]));
      if (rx_tvalid === 1'b1)
        check(rx_tuser === '0, $sformatf("host RX beat flagged %b in cycle %0d", rx_tuser, cycle));
    end
    rx_history[slot] = rx_tvalid === 1'b1;
  end

  // ===========================================================================
  // Lines
  // ===========================================================================
  int unsigned line_skew   [SIDES];
  int unsigned gap_percent [SIDES];
  int unsigned lead_bound;
  int          lead_target;
  longint      lines_started;

  function automatic int unsigned line_plusarg(input string name, input int side,
                                               input int unsigned value);
    int unsigned given;
    if ($value$plusargs($sformatf("%s_%s=%%d", name, side == PRIMARY ? "P" : "S"), given))
      return given;
    return value;
  endfunction

  // With SWAP_LINES the line of each role enters the port of the other.
  task automatic lines_open();
    bit swap;
    swap = $test$plusargs("SWAP_LINES");
    u_line_rx_p.open_files(swap ? "line_llr_s.hex" : "line_llr_p.hex", "line_rx_p.log");
    u_line_rx_s.open_files(swap ? "line_llr_p.hex" : "line_llr_s.hex", "line_rx_s.log");

    u_line_rx_p.gap_percent   = line_plusarg("LINE_GAP_PCT", PRIMARY, u_line_rx_p.gap_percent);
    u_line_rx_p.gap_max       = line_plusarg("LINE_GAP_MAX", PRIMARY, u_line_rx_p.gap_max);
    u_line_rx_p.outage_kind   = line_plusarg("RX_OUTAGE", PRIMARY, u_line_rx_p.outage_kind);
    u_line_rx_p.outage_beat   = line_plusarg("RX_OUTAGE_BEAT", PRIMARY, u_line_rx_p.outage_beat);
    u_line_rx_p.outage_length = line_plusarg("RX_OUTAGE_LENGTH", PRIMARY,
                                             u_line_rx_p.outage_length);
    u_line_rx_p.slip_beat     = line_plusarg("RX_SLIP_BEAT", PRIMARY, u_line_rx_p.slip_beat);
    u_line_rx_p.slip_amount   = line_plusarg("RX_SLIP", PRIMARY, u_line_rx_p.slip_amount);

    u_line_rx_s.gap_percent   = line_plusarg("LINE_GAP_PCT", SECONDARY, u_line_rx_s.gap_percent);
    u_line_rx_s.gap_max       = line_plusarg("LINE_GAP_MAX", SECONDARY, u_line_rx_s.gap_max);
    u_line_rx_s.outage_kind   = line_plusarg("RX_OUTAGE", SECONDARY, u_line_rx_s.outage_kind);
    u_line_rx_s.outage_beat   = line_plusarg("RX_OUTAGE_BEAT", SECONDARY, u_line_rx_s.outage_beat);
    u_line_rx_s.outage_length = line_plusarg("RX_OUTAGE_LENGTH", SECONDARY,
                                             u_line_rx_s.outage_length);
    u_line_rx_s.slip_beat     = line_plusarg("RX_SLIP_BEAT", SECONDARY, u_line_rx_s.slip_beat);
    u_line_rx_s.slip_amount   = line_plusarg("RX_SLIP", SECONDARY, u_line_rx_s.slip_amount);

    gap_percent[PRIMARY]   = u_line_rx_p.gap_percent;
    gap_percent[SECONDARY] = u_line_rx_s.gap_percent;
    for (int side = 0; side < SIDES; side++) line_skew[side] = line_plusarg("LINE_SKEW", side, 0);
    lead_bound  = 0;
    void'($value$plusargs("LEAD_BOUND=%d", lead_bound));
    lead_target = int'(line_skew[SECONDARY]) - int'(line_skew[PRIMARY]);
    $display("line skew %0d and %0d beats, gaps %0d and %0d percent, lead bound %0d",
             line_skew[PRIMARY], line_skew[SECONDARY], gap_percent[PRIMARY],
             gap_percent[SECONDARY], lead_bound);
  endtask

  task automatic lines_start();
    lines_started = cycle;
    fork
      begin
        wait_cycles(line_skew[PRIMARY]);
        u_line_rx_p.enable = 1'b1;
      end
      begin
        wait_cycles(line_skew[SECONDARY]);
        u_line_rx_s.enable = 1'b1;
      end
    join_none
  endtask

  function automatic bit lines_done();
    return u_line_rx_p.done && u_line_rx_s.done;
  endfunction

  // Keeps the beats of the two lines within lead_bound of the skew by holding
  // the gaps of the line that lags. Skew, gaps and outages still reach the
  // lead as the design sees it.
  always @(posedge clk) begin
    int drift;
    if (lead_bound != 0 && u_line_rx_p.enable && u_line_rx_s.enable) begin
      drift = int'(u_line_rx_p.beats_read) - int'(u_line_rx_s.beats_read) - lead_target;
      u_line_rx_p.gap_percent = drift <= -int'(lead_bound) ? 0 : gap_percent[PRIMARY];
      u_line_rx_s.gap_percent = drift >= int'(lead_bound) ? 0 : gap_percent[SECONDARY];
    end
  end

  // Counts cycles in which the line TX valid of either instance is low.
  task automatic count_line_gaps(input int cycles, output int low);
    low = 0;
    repeat (cycles) begin
      @(posedge clk);
      low += int'(line_tx_valid[PRIMARY] !== 1'b1) + int'(line_tx_valid[SECONDARY] !== 1'b1);
    end
  endtask

  task automatic wait_rx_idle(input int cycles);
    int quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      quiet = rx_tvalid === 1'b1 ? 0 : quiet + 1;
    end
  endtask

  // ===========================================================================
  // Pair setup
  // ===========================================================================
  task automatic pair_form();
    logic [31:0] status;
    write_both(REG_GANG, GANG_PRIMARY_ON, GANG_SECONDARY_ON);
    wait_cycles(PAIR_VIEW_CYCLES + 2);
    expect_pair_status("after pairing", STATUS_PAIR_ALL, STATUS_PARTNER | STATUS_FORMED, status);
    reg_expect(PRIMARY, "GANG", REG_GANG, GANG_PRIMARY_ON);
    reg_expect(SECONDARY, "GANG", REG_GANG, GANG_SECONDARY_ON);
  endtask

  function automatic logic [31:0] run_status(input logic [31:0] ctrl_value);
    return STATUS_PARTNER | STATUS_FORMED |
        (ctrl_value[CTRL_TX_ENABLE] ? STATUS_TX_RUN : 0) |
        (ctrl_value[CTRL_RX_ENABLE] ? STATUS_RX_RUN : 0);
  endfunction

  // Polls GANG_STATUS until the pair locks.
  task automatic wait_pair_locked(input string when, input int polls);
    logic [31:0] status;
    int          count = 0;
    do begin
      wait_cycles(32);
      expect_pair_status(when, 0, 0, status);
      count++;
    end while (!status[GANG_STATUS_LOCKED] && count < polls);
    check(status[GANG_STATUS_LOCKED], $sformatf("the pair did not lock within %0d polls %s",
                                                polls, when));
  endtask

  // ===========================================================================
  // Events in mid traffic
  // ===========================================================================
  // +EVENTS holds kind:cycle pairs, the cycle counted from the line start.
  typedef struct {
    string  kind;
    longint at;
  } event_t;

  event_t      planned[$];
  logic [31:0] run_ctrl;
  int unsigned break_cycles;

  task automatic parse_events();
    string  text;
    string  item;
    string  number;
    int     colon;
    event_t entry;
    int     place;
    if (!$value$plusargs("EVENTS=%s", text)) return;
    text = {text, ","};
    item = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != ",") begin
        item = {item, text.substr(i, i)};
        continue;
      end
      colon = -1;
      for (int j = 0; j < item.len(); j++) if (item[j] == ":") colon = j;
      if (colon <= 0) begin
        check(1'b0, $sformatf("event '%s' in +EVENTS has no cycle", item));
      end else begin
        number = item.substr(colon + 1, item.len() - 1);
        entry.kind = item.substr(0, colon - 1);
        entry.at = number.atoi();
        place = planned.size();
        while (place > 0 && planned[place-1].at > entry.at) place--;
        planned.insert(place, entry);
      end
      item = "";
    end
    foreach (planned[i]) $display("event %s at line cycle %0d", planned[i].kind, planned[i].at);
  endtask

  // Reset of one instance for four cycles, with the first access of its
  // reconfiguration in the first cycle after it. The partner keeps its own
  // configuration and sees the pair broken.
  task automatic reset_one(input int side);
    logic   [31:0] status;
    logic   [31:0] data;
    longint        release_cycle;
    int            partner;

    partner = 1 - side;
    allow_rx_drop(cycle + RESET_CYCLES + PAIR_VIEW_CYCLES + 4);
    u_line_p.stop_allowed <= 1'b1;
    u_line_s.stop_allowed <= 1'b1;
    if (side == PRIMARY) begin
      hold_secondary = 1'b1;
      force u_dut.u_secondary.i_rst_n = 1'b1;
      rst_n <= 1'b0;
    end else begin
      rst_n_secondary <= 1'b0;
    end
    rx_log(side == PRIMARY ? "reset_p" : "reset_s", cycle + 1);
    $fdisplay(results, "reset%s %0d", side_suffix(side), cycle + 1);
    side_up[side] = 1'b0;
    single_reset = 1'b1;
    ctrl_shadow[side] = '0;
    gang_shadow[side] = '0;
    pair_update(side, 1'b1, cycle + 1);
    wait_cycles(RESET_CYCLES - 1);
    @(posedge clk);
    release_cycle = cycle + 1;
    if (side == PRIMARY) begin
      rst_n <= 1'b1;
      #1;
      release u_dut.u_secondary.i_rst_n;
      hold_secondary = 1'b0;
    end else begin
      rst_n_secondary <= 1'b1;
    end
    side_up[side] = 1'b1;

    reg_write(side, REG_GANG, side == PRIMARY ? GANG_PRIMARY_ON : GANG_SECONDARY_ON);
    check(access_cycle(side) == release_cycle + 1, $sformatf(
          "APB access phase of the %s ended in cycle %0d, expected %0d after a setup phase in the first cycle after its reset",
          side_name(side), access_cycle(side), release_cycle + 1));
    reg_expect(side, "CTRL after its own reset", REG_CTRL, 0);
    reg_expect(partner, "CTRL kept through the reset of the partner", REG_CTRL, run_ctrl);
    reg_expect(partner, "GANG kept through the reset of the partner", REG_GANG,
               partner == PRIMARY ? GANG_PRIMARY_ON : GANG_SECONDARY_ON);
    reg_read(partner, REG_GANG_INT_STATUS, data);
    check(data[GANG_INT_PARTNER], $sformatf(
          "GANG_INT_STATUS 0x%0h of the %s: PARTNER not set by the reset of the partner", data,
          side_name(partner)));
    check(tx_tready === 1'b0 && rx_tvalid === 1'b0, $sformatf(
          "host ports active in cycle %0d with the pair broken by a reset", cycle));
    check(line_tx_valid[PRIMARY] === 1'b0 && line_tx_valid[SECONDARY] === 1'b0, $sformatf(
          "line TX valid in cycle %0d with the pair broken by a reset", cycle));
    expect_pair_status("with the partner configured again", STATUS_PAIR_ALL,
                       STATUS_PARTNER | STATUS_FORMED, status);

    reg_write(side, REG_CTRL, run_ctrl);
    wait_cycles(PAIR_VIEW_CYCLES + 2);
    expect_pair_status("after the restart", STATUS_PAIR_ALL & ~(STATUS_LOCKED | STATUS_LEAD_VALID),
                       run_status(run_ctrl), status);
  endtask

  // RX soft reset of one instance, released after 20 cycles with an access
  // right after the release. Both transmit lines must run on.
  task automatic rx_soft_one(input int side);
    int     low;
    longint release_cycle;
    fork
      begin
        reg_write(side, REG_CTRL, run_ctrl | CTRL_RX_SOFT);
        wait_cycles(20);
        reg_write(side, REG_CTRL, run_ctrl);
        release_cycle = access_cycle(side);
        reg_expect(side, "CTRL right after the RX soft reset", REG_CTRL, run_ctrl);
        check(access_cycle(side) == release_cycle + 2, $sformatf(
              "the access after the RX soft reset of the %s ended in cycle %0d, expected %0d",
              side_name(side), access_cycle(side), release_cycle + 2));
      end
      count_line_gaps(40, low);
    join
    if (run_ctrl[CTRL_TX_ENABLE])
      check(low == 0, $sformatf(
            "line TX valid low in %0d line cycles around the RX soft reset of the %s", low,
            side_name(side)));
  endtask

  // TX soft reset of one instance. Both lines stop and restart together, and
  // the receive outputs run on.
  task automatic tx_soft_one(input int side);
    longint stop_cycle;
    bit     steady;

    steady = $test$plusargs("RX_STEADY");
    if (steady) begin
      steady_from = cycle;
      steady_to   = cycle + BRD_FRAME_BEATS;
    end
    reg_write(side, REG_CTRL, run_ctrl | CTRL_TX_SOFT);
    stop_cycle = access_cycle(side);
    wait_cycles(PAIR_VIEW_CYCLES + 2);
    repeat (30) begin
      @(posedge clk);
      for (int half = 0; half < SIDES; half++) begin
        check(half_tx_tready[half] === 1'b0, $sformatf(
              "o_tx_tready of the %s high in cycle %0d after the TX soft reset of the %s",
              side_name(half), cycle, side_name(side)));
        check(line_tx_valid[half] === 1'b0, $sformatf(
              "line TX valid of the %s high in cycle %0d after the TX soft reset of the %s",
              side_name(half), cycle, side_name(side)));
      end
    end

    reg_write(side, REG_CTRL, run_ctrl);
    stop_cycle = access_cycle(side);
    fork
      reg_expect(side, "CTRL right after the TX restart", REG_CTRL, run_ctrl);
      begin
        @(posedge clk);
        check(tx_tready === 1'b0, "o_tx_tready high in the first cycle after the TX restart");
        check(tx_tvalid === 1'b1 || !u_host.enable,
              "host did not offer a beat in the first cycle after the TX restart");
      end
    join
    check(access_cycle(side) == stop_cycle + 2, $sformatf(
          "the access after the TX restart of the %s ended in cycle %0d, expected %0d",
          side_name(side), access_cycle(side), stop_cycle + 2));
  endtask

  // GANG.ENABLE, GANG.PRIMARY or CTRL.MODE of one instance changed, held for
  // break_cycles and put back. The pair is broken in between.
  task automatic break_pair(input string kind, input int side);
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] gang_value;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] broken;
    logic [31:0] restored;
    bit          enabled;

    gang_value = side == PRIMARY ? GANG_PRIMARY_ON : GANG_SECONDARY_ON;
    if (kind == "enable") begin
      addr = REG_GANG;
      broken = gang_value & ~(32'h1 << GANG_ENABLE);
      restored = gang_value;
    end else if (kind == "primary") begin
      addr = REG_GANG;
      broken = gang_value ^ (32'h1 << GANG_PRIMARY);
      restored = gang_value;
    end else begin
      addr = REG_CTRL;
      broken = run_ctrl | CTRL_STC;
      restored = run_ctrl;
    end
    enabled = kind != "enable";

    reg_write(side, addr, broken);
    wait_cycles(PAIR_VIEW_CYCLES + 4);
    expect_pair_status($sformatf("with %s of the %s changed", kind, side_name(side)),
                       STATUS_FORMED | STATUS_TX_RUN | STATUS_RX_RUN | STATUS_LOCKED, 0, status);
    for (int half = 0; half < SIDES; half++) begin
      if (half == side && !enabled) continue;
      reg_read(half, REG_GANG_INT_STATUS, data);
      check(data[GANG_INT_PARTNER], $sformatf(
            "GANG_INT_STATUS 0x%0h of the %s: PARTNER not set with %s of the %s changed", data,
            side_name(half), kind, side_name(side)));
    end
    repeat (break_cycles) begin
      @(posedge clk);
      check(rx_tvalid === 1'b0, $sformatf("o_rx_tvalid high in cycle %0d with the pair broken",
                                          cycle));
      check(tx_tready === 1'b0, $sformatf("o_tx_tready high in cycle %0d with the pair broken",
                                          cycle));
      for (int half = 0; half < SIDES; half++)
        if (half != side || enabled)
          check(line_tx_valid[half] === 1'b0, $sformatf(
                "line TX valid of the %s high in cycle %0d with the pair broken", side_name(half),
                cycle));
    end
    for (int half = 0; half < SIDES; half++) begin
      if (half == side && !enabled) continue;
      reg_read(half, REG_STATUS, data);
      check(!data[STATUS_RX_LOCKED], $sformatf(
            "STATUS 0x%0h of the %s: receiver locked with the pair broken", data,
            side_name(half)));
    end

    reg_write(side, addr, restored);
    wait_cycles(PAIR_VIEW_CYCLES + 4);
    expect_pair_status($sformatf("with %s of the %s put back", kind, side_name(side)),
                       STATUS_PAIR_ALL & ~(STATUS_LOCKED | STATUS_LEAD_VALID), run_status(run_ctrl),
                       status);
  endtask

  // Lines locked one frame apart or more, or with the lead past the limit:
  // both lines hold a position, the pair is not locked, the LEAD cause is set
  // and no host beat has left.
  task automatic expect_lead_beyond();
    logic [31:0] data[SIDES];
    logic [31:0] status;
    logic signed [GANG_LEAD_W-1:0] lead;
    read_both(REG_STATUS, data);
    for (int side = 0; side < SIDES; side++)
      check(data[side][STATUS_RX_LOCKED], $sformatf(
            "STATUS 0x%0h of the %s: line not locked", data[side], side_name(side)));
    expect_pair_status("with the lead beyond the limit", STATUS_LOCKED | STATUS_LEAD_VALID,
                       STATUS_LEAD_VALID, status);
    read_both(REG_GANG_LEAD, data);
    lead = data[PRIMARY][GANG_LEAD_W-1:0];
    check(data[PRIMARY] === data[SECONDARY], $sformatf(
          "GANG_LEAD differs between the halves: 0x%0h and 0x%0h", data[PRIMARY],
          data[SECONDARY]));
    check(lead > GANG_LEAD_MAX || lead < -GANG_LEAD_MAX, $sformatf(
          "GANG_LEAD %0d is within the limit", lead));
    $fdisplay(results, "gang_lead_p %0d 0x%0h", u_apb_p.access_cycle, data[PRIMARY]);
    $fdisplay(results, "gang_lead_s %0d 0x%0h", u_apb_s.access_cycle, data[SECONDARY]);
    read_both(REG_GANG_INT_STATUS, data);
    for (int side = 0; side < SIDES; side++)
      check(data[side][GANG_INT_LEAD] && !data[side][GANG_INT_LOCK], $sformatf(
            "GANG_INT_STATUS 0x%0h of the %s: expected LEAD and no LOCK", data[side],
            side_name(side)));
    check(u_host_rx.received == 0, $sformatf(
          "%0d host RX beats left with the lead beyond the limit", u_host_rx.received));
    $display("lead %0d beats beyond the limit in cycle %0d", lead, cycle);
  endtask

  // Swapped lines: both formed, neither line nor the pair locked.
  task automatic expect_unlocked();
    logic [31:0] data[SIDES];
    logic [31:0] status;
    read_both(REG_STATUS, data);
    for (int side = 0; side < SIDES; side++)
      check(!data[side][STATUS_RX_LOCKED], $sformatf(
            "STATUS 0x%0h of the %s: receiver locked", data[side], side_name(side)));
    expect_pair_status("with no line locked", STATUS_FORMED | STATUS_LOCKED | STATUS_LEAD_VALID,
                       STATUS_FORMED, status);
    check(u_host_rx.received == 0, $sformatf("%0d host RX beats left without a lock",
                                             u_host_rx.received));
  endtask

  task automatic run_event(input string kind);
    counts_t counts[SIDES];
    $display("event %s in cycle %0d", kind, cycle);
    case (kind)
      "rst_n_p": reset_one(PRIMARY);
      "rst_n_s": reset_one(SECONDARY);
      "rx_soft_p": rx_soft_one(PRIMARY);
      "rx_soft_s": rx_soft_one(SECONDARY);
      "tx_soft_p": tx_soft_one(PRIMARY);
      "tx_soft_s": tx_soft_one(SECONDARY);
      "enable_p": break_pair("enable", PRIMARY);
      "enable_s": break_pair("enable", SECONDARY);
      "primary_p": break_pair("primary", PRIMARY);
      "primary_s": break_pair("primary", SECONDARY);
      "mode_p": break_pair("mode", PRIMARY);
      "mode_s": break_pair("mode", SECONDARY);
      "host_pause": begin
        u_host.enable = 1'b0;
        wait_cycles(150 + $urandom_range(0, 100));
        u_host.gap_percent = 0;
        u_host.enable = 1'b1;
      end
      "expect_lead": expect_lead_beyond();
      "expect_unlocked": expect_unlocked();
      "expect_locked": wait_pair_locked("after the lead came back within the limit", 80);
      "clear": clear_causes();
      "snapshot": log_counters_both("line", CNT_CLEAR, counts);
      default: check(1'b0, $sformatf("unknown event '%s'", kind));
    endcase
  endtask

  // ===========================================================================
  // Alarms in loopback
  // ===========================================================================
  int unsigned alarm_interval;
  longint      alarm_start;
  int          alarm_polls;
  logic [31:0] last_alarm_status[SIDES];

  task automatic alarm_setup();
    int unsigned sd_set;
    int unsigned sd_clear;
    sd_set = 1843;
    sd_clear = 184;
    void'($value$plusargs("SD_SET=%d", sd_set));
    void'($value$plusargs("SD_CLEAR=%d", sd_clear));
    fork
      begin
        reg_write(PRIMARY, REG_INT_ENABLE, INT_ALARMS);
        reg_write(PRIMARY, REG_SD_SET, sd_set);
        reg_write(PRIMARY, REG_SD_CLEAR, sd_clear);
        reg_write(PRIMARY, REG_ALARM_INTERVAL, alarm_interval);
      end
      begin
        reg_write(SECONDARY, REG_INT_ENABLE, INT_ALARMS);
        reg_write(SECONDARY, REG_SD_SET, sd_set);
        reg_write(SECONDARY, REG_SD_CLEAR, sd_clear);
        reg_write(SECONDARY, REG_ALARM_INTERVAL, alarm_interval);
      end
    join
    alarm_start = u_apb_p.access_cycle + 1;
    for (int side = 0; side < SIDES; side++)
      $fdisplay(results, "alarm_setup%s %0d %0d %0d %0d %0d", side_suffix(side),
                access_cycle(side) + 1, alarm_interval, sd_set, sd_clear, 32'h1E3);
  endtask

  // One poll of both instances in the middle of interval k.
  task automatic alarm_poll(input int k);
    logic   [31:0] status[SIDES];
    logic   [31:0] causes[SIDES];
    longint        at;
    while (cycle < alarm_start + longint'(k) * alarm_interval + alarm_interval / 2) @(posedge clk);
    read_both(REG_STATUS, status);
    at = u_apb_p.access_cycle;
    read_both(REG_INT_STATUS, causes);
    for (int side = 0; side < SIDES; side++) begin
      $fdisplay(results, "alarm_poll%s interval%0d %0d %0d %0d %0d", side_suffix(side), k, at,
                status[side], causes[side], irq[side]);
      last_alarm_status[side] = status[side];
    end
    write_both(REG_INT_STATUS, INT_ALARMS, INT_ALARMS);
    $display("alarm poll %0d in cycle %0d: STATUS 0x%0h and 0x%0h", k, cycle, status[PRIMARY],
             status[SECONDARY]);
  endtask

  // ===========================================================================
  // gang: the pair in traffic
  // ===========================================================================
  task automatic test_gang();
    bit          loopback;
    bit          tx_traffic;
    int unsigned run_cycles;
    logic [31:0] status;
    logic [31:0] data[SIDES];
    longint      value[SIDES];
    counts_t     counts[SIDES];
    counts_t     idle_counts[SIDES];
    int unsigned inject_seed;

    loopback   = $test$plusargs("LOOPBACK");
    tx_traffic = loopback || $test$plusargs("TX_TRAFFIC");
    break_cycles = 300;
    void'($value$plusargs("BREAK_CYCLES=%d", break_cycles));
    run_cycles = 5 * BRD_FRAME_BEATS;
    void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
    runs = $fopen("rx_runs.txt", "w");
    parse_events();

    if (!loopback) lines_open();
    pair_form();

    // error injector on the secondary only
    if ($test$plusargs("INJECT_S")) begin
      inject_seed = 32'h6A46_0002;
      void'($value$plusargs("INJECT_SEED=%d", inject_seed));
      reg_write(SECONDARY, REG_INJECT_RATE, INJECT_2E3);
      reg_write(SECONDARY, REG_INJECT_SEED, inject_seed);
      reg_write(SECONDARY, REG_INJECT_CTRL, 32'h1);
      $fdisplay(results, "inject_s %0d %0d 1 %0d %0d", segment, u_apb_s.access_cycle,
                INJECT_2E3, inject_seed);
    end
    alarm_interval = 0;
    if ($value$plusargs("ALARM_INTERVAL=%d", alarm_interval)) alarm_setup();

    run_ctrl = loopback ? CTRL_LOOP : tx_traffic ? CTRL_BOTH : CTRL_RX_RUN;
    pairing_check = loopback;
    if (tx_traffic) u_host.enable = 1'b1;
    write_both(REG_CTRL, run_ctrl, run_ctrl);
    wait_cycles(PAIR_VIEW_CYCLES + 2);
    expect_pair_status("after the start", STATUS_PAIR_ALL & ~(STATUS_LOCKED | STATUS_LEAD_VALID),
                       run_status(run_ctrl), status);
    if (!loopback) lines_start();
    else lines_started = cycle;

    // traffic with the planned events
    alarm_polls = 0;
    while (loopback ? cycle < lines_started + run_cycles : !lines_done()) begin
      @(posedge clk);
      if (planned.size() > 0 && cycle >= lines_started + planned[0].at) begin
        run_event(planned[0].kind);
        void'(planned.pop_front());
      end
      if (alarm_interval != 0 && cycle >= alarm_start + longint'(alarm_polls) * alarm_interval +
          alarm_interval / 2) begin
        alarm_poll(alarm_polls);
        alarm_polls++;
      end
    end
    check(planned.size() == 0, $sformatf("%0d planned events never ran, the first '%s'",
                                         planned.size(),
                                         planned.size() > 0 ? planned[0].kind : ""));

    // In loopback the transmitters stop first, and the LOS timeout ends the
    // lock before the counters are read.
    if (loopback) write_both(REG_CTRL, CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK),
                             CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK));

    // results of both halves
    wait_rx_idle(600);
    log_counters_both("end", CNT_CLEAR, counts);
    log_counters_both("idle", CNT_SNAPSHOT, idle_counts);
    for (int side = 0; side < SIDES; side++) begin
      value[side] = counts[side][CNT_FIFO_DROPS];
      $fdisplay(results, "fifo_drops%s %0d", side_suffix(side), value[side]);
    end
    if ($test$plusargs("EXPECT_NO_DROPS")) begin
      check(value[PRIMARY] == 0 && value[SECONDARY] == 0, $sformatf(
            "host beats dropped with the sink always ready: %0d and %0d", value[PRIMARY],
            value[SECONDARY]));
    end
    if ($test$plusargs("EXPECT_DROPS")) begin
      check(value[PRIMARY] > 0, "no host beat dropped under backpressure");
      check(value[PRIMARY] == value[SECONDARY], $sformatf(
            "the halves dropped %0d and %0d host beats", value[PRIMARY], value[SECONDARY]));
    end
    if (tx_traffic) begin
      for (int side = 0; side < SIDES; side++) begin
        value[side] = counts[side][CNT_TX_UNDERRUNS];
        $fdisplay(results, "underruns%s 0 %0d %0d", side_suffix(side), segment, value[side]);
      end
      // a reset of one instance clears its counters alone
      if (!single_reset)
        check(value[PRIMARY] == value[SECONDARY], $sformatf(
              "the halves counted %0d and %0d underruns", value[PRIMARY], value[SECONDARY]));
    end
    if ($test$plusargs("EXPECT_SD_S")) begin
      check(alarm_polls > 0, "no alarm poll");
      check(last_alarm_status[SECONDARY][STATUS_SD] && !last_alarm_status[PRIMARY][STATUS_SD],
            $sformatf("STATUS.SD %b on the primary and %b on the secondary at the last poll",
                      last_alarm_status[PRIMARY][STATUS_SD],
                      last_alarm_status[SECONDARY][STATUS_SD]));
    end
    log_gang_registers();
    if ($test$plusargs("EXPECT_NO_HOST")) begin
      check(u_host_rx.received == 0, $sformatf("%0d host RX beats left", u_host_rx.received));
    end else begin
      check(u_host_rx.received > 0, "no host RX beat received");
      read_both(REG_GANG_INT_STATUS, data);
      for (int side = 0; side < SIDES; side++)
        check(data[side][GANG_INT_LOCK], $sformatf(
              "GANG_INT_STATUS 0x%0h of the %s: the pair never locked", data[side],
              side_name(side)));
    end
    if (pairing_check) begin
      check(pairs_matched > 0, "no unflagged host RX beat matched a sent beat");
      $display("%0d host RX beats matched sent beats, %0d zero pairs", pairs_matched, zero_pairs);
    end

    u_line_p.stop_allowed <= 1'b1;
    u_line_s.stop_allowed <= 1'b1;
    write_both(REG_CTRL, 0, 0);
    wait_rx_idle(100);
    $display("lines: %0d and %0d beats driven; host RX: %0d beats, %0d flagged, %0d stall cycles",
             u_line_rx_p.beats_driven, u_line_rx_s.beats_driven, u_host_rx.received,
             u_host_rx.flagged, u_host_rx.stall_cycles);
    $display("host TX: %0d beats accepted; pair outputs checked in %0d cycles", u_host.accepted,
             checked_cycles);
    if (steady_to > 0)
      check(steady_cycles > 0, "the steady receive output was never compared");
    $fclose(runs);
    runs = 0;
  endtask

  // ===========================================================================
  // reset_pulse: resets of one cycle of the secondary while the pair receives
  // ===========================================================================
  // Braided loopback, the host offering a beat in every cycle and the sink
  // always ready. Round k resets the secondary alone in cycle PULSE_AT + k
  // of the pair line, counted from its first beat, with the pair locked and
  // row pairs leaving the decoders about every four cycles. The secondary is
  // then set up again and the pair forms and locks anew, so the five rounds
  // cover five consecutive cycles of the same point of the reception.
  localparam logic [31:0] PULSE_ALIGN     = 32'h000C_0301;
  localparam logic [31:0] ALIGN_RESET     = 32'h000C_0302;
  localparam logic [31:0] CTRL_RX_LOOP    = CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK);
  localparam int unsigned PULSE_ROUNDS    = 5;
  localparam int unsigned PULSE_AT        = 800;
  localparam int unsigned PULSE_LOCK_POLL = 16;

  // The monitor counts the cycles with the reset of the secondary low and
  // keeps the last, sampled at the edge that ends each cycle. It also notes
  // whether a row pair left the decoders of the primary in that cycle, and
  // the cycle of the row pair before, which only the strobe between decoder
  // and gang logic shows.
  longint      secondary_low_last  = -1;
  int unsigned secondary_low_total = 0;
  bit          secondary_low_row;
  longint      secondary_row_before;
  longint      primary_row_last    = -1;

  always @(posedge clk) begin
    if (u_dut.u_primary.u_gang.i_row_valid === 1'b1) primary_row_last <= cycle;
    if (rst_n_secondary !== 1'b1) begin
      secondary_low_last   <= cycle;
      secondary_low_total  <= secondary_low_total + 1;
      secondary_low_row    <= u_dut.u_primary.u_gang.i_row_valid === 1'b1;
      secondary_row_before <= primary_row_last;
    end
  end

  // Called right after a rising edge: the reset of the secondary is low in
  // cycle low_cycle alone.
  task automatic secondary_pulse(input longint low_cycle);
    check(cycle < low_cycle, $sformatf(
          "reset of one cycle planned for cycle %0d, but cycle %0d has already ended", low_cycle,
          cycle));
    while (cycle + 1 < low_cycle) @(posedge clk);
    rst_n_secondary <= 1'b0;
    @(posedge clk);
    rst_n_secondary <= 1'b1;
  endtask

  // Pair setup of both instances or of the secondary alone, receive first
  // and then both directions
  task automatic pulse_setup(input bit both);
    if (both) begin
      write_both(REG_ALIGN, PULSE_ALIGN, PULSE_ALIGN);
      write_both(REG_CTRL, CTRL_RX_LOOP, CTRL_RX_LOOP);
      write_both(REG_CTRL, CTRL_LOOP, CTRL_LOOP);
    end else begin
      reg_write(SECONDARY, REG_GANG, GANG_SECONDARY_ON);
      reg_write(SECONDARY, REG_ALIGN, PULSE_ALIGN);
      reg_write(SECONDARY, REG_CTRL, CTRL_RX_LOOP);
      reg_write(SECONDARY, REG_CTRL, CTRL_LOOP);
    end
  endtask

  task automatic pulse_round(input int unsigned round, output bit on_row);
    logic   [31:0] status;
    logic   [31:0] data;
    longint        line_start;
    longint        low_cycle;
    int unsigned   total_before;

    // pair line start and lock
    while (line_tx_valid[PRIMARY] !== 1'b1) @(posedge clk);
    line_start = cycle;
    low_cycle  = line_start + PULSE_AT + round;
    do begin
      wait_cycles(PULSE_LOCK_POLL);
      expect_pair_status($sformatf("in round %0d before the reset", round), 0, 0, status);
    end while (!status[GANG_STATUS_LOCKED] && cycle + 2 * PULSE_LOCK_POLL < low_cycle);
    check(status[GANG_STATUS_LOCKED], $sformatf(
          "round %0d: the pair is not locked in cycle %0d, %0d cycles before the planned reset",
          round, cycle, low_cycle - cycle));

    // reset of one cycle, with the directions of both allowed to stop
    allow_rx_drop(low_cycle + PAIR_VIEW_CYCLES + 8);
    u_line_p.stop_allowed <= 1'b1;
    u_line_s.stop_allowed <= 1'b1;
    total_before = secondary_low_total;
    secondary_pulse(low_cycle);
    rx_log("reset_s", low_cycle);
    $fdisplay(results, "reset_s %0d", low_cycle);
    ctrl_shadow[SECONDARY] = '0;
    gang_shadow[SECONDARY] = '0;
    single_reset           = 1'b1;
    pair_update(SECONDARY, 1'b1, low_cycle);

    // The first access has its setup phase in the first cycle after the
    // reset, and both lines and both host ports stop.
    fork
      reg_expect(SECONDARY, "GANG after its reset of one cycle", REG_GANG, 0);
      begin
        wait_cycles(PAIR_VIEW_CYCLES + 6);
        repeat (16) begin
          @(posedge clk);
          check(line_tx_valid[PRIMARY] === 1'b0 && line_tx_valid[SECONDARY] === 1'b0,
                $sformatf("line TX valid in cycle %0d, after the reset of the secondary in %0d",
                          cycle, low_cycle));
          check(tx_tready === 1'b0 && rx_tvalid === 1'b0, $sformatf(
                "host ports active in cycle %0d, after the reset of the secondary in %0d", cycle,
                low_cycle));
        end
      end
    join
    check(secondary_low_total - total_before == 1 && secondary_low_last == low_cycle,
          $sformatf("reset of the secondary low in %0d cycles up to cycle %0d, expected %0d alone",
                    secondary_low_total - total_before, secondary_low_last, low_cycle));
    check(u_apb_s.access_cycle == low_cycle + 2, $sformatf(
          "APB access phase of the secondary in cycle %0d, expected %0d after a setup phase in the first cycle after its reset",
          u_apb_s.access_cycle, low_cycle + 2));
    on_row = secondary_low_row;
    $display("round %0d: secondary reset in line cycle %0d (cycle %0d) %s, row pair before in line cycle %0d",
             round, low_cycle - line_start, low_cycle, on_row ? "with a row pair leaving" :
             "between row pairs", secondary_row_before - line_start);

    // the secondary at its reset values, the primary as configured
    reg_expect(SECONDARY, "CTRL after its reset", REG_CTRL, 0);
    reg_expect(SECONDARY, "ALIGN after its reset", REG_ALIGN, ALIGN_RESET);
    reg_expect(SECONDARY, "GANG_STATUS after its reset", REG_GANG_STATUS, STATUS_PARTNER);
    reg_expect(SECONDARY, "GANG_INT_STATUS after its reset", REG_GANG_INT_STATUS, 0);
    reg_expect(SECONDARY, "GANG_INT_ENABLE after its reset", REG_GANG_INT_ENABLE, 0);
    reg_expect(SECONDARY, "INT_STATUS after its reset", REG_INT_STATUS, 0);
    reg_expect(PRIMARY, "GANG kept through the reset of the partner", REG_GANG, GANG_PRIMARY_ON);
    reg_expect(PRIMARY, "CTRL kept through the reset of the partner", REG_CTRL, CTRL_LOOP);
    reg_expect(PRIMARY, "ALIGN kept through the reset of the partner", REG_ALIGN, PULSE_ALIGN);
    reg_expect(PRIMARY, "GANG_STATUS with the partner reset", REG_GANG_STATUS, 0);
    reg_read(PRIMARY, REG_GANG_INT_STATUS, data);
    check(data[GANG_INT_PARTNER] && data[GANG_INT_FLUSH], $sformatf(
          "GANG_INT_STATUS 0x%0h of the primary: PARTNER and FLUSH not both set by the reset of the locked partner",
          data));

    // the pair formed again
    clear_causes();
    pulse_setup(1'b0);
    wait_cycles(PAIR_VIEW_CYCLES + 2);
    expect_pair_status($sformatf("in round %0d after the secondary was set up again", round),
                       STATUS_PAIR_ALL & ~(STATUS_LOCKED | STATUS_LEAD_VALID),
                       run_status(CTRL_LOOP), status);
  endtask

  task automatic test_reset_pulse();
    logic [31:0] data[SIDES];
    bit          on_row;
    int unsigned row_rounds;
    int unsigned matched_before;

    runs          = $fopen("rx_runs.txt", "w");
    run_ctrl      = CTRL_LOOP;
    pairing_check = 1'b1;
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    pair_form();
    pulse_setup(1'b1);

    row_rounds = 0;
    for (int unsigned round = 0; round < PULSE_ROUNDS; round++) begin
      pulse_round(round, on_row);
      row_rounds += int'(on_row);
    end
    check(row_rounds > 0, $sformatf(
          "none of the %0d resets of the secondary fell in a cycle with a row pair leaving the decoders",
          PULSE_ROUNDS));

    // the last pair locks and delivers again
    wait_pair_locked("after the last reset of the secondary", 80);
    read_both(REG_GANG_INT_STATUS, data);
    for (int side = 0; side < SIDES; side++)
      check(data[side][GANG_INT_LOCK], $sformatf(
            "GANG_INT_STATUS 0x%0h of the %s: the pair did not lock after the last reset",
            data[side], side_name(side)));
    matched_before = pairs_matched;
    for (int wait_count = 0; wait_count < PULSE_AT && pairs_matched == matched_before;
         wait_count++)
      @(posedge clk);
    check(pairs_matched > matched_before,
          "no unflagged host RX beat matched a sent beat after the last reset");
    $display("%0d of %0d resets with a row pair leaving; %0d host RX beats matched sent beats, %0d zero pairs",
             row_rounds, PULSE_ROUNDS, pairs_matched, zero_pairs);

    u_line_p.stop_allowed <= 1'b1;
    u_line_s.stop_allowed <= 1'b1;
    write_both(REG_CTRL, 0, 0);
    wait_rx_idle(100);
    $fclose(runs);
    runs = 0;
  endtask

  // ===========================================================================
  // role_swap: both roles exchanged while the pair transmits
  // ===========================================================================
  // Braided transmit only, the host offering a beat in every cycle. The swap
  // writes have their access phases A (the earlier) and A + apart. The pair
  // view breaks in A + 3, the lines fall in A + 4, and the pair transmit
  // direction starts again in S = max(A + 3 + 4, A + apart + 3). Each line
  // then rises by S + 16 + 2 with the first beat of a frame of its new role.
  localparam int unsigned WRITE_VIEW_CYCLES = 1 + PAIR_VIEW_CYCLES;  // A+3, interface 11.1
  localparam int unsigned TX_RISE_CYCLES    = 16;                    // interface 6.2
  localparam int unsigned SWAP_LINE_CYCLE   = 702;
  localparam int unsigned SWAP_FRAMES       = 2;
  localparam int unsigned SWAP_FRAME_BEATS  = 1190;                  // braided, interface 3.2

  // FAW of the primary and its data bits 0 to 127, interface 3.1 and 3.2
  localparam int unsigned           LINE_FAW_W = 128;
  localparam logic [LINE_FAW_W-1:0] LINE_FAW   = 128'h2A6774B1_BDAD9238_5F2B9A27_8A18207F;

  function automatic logic [LINE_FAW_W-1:0] beat_faw(input beat_t beat);
    logic [LINE_FAW_W-1:0] word;
    for (int d = 0; d < LINE_FAW_W; d++) word[d] = beat[256*(d/248)+8+(d%248)];
    return word;
  endfunction

  function automatic logic [LINE_FAW_W-1:0] role_faw(input bit primary_role);
    return primary_role ? LINE_FAW : ~LINE_FAW;
  endfunction

  // access phase of the last GANG write on each port, seen on the bus
  longint gang_write_cycle[SIDES];

  always @(posedge clk)
    for (int side = 0; side < SIDES; side++)
      if (apb_psel[side] && apb_penable[side] && apb_pwrite[side] && apb_pready[side] === 1'b1 &&
          apb_paddr[side] == REG_GANG)
        gang_write_cycle[side] <= cycle;

  // Sets up the write so that its access phase falls in cycle access.
  task automatic write_in_cycle(input int side, input logic [APB_ADDR_W-1:0] addr,
                                input logic [31:0] data, input longint access);
    @(posedge clk);
    #1;
    check(cycle < access, $sformatf("write of the %s planned for cycle %0d, reached in cycle %0d",
                                    side_name(side), access, cycle));
    while (cycle + 1 < access) begin
      @(posedge clk);
      #1;
    end
    reg_write(side, addr, data);
  endtask

  // Called after the write that starts the pair transmit direction.
  task automatic role_lines_up(output longint rise);
    longint rise_bound;
    rise_bound = access_cycle(PRIMARY) + WRITE_VIEW_CYCLES + TX_RISE_CYCLES + EXCHANGE_CYCLES;
    do @(posedge clk); while (line_tx_valid[PRIMARY] !== 1'b1 && cycle < rise_bound);
    rise = cycle;
    check(line_tx_valid[PRIMARY] === 1'b1 && line_tx_valid[SECONDARY] === 1'b1, $sformatf(
          "lines not both valid in cycle %0d, bound %0d: primary %b, secondary %b", cycle,
          rise_bound, line_tx_valid[PRIMARY], line_tx_valid[SECONDARY]));
    for (int side = 0; side < SIDES; side++)
      check(beat_faw(line_tx_data[side]) === role_faw(gang_shadow[side][GANG_PRIMARY]), $sformatf(
            "first line beat of the %s in cycle %0d carries 0x%h in the FAW bits", side_name(side),
            cycle, beat_faw(line_tx_data[side])));
    $display("lines valid from cycle %0d", rise);
  endtask

  // Both lines from the call until the frame start SWAP_FRAMES frames after
  // the restart: high up to the break in the pair view, low from the cycle
  // after, one rise in the same cycle on both within the bound, a FAW of
  // the new role at every frame start and high in every cycle after the rise.
  task automatic role_watch(input string name, input longint view, input longint start,
                            input longint rise_bound, input int new_primary,
                            output longint rise_out);
    longint      rise     [SIDES];
    int unsigned falls    [SIDES];
    int unsigned high     [SIDES];
    int unsigned starts   [SIDES];
    longint      end_cycle;
    bit          valid;
    int unsigned beat;

    for (int side = 0; side < SIDES; side++) begin
      rise[side]   = -1;
      falls[side]  = 0;
      high[side]   = 0;
      starts[side] = 0;
    end
    end_cycle = -1;
    forever begin
      @(posedge clk);
      for (int side = 0; side < SIDES; side++) begin
        valid = line_tx_valid[side] === 1'b1;
        if (cycle <= view) begin
          if (!valid)
            check(1'b0, $sformatf("%s: line of the %s low in cycle %0d before the break in %0d",
                                  name, side_name(side), cycle, view));
        end else if (rise[side] < 0) begin
          if (valid) begin
            rise[side] = cycle;
            check(cycle > start, $sformatf(
                  "%s: line of the %s sent a beat in cycle %0d, within the stop that ends with the start in %0d",
                  name, side_name(side), cycle, start));
          end else if (cycle >= rise_bound) begin
            check(1'b0, $sformatf("%s: line of the %s still low in cycle %0d, bound %0d", name,
                                  side_name(side), cycle, rise_bound));
            rise[side] = cycle;
            falls[side]++;
          end
        end else if (!valid) begin
          if (falls[side] == 0)
            check(1'b0, $sformatf("%s: line of the %s fell again in cycle %0d after its rise in %0d",
                                  name, side_name(side), cycle, rise[side]));
          falls[side]++;
        end
        if (rise[side] >= 0 && valid) begin
          high[side]++;
          beat = int'((cycle - rise[side]) % SWAP_FRAME_BEATS);
          if (beat == 0) begin
            starts[side]++;
            check(beat_faw(line_tx_data[side]) === role_faw(side == new_primary), $sformatf(
                  "%s: line beat of the %s in cycle %0d, %0d frames after its rise, carries 0x%h in the FAW bits, expected the %s",
                  name, side_name(side), cycle, (cycle - rise[side]) / SWAP_FRAME_BEATS,
                  beat_faw(line_tx_data[side]), side == new_primary ? "FAW" : "complement"));
          end
        end
      end
      if (rise[PRIMARY] >= 0 && rise[SECONDARY] >= 0) begin
        if (end_cycle < 0)
          end_cycle = (rise[PRIMARY] > rise[SECONDARY] ? rise[PRIMARY] : rise[SECONDARY]) +
              SWAP_FRAMES * SWAP_FRAME_BEATS;
        if (cycle >= end_cycle) break;
      end
    end

    check(rise[PRIMARY] == rise[SECONDARY], $sformatf("%s: lines rose in cycles %0d and %0d", name,
                                                      rise[PRIMARY], rise[SECONDARY]));
    for (int side = 0; side < SIDES; side++) begin
      check(rise[side] <= rise_bound, $sformatf("%s: line of the %s rose in cycle %0d, bound %0d",
                                                name, side_name(side), rise[side], rise_bound));
      check(falls[side] == 0 && high[side] == SWAP_FRAMES * SWAP_FRAME_BEATS + 1, $sformatf(
            "%s: line of the %s high in %0d of the %0d cycles from its rise, %0d falls", name,
            side_name(side), high[side], end_cycle - rise[side] + 1, falls[side]));
      check(starts[side] == SWAP_FRAMES + 1, $sformatf(
            "%s: %0d frame starts of the %s checked, expected %0d", name, starts[side],
            side_name(side), SWAP_FRAMES + 1));
    end
    $display("%s: lines low from cycle %0d, start in %0d, rise in %0d and %0d, bound %0d", name,
             view + 1, start, rise[PRIMARY], rise[SECONDARY], rise_bound);
    rise_out = rise[PRIMARY];
  endtask

  // Swaps the roles by GANG writes with the access phase of later_side apart
  // cycles after that of the other port.
  task automatic role_swap(input string name, input longint access, input int later_side,
                           input int unsigned apart, output longint rise);
    logic   [31:0] gang_new     [SIDES];
    longint        access_wanted[SIDES];
    logic   [31:0] status;
    int            new_primary;
    longint        view;
    longint        start;
    longint        rise_bound;

    new_primary = gang_shadow[PRIMARY][GANG_PRIMARY] ? SECONDARY : PRIMARY;
    for (int side = 0; side < SIDES; side++) begin
      gang_new[side] = side == new_primary ? GANG_PRIMARY_ON : GANG_SECONDARY_ON;
      access_wanted[side] = access + (side == later_side ? apart : 0);
    end
    view  = access + WRITE_VIEW_CYCLES;
    start = view + BREAK_STOP_CYCLES;
    if (access + apart + WRITE_VIEW_CYCLES > start) start = access + apart + WRITE_VIEW_CYCLES;
    rise_bound = start + TX_RISE_CYCLES + EXCHANGE_CYCLES;
    $display("%s: GANG writes in cycles %0d and %0d, u_%s becomes primary", name,
             access_wanted[PRIMARY], access_wanted[SECONDARY], side_name(new_primary));

    fork
      begin
        fork
          write_in_cycle(PRIMARY, REG_GANG, gang_new[PRIMARY], access_wanted[PRIMARY]);
          write_in_cycle(SECONDARY, REG_GANG, gang_new[SECONDARY], access_wanted[SECONDARY]);
        join
        #1;
        for (int side = 0; side < SIDES; side++)
          check(access_cycle(side) == access_wanted[side] &&
                gang_write_cycle[side] == access_wanted[side], $sformatf(
                "%s: GANG write of the %s in access phase %0d (bus %0d), planned %0d", name,
                side_name(side), access_cycle(side), gang_write_cycle[side],
                access_wanted[side]));

        // pair state after the restart
        while (cycle <= rise_bound) @(posedge clk);
        expect_pair_status($sformatf("after the %s", name), STATUS_PAIR_ALL,
                           run_status(CTRL_TX_RUN), status);
        for (int side = 0; side < SIDES; side++)
          reg_expect(side, $sformatf("GANG after the %s", name), REG_GANG, gang_new[side]);
      end
      role_watch(name, view, start, rise_bound, new_primary, rise);
    join
  endtask

  task automatic test_role_swap();
    string  cases;
    longint rise;
    longint access;

    if (!$value$plusargs("SWAP_CASES=%s", cases)) cases = "ab";
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    pair_form();
    write_both(REG_CTRL, CTRL_TX_RUN, CTRL_TX_RUN);
    role_lines_up(rise);

    // every swap at the same beat of a frame, the next after the frames checked
    access = rise + SWAP_LINE_CYCLE;
    for (int i = 0; i < cases.len(); i++) begin
      if (cases[i] == "a") role_swap("swap in one cycle", access, SECONDARY, 0, rise);
      else if (cases[i] == "b") role_swap("swap one cycle apart", access, SECONDARY, 1, rise);
      else check(1'b0, $sformatf("unknown case '%s' in +SWAP_CASES", cases.substr(i, i)));
      access = rise + SWAP_FRAMES * SWAP_FRAME_BEATS + SWAP_LINE_CYCLE;
    end

    u_line_p.stop_allowed <= 1'b1;
    u_line_s.stop_allowed <= 1'b1;
    write_both(REG_CTRL, 0, 0);
    wait_cycles(PAIR_VIEW_CYCLES + 4);
    check(line_tx_valid[PRIMARY] === 1'b0 && line_tx_valid[SECONDARY] === 1'b0,
          "line TX valid after the pair transmit direction stopped");
  endtask

  // ===========================================================================
  // Test selection, watchdog and verdict
  // ===========================================================================
  initial begin
    string test;

    clk = 1'b0;
    rst_n = 1'b0;
    rst_n_secondary = 1'b1;
    hold_secondary = 1'b0;
    cycle = 0;
    segment = -1;
    runs = 0;
    rx_drop_until = -1;
    single_reset = 1'b0;
    pair_was_formed = 1'b0;
    break_end = -1;
    released = 1'b0;
    checked_cycles = 0;
    skew_until = 0;
    pair_tx = 1'b0;
    pair_rx = 1'b0;
    pairing_check = 1'b0;
    last_index = -1;
    pairs_matched = 0;
    zero_pairs = 0;
    steady_from = 0;
    steady_to = -1;
    steady_cycles = 0;
    for (int side = 0; side < SIDES; side++) begin
      ctrl_shadow[side] = '0;
      gang_shadow[side] = '0;
      side_up[side] = 1'b0;
      alone[side] = 1'b0;
      side_rst_n_q[side] = 1'b0;
      last_alarm_status[side] = '0;
      gang_write_cycle[side] = -1;
    end
    watchdog_limit = 60000;
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit))
      $display("watchdog at %0d cycles", watchdog_limit);
    results = $fopen("tb_results.txt", "w");
    if (!$value$plusargs("TEST=%s", test)) test = "";

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    side_up[PRIMARY] = 1'b1;
    side_up[SECONDARY] = 1'b1;

    case (test)
      "gang": test_gang();
      "reset_pulse": test_reset_pulse();
      "role_swap": test_role_swap();
      default: check(1'b0, $sformatf("unknown test '%s'", test));
    endcase

    wait_cycles(4);
    $fclose(results);
    $display("%0d checks, %0d failed, %0d cycles", checks_run, checks_failed, cycle);
    if (checks_run > 0 && checks_failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fflush();
      $error("test %s failed", test);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("TEST FAILED");
      $fflush();
      $error("watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
