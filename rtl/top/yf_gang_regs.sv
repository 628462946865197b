// =============================================================================
// yf_gang_regs.sv : gang registers and gang interrupt
// =============================================================================

module yf_gang_regs
  import yf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB access phase in the gang window
    input  logic                  i_apb_access,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // GANG fields
    output logic o_enable,
    output logic o_enable_next,
    output logic o_primary,

    // pair view
    input logic                              i_partner,
    input logic                              i_formed,
    input logic                              i_locked,
    input logic                              i_lead_valid,
    input logic signed [    GANG_LEAD_W-1:0] i_lead,
    input logic                              i_tx_run,
    input logic                              i_rx_run,
    input logic        [GANG_INT_CAUSES-1:0] i_event
);

  localparam int unsigned STROBES = APB_DATA_W / 8;

  // ===========================================================================
  // APB access
  // ===========================================================================
  logic                  write_access;
  logic [APB_DATA_W-1:0] write_mask;

  assign write_access = i_apb_access & i_apb_pwrite;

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
  logic sel_gang;
  logic sel_status;
  logic sel_lead;
  logic sel_int_status;
  logic sel_int_enable;
  logic mapped;

  assign sel_gang       = (i_apb_paddr == REG_GANG);
  assign sel_status     = (i_apb_paddr == REG_GANG_STATUS);
  assign sel_lead       = (i_apb_paddr == REG_GANG_LEAD);
  assign sel_int_status = (i_apb_paddr == REG_GANG_INT_STATUS);
  assign sel_int_enable = (i_apb_paddr == REG_GANG_INT_ENABLE);

  assign mapped         = sel_gang | sel_status | sel_lead | sel_int_status | sel_int_enable;

  // ===========================================================================
  // GANG
  // ===========================================================================
  logic                  enable_r;
  logic                  enable_nxt;
  logic                  primary_r;
  logic                  primary_nxt;
  logic [APB_DATA_W-1:0] gang_word;

  always_comb begin
    gang_word               = '0;
    gang_word[GANG_ENABLE]  = enable_r;
    gang_word[GANG_PRIMARY] = primary_r;
  end

  always_comb begin
    logic [APB_DATA_W-1:0] word;

    word        = merge_write(gang_word, i_apb_pwdata, write_mask);
    enable_nxt  = enable_r;
    primary_nxt = primary_r;
    if (write_access && sel_gang) begin
      enable_nxt  = word[GANG_ENABLE];
      primary_nxt = word[GANG_PRIMARY];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      primary_r <= 1'b0;
    end else begin
      enable_r  <= enable_nxt;
      primary_r <= primary_nxt;
    end
  end

  assign o_enable      = enable_r;
  assign o_enable_next = enable_nxt;
  assign o_primary     = primary_r;

  // ===========================================================================
  // GANG_STATUS and GANG_LEAD
  // ===========================================================================
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] lead_word;

  always_comb begin
    status_word                         = '0;
    status_word[GANG_STATUS_PARTNER]    = i_partner;
    status_word[GANG_STATUS_FORMED]     = i_formed;
    status_word[GANG_STATUS_LOCKED]     = i_locked;
    status_word[GANG_STATUS_LEAD_VALID] = i_lead_valid;
    status_word[GANG_STATUS_TX_RUN]     = i_tx_run;
    status_word[GANG_STATUS_RX_RUN]     = i_rx_run;
  end

  // The lead is not sign-extended, because the field holds bits 15:0 only.
  always_comb begin
    lead_word = '0;
    if (i_lead_valid) begin
      lead_word[GANG_LEAD_W-1:0] = i_lead;
    end
  end

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================
  logic [GANG_INT_CAUSES-1:0] int_status_r;
  logic [GANG_INT_CAUSES-1:0] int_status_nxt;
  logic [GANG_INT_CAUSES-1:0] int_enable_r;
  logic [GANG_INT_CAUSES-1:0] int_enable_nxt;
  logic [GANG_INT_CAUSES-1:0] cause_clear;
  logic                       irq_r;
  logic                       irq_nxt;

  always_comb begin
    cause_clear = '0;
    if (write_access && sel_int_status) begin
      cause_clear = i_apb_pwdata[GANG_INT_CAUSES-1:0] & write_mask[GANG_INT_CAUSES-1:0];
    end
  end

  always_comb begin
    int_enable_nxt = int_enable_r;
    if (write_access && sel_int_enable) begin
      int_enable_nxt =
          GANG_INT_CAUSES'(merge_write(APB_DATA_W'(int_enable_r), i_apb_pwdata, write_mask));
    end
  end

  // An event wins over a clear of the same cycle.
  assign int_status_nxt = (int_status_r & ~cause_clear) | i_event;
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
  // Read data and response
  // ===========================================================================
  logic [APB_DATA_W-1:0] read_word;

  always_comb begin
    read_word = ({APB_DATA_W{sel_gang}} & gang_word)
        | ({APB_DATA_W{sel_status}} & status_word)
        | ({APB_DATA_W{sel_lead}} & lead_word)
        | ({APB_DATA_W{sel_int_status}} & APB_DATA_W'(int_status_r))
        | ({APB_DATA_W{sel_int_enable}} & APB_DATA_W'(int_enable_r));
  end

  assign o_apb_prdata  = i_apb_pwrite ? '0 : read_word;
  assign o_apb_pslverr = i_apb_access & ~mapped;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_apb_access, i_event, i_partner, i_formed, i_locked, i_lead_valid, i_tx_run, i_rx_run}
  ))
  else $error("yf_gang_regs: unknown access, event or status");

  a_access_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_access |-> (i_apb_paddr & ~GANG_WINDOW) == GANG_BASE)
  else $error("yf_gang_regs: access outside the gang window");

  a_irq_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("yf_gang_regs: irq differs from status and enable");

  a_event_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_event != '0 |=> (int_status_r & $past(
      i_event
  )) == $past(
      i_event
  ))
  else $error("yf_gang_regs: an event did not set its cause");
`endif

endmodule
