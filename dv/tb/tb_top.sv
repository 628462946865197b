// =============================================================================
// tb_top.sv : Yamba-FEC top-level testbench
// =============================================================================

module tb_top;
  import yf_pkg::*;
  import yf_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     segment;
  longint watchdog_limit;
  bit     short_run;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                          apb_psel;
  logic                          apb_penable;
  logic                          apb_pwrite;
  logic         [APB_ADDR_W-1:0] apb_paddr;
  logic         [APB_DATA_W-1:0] apb_pwdata;
  logic         [           3:0] apb_pstrb;
  logic         [           2:0] apb_pprot;
  logic         [APB_DATA_W-1:0] apb_prdata;
  logic                          apb_pready;
  logic                          apb_pslverr;
  logic                          irq;
  logic                          tx_tvalid;
  logic                          tx_tready;
  beat_t                         tx_tdata;
  logic                          rx_tvalid;
  logic                          rx_tready;
  beat_t                         rx_tdata;
  logic                          rx_tuser;
  logic                          line_rx_valid;
  llr_beat_t                     line_rx_llr;
  logic                          line_tx_valid;
  beat_t                         line_tx_data;
  symbol_mask_t                  line_tx_pilot;

  yf_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_psel     (apb_psel),
      .i_apb_penable  (apb_penable),
      .i_apb_pwrite   (apb_pwrite),
      .i_apb_paddr    (apb_paddr),
      .i_apb_pwdata   (apb_pwdata),
      .i_apb_pstrb    (apb_pstrb),
      .i_apb_pprot    (apb_pprot),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pready   (apb_pready),
      .o_apb_pslverr  (apb_pslverr),
      .o_irq          (irq),
      .i_tx_tvalid    (tx_tvalid),
      .o_tx_tready    (tx_tready),
      .i_tx_tdata     (tx_tdata),
      .o_rx_tvalid    (rx_tvalid),
      .i_rx_tready    (rx_tready),
      .o_rx_tdata     (rx_tdata),
      .o_rx_tuser     (rx_tuser),
      .o_line_tx_valid(line_tx_valid),
      .o_line_tx_data (line_tx_data),
      .o_line_tx_pilot(line_tx_pilot),
      .i_line_rx_valid(line_rx_valid),
      .i_line_rx_llr  (line_rx_llr),
      .o_gang_link    (),
      .i_gang_link    ('0)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  yf_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  yf_axis_source u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_segment(segment),
      .o_tvalid (tx_tvalid),
      .i_tready (tx_tready),
      .o_tdata  (tx_tdata)
  );

  yf_line_monitor u_line (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_segment(segment),
      .i_valid  (line_tx_valid),
      .i_data   (line_tx_data),
      .i_pilot  (line_tx_pilot)
  );

  yf_line_rx_driver u_line_rx (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .o_valid(line_rx_valid),
      .o_llr  (line_rx_llr)
  );

  yf_axis_sink u_host_rx (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_segment(segment),
      .i_tvalid (rx_tvalid),
      .o_tready (rx_tready),
      .i_tdata  (rx_tdata),
      .i_tuser  (rx_tuser)
  );

  // ===========================================================================
  // Register addresses and fields
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_UNDERRUNS_LO = REG_CNT_BASE + 8 * CNT_TX_UNDERRUNS;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNDERRUNS_HI = ADDR_UNDERRUNS_LO + 4;

  localparam logic [31:0] CTRL_TX_RUN = 32'h1 << CTRL_TX_ENABLE;
  localparam logic [31:0] CTRL_TX_SOFT = CTRL_TX_RUN | (32'h1 << CTRL_TX_SOFT_RESET);
  localparam logic [31:0] CNT_SNAPSHOT = 32'h1;
  localparam logic [31:0] CNT_CLEAR = 32'h3;
  localparam logic [31:0] INT_UNDERRUN = 32'h1 << INT_TX_UNDERRUN;

  int results;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic reg_expect(input string name, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] expected);
    logic [31:0] data;
    u_apb.read(addr, data);
    check_equal(name, data, expected);
  endtask

  task automatic read_underruns(input bit clear, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    u_apb.write(REG_CNT_CTRL, clear ? CNT_CLEAR : CNT_SNAPSHOT);
    u_apb.read(ADDR_UNDERRUNS_LO, low);
    u_apb.read(ADDR_UNDERRUNS_HI, high);
    check(high[31:16] == '0, "CNT_TX_UNDERRUNS_HI bits 31:16 are not zero");
    value = longint'({high[15:0], low});
  endtask

  // Start the transmit direction with a CTRL write. The segment number moves
  // at the edge of the access phase, so beats of the new run carry it.
  task automatic tx_start(input logic [31:0] ctrl_value);
    u_host.run_started = 1'b0;
    u_host.gap_budget  = 0;
    u_apb.write(REG_CTRL, ctrl_value);
    segment <= segment + 1;
    u_line.stop_allowed <= 1'b0;
    u_line.start_cycle <= u_apb.access_cycle + 1;
  endtask

  // The first edge lets a segment change from tx_start reach the monitor.
  task automatic wait_line_beats(input int unsigned beats);
    do @(posedge clk); while (u_line.last_segment != segment || u_line.segment_beats < beats);
  endtask

  task automatic log_underruns(input int first, input int last, input longint value);
    $fdisplay(results, "underruns %0d %0d %0d", first, last, value);
    $display("CNT_TX_UNDERRUNS %0d for segments %0d to %0d", value, first, last);
  endtask

  // Checks ready and valid low for a number of cycles from the next edge.
  task automatic expect_tx_idle(input int cycles, input string why);
    repeat (cycles) begin
      @(posedge clk);
      check(tx_tready === 1'b0, $sformatf("o_tx_tready high in cycle %0d %s", cycle, why));
      check(line_tx_valid === 1'b0, $sformatf("o_line_tx_valid high in cycle %0d %s", cycle, why));
    end
  endtask

  // ===========================================================================
  // tx_frames: three frames against the model
  // ===========================================================================
  task automatic test_tx_frames();
    longint        underruns;
    logic   [31:0] data;

    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats((short_run ? 1 : 3) * BRD_FRAME_BEATS + 8);

    reg_expect("STATUS while running", REG_STATUS, 32'h1 << STATUS_TX_ACTIVE);
    read_underruns(1'b0, underruns);
    check(underruns == 0, $sformatf("CNT_TX_UNDERRUNS is %0d with the host ahead", underruns));
    log_underruns(0, 0, underruns);
    reg_read(REG_INT_STATUS, data);
    check_equal("INT_STATUS with the host ahead", data, 0);
    check(irq === 1'b0, "o_irq high without a cause");
    $display("host beats: %0d accepted, valid in %0d cycles, %0d stall cycles", u_host.accepted,
             u_host.valid_cycles, u_host.stall_cycles);
  endtask

  // ===========================================================================
  // tx_underrun: host pause in mid traffic
  // ===========================================================================
  task automatic test_tx_underrun();
    longint      underruns;
    int unsigned pause;

    reg_write(REG_INT_ENABLE, INT_UNDERRUN);
    tx_start(CTRL_TX_RUN);

    // Leading zero beats before the first host beat are never counted.
    wait_cycles(300);
    read_underruns(1'b0, underruns);
    check(underruns == 0, $sformatf("%0d underruns counted before the first host beat", underruns));
    reg_expect("INT_STATUS before the first host beat", REG_INT_STATUS, 0);
    check(irq === 1'b0, "o_irq high before the first host beat");
    u_host.enable = 1'b1;

    wait_line_beats(BRD_FRAME_BEATS + 300);
    reg_expect("INT_STATUS with the host ahead", REG_INT_STATUS, 0);
    check(irq === 1'b0, "o_irq high with the host ahead");

    pause = 150 + $urandom_range(0, 100);
    $display("host pause of %0d cycles from cycle %0d", pause, cycle);
    u_host.enable = 1'b0;
    wait_cycles(pause);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;

    wait_cycles(20);
    check(irq === 1'b1, "o_irq low after counted underruns with INT_ENABLE bit 0 set");
    reg_expect("INT_STATUS after the pause", REG_INT_STATUS, INT_UNDERRUN);

    wait_line_beats(3 * BRD_FRAME_BEATS + 8);
    read_underruns(1'b0, underruns);
    check(underruns > 0, "no underrun counted after a host pause");
    log_underruns(0, 0, underruns);
  endtask

  // ===========================================================================
  // reset_rst_n: hardware reset in mid traffic
  // ===========================================================================
  task automatic test_reset_rst_n();
    longint underruns;
    longint release_cycle;

    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats(BRD_FRAME_BEATS + 400 + $urandom_range(0, 200));

    // Reset for four cycles. The next write starts its setup phase in the
    // first cycle after the reset, so it completes in the second without a
    // wait state.
    u_line.stop_allowed <= 1'b1;
    rst_n <= 1'b0;
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    fork
      u_apb.write(REG_INT_ENABLE, INT_UNDERRUN);
      begin
        @(posedge clk);
        check(tx_tready === 1'b0, "o_tx_tready high in the first cycle after i_rst_n");
        check(line_tx_valid === 1'b0, "o_line_tx_valid high in the first cycle after i_rst_n");
        check(tx_tvalid === 1'b1, "host did not offer a beat in the first cycle after i_rst_n");
      end
    join
    check(u_apb.access_cycle == release_cycle + 1, $sformatf(
          "APB access phase ended in cycle %0d, expected %0d after a setup phase in the first cycle after reset",
          u_apb.access_cycle,
          release_cycle + 1
          ));

    reg_expect("INT_ENABLE written in the first cycle", REG_INT_ENABLE, INT_UNDERRUN);
    reg_expect("CTRL after i_rst_n", REG_CTRL, 0);
    reg_expect("STATUS after i_rst_n", REG_STATUS, 0);
    reg_expect("INT_STATUS after i_rst_n", REG_INT_STATUS, 0);
    read_underruns(1'b0, underruns);
    check(underruns == 0, "CNT_TX_UNDERRUNS not cleared by i_rst_n");
    expect_tx_idle(50, "with TX_ENABLE cleared by i_rst_n");

    tx_start(CTRL_TX_RUN);
    wait_line_beats(BRD_FRAME_BEATS + 300);
    read_underruns(1'b0, underruns);
    log_underruns(1, 1, underruns);
  endtask

  // ===========================================================================
  // reset_tx_soft: TX_SOFT_RESET in mid traffic
  // ===========================================================================
  task automatic test_reset_tx_soft();
    longint kept;
    longint underruns;
    longint stop_cycle;
    int     late_transfers;

    reg_write(REG_INT_ENABLE, INT_UNDERRUN);
    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats(600);

    // counted underruns that the soft reset must keep
    u_host.enable = 1'b0;
    wait_cycles(40);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    wait_cycles(400);
    read_underruns(1'b0, kept);
    check(kept > 0, "no underrun counted after a host pause");
    log_underruns(0, 0, kept);
    wait_line_beats((short_run ? 0 : BRD_FRAME_BEATS) + 100 + $urandom_range(0, 200));

    // stop with the host offering in the same cycle
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_TX_SOFT);
    stop_cycle = u_apb.access_cycle;
    late_transfers = int'(tx_tvalid && tx_tready);
    @(posedge clk);
    late_transfers += int'(tx_tvalid && tx_tready);
    $display("%0d host transfers in the access phase of the soft reset and the cycle after",
             late_transfers);
    expect_tx_idle(30, "after TX_SOFT_RESET");

    reg_expect("CTRL in soft reset", REG_CTRL, CTRL_TX_SOFT);
    reg_expect("STATUS in soft reset", REG_STATUS, 0);
    reg_expect("INT_STATUS kept by the soft reset", REG_INT_STATUS, INT_UNDERRUN);
    read_underruns(1'b0, underruns);
    check(underruns == kept, $sformatf(
          "CNT_TX_UNDERRUNS %0d after the soft reset, %0d before", underruns, kept));
    reg_write(REG_INT_STATUS, INT_UNDERRUN);

    // restart with an APB access and the host offering right after it
    tx_start(CTRL_TX_RUN);
    fork
      reg_expect("CTRL right after the restart", REG_CTRL, CTRL_TX_RUN);
      begin
        @(posedge clk);
        check(tx_tready === 1'b0, "o_tx_tready high in the first cycle after the restart");
        check(tx_tvalid === 1'b1, "host did not offer a beat in the first cycle after the restart");
      end
    join

    wait_line_beats(BRD_FRAME_BEATS + 300);
    read_underruns(1'b0, underruns);
    check(underruns == kept, "zero beats before the first host beat after a restart were counted");
    reg_expect("INT_STATUS after the restart", REG_INT_STATUS, 0);
    log_underruns(0, 1, underruns);
    $display("soft reset access phase in cycle %0d", stop_cycle);
  endtask

  // ===========================================================================
  // regs: register map, strobes, errors, W1C, counters and o_irq
  // ===========================================================================
  typedef struct {
    string                 name;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           reset;
    logic [31:0]           writable;
  } reg_entry_t;

  reg_entry_t reg_map[$];
  logic [31:0] shadow[logic [APB_ADDR_W-1:0]];

  function automatic void build_reg_map();
    reg_map = '{
        '{"ID", REG_ID, ID_VALUE, 32'h0},
        '{"VERSION", REG_VERSION, VERSION_VALUE, 32'h0},
        '{"CTRL", REG_CTRL, 32'h0, 32'h0000_1331},
        '{"STATUS", REG_STATUS, 32'h0, 32'h0},
        '{"INT_STATUS", REG_INT_STATUS, 32'h0, 32'h0},
        '{"INT_ENABLE", REG_INT_ENABLE, 32'h0, 32'h0000_007F},
        '{"ALIGN", REG_ALIGN, 32'h000C_0302, 32'h007F_0F0F},
        '{"PILOT_CHECK", REG_PILOT_CHECK, 32'h0080_0010, 32'h0FFF_00FF},
        '{"LOS_TIMEOUT", REG_LOS_TIMEOUT, 32'h0000_0100, 32'h0000_FFFF},
        '{"EXT_SCALE", REG_EXT_SCALE, 32'h000C_0A08, 32'h001F_1F1F},
        '{"INJECT_CTRL", REG_INJECT_CTRL, 32'h0, 32'h0000_0001},
        '{"INJECT_RATE", REG_INJECT_RATE, 32'h130B_4240, 32'h1FFF_FFFF},
        '{"INJECT_SEED", REG_INJECT_SEED, 32'h0000_0001, 32'hFFFF_FFFF},
        '{"ALARM_INTERVAL", REG_ALARM_INTERVAL, 32'h0008_C618, 32'h00FF_FFFF},
        '{"SD_SET", REG_SD_SET, 32'h0000_1700, 32'hFFFF_FFFF},
        '{"SD_CLEAR", REG_SD_CLEAR, 32'h0000_024D, 32'hFFFF_FFFF},
        '{"SF_SET", REG_SF_SET, 32'h0000_01E3, 32'h00FF_FFFF},
        '{"CNT_CTRL", REG_CNT_CTRL, 32'h0, 32'h0},
        '{"CNT_CORRECTED_ONES_LO", REG_CNT_BASE + 12'h000, 32'h0, 32'h0},
        '{"CNT_CORRECTED_ONES_HI", REG_CNT_BASE + 12'h004, 32'h0, 32'h0},
        '{"CNT_CORRECTED_ZEROS_LO", REG_CNT_BASE + 12'h008, 32'h0, 32'h0},
        '{"CNT_CORRECTED_ZEROS_HI", REG_CNT_BASE + 12'h00C, 32'h0, 32'h0},
        '{"CNT_UNCORRECTABLE_LO", REG_CNT_BASE + 12'h010, 32'h0, 32'h0},
        '{"CNT_UNCORRECTABLE_HI", REG_CNT_BASE + 12'h014, 32'h0, 32'h0},
        '{"CNT_FAILED_BEATS_LO", REG_CNT_BASE + 12'h018, 32'h0, 32'h0},
        '{"CNT_FAILED_BEATS_HI", REG_CNT_BASE + 12'h01C, 32'h0, 32'h0},
        '{"CNT_RX_FRAMES_LO", REG_CNT_BASE + 12'h020, 32'h0, 32'h0},
        '{"CNT_RX_FRAMES_HI", REG_CNT_BASE + 12'h024, 32'h0, 32'h0},
        '{"CNT_LOCK_LOSSES_LO", REG_CNT_BASE + 12'h028, 32'h0, 32'h0},
        '{"CNT_LOCK_LOSSES_HI", REG_CNT_BASE + 12'h02C, 32'h0, 32'h0},
        '{"CNT_FIFO_DROPS_LO", REG_CNT_BASE + 12'h030, 32'h0, 32'h0},
        '{"CNT_FIFO_DROPS_HI", REG_CNT_BASE + 12'h034, 32'h0, 32'h0},
        '{"CNT_TX_UNDERRUNS_LO", ADDR_UNDERRUNS_LO, 32'h0, 32'h0},
        '{"CNT_TX_UNDERRUNS_HI", ADDR_UNDERRUNS_HI, 32'h0, 32'h0}
    };
    foreach (reg_map[i]) shadow[reg_map[i].addr] = reg_map[i].reset;
  endfunction

  task automatic check_all_registers(input string when);
    foreach (reg_map[i])
      reg_expect($sformatf("%s %s", reg_map[i].name, when), reg_map[i].addr,
                 shadow[reg_map[i].addr]);
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Event counter from the underrun net between the ingress and the registers,
  // used only to place writes on event cycles. A netlist need not keep that
  // net, so gate-level builds leave out the checks that read it.
  longint events_total;
`ifndef GATE_LEVEL
  logic event_now;
  assign event_now = u_dut.tx_underrun;
  always @(posedge clk) if (rst_n && event_now === 1'b1) events_total <= events_total + 1;
`endif

  task automatic test_regs();
    logic        [          31:0] data;
    logic        [          31:0] wdata;
    logic        [           3:0] strb;
    logic        [APB_ADDR_W-1:0] addr;
    longint                       value;
    longint                       previous;
    longint                       base;
    int unsigned                  set_seen;
    int unsigned                  clear_seen;
    logic        [APB_ADDR_W-1:0] unmapped   [$];

    u_line.stop_allowed = 1'b1;
    u_line.start_cycle  = cycle;
    build_reg_map();

    // reset values
    check_all_registers("after reset");

    // RW fields with random data and strobes, TX_ENABLE and RX_ENABLE kept low
    for (int round = 0; round < 40; round++) begin
      foreach (reg_map[i]) begin
        if (reg_map[i].writable == 0) continue;
        addr  = reg_map[i].addr;
        wdata = $urandom();
        strb  = 4'($urandom());
        if (addr == REG_CTRL) wdata[CTRL_TX_ENABLE] = 1'b0;
        if (addr == REG_CTRL) wdata[CTRL_RX_ENABLE] = 1'b0;
        u_apb.write(addr, wdata, strb);
        shadow[addr] = (shadow[addr] & ~(strobe_mask(strb) & reg_map[i].writable)) |
            (wdata & strobe_mask(strb) & reg_map[i].writable);
      end
      check_all_registers($sformatf("after write round %0d", round));
    end

    // read-only registers ignore writes without an error
    foreach (reg_map[i]) begin
      if (reg_map[i].writable != 0 || reg_map[i].addr == REG_INT_STATUS) continue;
      u_apb.write(reg_map[i].addr, 32'hFFFF_FFFF);
    end
    check_all_registers("after writes to read-only registers");

    // unmapped addresses
    unmapped = '{
        12'h018,
        12'h01C,
        12'h02C,
        12'h034,
        12'h038,
        12'h04C,
        12'h064,
        12'h07C,
        12'h0C0,
        12'h0C4,
        12'h100,
        12'h400,
        12'h800,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      u_apb.read(unmapped[i], data, 1'b1);
      check_equal($sformatf("read of unmapped 0x%03h", unmapped[i]), data, 0);
      u_apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    check_all_registers("after writes to unmapped addresses");

    // byte addresses inside a register are not listed either
    unmapped = '{12'h001, 12'h00A, 12'h013, 12'h0B9};
    foreach (unmapped[i]) begin
      u_apb.read(unmapped[i], data, 1'b1);
      check_equal($sformatf("read of unaligned 0x%03h", unmapped[i]), data, 0);
      u_apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    check_all_registers("after writes to unaligned addresses");

    // back to defaults, then continuous counted underruns from a short host burst
    u_apb.write(REG_CTRL, 0);
    u_apb.write(REG_INT_ENABLE, 0);
    u_apb.write(REG_INJECT_CTRL, 0);
    shadow[REG_CTRL] = 0;
    shadow[REG_INT_ENABLE] = 0;
    shadow[REG_INJECT_CTRL] = 0;
    u_host.gap_percent = 0;
    u_host.beat_limit = 3;
    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_cycles(200);
    check(u_host.accepted == 3, "host burst of three beats not accepted");
    check(irq === 1'b0, "o_irq high with INT_ENABLE clear");
    reg_expect("INT_STATUS after underruns", REG_INT_STATUS, INT_UNDERRUN);

`ifndef GATE_LEVEL
    // W1C against events in the same cycle
    set_seen   = 0;
    clear_seen = 0;
    for (int round = 0; round < 60; round++) begin
      logic event_in_access;
      u_apb.write(REG_INT_ENABLE, INT_UNDERRUN);
      wait_cycles($urandom_range(0, 3));
      u_apb.write(REG_INT_STATUS, 32'hFFFF_FFFF);
      event_in_access = event_now;
      @(posedge clk);
      if (event_in_access) set_seen++;
      else clear_seen++;
      check(irq === event_in_access, $sformatf(
            "o_irq %b after W1C with underrun event %b in the access phase", irq, event_in_access));
    end
    $display("W1C with an event in the access phase %0d times, without %0d times", set_seen,
             clear_seen);
    check(set_seen > 0 && clear_seen > 0, "W1C never met both an event and a quiet cycle");
`endif

    // snapshot holds while the counter runs
    read_underruns(1'b0, previous);
    check(previous > 0, "CNT_TX_UNDERRUNS zero after underruns");
    wait_cycles(50);
    u_apb.read(ADDR_UNDERRUNS_LO, data);
    check(data == previous[31:0], "CNT_TX_UNDERRUNS_LO changed without a snapshot");

`ifndef GATE_LEVEL
    // snapshot and clear against the event count
    u_apb.write(REG_CNT_CTRL, CNT_CLEAR);
    base = events_total;
    wait_cycles($urandom_range(10, 40));
    u_apb.write(REG_CNT_CTRL, CNT_SNAPSHOT);
    value = events_total - base;
    u_apb.read(ADDR_UNDERRUNS_LO, data);
    check_equal("CNT_TX_UNDERRUNS_LO after clear and snapshot", data, value[31:0]);
    u_apb.read(ADDR_UNDERRUNS_HI, data);
    check_equal("CNT_TX_UNDERRUNS_HI after clear and snapshot", data, 0);
`endif
    reg_expect("CNT_CTRL reads zero", REG_CNT_CTRL, 0);

    // o_irq follows INT_STATUS and INT_ENABLE once the causes stop
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, 0);
    wait_cycles(20);
    u_apb.write(REG_INT_ENABLE, 0);
    check(irq === 1'b1, "o_irq low in the access phase of the INT_ENABLE write");
    @(posedge clk);
    check(irq === 1'b0, "o_irq high in the cycle after INT_ENABLE was cleared");
    reg_expect("INT_STATUS held with the cause disabled", REG_INT_STATUS, INT_UNDERRUN);
    u_apb.write(REG_INT_ENABLE, 32'hFFFF_FFFF);
    @(posedge clk);
    check(irq === 1'b1, "o_irq low in the cycle after INT_ENABLE was set");
    reg_expect("INT_ENABLE only keeps implemented causes", REG_INT_ENABLE, 32'h0000_007F);
    u_apb.write(REG_INT_STATUS, INT_UNDERRUN, 4'hE);
    @(posedge clk);
    check(irq === 1'b1, "W1C with byte 0 not strobed cleared the cause");
    u_apb.write(REG_INT_STATUS, INT_UNDERRUN);
    @(posedge clk);
    check(irq === 1'b0, "o_irq high in the cycle after W1C without an event");
    reg_expect("INT_STATUS after W1C", REG_INT_STATUS, 0);

    // counter keeps its value until the next snapshot, clear to zero
    read_underruns(1'b0, value);
    read_underruns(1'b1, value);
    read_underruns(1'b0, value);
    check(value == 0, "CNT_TX_UNDERRUNS not zero after a clear with TX stopped");

    // hardware reset with a write to an alarm threshold in the first cycle after it
    rst_n <= 1'b0;
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    base = cycle + 1;
    u_apb.write(REG_SD_SET, 32'h0001_2345);
    check(u_apb.access_cycle == base + 1, $sformatf(
          "APB access phase ended in cycle %0d, expected %0d after a setup phase in the first cycle after reset",
          u_apb.access_cycle,
          base + 1
          ));
    foreach (reg_map[i]) shadow[reg_map[i].addr] = reg_map[i].reset;
    shadow[REG_SD_SET] = 32'h0001_2345;
    check_all_registers("after i_rst_n");
  endtask


  // ===========================================================================
  // Receive tests
  // ===========================================================================
  // The receive direction is checked after the run by the scoreboard
  // (dv/model/yf_model/rx_check.py), from the line RX log, the host RX
  // capture and rx_runs.txt, which holds the cycles in which the receive
  // direction starts and stops.
  localparam logic [31:0] CTRL_RX_RUN = 32'h1 << CTRL_RX_ENABLE;
  localparam logic [31:0] CTRL_RX_SOFT = CTRL_RX_RUN | (32'h1 << CTRL_RX_SOFT_RESET);
  localparam logic [31:0] CTRL_LOOP = CTRL_TX_RUN | CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK);
  localparam logic [APB_ADDR_W-1:0] ADDR_FIFO_DROPS_LO = REG_CNT_BASE + 8 * CNT_FIFO_DROPS;

  bit          rx_test;
  int          runs;
  // CTRL.MODE of the receive tests, kept in every CTRL write of rx_start and rx_stop
  logic [31:0] rx_mode_ctrl;

  task automatic rx_log(input string what, input longint at);
    $fdisplay(runs, "%s %0d", what, at);
  endtask

  task automatic rx_start(input logic [31:0] ctrl_value);
    u_apb.write(REG_CTRL, ctrl_value | rx_mode_ctrl);
    rx_log("start", u_apb.access_cycle + 1);
  endtask

  task automatic rx_stop(input logic [31:0] ctrl_value);
    u_apb.write(REG_CTRL, ctrl_value | rx_mode_ctrl);
    rx_log("stop", u_apb.access_cycle + 1);
  endtask

  // The mode is written alone ahead of the enable.
  task automatic rx_set_mode();
    if (rx_mode_ctrl != 0) u_apb.write(REG_CTRL, rx_mode_ctrl);
  endtask

  // RX soft reset alone, released with a register access right after it
  task automatic rx_soft_reset();
    rx_stop(CTRL_RX_SOFT);
    wait_cycles(20);
    rx_start(CTRL_RX_RUN);
    fork
      reg_expect("CTRL right after the RX soft reset", REG_CTRL, CTRL_RX_RUN | rx_mode_ctrl);
      begin
        @(posedge clk);
        check(line_rx_valid === 1'b1, "no line beat in the first cycle after the soft reset");
      end
    join
  endtask

  // Waits for the end of the line file. A counter snapshot with clear, an RX
  // soft reset and changes of CTRL.MODE (RX_MODE_BEAT1, RX_MODE_BEAT2, ...)
  // can be placed at line beats given by plusargs.
  task automatic rx_drive_line();
    int unsigned snapshot_beat;
    int unsigned reset_beat;
    int unsigned beat;
    int unsigned mode_beats[$];
    bit          snapshot_due;
    bit          reset_due;
    logic [31:0] ctrl_value;

    snapshot_due = $value$plusargs("RX_SNAPSHOT_BEAT=%d", snapshot_beat);
    reset_due = $value$plusargs("RX_SOFT_RESET_BEAT=%d", reset_beat);
    for (int k = 1; $value$plusargs($sformatf("RX_MODE_BEAT%0d=%%d", k), beat); k++)
      mode_beats.push_back(beat);
    while (!u_line_rx.done) begin
      @(posedge clk);
      if (snapshot_due && u_line_rx.beats_driven >= snapshot_beat) begin
        snapshot_due = 1'b0;
        log_counters("line", CNT_CLEAR);
      end
      if (reset_due && u_line_rx.beats_driven >= reset_beat) begin
        reset_due = 1'b0;
        rx_soft_reset();
      end
      if (mode_beats.size() > 0 && u_line_rx.beats_driven >= mode_beats[0]) begin
        void'(mode_beats.pop_front());
        log_status();
        rx_mode_ctrl ^= 32'h1 << CTRL_MODE;
        ctrl_value = CTRL_RX_RUN | rx_mode_ctrl;
        u_apb.write(REG_CTRL, ctrl_value);
        rx_log("mode", u_apb.access_cycle + 1);
        $display("CTRL.MODE %0d written in cycle %0d", rx_mode_ctrl[CTRL_MODE],
                 u_apb.access_cycle);
        reg_expect("CTRL after the mode change", REG_CTRL, ctrl_value);
        log_status();
      end
    end
    check(!snapshot_due && !reset_due && mode_beats.size() == 0,
          "the line ended before a planned snapshot, soft reset or mode change");
  endtask

  // ===========================================================================
  // Line bursts across code boundaries
  // ===========================================================================
  // The pre-command lists every burst it plants in line_bursts.txt with its
  // first and last line beat, and the post-command checks that it falls in a
  // lock. A burst counts once the line has driven all of it.
  string       burst_kinds      [$];
  int unsigned burst_last_beats [$];
  int unsigned bursts_block_row;
  int unsigned bursts_stc_block;

  task automatic read_bursts();
    int          file;
    string       kind;
    int unsigned first;
    int unsigned last;
    file = $fopen("line_bursts.txt", "r");
    if (file == 0) return;
    while ($fscanf(file, "%s %d %d", kind, first, last) == 3) begin
      burst_kinds.push_back(kind);
      burst_last_beats.push_back(last);
    end
    $fclose(file);
  endtask

  task automatic count_bursts();
    foreach (burst_kinds[i]) begin
      if (u_line_rx.beats_driven <= burst_last_beats[i]) continue;
      if (burst_kinds[i] == "braided_block_row") bursts_block_row++;
      else if (burst_kinds[i] == "staircase_block") bursts_stc_block++;
      else check(1'b0, $sformatf("unknown burst kind '%s' in line_bursts.txt", burst_kinds[i]));
    end
  endtask

  final begin
    $display("COVER burst braided_block_row %0d", bursts_block_row);
    $display("COVER burst staircase_block %0d", bursts_stc_block);
  end

  task automatic wait_rx_idle(input int cycles);
    int quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      quiet = rx_tvalid === 1'b1 ? 0 : quiet + 1;
    end
  endtask

  task automatic test_rx();
    string              mode;
    int unsigned        loopback_cycles;
    logic        [31:0] data;
    longint             release_cycle;
    int unsigned        reset_cycles;

    rx_test = 1'b1;
    if (!$value$plusargs("RX_MODE=%s", mode)) mode = "line";
    if ($test$plusargs("RX_STAIRCASE")) rx_mode_ctrl = 32'h1 << CTRL_MODE;
    runs = $fopen("rx_runs.txt", "w");

    if (mode == "loopback") begin
      // the transmitted beats loop back, the line RX inputs carry noise
      loopback_cycles = 4 * BRD_FRAME_BEATS + 600;
      void'($value$plusargs("RX_CYCLES=%d", loopback_cycles));
      u_host.enable = 1'b1;
      tx_start(CTRL_LOOP);
      rx_log("start", u_apb.access_cycle + 1);
      wait_cycles(loopback_cycles);
      u_line.stop_allowed <= 1'b1;
      rx_stop(0);
    end else begin
      u_line_rx.open_files();
      read_bursts();
      rx_set_mode();
      rx_start(CTRL_RX_RUN);
      u_line_rx.enable = 1'b1;

      if (mode == "soft_reset") begin
        reset_cycles = 2 * STC_FRAME_BEATS;
        void'($value$plusargs("RX_RESET_CYCLES=%d", reset_cycles));
        wait_cycles(reset_cycles + $urandom_range(0, 400));
        rx_soft_reset();
      end

      if (mode == "reset") begin
        wait_cycles(3 * BRD_FRAME_BEATS + $urandom_range(0, 400));

        // Hardware reset for four cycles. The write starts its setup phase in
        // the first cycle after the reset and completes in the second without
        // a wait state, and the line offers a beat in that first cycle.
        rst_n <= 1'b0;
        rx_log("reset", cycle + 1);
        wait_cycles(3);
        @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
        fork
          u_apb.write(REG_ALIGN, 32'h000C_0302);
          begin
            @(posedge clk);
            check(line_rx_valid === 1'b1, "no line beat in the first cycle after i_rst_n");
          end
        join
        check(u_apb.access_cycle == release_cycle + 1, $sformatf(
              "APB access phase ended in cycle %0d, expected %0d after a setup phase in the first cycle after reset",
              u_apb.access_cycle,
              release_cycle + 1
              ));
        reg_expect("CTRL after i_rst_n", REG_CTRL, 0);
        rx_set_mode();
        rx_start(CTRL_RX_RUN);
        wait_cycles(3 * BRD_FRAME_BEATS + $urandom_range(0, 400));
        rx_soft_reset();
      end

      rx_drive_line();
      count_bursts();
      wait_rx_idle(1000);
      if ($test$plusargs("RX_COUNTERS")) begin
        log_counters("end", CNT_CLEAR);
        log_counters("idle", CNT_SNAPSHOT);
      end
      if (mode == "backpressure") begin
        u_apb.write(REG_CNT_CTRL, CNT_SNAPSHOT);
        u_apb.read(ADDR_FIFO_DROPS_LO, data, 1'b0);
        $fdisplay(results, "fifo_drops %0d", data);
      end
      rx_stop(0);
    end
    wait_rx_idle(100);
    $display("line RX: %0d beats driven; host RX: %0d beats, %0d flagged, %0d stall cycles",
             u_line_rx.beats_driven, u_host_rx.received, u_host_rx.flagged, u_host_rx.stall_cycles);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // rx_counters: receive counters and interrupt causes against the model
  // ===========================================================================
  // Snapshots and cause reads go to the results file with the cycle of their
  // access phase, and rx_check.py compares them with the model. The clear
  // falls inside a line outage, after its LOS and before the line returns,
  // where the model has no event.
  localparam logic [31:0] INT_ALL = (32'h1 << INT_CAUSES) - 1;

  task automatic read_counters(input logic [31:0] control, output longint access,
                               output longint values[COUNTERS]);
    logic [31:0] low;
    logic [31:0] high;

    u_apb.write(REG_CNT_CTRL, control);
    access = u_apb.access_cycle;
    for (int n = 0; n < COUNTERS; n++) begin
      u_apb.read(REG_CNT_BASE + APB_ADDR_W'(8 * n), low);
      u_apb.read(REG_CNT_BASE + APB_ADDR_W'(8 * n + 4), high);
      check(high[31:16] == '0, $sformatf("counter %0d: high word bits 31:16 are not zero", n));
      values[n] = longint'({high[15:0], low});
    end
  endtask

  task automatic log_counters(input string label, input logic [31:0] control);
    longint access;
    longint values[COUNTERS];
    string  line;

    read_counters(control, access, values);
    line = $sformatf("counters %s %0d %0d", label, access, control[1]);
    foreach (values[n]) line = {line, $sformatf(" %0d", values[n])};
    $fdisplay(results, "%s", line);
  endtask

  task automatic log_causes(input string label);
    logic [31:0] status;
    u_apb.read(REG_INT_STATUS, status);
    $fdisplay(results, "interrupts %s %0d %0d %0d", label, u_apb.access_cycle, status, irq);
  endtask

  task automatic clear_causes();
    u_apb.write(REG_INT_STATUS, INT_ALL);
    $fdisplay(results, "int_clear %0d", u_apb.access_cycle);
  endtask

  // The host is held off until the outage, so the output FIFO holds the
  // flagged first beats of the lock there. One of them is taken in the setup
  // phase of the snapshot with clear, and its failed beat count reaches the
  // counters in the cycle of the snapshot.
  //
  // Row counts that reach the registers in the 128 cycles after a flush are
  // counted only to show that the stimulus reaches that case. They come from
  // nets inside the top, so a gate-level build writes no count and the check
  // of the results fails there.
  int unsigned rows_after_flush;
  int unsigned flush_recent;

`ifndef GATE_LEVEL
  always @(posedge clk) begin
    if (!rst_n) begin
      rows_after_flush <= 0;
      flush_recent     <= 0;
    end else begin
      if (u_dut.row_valid && flush_recent != 0) rows_after_flush <= rows_after_flush + 1;
      flush_recent <= u_dut.rx_flush ? 128 : flush_recent > 0 ? flush_recent - 1 : 0;
    end
  end
`endif

  task automatic take_in_setup_phase();
    int unsigned ready_percent;
    ready_percent = u_host_rx.ready_percent;
    check(rx_tvalid === 1'b1 && rx_tuser === 1'b1 && rx_tready === 1'b0,
          "no flagged host beat waiting in the outage");
    u_host_rx.ready_percent = 100;
    fork
      begin
        @(negedge clk);
        #1 u_host_rx.ready_percent = 0;
        @(posedge clk);
        $fdisplay(results, "snapshot_take %0d", cycle);
        check(rx_tvalid === 1'b1 && rx_tready === 1'b1,
              "flagged beat not taken in the setup phase");
      end
    join_none
    log_counters("outage", CNT_CLEAR);
    u_host_rx.ready_percent = ready_percent;
  endtask

  task automatic test_rx_counters();
    int unsigned clear_delay;
    int unsigned ready_percent;

    clear_delay = 420;
    void'($value$plusargs("RX_CLEAR_DELAY=%d", clear_delay));
    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    u_line_rx.open_files();
    reg_write(REG_INT_ENABLE, INT_ALL);
    fork
      begin
        @(posedge clk iff irq === 1'b1);
        $fdisplay(results, "irq_rise %0d", cycle);
      end
    join_none
    ready_percent = u_host_rx.ready_percent;
    u_host_rx.ready_percent = 0;
    rx_start(CTRL_RX_RUN);
    u_line_rx.enable = 1'b1;

    // snapshot with clear in the outage
    while (u_line_rx.idle_left == 0 && !u_line_rx.done) @(posedge clk);
    check(!u_line_rx.done, "the line ended without an outage");
    wait_cycles(clear_delay);
    log_causes("outage");
    take_in_setup_phase();
    u_host_rx.ready_percent = ready_percent;
    clear_causes();
    log_causes("outage_cleared");

    // counts since the clear, then zero on the idle line
    while (!u_line_rx.done) @(posedge clk);
    wait_rx_idle(1000);
    log_causes("end");
    log_counters("end", CNT_SNAPSHOT);
    log_counters("end_repeat", CNT_CLEAR);
    log_counters("idle", CNT_SNAPSHOT);
    clear_causes();
    log_causes("end_cleared");
`ifndef GATE_LEVEL
    $fdisplay(results, "rows_after_flush %0d", rows_after_flush);
`endif

    rx_stop(0);
    wait_rx_idle(100);
    $display("line RX: %0d beats driven; host RX: %0d beats, %0d flagged, %0d stall cycles",
             u_line_rx.beats_driven, u_host_rx.received, u_host_rx.flagged, u_host_rx.stall_cycles);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // rx_mode_switch: CTRL.MODE changes in mid frame
  // ===========================================================================
  localparam logic [31:0] CTRL_MODE_ONE = 32'h1 << CTRL_MODE;
  localparam logic [31:0] INT_RX_ALL = (32'h1 << INT_RX_LOCK) | (32'h1 << INT_RX_LOCK_LOSS) |
      (32'h1 << INT_RX_LOS);
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCK_LOSSES_LO = REG_CNT_BASE + 8 * CNT_LOCK_LOSSES;

  task automatic log_status();
    logic [31:0] data;
    reg_read(REG_STATUS, data);
    $fdisplay(results, "status %0d 0x%0h", u_apb.access_cycle, data);
  endtask

  task automatic wait_rx_locked(input int limit);
    logic [31:0] data;
    int          polls = 0;
    do begin
      wait_cycles(16);
      reg_read(REG_STATUS, data);
      polls++;
    end while (!data[STATUS_RX_LOCKED] && polls < limit);
    check(data[STATUS_RX_LOCKED], $sformatf("no lock within %0d polls of STATUS", limit));
    $fdisplay(results, "status %0d 0x%0h", u_apb.access_cycle, data);
  endtask

  // The access phase of the write and the cycle after it carry line beats,
  // which the framer does not search.
  task automatic rx_change_mode(input logic [31:0] ctrl_value);
    log_status();
    fork
      u_apb.write(REG_CTRL, ctrl_value);
      begin
        while (!(apb_psel && apb_penable)) @(posedge clk);
        check(line_rx_valid === 1'b1, "no line beat in the access phase of the mode change");
        @(posedge clk);
        check(line_rx_valid === 1'b1, "no line beat in the cycle after the mode change");
      end
    join
    rx_log("mode", u_apb.access_cycle + 1);
    reg_expect("CTRL after the mode change", REG_CTRL, ctrl_value);
    wait_cycles(16);
    log_status();
  endtask

  task automatic log_int_status();
    logic [31:0] data;
    reg_read(REG_INT_STATUS, data);
    $fdisplay(results, "int_status %0d 0x%0h", u_apb.access_cycle, data);
  endtask

  task automatic log_lock_losses();
    logic   [31:0] data;
    logic   [31:0] high;
    longint        snapshot_cycle;

    u_apb.write(REG_CNT_CTRL, CNT_SNAPSHOT);
    snapshot_cycle = u_apb.access_cycle;
    reg_read(ADDR_LOCK_LOSSES_LO, data);
    reg_read(ADDR_LOCK_LOSSES_LO + 4, high);
    check(high == 0, "CNT_LOCK_LOSSES_HI is not zero");
    $fdisplay(results, "lock_losses %0d %0d", snapshot_cycle, data);
  endtask

  task automatic clear_rx_causes();
    u_apb.write(REG_INT_STATUS, INT_RX_ALL);
    $fdisplay(results, "int_clear %0d", u_apb.access_cycle);
  endtask

  // The braided line runs on through staircase mode, which must not lock on
  // it, so STATUS is polled there for two staircase frames.
  task automatic test_rx_mode_switch();
    int unsigned staircase_cycles;

    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    u_line_rx.open_files();
    rx_start(CTRL_RX_RUN);
    u_line_rx.enable = 1'b1;

    // braided lock, then staircase in mid frame
    wait_rx_locked(400);
    clear_rx_causes();

    // A lock is reached at a frame start, so this lands in mid frame.
    wait_cycles(BRD_FRAME_BEATS + 400 + $urandom_range(0, 390));
    rx_change_mode(CTRL_RX_RUN | CTRL_MODE_ONE);

    // staircase search on the braided line
    staircase_cycles = 2 * STC_FRAME_BEATS + 600;
    for (int polls = 0; polls < staircase_cycles / 256; polls++) begin
      wait_cycles(256);
      log_status();
    end
    log_int_status();
    log_lock_losses();
    clear_rx_causes();

    // back to braided, relock
    rx_change_mode(CTRL_RX_RUN);
    wait_rx_locked(400);
    wait_cycles(BRD_FRAME_BEATS);
    log_int_status();

    while (!u_line_rx.done) @(posedge clk);
    wait_rx_idle(1000);
    log_lock_losses();
    rx_stop(0);
    wait_rx_idle(100);
    $display("line RX: %0d beats driven; host RX: %0d beats, %0d flagged", u_line_rx.beats_driven,
             u_host_rx.received, u_host_rx.flagged);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // reset_domains: each soft reset alone with both directions in traffic
  // ===========================================================================
  localparam logic [31:0] CTRL_BOTH = CTRL_TX_RUN | CTRL_RX_RUN;

  task automatic test_reset_domains();
    longint underruns;
    longint restart_cycle;
    int     tx_low;

    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    u_line_rx.open_files();
    u_host.enable = 1'b1;
    tx_start(CTRL_BOTH);
    rx_log("start", u_apb.access_cycle + 1);
    u_line_rx.enable = 1'b1;
    wait_cycles(3 * BRD_FRAME_BEATS + $urandom_range(0, 400));

    // TX soft reset alone, the receiver keeps its lock and its output
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_BOTH | (32'h1 << CTRL_TX_SOFT_RESET));
    @(posedge clk);
    expect_tx_idle(30, "after TX_SOFT_RESET with the receiver running");
    reg_expect("STATUS in TX soft reset", REG_STATUS, 32'h1 << STATUS_RX_LOCKED);
    tx_start(CTRL_BOTH);
    restart_cycle = u_apb.access_cycle;
    fork
      reg_expect("CTRL right after the TX soft reset", REG_CTRL, CTRL_BOTH);
      begin
        @(posedge clk);
        check(tx_tvalid === 1'b1, "host did not offer a beat in the first cycle after the restart");
        check(line_rx_valid === 1'b1, "no line beat in the first cycle after the TX restart");
      end
    join
    check(u_apb.access_cycle == restart_cycle + 2,
          "the access after the TX restart was not in the first cycle after it");
    wait_cycles(BRD_FRAME_BEATS + $urandom_range(0, 400));

    // RX soft reset alone, the line output keeps running
    tx_low = 0;
    fork
      begin
        rx_stop(CTRL_BOTH | (32'h1 << CTRL_RX_SOFT_RESET));
        wait_cycles(20);

        // The transmit direction keeps running, so the host can be in one of
        // its random gaps at the restart. Its gaps are held off around the
        // write, so that it offers in the first cycle after the restart.
        u_host.suppress_gaps <= 1'b1;
        rx_start(CTRL_BOTH);
        restart_cycle = u_apb.access_cycle;
        fork
          reg_expect("CTRL right after the RX soft reset", REG_CTRL, CTRL_BOTH);
          begin
            @(posedge clk);
            check(line_rx_valid === 1'b1, "no line beat in the first cycle after the RX restart");
            check(tx_tvalid === 1'b1,
                  "host did not offer a beat in the first cycle after the RX restart");
            u_host.suppress_gaps <= 1'b0;
          end
        join
        check(u_apb.access_cycle == restart_cycle + 2,
              "the access after the RX restart was not in the first cycle after it");
      end
      repeat (40) begin
        @(posedge clk);
        tx_low += int'(line_tx_valid !== 1'b1);
      end
    join
    check(tx_low == 0, $sformatf(
          "o_line_tx_valid low in %0d cycles around the RX soft reset", tx_low));

    while (!u_line_rx.done) @(posedge clk);
    wait_rx_idle(1000);
    read_underruns(1'b0, underruns);
    log_underruns(0, 1, underruns);
    u_line.stop_allowed <= 1'b1;
    rx_stop(0);
    wait_rx_idle(100);
    $display("line RX: %0d beats driven; host RX: %0d beats, %0d flagged", u_line_rx.beats_driven,
             u_host_rx.received, u_host_rx.flagged);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // Staircase transmit tests
  // ===========================================================================
  // Every segment is compared with the model by yf_tx_check.py, which is told
  // the mode of each start. STATUS.TX_MODE is only read while the transmit
  // direction runs.
  localparam logic [31:0] CTRL_STC_RUN = CTRL_TX_RUN | (32'h1 << CTRL_MODE);
  localparam logic [31:0] STATUS_BRD_LINE = 32'h1 << STATUS_TX_ACTIVE;
  localparam logic [31:0] STATUS_STC_LINE = STATUS_BRD_LINE | (32'h1 << STATUS_TX_MODE);

  task automatic expect_line_status(input string when, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(REG_STATUS, data);
    check_equal($sformatf("STATUS.TX_ACTIVE and TX_MODE %s", when), data & 32'h3, expected);
  endtask

  // ===========================================================================
  // stc_frames: two staircase frames against the model
  // ===========================================================================
  task automatic test_stc_frames();
    longint        underruns;
    logic   [31:0] data;

    u_host.enable = 1'b1;
    tx_start(CTRL_STC_RUN);
    wait_cycles(20);
    expect_line_status("after a staircase start", STATUS_STC_LINE);
    wait_line_beats(2 * STC_FRAME_BEATS + 8);

    expect_line_status("in the third staircase frame", STATUS_STC_LINE);
    read_underruns(1'b0, underruns);
    check(underruns == 0, $sformatf("CNT_TX_UNDERRUNS is %0d with the host ahead", underruns));
    log_underruns(0, 0, underruns);
    reg_read(REG_INT_STATUS, data);
    check_equal("INT_STATUS with the host ahead", data, 0);
    check(irq === 1'b0, "o_irq high without a cause");
    $display("host beats: %0d accepted, valid in %0d cycles, %0d stall cycles", u_host.accepted,
             u_host.valid_cycles, u_host.stall_cycles);
  endtask

  // ===========================================================================
  // tx_backpressure, stc_backpressure: continuous host, buffer full, no beat lost
  // ===========================================================================
  task automatic test_backpressure(input logic [31:0] ctrl_value, input logic [31:0] status,
                                   input int unsigned frame_beats, input int unsigned host_beats);
    int unsigned low_ready = 0;
    int unsigned offered_low = 0;
    longint      underruns;

    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    tx_start(ctrl_value);

    while (u_line.last_segment != segment || u_line.segment_beats < frame_beats + 200) begin
      @(posedge clk);
      if (tx_tvalid && !tx_tready) offered_low++;
      if (!tx_tready) low_ready++;
    end
    $display("ready low in %0d cycles, %0d of them with valid high, %0d beats accepted", low_ready,
             offered_low, u_host.accepted);
    check(offered_low > 0, "o_tx_tready never went low under a continuous host");
    check(u_host.accepted > host_beats, "too few host beats accepted in one frame");
    expect_line_status("under backpressure", status);
    read_underruns(1'b0, underruns);
    log_underruns(0, 0, underruns);
  endtask

  // ===========================================================================
  // stc_underrun: host pause in mid traffic
  // ===========================================================================
  task automatic test_stc_underrun();
    longint      underruns;
    int unsigned pause;

    reg_write(REG_INT_ENABLE, INT_UNDERRUN);
    tx_start(CTRL_STC_RUN);

    // leading zero beats are never counted
    wait_cycles(300);
    read_underruns(1'b0, underruns);
    check(underruns == 0, $sformatf("%0d underruns counted before the first host beat", underruns));
    reg_expect("INT_STATUS before the first host beat", REG_INT_STATUS, 0);
    check(irq === 1'b0, "o_irq high before the first host beat");
    u_host.enable = 1'b1;

    wait_line_beats(1000 + $urandom_range(0, 300));
    reg_expect("INT_STATUS with the host ahead", REG_INT_STATUS, 0);
    check(irq === 1'b0, "o_irq high with the host ahead");

    pause = 150 + $urandom_range(0, 100);
    $display("host pause of %0d cycles from cycle %0d", pause, cycle);
    u_host.enable = 1'b0;
    wait_cycles(pause);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;

    wait_cycles(20);
    check(irq === 1'b1, "o_irq low after counted underruns with INT_ENABLE bit 0 set");
    reg_expect("INT_STATUS after the pause", REG_INT_STATUS, INT_UNDERRUN);

    wait_line_beats(STC_FRAME_BEATS + 300);
    read_underruns(1'b0, underruns);
    check(underruns > 0, "no underrun counted after a host pause");
    log_underruns(0, 0, underruns);
  endtask

  // ===========================================================================
  // stc_reset_rst_n: hardware reset in mid staircase traffic
  // ===========================================================================
  task automatic test_stc_reset_rst_n();
    longint underruns;
    longint release_cycle;

    u_host.enable = 1'b1;
    tx_start(CTRL_STC_RUN);
    wait_line_beats(900 + $urandom_range(0, 400));

    // Reset for four cycles, with a write whose setup phase is in the first
    // cycle after it.
    u_line.stop_allowed <= 1'b1;
    rst_n <= 1'b0;
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    fork
      u_apb.write(REG_INT_ENABLE, INT_UNDERRUN);
      begin
        @(posedge clk);
        check(tx_tready === 1'b0, "o_tx_tready high in the first cycle after i_rst_n");
        check(line_tx_valid === 1'b0, "o_line_tx_valid high in the first cycle after i_rst_n");
        check(tx_tvalid === 1'b1, "host did not offer a beat in the first cycle after i_rst_n");
      end
    join
    check(u_apb.access_cycle == release_cycle + 1, $sformatf(
          "APB access phase ended in cycle %0d, expected %0d after a setup phase in the first cycle after reset",
          u_apb.access_cycle,
          release_cycle + 1
          ));

    reg_expect("INT_ENABLE written in the first cycle", REG_INT_ENABLE, INT_UNDERRUN);
    reg_expect("CTRL after i_rst_n", REG_CTRL, 0);
    reg_expect("STATUS after i_rst_n", REG_STATUS, 0);
    read_underruns(1'b0, underruns);
    check(underruns == 0, "CNT_TX_UNDERRUNS not cleared by i_rst_n");
    expect_tx_idle(50, "with TX_ENABLE cleared by i_rst_n");

    tx_start(CTRL_STC_RUN);
    wait_line_beats(STC_FRAME_BEATS + 300);
    expect_line_status("after the restart", STATUS_STC_LINE);
    read_underruns(1'b0, underruns);
    log_underruns(1, 1, underruns);
  endtask

  // ===========================================================================
  // stc_reset_soft: RX and then TX soft reset in mid staircase traffic
  // ===========================================================================
  localparam logic [31:0] CTRL_STC_BOTH = CTRL_STC_RUN | (32'h1 << CTRL_RX_ENABLE);

  task automatic test_stc_reset_soft();
    logic   [31:0] data;
    longint        kept;
    longint        underruns;
    int            tx_low;
    int            late_transfers;

    reg_write(REG_INT_ENABLE, INT_UNDERRUN);
    u_host.enable = 1'b1;
    tx_start(CTRL_STC_BOTH);
    wait_line_beats(500 + $urandom_range(0, 200));

    // RX soft reset alone, released with an access right after it, while
    // the line output keeps running
    tx_low = 0;
    fork
      begin
        u_apb.write(REG_CTRL, CTRL_STC_BOTH | (32'h1 << CTRL_RX_SOFT_RESET));
        wait_cycles(20);
        u_apb.write(REG_CTRL, CTRL_STC_BOTH);
        fork
          reg_expect("CTRL right after the RX soft reset", REG_CTRL, CTRL_STC_BOTH);
          begin
            @(posedge clk);
            check(line_tx_valid === 1'b1,
                  "o_line_tx_valid low in the first cycle after the RX soft reset");
          end
        join
      end
      repeat (40) begin
        @(posedge clk);
        tx_low += int'(line_tx_valid !== 1'b1);
      end
    join
    check(tx_low == 0, $sformatf("o_line_tx_valid low in %0d cycles around the RX soft reset",
                                 tx_low));
    expect_line_status("after the RX soft reset", STATUS_STC_LINE);

    // counted underruns that the TX soft reset must keep
    u_host.enable = 1'b0;
    wait_cycles(40);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    wait_cycles(200);
    read_underruns(1'b0, kept);
    check(kept > 0, "no underrun counted after a host pause");
    log_underruns(0, 0, kept);
    wait_line_beats(1100 + $urandom_range(0, 300));

    // TX soft reset alone with the host offering
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_STC_BOTH | (32'h1 << CTRL_TX_SOFT_RESET));
    late_transfers = int'(tx_tvalid && tx_tready);
    @(posedge clk);
    late_transfers += int'(tx_tvalid && tx_tready);
    $display("%0d host transfers in the access phase of the soft reset and the cycle after",
             late_transfers);
    expect_tx_idle(30, "after TX_SOFT_RESET");

    reg_expect("CTRL in TX soft reset", REG_CTRL, CTRL_STC_BOTH | (32'h1 << CTRL_TX_SOFT_RESET));
    reg_read(REG_STATUS, data);
    check(!data[STATUS_TX_ACTIVE], "STATUS.TX_ACTIVE set in TX soft reset");
    reg_expect("INT_STATUS kept by the soft reset", REG_INT_STATUS, INT_UNDERRUN);
    read_underruns(1'b0, underruns);
    check(underruns == kept, $sformatf(
          "CNT_TX_UNDERRUNS %0d after the soft reset, %0d before", underruns, kept));
    reg_write(REG_INT_STATUS, INT_UNDERRUN);

    // restart with an access and the host offering right after it
    tx_start(CTRL_STC_BOTH);
    fork
      reg_expect("CTRL right after the TX restart", REG_CTRL, CTRL_STC_BOTH);
      begin
        @(posedge clk);
        check(tx_tready === 1'b0, "o_tx_tready high in the first cycle after the restart");
        check(tx_tvalid === 1'b1, "host did not offer a beat in the first cycle after the restart");
      end
    join

    wait_line_beats(STC_FRAME_BEATS + 300);
    expect_line_status("after the TX restart", STATUS_STC_LINE);
    read_underruns(1'b0, underruns);
    check(underruns == kept, "zero beats before the first host beat after a restart were counted");
    reg_expect("INT_STATUS after the restart", REG_INT_STATUS, 0);
    log_underruns(0, 1, underruns);
  endtask

  // ===========================================================================
  // tx_mode_change: braided, staircase and braided again
  // ===========================================================================
  // Each change of CTRL.MODE is written while the transmit direction runs and
  // must leave the line alone until the next start.
  task automatic test_tx_mode_change();
    longint underruns;

    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats(300 + $urandom_range(0, 300));
    expect_line_status("in braided mode", STATUS_BRD_LINE);

    reg_write(REG_CTRL, CTRL_STC_RUN);
    wait_cycles(20);
    expect_line_status("after CTRL.MODE set while running", STATUS_BRD_LINE);
    wait_line_beats(BRD_FRAME_BEATS + 100);
    expect_line_status("a frame after CTRL.MODE was set", STATUS_BRD_LINE);

    // stop, then start in staircase mode
    u_line.stop_allowed <= 1'b1;
    reg_write(REG_CTRL, 32'h1 << CTRL_MODE);
    @(posedge clk);
    expect_tx_idle(20, "after TX_ENABLE cleared");
    tx_start(CTRL_STC_RUN);
    wait_cycles(20);
    expect_line_status("after the staircase start", STATUS_STC_LINE);
    wait_line_beats(STC_FRAME_BEATS + 200);

    reg_write(REG_CTRL, CTRL_TX_RUN);
    wait_cycles(20);
    expect_line_status("after CTRL.MODE cleared while running", STATUS_STC_LINE);
    wait_line_beats(STC_FRAME_BEATS + 400);

    // stop by the soft reset with CTRL.MODE set again, then clear the mode
    // and the soft reset in one write, which starts in braided mode
    u_line.stop_allowed <= 1'b1;
    reg_write(REG_CTRL, CTRL_TX_SOFT | (32'h1 << CTRL_MODE));
    @(posedge clk);
    expect_tx_idle(20, "after TX_SOFT_RESET");
    tx_start(CTRL_TX_RUN);
    wait_cycles(20);
    expect_line_status("after the braided restart", STATUS_BRD_LINE);
    wait_line_beats(BRD_FRAME_BEATS + 100);

    read_underruns(1'b0, underruns);
    log_underruns(0, 2, underruns);
  endtask

  // ===========================================================================
  // tx_stop_ready: no host transfer from the cycle after a stop
  // ===========================================================================
  // A host pause ahead of each stop leaves the buffer room for more than one
  // beat, so the host, offering in every cycle from the access phase of the
  // stop write on, would find ready high in the cycle after it.
  int unsigned stop_transfers;

  task automatic stop_with_host_offering(input logic [31:0] stop_value, input string how);
    longint stop_cycle;

    u_host.enable = 1'b0;
    wait_cycles(12);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, stop_value);
    stop_cycle = u_apb.access_cycle;
    if (tx_tvalid === 1'b1 && tx_tready === 1'b1) stop_transfers++;
    @(posedge clk);
    check(tx_tvalid === 1'b1, $sformatf("host did not offer a beat in the cycle after %s", how));
    check(tx_tready === 1'b0, $sformatf(
          "o_tx_tready high in cycle %0d, the first after the access phase of %s in cycle %0d",
          cycle, how, stop_cycle));
    expect_tx_idle(20, $sformatf("after %s", how));
  endtask

  // Ready stays low up to the first cycle after the access phase of the start.
  task automatic restart_with_host_offering(input logic [31:0] ctrl_value);
    fork
      tx_start(ctrl_value);
      repeat (3) begin
        @(posedge clk);
        check(tx_tready === 1'b0, $sformatf("o_tx_tready high in cycle %0d before the restart",
                                            cycle));
      end
    join
  endtask

  task automatic test_tx_stop_ready();
    stop_transfers = 0;
    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats(300 + $urandom_range(0, 200));

    // braided stops
    stop_with_host_offering(CTRL_TX_SOFT, "the TX_SOFT_RESET write");
    restart_with_host_offering(CTRL_TX_RUN);
    wait_line_beats(300 + $urandom_range(0, 200));
    stop_with_host_offering(0, "the write that clears TX_ENABLE");

    // staircase stops
    restart_with_host_offering(CTRL_STC_RUN);
    wait_line_beats(300 + $urandom_range(0, 200));
    stop_with_host_offering(CTRL_STC_RUN | (32'h1 << CTRL_TX_SOFT_RESET),
                            "the staircase TX_SOFT_RESET write");
    restart_with_host_offering(CTRL_STC_RUN);
    wait_line_beats(300 + $urandom_range(0, 200));
    stop_with_host_offering(CTRL_MODE_ONE, "the staircase write that clears TX_ENABLE");

    restart_with_host_offering(CTRL_TX_RUN);
    wait_line_beats(300);
    $display("%0d of 4 stops with a host transfer in the access phase", stop_transfers);
    check(stop_transfers > 0, "no stop met a host transfer in its access phase");
  endtask

  // ===========================================================================
  // reset_line_idle, reset_line_pulse: line outputs zero from the first reset
  // edge in traffic
  // ===========================================================================
  task automatic reset_in_traffic(input int unsigned cycles);
    longint first_edge;

    check(cycles > 0, "reset of zero cycles");
    check(line_tx_valid === 1'b1, "o_line_tx_valid low before the reset in traffic");
    u_line.stop_allowed <= 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    first_edge = cycle;
    fork
      begin
        wait_cycles(cycles - 1);
        rst_n <= 1'b1;
      end
      repeat (cycles + 20) begin
        @(posedge clk);
        check(line_tx_valid === 1'b0, $sformatf(
              "o_line_tx_valid high in cycle %0d after a reset from cycle %0d", cycle, first_edge));
        check(line_tx_pilot === '0, $sformatf(
              "o_line_tx_pilot not zero in cycle %0d after a reset from cycle %0d", cycle,
              first_edge));
        check(line_tx_data === '0, $sformatf(
              "o_line_tx_data not zero in cycle %0d after a reset of %0d cycles from cycle %0d",
              cycle, cycles, first_edge));
      end
    join
  endtask

  task automatic test_reset_line_idle();
    int unsigned reset_cycles;

    reset_cycles = 5;
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    u_host.enable = 1'b1;
    tx_start(CTRL_TX_RUN);
    wait_line_beats(400 + $urandom_range(0, 200));
    reset_in_traffic(reset_cycles);

    tx_start(CTRL_STC_RUN);
    wait_line_beats(400 + $urandom_range(0, 200));
    reset_in_traffic(reset_cycles);

    tx_start(CTRL_TX_RUN);
    wait_line_beats(300);
  endtask

  // ===========================================================================
  // Error injector and alarm helpers
  // ===========================================================================
  // Every injector enable goes to the results file with its segment, the
  // cycle of its access phase and the settings that the injector takes, and
  // every alarm poll with the cycle of its STATUS read.
  localparam logic [31:0] INJECT_RATE_1E2 = (32'd6 << 24) | 32'd68;
  localparam logic [31:0] INJECT_RATE_1E3 = (32'd10 << 24) | 32'd488;
  localparam logic [31:0] INJECT_RATE_1E4 = (32'd13 << 24) | 32'd5904;
  localparam logic [31:0] INT_ALARMS = (32'h1 << INT_SD) | (32'h1 << INT_SF);

  logic [31:0] inject_rate = 32'h130B_4240;
  logic [31:0] inject_seed = 32'h0000_0001;

  task automatic inject_settings(input logic [31:0] rate, input logic [31:0] seed);
    u_apb.write(REG_INJECT_RATE, rate);
    u_apb.write(REG_INJECT_SEED, seed);
    inject_rate = rate;
    inject_seed = seed;
  endtask

  task automatic inject_enable(input bit enable);
    u_apb.write(REG_INJECT_CTRL, 32'(enable));
    $fdisplay(results, "inject %0d %0d %0d %0d %0d", segment, u_apb.access_cycle, enable,
              inject_rate, inject_seed);
  endtask

  // A new rate and seed in traffic, taken at the enable that follows
  task automatic inject_change(input logic [31:0] rate, input logic [31:0] seed);
    inject_enable(1'b0);
    inject_settings(rate, seed);
    inject_enable(1'b1);
  endtask

  // The interval write goes last, because it starts the first interval.
  task automatic alarm_setup(input int unsigned interval, input int unsigned sd_set,
                             input int unsigned sd_clear, input int unsigned sf_set,
                             output longint start);
    u_apb.write(REG_SD_SET, sd_set);
    u_apb.write(REG_SD_CLEAR, sd_clear);
    u_apb.write(REG_SF_SET, sf_set);
    u_apb.write(REG_ALARM_INTERVAL, interval);
    start = u_apb.access_cycle + 1;
    $fdisplay(results, "alarm_setup %0d %0d %0d %0d %0d", start, interval, sd_set, sd_clear,
              sf_set);
  endtask

  // One poll in the middle of interval k, with the alarm causes cleared after it.
  task automatic alarm_poll(input string label, input longint start, input int unsigned interval,
                            input int k);
    logic   [31:0] status;
    logic   [31:0] causes;
    longint        at;
    while (cycle < start + longint'(k) * interval + interval / 2) @(posedge clk);
    u_apb.read(REG_STATUS, status);
    at = u_apb.access_cycle;
    u_apb.read(REG_INT_STATUS, causes);
    $fdisplay(results, "alarm_poll %s %0d %0d %0d %0d", label, at, status, causes, irq);
    $display("alarm poll %s in cycle %0d: STATUS 0x%0h, INT_STATUS 0x%0h, o_irq %b", label, at,
             status, causes, irq);
    u_apb.write(REG_INT_STATUS, INT_ALARMS);
  endtask

  // ===========================================================================
  // inject: error injector at three rates against the model
  // ===========================================================================
  task automatic test_inject();
    logic   [31:0] data;
    longint        restart_cycle;

    u_host.enable = 1'b1;
    inject_settings(INJECT_RATE_1E2, 32'h1234_5678);
    inject_enable(1'b1);
    tx_start(CTRL_TX_RUN);
    wait_line_beats(1300);

    // new rate, taken at the next enable
    inject_change(INJECT_RATE_1E3, 32'hCAFE_F00D);
    reg_expect("INJECT_RATE at 1e-3", REG_INJECT_RATE, INJECT_RATE_1E3);
    wait_line_beats(short_run ? 1600 : 4000);

    // TX soft reset, a rate taken at the restart, and an access in the first
    // cycle after it
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_TX_SOFT);
    wait_cycles(20);
    inject_settings(INJECT_RATE_1E4, 32'h0BAD_5EED);
    inject_enable(1'b1);
    tx_start(CTRL_TX_RUN);
    restart_cycle = u_apb.access_cycle;
    u_apb.read(REG_INJECT_SEED, data);
    check(u_apb.access_cycle == restart_cycle + 2,
          "the access after the TX restart was not in the first cycle after it");
    check_equal("INJECT_SEED right after the TX restart", data, 32'h0BAD_5EED);
    reg_expect("INJECT_CTRL while injecting", REG_INJECT_CTRL, 32'h1);
    wait_line_beats(short_run ? BRD_FRAME_BEATS + 100 : 3200);
  endtask

  // ===========================================================================
  // inject_stc: error injector on a staircase line against the model
  // ===========================================================================
  // Rates from 1e-5 down to the lowest setting follow, each taken at an
  // enable. Their first inversion lies further out than the 40 beats run.
  localparam logic [31:0] INJECT_RATE_1E5 = (32'd16 << 24) | 32'd67232;
  localparam logic [31:0] INJECT_RATE_1E6 = (32'd19 << 24) | 32'd737856;
  localparam logic [31:0] INJECT_RATE_1E7 = (32'd23 << 24) | 32'd5805696;
  localparam logic [31:0] INJECT_RATE_LOWEST = (32'd23 << 24) | 32'hFF_FFFF;

  task automatic test_inject_stc();
    logic [31:0] low_rates[4];

    u_host.enable = 1'b1;
    inject_settings(INJECT_RATE_1E3, 32'h57C0_0003);
    inject_enable(1'b1);
    tx_start(CTRL_STC_RUN);
    wait_line_beats(2 * STC_FRAME_BEATS + 8);

    // lower decades
    low_rates = '{INJECT_RATE_1E5, INJECT_RATE_1E6, INJECT_RATE_1E7, INJECT_RATE_LOWEST};
    foreach (low_rates[i]) begin
      inject_change(low_rates[i], 32'h57C0_0010 + 32'(i));
      wait_cycles(40);
    end
  endtask

  // ===========================================================================
  // inject_gap_min: GAP_BASE at and below the floor of 32 bits
  // ===========================================================================
  // The seed of the last setting of each segment makes the state of lane 31
  // zero, so that lane inverts every 32 bits beside the long random gaps of
  // the others.
  localparam logic [31:0] INJECT_RATE_GAP32 = 32'h0000_0020;
  localparam logic [31:0] INJECT_RATE_GAP63 = 32'h0000_003F;
  localparam logic [31:0] INJECT_RATE_GAP5_WIDE = 32'h1F00_0005;
  localparam logic [31:0] INJECT_SEED_LANE31_ZERO = 32'h28B7_BD67;

  task automatic test_inject_gap_min();
    u_host.enable = 1'b1;
    inject_settings(INJECT_RATE_GAP32, 32'h0000_0001);
    inject_enable(1'b1);
    tx_start(CTRL_TX_RUN);
    wait_line_beats(200);

    inject_change(INJECT_RATE_GAP63, 32'h6A09_E667);
    wait_line_beats(400);

    inject_change(INJECT_RATE_GAP5_WIDE, INJECT_SEED_LANE31_ZERO);
    wait_line_beats(600);

    // staircase, the first setting taken at the start
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_TX_SOFT);
    wait_cycles(20);
    inject_settings(INJECT_RATE_GAP63, 32'hBB67_AE85);
    inject_enable(1'b1);
    tx_start(CTRL_STC_RUN);
    wait_line_beats(200);

    inject_change(INJECT_RATE_GAP5_WIDE, INJECT_SEED_LANE31_ZERO);
    wait_line_beats(400);
  endtask

  // ===========================================================================
  // stc_inject_loopback: staircase loopback with errors injected at 1e-3
  // ===========================================================================
  // The receive direction runs in braided mode before the transmitter starts,
  // and the write that starts the staircase transmitter changes its mode
  // while it is unlocked. No line beat arrives before that write, so the
  // model starts the receive direction there. The transmitter then stops, and
  // the LOS timeout ends the lock before the counters are read.
  task automatic test_stc_inject_loopback();
    int unsigned line_beats;
    int unsigned snapshot_beat;

    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    line_beats = 2 * STC_FRAME_BEATS + 1200;
    snapshot_beat = STC_FRAME_BEATS + 2600;
    void'($value$plusargs("RX_CYCLES=%d", line_beats));
    inject_settings(INJECT_RATE_1E3, 32'h57C0_1003);
    inject_enable(1'b1);
    u_apb.write(REG_CTRL, CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK));
    u_host.enable = 1'b1;
    tx_start(CTRL_LOOP | CTRL_MODE_ONE);
    rx_log("start", u_apb.access_cycle + 1);

    wait_line_beats(snapshot_beat);
    log_counters("line", CNT_CLEAR);
    wait_line_beats(line_beats);

    // transmitter stopped, lock ended by the LOS timeout
    u_line.stop_allowed <= 1'b1;
    u_apb.write(REG_CTRL, CTRL_RX_RUN | (32'h1 << CTRL_LOOPBACK) | CTRL_MODE_ONE);
    wait_rx_idle(600);
    log_counters("end", CNT_CLEAR);
    log_counters("idle", CNT_SNAPSHOT);
    rx_stop(0);
    wait_rx_idle(100);
    $display("host RX: %0d beats, %0d flagged", u_host_rx.received, u_host_rx.flagged);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // alarm_sd: SD raised and cleared around an injected rate in loopback
  // ===========================================================================
  localparam int unsigned SD_INTERVAL = 1200;
  localparam int unsigned SD_POLLS = 8;

  task automatic test_alarm_sd();
    longint        start;
    longint        restart_cycle;
    logic   [31:0] data;

    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    reg_write(REG_INT_ENABLE, INT_ALARMS);
    inject_settings(INJECT_RATE_1E3, 32'h5D5D_0001);
    inject_enable(1'b1);
    u_host.enable = 1'b1;
    tx_start(CTRL_LOOP);
    rx_log("start", u_apb.access_cycle + 1);
    alarm_setup(SD_INTERVAL, 500, 100, 1000, start);

    for (int k = 0; k < SD_POLLS; k++) begin
      alarm_poll($sformatf("interval%0d", k), start, SD_INTERVAL, k);
      if (k == 4) inject_enable(1'b0);
      if (k == 7) inject_enable(1'b1);
    end

    // SD raised again, then an interval write late in an interval full of
    // corrected bits. Its count is dropped, so the next interval clears SD.
    for (int k = SD_POLLS; k < SD_POLLS + 3; k++) begin
      alarm_poll($sformatf("interval%0d", k), start, SD_INTERVAL, k);
    end
    inject_enable(1'b0);
    while (cycle < start + (SD_POLLS + 3) * SD_INTERVAL - SD_INTERVAL / 10) @(posedge clk);
    alarm_setup(SD_INTERVAL, 500, 100, 1000, start);
    for (int k = 0; k < 2; k++) begin
      alarm_poll($sformatf("restarted%0d", k), start, SD_INTERVAL, k);
    end

    // RX soft reset clears both alarms without a cause, and an access
    // follows in the first cycle after it
    rx_stop(CTRL_LOOP | (32'h1 << CTRL_RX_SOFT_RESET));
    wait_cycles(20);
    rx_start(CTRL_LOOP);
    restart_cycle = u_apb.access_cycle;
    u_apb.read(REG_STATUS, data);
    check(u_apb.access_cycle == restart_cycle + 2,
          "the access after the RX restart was not in the first cycle after it");
    check(data[STATUS_SD] == 1'b0 && data[STATUS_SF] == 1'b0, $sformatf(
          "STATUS 0x%0h after an RX soft reset still shows an alarm", data));
    reg_read(REG_INT_STATUS, data);
    check((data & INT_ALARMS) == 0, $sformatf("INT_STATUS 0x%0h: cause set by the stop", data));

    wait_cycles(200);
    u_line.stop_allowed <= 1'b1;
    rx_stop(0);
    wait_rx_idle(100);
    $display("host RX: %0d beats, %0d flagged", u_host_rx.received, u_host_rx.flagged);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // alarm_sf: SF raised across a line outage, held and cleared
  // ===========================================================================
  localparam int unsigned SF_INTERVAL = 1000;

  task automatic test_alarm_sf();
    longint start;
    int     k;

    rx_test = 1'b1;
    runs = $fopen("rx_runs.txt", "w");
    u_line_rx.open_files();
    reg_write(REG_INT_ENABLE, INT_ALARMS);
    rx_start(CTRL_RX_RUN);
    u_line_rx.enable = 1'b1;
    alarm_setup(SF_INTERVAL, 32'hFFFF_FFFF, 0, 200, start);

    k = 0;
    while (!u_line_rx.done) begin
      alarm_poll($sformatf("interval%0d", k), start, SF_INTERVAL, k);
      k++;
    end
    wait_rx_idle(1000);
    rx_stop(0);
    wait_rx_idle(100);
    $display("line RX: %0d beats driven; host RX: %0d beats, %0d flagged", u_line_rx.beats_driven,
             u_host_rx.received, u_host_rx.flagged);
    check(u_host_rx.received > 0, "no host RX beat received");
    $fclose(runs);
  endtask

  // ===========================================================================
  // reset_pulse_counts, reset_pulse_gang: a reset of one cycle at a given
  // offset from the access phase of a register write
  // ===========================================================================
  // rst_n changes only at rising edges, by nonblocking writes, so it is low in
  // whole cycles. The edge that ends cycle n samples the values of cycle n,
  // and there the monitor counts the cycles with rst_n low and keeps the last.
  longint      reset_low_last = -1;
  int unsigned reset_low_total = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_low_last  <= cycle;
      reset_low_total <= reset_low_total + 1;
    end
  end

  // Called right after a rising edge: rst_n is low in cycle low_cycle alone.
  task automatic reset_pulse(input longint low_cycle);
    check(cycle < low_cycle, $sformatf(
          "reset of one cycle planned for cycle %0d, but cycle %0d has already ended", low_cycle,
          cycle));
    while (cycle + 1 < low_cycle) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic expect_pulse(input int unsigned total_before, input longint access,
                              input int unsigned offset);
    check(reset_low_total - total_before == 1 && reset_low_last == access + offset, $sformatf(
          "i_rst_n low in %0d cycles up to cycle %0d, expected cycle %0d = A+%0d alone",
          reset_low_total - total_before, reset_low_last, access + offset, offset));
  endtask

  // The first access has its setup phase in the first cycle after the reset,
  // and both directions stay stopped.
  task automatic first_cycles_after_pulse(input longint low_cycle,
                                          input logic [APB_ADDR_W-1:0] addr,
                                          output logic [31:0] data, input string when);
    fork
      u_apb.read(addr, data);
      repeat (16) begin
        @(posedge clk);
        check(line_tx_valid === 1'b0, $sformatf("o_line_tx_valid high in cycle %0d %s", cycle,
                                                when));
        check(tx_tready === 1'b0, $sformatf("o_tx_tready high in cycle %0d %s", cycle, when));
        check(rx_tvalid === 1'b0, $sformatf("o_rx_tvalid high in cycle %0d %s", cycle, when));
        check(irq === 1'b0, $sformatf("o_irq high in cycle %0d %s", cycle, when));
      end
    join
    check(u_apb.access_cycle == low_cycle + 2, $sformatf(
          "APB access phase in cycle %0d, expected %0d after a setup phase in the first cycle %s",
          u_apb.access_cycle, low_cycle + 2, when));
  endtask

  task automatic check_gang_reset(input string when);
    reg_expect({"GANG ", when}, REG_GANG, 0);
    reg_expect({"GANG_STATUS ", when}, REG_GANG_STATUS, 0);
    reg_expect({"GANG_LEAD ", when}, REG_GANG_LEAD, 0);
    reg_expect({"GANG_INT_STATUS ", when}, REG_GANG_INT_STATUS, 0);
    reg_expect({"GANG_INT_ENABLE ", when}, REG_GANG_INT_ENABLE, 0);
  endtask

  // Interface section 8: every register at its reset value, every counter
  // and every interrupt cause cleared, both directions stopped.
  task automatic check_after_pulse(input string when);
    longint snapshot;
    longint values  [COUNTERS];
    build_reg_map();
    check_all_registers(when);
    check_gang_reset(when);
    read_counters(CNT_SNAPSHOT, snapshot, values);
    foreach (values[n])
      check(values[n] == 0, $sformatf("counter %0d reads %0d in a snapshot %s", n, values[n],
                                      when));
    reg_expect({"INT_STATUS after the snapshot ", when}, REG_INT_STATUS, 0);
    reg_expect({"GANG_INT_STATUS after the snapshot ", when}, REG_GANG_INT_STATUS, 0);
    check(irq === 1'b0, $sformatf("o_irq high %s", when));
  endtask

  // Offsets of the reset from the access phase, +RESET_OFFSET1=, +RESET_OFFSET2=, ...
  task automatic reset_offsets(input int unsigned first, input int unsigned last,
                               output int unsigned offsets[$]);
    int unsigned offset;
    offsets = {};
    for (int k = 1; $value$plusargs($sformatf("RESET_OFFSET%0d=%%d", k), offset); k++)
      offsets.push_back(offset);
    if (offsets.size() == 0) for (int unsigned k = first; k <= last; k++) offsets.push_back(k);
    foreach (offsets[i]) check(offsets[i] > 0, "reset offset of zero cycles");
  endtask

  // ===========================================================================
  // reset_pulse_counts: a reset of one cycle just after a snapshot with clear
  // ===========================================================================
  // Staircase loopback with errors injected at about 1.5e-2, so that once the
  // receiver is locked the code counters count at every tile row and most
  // host beats fail. Each round starts from the reset state, locks, and after
  // PULSE_BEATS line beats (6,000 by default) and its delay writes the
  // snapshot with clear in cycle A and resets for one cycle in cycle
  // A + offset. Round k takes +RESET_OFFSETk, +RESET_DELAYk (cycles, default
  // 0) and +RESET_READYk, the share of cycles with host RX ready (default
  // 100). With a ready of 0 the output FIFO stays full and beats are dropped
  // instead of delivered. The list row holds the host RX off in its second
  // round and delays that clear by 7 cycles, which puts it in a cycle where
  // the counts of a tile row arrive.
  localparam logic [31:0] CTRL_STC_LOOP = CTRL_LOOP | CTRL_MODE_ONE;
  localparam logic [31:0] PULSE_ALIGN = 32'h000C_0301;
  localparam logic [31:0] PULSE_INJECT_RATE = 32'h0300_0040;

  task automatic pulse_counts_round(input int unsigned round, input int unsigned offset,
                                    input int unsigned beats, input int unsigned delay,
                                    input int unsigned ready);
    longint      values      [COUNTERS];
    longint      snapshot;
    longint      access;
    int unsigned total_before;
    logic [31:0] data;
    string       when;

    u_host_rx.ready_percent = ready;
    reg_write(REG_ALIGN, PULSE_ALIGN);
    inject_settings(PULSE_INJECT_RATE, 32'h5EED_0001);
    inject_enable(1'b1);
    u_host.gap_percent = 0;
    u_host.enable = 1'b1;
    tx_start(CTRL_STC_LOOP);
    wait_rx_locked(700);
    wait_line_beats(beats);
    wait_cycles(delay);

    // the counters count before the clear
    read_counters(CNT_SNAPSHOT, snapshot, values);
    $display("round %0d, ready %0d percent, counters of the snapshot in cycle %0d: %p", round,
             ready, snapshot, values);
    for (int n = 0; n <= CNT_UNCORRECTABLE; n++)
      check(values[n] > 0, $sformatf("counter %0d did not count in the locked loopback", n));
    check(ready == 0 || values[CNT_FAILED_BEATS] > 0, "no failed host beat counted");
    check(ready == 100 || values[CNT_FIFO_DROPS] > 0, "no drop counted with host RX held off");

    // snapshot with clear in cycle A, reset in cycle A + offset
    u_line.stop_allowed <= 1'b1;
    u_host_rx.drop_allowed = 1'b1;
    u_apb.write(REG_CNT_CTRL, CNT_CLEAR);
    access = u_apb.access_cycle;
    total_before = reset_low_total;
    reset_pulse(access + offset);
    when = $sformatf("after a reset of one cycle at A+%0d, A = %0d", offset, access);
    $display("snapshot with clear in cycle %0d, i_rst_n low in cycle %0d", access,
             access + offset);
    first_cycles_after_pulse(access + offset, REG_INT_STATUS, data, when);
    check_equal({"INT_STATUS in the first access ", when}, data, 0);
    u_host_rx.drop_allowed = 1'b0;
    check_after_pulse(when);
    expect_pulse(total_before, access, offset);
  endtask

  task automatic test_reset_pulse_counts();
    int unsigned offsets[$];
    int unsigned beats;
    int unsigned delay;
    int unsigned ready;

    rx_test = 1'b1;
    beats = 6000;
    void'($value$plusargs("PULSE_BEATS=%d", beats));
    reset_offsets(1, 1, offsets);
    foreach (offsets[i]) begin
      delay = 0;
      ready = 100;
      void'($value$plusargs($sformatf("RESET_DELAY%0d=%%d", i + 1), delay));
      void'($value$plusargs($sformatf("RESET_READY%0d=%%d", i + 1), ready));
      pulse_counts_round(i + 1, offsets[i], beats, delay, ready);
    end
  endtask

  // ===========================================================================
  // reset_pulse_gang: a reset of one cycle around the PARTNER event
  // ===========================================================================
  // tb_top has no partner on the gang link. The GANG register takes a write
  // at the end of its access phase A, its pair field is registered at the
  // sender and again at the receiver (interface section 11.1), so the pair
  // view holds ENABLE from A+3. The pair is not formed, so the PARTNER event
  // is in A+3 and the cause is set from A+4 (sections 7.4, 11.2 and 11.8).
  localparam logic [31:0] GANG_SECONDARY = 32'h1 << GANG_ENABLE;
  localparam logic [31:0] CAUSE_GANG_PARTNER = 32'h1 << GANG_INT_PARTNER;
  localparam int unsigned PARTNER_EVENT = 3;

  task automatic pulse_gang_round(input int unsigned offset);
    longint      access;
    int unsigned total_before;
    logic [31:0] data;
    string       when;

    reg_expect($sformatf("GANG before the write of the round at A+%0d", offset), REG_GANG, 0);
    u_apb.write(REG_GANG, GANG_SECONDARY);
    access = u_apb.access_cycle;
    when = $sformatf("after a reset of one cycle at A+%0d of the GANG write in cycle A = %0d",
                     offset, access);

    // with the reset after A+4, the cause is seen set first
    if (offset > PARTNER_EVENT + 1) begin
      while (cycle + 1 < access + PARTNER_EVENT) @(posedge clk);
      u_apb.read(REG_GANG_INT_STATUS, data);
      check(u_apb.access_cycle == access + PARTNER_EVENT + 1, $sformatf(
            "GANG_INT_STATUS read in cycle %0d, expected A+%0d", u_apb.access_cycle,
            PARTNER_EVENT + 1));
      check_equal($sformatf("GANG_INT_STATUS in cycle A+%0d ahead of the reset at A+%0d",
                            PARTNER_EVENT + 1, offset), data, CAUSE_GANG_PARTNER);
    end

    total_before = reset_low_total;
    reset_pulse(access + offset);
    $display("GANG written in cycle %0d, i_rst_n low in cycle %0d", access, access + offset);
    first_cycles_after_pulse(access + offset, REG_GANG_INT_STATUS, data, when);
    check_equal({"GANG_INT_STATUS in the first access ", when}, data, 0);
    check_after_pulse(when);
    expect_pulse(total_before, access, offset);
  endtask

  // Without a reset in the way: o_irq from the cause in every cycle after the
  // write, the registers of the lone instance, then a reset of one cycle away
  // from the event clears the cause and the enable.
  task automatic gang_partner_cause();
    longint      access;
    int unsigned total_before;
    logic [31:0] data;
    string       when;

    u_apb.write(REG_GANG_INT_ENABLE, CAUSE_GANG_PARTNER);
    u_apb.write(REG_GANG, GANG_SECONDARY);
    access = u_apb.access_cycle;
    for (int n = 1; n <= 8; n++) begin
      @(posedge clk);
      check(irq === (n > PARTNER_EVENT), $sformatf(
            "o_irq %b in cycle A+%0d after the GANG write in cycle A = %0d, PARTNER set from A+%0d",
            irq, n, access, PARTNER_EVENT + 1));
    end
    reg_expect("GANG of the lone instance", REG_GANG, GANG_SECONDARY);
    reg_expect("GANG_STATUS of the lone instance", REG_GANG_STATUS, 0);
    reg_expect("GANG_LEAD of the lone instance", REG_GANG_LEAD, 0);
    reg_expect("GANG_INT_STATUS of the lone instance", REG_GANG_INT_STATUS, CAUSE_GANG_PARTNER);
    reg_expect("STATUS of the lone instance", REG_STATUS, 0);
    check(irq === 1'b1, "o_irq low with the PARTNER cause set and enabled");

    total_before = reset_low_total;
    access = cycle;
    reset_pulse(access + 1);
    when = $sformatf("after a reset of one cycle in cycle %0d with the PARTNER cause set",
                     access + 1);
    first_cycles_after_pulse(access + 1, REG_GANG_INT_STATUS, data, when);
    check_equal({"GANG_INT_STATUS in the first access ", when}, data, 0);
    check_after_pulse(when);
    expect_pulse(total_before, access, 1);
  endtask

  task automatic test_reset_pulse_gang();
    int unsigned offsets[$];
    reset_offsets(1, 6, offsets);
    foreach (offsets[i]) pulse_gang_round(offsets[i]);
    gang_partner_cause();
  endtask

  // ===========================================================================
  // Receive port outside the receive tests
  // ===========================================================================
  a_rx_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_test |-> !rx_tvalid && !rx_tuser)
  else check(1'b0, $sformatf("o_rx_tvalid or o_rx_tuser high in cycle %0d", cycle));

  // ===========================================================================
  // Handshake trace for debugging
  // ===========================================================================
  int   trace;
  logic trace_underrun;
  logic trace_info_valid;
  logic trace_info_ready;
  logic trace_coded_valid;
  logic trace_coded_ready;

  // Nets inside the top trace as x in gate-level builds
`ifndef GATE_LEVEL
  assign trace_underrun    = u_dut.tx_underrun;
  assign trace_info_valid  = u_dut.info_valid;
  assign trace_info_ready  = u_dut.info_ready;
  assign trace_coded_valid = u_dut.coded_valid;
  assign trace_coded_ready = u_dut.coded_ready;
`else
  assign trace_underrun    = 1'bx;
  assign trace_info_valid  = 1'bx;
  assign trace_info_ready  = 1'bx;
  assign trace_coded_valid = 1'bx;
  assign trace_coded_ready = 1'bx;
`endif

  initial begin
    string path;
    trace = 0;
    if ($value$plusargs("TRACE=%s", path)) trace = $fopen(path, "w");
  end

  always @(posedge clk) begin
    if (trace != 0) begin
      $fdisplay(
          trace,
          "%0d rst %b host %b%b underrun %b info %b%b coded %b%b line %b apb %b%b%b%b %h %h %h %b irq %b",
          cycle, rst_n, tx_tvalid, tx_tready, trace_underrun, trace_info_valid, trace_info_ready,
          trace_coded_valid, trace_coded_ready, line_tx_valid, apb_psel, apb_penable, apb_pwrite,
          apb_pready, apb_paddr, apb_pwdata, apb_prdata, apb_pslverr, irq);
    end
  end

  // ===========================================================================
  // Test selection, watchdog and verdict
  // ===========================================================================
  initial begin
    string test;
    string path;

    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    segment = -1;
    events_total = 0;
    rx_test = 1'b0;
    rx_mode_ctrl = '0;
    watchdog_limit = 60000;
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit))
      $display("watchdog at %0d cycles", watchdog_limit);
    if (!$value$plusargs("RESULTS_FILE=%s", path)) path = "tb_results.txt";
    results = $fopen(path, "w");
    if (!$value$plusargs("TEST=%s", test)) test = "";

    // fewer beats in tx_frames, inject and reset_tx_soft, same checks
    short_run = $test$plusargs("SHORT");

    reset_dut(5);

    case (test)
      "tx_frames", "random_init": test_tx_frames();
      "tx_backpressure":
      test_backpressure(CTRL_TX_RUN, STATUS_BRD_LINE, BRD_FRAME_BEATS, BRD_FRAME_HOST_BEATS);
      "tx_underrun": test_tx_underrun();
      "reset_rst_n": test_reset_rst_n();
      "reset_tx_soft": test_reset_tx_soft();
      "regs": test_regs();
      "rx": test_rx();
      "rx_counters": test_rx_counters();
      "rx_mode_switch": test_rx_mode_switch();
      "reset_domains": test_reset_domains();
      "inject": test_inject();
      "inject_stc": test_inject_stc();
      "stc_inject_loopback": test_stc_inject_loopback();
      "alarm_sd": test_alarm_sd();
      "alarm_sf": test_alarm_sf();
      "stc_frames", "stc_random_init": test_stc_frames();
      "stc_backpressure":
      test_backpressure(CTRL_STC_RUN, STATUS_STC_LINE, STC_FRAME_BEATS, STC_FRAME_HOST_BEATS);
      "stc_underrun": test_stc_underrun();
      "stc_reset_rst_n": test_stc_reset_rst_n();
      "stc_reset_soft": test_stc_reset_soft();
      "tx_mode_change": test_tx_mode_change();
      "tx_stop_ready": test_tx_stop_ready();
      "reset_line_idle": test_reset_line_idle();
      "inject_gap_min": test_inject_gap_min();
      "reset_pulse_counts": test_reset_pulse_counts();
      "reset_pulse_gang": test_reset_pulse_gang();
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
