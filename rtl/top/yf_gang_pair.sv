// =============================================================================
// yf_gang_pair.sv : two instances joined as an 800G pair
// =============================================================================

module yf_gang_pair
  import yf_pkg::*;
#(
    localparam int unsigned HALVES      = 2,
    localparam int unsigned PAIR_BEAT_W = HALVES * BEAT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_n_secondary,

    // APB4 of the primary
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

    // APB4 of the secondary
    input  logic                  i_apb2_psel,
    input  logic                  i_apb2_penable,
    input  logic                  i_apb2_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb2_paddr,
    input  logic [APB_DATA_W-1:0] i_apb2_pwdata,
    input  logic [           3:0] i_apb2_pstrb,
    input  logic [           2:0] i_apb2_pprot,
    output logic [APB_DATA_W-1:0] o_apb2_prdata,
    output logic                  o_apb2_pready,
    output logic                  o_apb2_pslverr,
    output logic                  o_irq2,

    // host TX stream
    input  logic                   i_tx_tvalid,
    output logic                   o_tx_tready,
    input  logic [PAIR_BEAT_W-1:0] i_tx_tdata,

    // host RX stream
    output logic                   o_rx_tvalid,
    input  logic                   i_rx_tready,
    output logic [PAIR_BEAT_W-1:0] o_rx_tdata,
    output logic [     HALVES-1:0] o_rx_tuser,

    // line TX
    output logic         o_line_tx_valid,
    output beat_t        o_line_tx_data,
    output symbol_mask_t o_line_tx_pilot,
    output logic         o_line2_tx_valid,
    output beat_t        o_line2_tx_data,
    output symbol_mask_t o_line2_tx_pilot,

    // line RX
    input logic      i_line_rx_valid,
    input llr_beat_t i_line_rx_llr,
    input logic      i_line2_rx_valid,
    input llr_beat_t i_line2_rx_llr
);

  localparam int unsigned PRIMARY = 0;
  localparam int unsigned SECONDARY = 1;

  // ===========================================================================
  // Resets and host handshakes
  // ===========================================================================
  logic                    secondary_rst_n;
  logic       [HALVES-1:0] tx_tvalid;
  logic       [HALVES-1:0] tx_tready;
  logic       [HALVES-1:0] rx_tvalid;
  logic       [HALVES-1:0] rx_tready;
  gang_link_t              primary_link;
  gang_link_t              secondary_link;

  assign secondary_rst_n      = i_rst_n && i_rst_n_secondary;

  // Each half takes or delivers a host beat only together with the other.
  assign tx_tvalid[PRIMARY]   = i_tx_tvalid && tx_tready[SECONDARY];
  assign tx_tvalid[SECONDARY] = i_tx_tvalid && tx_tready[PRIMARY];
  assign rx_tready[PRIMARY]   = i_rx_tready && rx_tvalid[SECONDARY];
  assign rx_tready[SECONDARY] = i_rx_tready && rx_tvalid[PRIMARY];

  assign o_tx_tready          = &tx_tready;
  assign o_rx_tvalid          = &rx_tvalid;

  // ===========================================================================
  // Instances
  // ===========================================================================
  yf_top u_primary (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq),
      .i_tx_tvalid    (tx_tvalid[PRIMARY]),
      .o_tx_tready    (tx_tready[PRIMARY]),
      .i_tx_tdata     (i_tx_tdata[BEAT_W*PRIMARY+:BEAT_W]),
      .o_rx_tvalid    (rx_tvalid[PRIMARY]),
      .i_rx_tready    (rx_tready[PRIMARY]),
      .o_rx_tdata     (o_rx_tdata[BEAT_W*PRIMARY+:BEAT_W]),
      .o_rx_tuser     (o_rx_tuser[PRIMARY]),
      .o_line_tx_valid(o_line_tx_valid),
      .o_line_tx_data (o_line_tx_data),
      .o_line_tx_pilot(o_line_tx_pilot),
      .i_line_rx_valid(i_line_rx_valid),
      .i_line_rx_llr  (i_line_rx_llr),
      .o_gang_link    (primary_link),
      .i_gang_link    (secondary_link)
  );

  yf_top u_secondary (
      .i_clk          (i_clk),
      .i_rst_n        (secondary_rst_n),
      .i_apb_psel     (i_apb2_psel),
      .i_apb_penable  (i_apb2_penable),
      .i_apb_pwrite   (i_apb2_pwrite),
      .i_apb_paddr    (i_apb2_paddr),
      .i_apb_pwdata   (i_apb2_pwdata),
      .i_apb_pstrb    (i_apb2_pstrb),
      .i_apb_pprot    (i_apb2_pprot),
      .o_apb_prdata   (o_apb2_prdata),
      .o_apb_pready   (o_apb2_pready),
      .o_apb_pslverr  (o_apb2_pslverr),
      .o_irq          (o_irq2),
      .i_tx_tvalid    (tx_tvalid[SECONDARY]),
      .o_tx_tready    (tx_tready[SECONDARY]),
      .i_tx_tdata     (i_tx_tdata[BEAT_W*SECONDARY+:BEAT_W]),
      .o_rx_tvalid    (rx_tvalid[SECONDARY]),
      .i_rx_tready    (rx_tready[SECONDARY]),
      .o_rx_tdata     (o_rx_tdata[BEAT_W*SECONDARY+:BEAT_W]),
      .o_rx_tuser     (o_rx_tuser[SECONDARY]),
      .o_line_tx_valid(o_line2_tx_valid),
      .o_line_tx_data (o_line2_tx_data),
      .o_line_tx_pilot(o_line2_tx_pilot),
      .i_line_rx_valid(i_line2_rx_valid),
      .i_line_rx_llr  (i_line2_rx_llr),
      .o_gang_link    (secondary_link),
      .i_gang_link    (primary_link)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The halves may differ in the three cycles after either reset falls,
  // because the partner sees the broken pair two cycles late and its ready
  // and valid are registers. A half whose GANG.ENABLE is 0 runs alone, so
  // the checks hold only while both links show the gang enabled.
  localparam int unsigned RESET_SKEW = 3;

  logic                  primary_rst_n_r;
  logic                  secondary_rst_n_r;
  logic                  reset_fall;
  logic [RESET_SKEW-2:0] reset_fall_r;
  logic                  halves_settled;

  assign reset_fall = (primary_rst_n_r && !i_rst_n) || (secondary_rst_n_r && !secondary_rst_n);

  always_ff @(posedge i_clk) begin
    primary_rst_n_r   <= i_rst_n;
    secondary_rst_n_r <= secondary_rst_n;
    reset_fall_r      <= {reset_fall_r[RESET_SKEW-3:0], reset_fall};
  end

  assign halves_settled = !reset_fall && (reset_fall_r == '0) && primary_link.present &&
      secondary_link.present;

  a_tx_tready_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      halves_settled |-> tx_tready[PRIMARY] == tx_tready[SECONDARY])
  else $error("yf_gang_pair: host TX ready differs between the halves");

  a_rx_tvalid_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      halves_settled |-> rx_tvalid[PRIMARY] == rx_tvalid[SECONDARY])
  else $error("yf_gang_pair: host RX valid differs between the halves");
`endif

endmodule
