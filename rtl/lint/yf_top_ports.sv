// =============================================================================
// yf_top_ports.sv : yf_top port list for the pair top lint
// =============================================================================

// The pair top is linted by the Verilator run against this port list, because
// two whole instances do not fit in the memory of one lint run. The slang run
// reads the pair with the real yf_top.
module yf_top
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

    // host TX stream
    input  logic  i_tx_tvalid,
    output logic  o_tx_tready,
    input  beat_t i_tx_tdata,

    // host RX stream
    output logic  o_rx_tvalid,
    input  logic  i_rx_tready,
    output beat_t o_rx_tdata,
    output logic  o_rx_tuser,

    // line TX
    output logic         o_line_tx_valid,
    output beat_t        o_line_tx_data,
    output symbol_mask_t o_line_tx_pilot,

    // line RX
    input logic      i_line_rx_valid,
    input llr_beat_t i_line_rx_llr,

    // gang partner
    output gang_link_t o_gang_link,
    input  gang_link_t i_gang_link
);

  logic inputs_unused;

  assign inputs_unused = ^{i_clk, i_rst_n, i_apb_psel, i_apb_penable, i_apb_pwrite, i_apb_paddr,
                           i_apb_pwdata, i_apb_pstrb, i_apb_pprot, i_tx_tvalid, i_tx_tdata,
                           i_rx_tready, i_line_rx_valid, i_line_rx_llr, i_gang_link};

  assign o_apb_prdata    = '0;
  assign o_apb_pready    = 1'b0;
  assign o_apb_pslverr   = 1'b0;
  assign o_irq           = 1'b0;
  assign o_tx_tready     = 1'b0;
  assign o_rx_tvalid     = 1'b0;
  assign o_rx_tdata      = '0;
  assign o_rx_tuser      = 1'b0;
  assign o_line_tx_valid = 1'b0;
  assign o_line_tx_data  = '0;
  assign o_line_tx_pilot = '0;
  assign o_gang_link     = '0;

endmodule
