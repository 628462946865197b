// =============================================================================
// tb_yf_gang_regs.sv : random access test of the gang registers
// =============================================================================

module tb_yf_gang_regs;
  import yf_pkg::*;

  localparam int unsigned ADDRESSES = 10;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_SET[ADDRESSES] = '{
      12'h200,
      12'h204,
      12'h208,
      12'h210,
      12'h214,
      12'h20C,
      12'h218,
      12'h2FC,
      12'h202,
      12'h280
  };

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned cycles = 20_000;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  logic                              access = 1'b0;
  logic                              pwrite = 1'b0;
  logic        [     APB_ADDR_W-1:0] paddr = GANG_BASE;
  logic        [     APB_DATA_W-1:0] pwdata = '0;
  logic        [                3:0] pstrb = '0;
  logic        [     APB_DATA_W-1:0] prdata;
  logic                              pslverr;
  logic                              irq;
  logic                              enable;
  logic                              enable_next;
  logic                              primary;
  logic                              partner = 1'b0;
  logic                              formed = 1'b0;
  logic                              locked = 1'b0;
  logic                              lead_valid = 1'b0;
  logic signed [    GANG_LEAD_W-1:0] lead = '0;
  logic                              tx_run = 1'b0;
  logic                              rx_run = 1'b0;
  logic        [GANG_INT_CAUSES-1:0] cause_event = '0;

  yf_gang_regs u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_access (access),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .o_apb_prdata (prdata),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq),
      .o_enable     (enable),
      .o_enable_next(enable_next),
      .o_primary    (primary),
      .i_partner    (partner),
      .i_formed     (formed),
      .i_locked     (locked),
      .i_lead_valid (lead_valid),
      .i_lead       (lead),
      .i_tx_run     (tx_run),
      .i_rx_run     (rx_run),
      .i_event      (cause_event)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(negedge clk) begin
    access <= rst_n && draw(60);
    pwrite <= draw(50);
    paddr  <= ADDRESS_SET[$urandom_range(ADDRESSES-1)];
    pwdata <= $urandom;
    pstrb  <= draw(70) ? 4'hF : 4'($urandom);

    for (int c = 0; c < GANG_INT_CAUSES; c++) cause_event[c] <= draw(8);
    if (draw(10)) partner <= ~partner;
    if (draw(10)) formed <= ~formed;
    if (draw(10)) locked <= ~locked;
    if (draw(10)) lead_valid <= ~lead_valid;
    if (draw(10)) tx_run <= ~tx_run;
    if (draw(10)) rx_run <= ~rx_run;
    if (draw(20)) begin
      case ($urandom_range(
          3
      ))
        0: lead <= 16'sh7FFF;
        1: lead <= -16'sh8000;
        default: lead <= GANG_LEAD_W'($urandom);
      endcase
    end
  end

  // ===========================================================================
  // Model of the register map
  // ===========================================================================
  bit                                model_enable;
  bit                                model_primary;
  bit          [GANG_INT_CAUSES-1:0] model_status;
  bit          [GANG_INT_CAUSES-1:0] model_int_enable;

  // coverage of the rules that meet in one cycle
  int unsigned                       w1c_with_event   [GANG_INT_CAUSES];
  int unsigned                       cause_cleared    [GANG_INT_CAUSES];
  int unsigned                       errors_seen;
  int unsigned                       strobe_kept;
  int unsigned                       irq_cycles;
  int unsigned                       negative_leads;

  function automatic logic [APB_DATA_W-1:0] expected_read(logic [APB_ADDR_W-1:0] address);
    logic [APB_DATA_W-1:0] word;

    word = '0;
    case (address)
      12'h200: begin
        word[0] = model_enable;
        word[1] = model_primary;
      end
      12'h204: word[5:0] = {rx_run, tx_run, lead_valid, locked, formed, partner};
      12'h208: if (lead_valid) word[15:0] = lead;
      12'h210: word[GANG_INT_CAUSES-1:0] = model_status;
      12'h214: word[GANG_INT_CAUSES-1:0] = model_int_enable;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic bit mapped(logic [APB_ADDR_W-1:0] address);
    return address inside {12'h200, 12'h204, 12'h208, 12'h210, 12'h214};
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    bit [GANG_INT_CAUSES-1:0] clear;

    cycle <= cycle + 1;
    if (!rst_n) begin
      model_enable     = 1'b0;
      model_primary    = 1'b0;
      model_status     = '0;
      model_int_enable = '0;
    end else begin
      check(enable == model_enable && primary == model_primary, $sformatf(
            "GANG fields %0b %0b, expected %0b %0b", enable, primary, model_enable, model_primary));
      check(irq == |(model_status & model_int_enable), $sformatf(
            "irq %0b with causes %h and enables %h", irq, model_status, model_int_enable));
      if (irq) irq_cycles++;

      if (access) begin
        check(pslverr == !mapped(paddr), $sformatf("pslverr %0b at 0x%h", pslverr, paddr));
        if (pslverr) errors_seen++;
        if (!pwrite) begin
          check(prdata == expected_read(paddr), $sformatf(
                "read 0x%h at 0x%h, expected 0x%h", prdata, paddr, expected_read(paddr)));
          if (paddr == 12'h208 && lead_valid && lead < 0) negative_leads++;
        end
      end else begin
        check(!pslverr, "pslverr outside an access");
      end

      clear = '0;
      if (access && pwrite && pstrb[0]) begin
        case (paddr)
          12'h200: begin
            model_enable  = pwdata[0];
            model_primary = pwdata[1];
          end
          12'h210: clear = pwdata[GANG_INT_CAUSES-1:0];
          12'h214: model_int_enable = pwdata[GANG_INT_CAUSES-1:0];
          default: ;
        endcase
      end
      if (access && pwrite && !pstrb[0] && paddr == 12'h200 && pwdata[1:0] != {
              model_primary, model_enable
          }) begin
        strobe_kept++;
      end
      for (int c = 0; c < GANG_INT_CAUSES; c++) begin
        if (clear[c] && cause_event[c]) w1c_with_event[c]++;
        if (clear[c] && !cause_event[c] && model_status[c]) cause_cleared[c]++;
      end
      model_status = (model_status & ~clear) | cause_event;

      check(enable_next == model_enable, $sformatf(
            "next GANG.ENABLE %0b, expected %0b", enable_next, model_enable));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    bit covered;

    void'($value$plusargs("cycles=%d", cycles));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles / 2) @(posedge clk);

    // a reset in the middle of traffic
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles / 2) @(posedge clk);

    covered = errors_seen > 0 && strobe_kept > 0 && irq_cycles > 0 && negative_leads > 0;
    for (int c = 0; c < GANG_INT_CAUSES; c++) begin
      $display("cause %0d: W1C with an event %0d times, cleared %0d times", c, w1c_with_event[c],
               cause_cleared[c]);
      if (w1c_with_event[c] == 0 || cause_cleared[c] == 0) covered = 1'b0;
    end
    $display("%0d error responses, %0d writes kept by strobes, %0d irq cycles, %0d negative leads",
             errors_seen, strobe_kept, irq_cycles, negative_leads);
    $display("%0d checks, %0d errors in %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0 && covered) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
