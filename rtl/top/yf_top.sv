// =============================================================================
// yf_top.sv : Yamba-FEC top level
// =============================================================================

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

  // ===========================================================================
  // Registers
  // ===========================================================================
  config_t                                                    config_q;
  inject_config_t                                             inject_config;
  logic           [      APB_DATA_W-1:0]                      regs_prdata;
  logic                                                       regs_pslverr;
  logic                                                       regs_irq;
  logic                                                       regs_tx_run;
  logic                                                       regs_rx_run;
  logic                                                       tx_run;
  logic                                                       tx_underrun;
  logic                                                       rx_line_run;
  logic                                                       rx_run;

  logic                                                       line_beat;
  logic                                                       line_first;
  brd_lane_llr_t                                              line_llr;
  logic           [    GANG_COUNT_W-1:0]                      line_count;
  logic                                                       line_flush;
  logic                                                       frame_beat;
  logic                                                       frame_beat_first;
  brd_lane_llr_t                                              lane_llr;
  logic                                                       rx_flush;
  logic                                                       rx_locked;
  logic                                                       rx_los;
  logic                                                       rx_lock_event;
  logic                                                       rx_lock_loss_event;
  logic                                                       rx_frame_event;

  logic                                                       row_valid;
  logic                                                       row_first;
  brd_row_info_t                                              row_info;
  logic                                                       row_fail;
  logic           [     ROW_COUNT_W-1:0]                      row_ones;
  logic           [     ROW_COUNT_W-1:0]                      row_zeros;
  logic           [     ROW_COUNT_W-1:0]                      row_ones_odd;
  logic           [     ROW_COUNT_W-1:0]                      row_zeros_odd;
  logic           [    SLOT_COUNT_W-1:0]                      row_uncorrectable;
  logic                                                       count_valid;
  logic           [     ROW_COUNT_W-1:0]                      count_ones;
  logic           [     ROW_COUNT_W-1:0]                      count_zeros;
  logic           [    SLOT_COUNT_W-1:0]                      count_uncorrectable;

  logic           [       HAM_WORDS-1:0]                      words_valid;
  logic           [HAM_WORD_INDEX_W-1:0]                      words_index;
  logic           [       HAM_WORDS-1:0][HAM_N-1:0][LLR_W-1:0] words_llr;

  logic                                                       tile_valid;
  logic                                                       tile_first;
  stc_tile_info_t                                             tile_info;
  logic           [        STC_TILE-1:0]                      tile_row_fail;
  logic                                                       tile_block_fail;
  logic           [STC_TILE_COUNT_W-1:0]                      tile_ones;
  logic           [STC_TILE_COUNT_W-1:0]                      tile_zeros;
  logic           [ STC_TILE_FAIL_W-1:0]                      tile_uncorrectable;

  logic                                                       fifo_drop_event;
  logic                                                       failed_beat_event;
  logic                                                       count_clear;

  yf_regs u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_apb_psel          (i_apb_psel),
      .i_apb_penable       (i_apb_penable),
      .i_apb_pwrite        (i_apb_pwrite),
      .i_apb_paddr         (i_apb_paddr),
      .i_apb_pwdata        (i_apb_pwdata),
      .i_apb_pstrb         (i_apb_pstrb),
      .i_apb_pprot         (i_apb_pprot),
      .o_apb_prdata        (regs_prdata),
      .o_apb_pready        (o_apb_pready),
      .o_apb_pslverr       (regs_pslverr),
      .o_irq               (regs_irq),
      .o_config            (config_q),
      .o_inject            (inject_config),
      .o_tx_run            (regs_tx_run),
      .i_tx_active         (o_line_tx_valid),
      .i_tx_underrun       (tx_underrun),
      .o_rx_run            (regs_rx_run),
      .i_rx_locked         (rx_locked),
      .i_rx_lock_event     (rx_lock_event),
      .i_rx_lock_loss_event(rx_lock_loss_event),
      .i_rx_los_event      (rx_los),
      .i_rx_frame_event    (rx_frame_event),
      .i_fifo_drop_event   (fifo_drop_event),
      .i_failed_beat_event (failed_beat_event),
      .i_row_valid         (count_valid),
      .i_row_ones          (count_ones),
      .i_row_zeros         (count_zeros),
      .i_row_uncorrectable (count_uncorrectable),
      .i_tile_valid        (tile_valid),
      .i_tile_ones         (tile_ones),
      .i_tile_zeros        (tile_zeros),
      .i_tile_uncorrectable(tile_uncorrectable)
  );

  // ===========================================================================
  // Gang
  // ===========================================================================
  // The gang answers the APB window from GANG_BASE, and yf_regs answers the
  // rest. Without GANG.ENABLE the gang passes runs, beats and counts through
  // without a register, so the instance behaves as a single one.
  logic                  gang_window;
  logic [APB_DATA_W-1:0] gang_prdata;
  logic                  gang_pslverr;
  logic                  gang_irq;
  logic                  gang;
  logic                  gang_secondary;
  logic                  gang_tx_valid;
  logic                  gang_tx_first;
  logic                  gang_tx_odd;
  beat_t                 gang_tx_line;
  logic                  gang_line_valid;
  logic                  gang_line_first;
  beat_t                 gang_line;

  assign gang_window = (i_apb_paddr & ~GANG_WINDOW) == GANG_BASE;

  yf_gang u_gang (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_access       (i_apb_psel && i_apb_penable && o_apb_pready && gang_window),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .o_apb_prdata       (gang_prdata),
      .o_apb_pslverr      (gang_pslverr),
      .o_irq              (gang_irq),
      .i_config           (config_q),
      .i_tx_run           (regs_tx_run),
      .i_rx_run           (regs_rx_run),
      .o_gang             (gang),
      .o_secondary        (gang_secondary),
      .o_tx_run           (tx_run),
      .o_rx_line_run      (rx_line_run),
      .o_rx_run           (rx_run),
      .i_tx_valid         (gang_tx_valid),
      .i_tx_first         (gang_tx_first),
      .i_tx_odd           (gang_tx_odd),
      .i_tx_line          (gang_tx_line),
      .o_tx_valid         (gang_line_valid),
      .o_tx_first         (gang_line_first),
      .o_tx_line          (gang_line),
      .i_line_beat        (line_beat),
      .i_line_first       (line_first),
      .i_line_llr         (line_llr),
      .i_line_count       (line_count),
      .i_line_locked      (rx_locked),
      .i_line_flush       (line_flush),
      .o_dec_beat         (frame_beat),
      .o_dec_first        (frame_beat_first),
      .o_dec_llr          (lane_llr),
      .o_dec_flush        (rx_flush),
      .i_row_valid        (row_valid),
      .i_row_ones         (row_ones),
      .i_row_zeros        (row_zeros),
      .i_row_ones_odd     (row_ones_odd),
      .i_row_zeros_odd    (row_zeros_odd),
      .i_row_uncorrectable(row_uncorrectable),
      .o_row_valid        (count_valid),
      .o_row_ones         (count_ones),
      .o_row_zeros        (count_zeros),
      .o_row_uncorrectable(count_uncorrectable),
      .o_count_clear      (count_clear),
      .o_link             (o_gang_link),
      .i_link             (i_gang_link)
  );

  // APB window and interrupt
  assign o_apb_prdata  = gang_window ? gang_prdata : regs_prdata;
  assign o_apb_pslverr = gang_window ? gang_pslverr : regs_pslverr;
  assign o_irq         = regs_irq || gang_irq;

  // ===========================================================================
  // Transmit direction
  // ===========================================================================
  logic                                tx_run_r;
  mode_e                               tx_mode_r;
  mode_e                               tx_mode;
  logic                                brd_run;
  logic                                stc_run;

  logic                                info_valid;
  logic                                info_ready;
  brd_info_group_t                     info_group;
  logic                                info_first;
  logic             [2*STC_INFO_W-1:0] info_pair;
  logic                                brd_info_ready;
  logic                                stc_info_ready;

  logic                                coded_valid;
  logic                                coded_ready;
  brd_coded_group_t                    coded_group;
  logic                                coded_first;
  logic                                brd_coded_valid;
  brd_coded_group_t                    brd_coded;
  logic                                brd_coded_first;
  logic                                stc_coded_valid;
  logic             [      BEAT_W-1:0] stc_coded;
  logic                                stc_coded_first;

  // The mode is taken in the first cycle of a run, as STATUS.TX_MODE takes it.
  assign tx_mode = (tx_run && !tx_run_r) ? config_q.mode : tx_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_run_r  <= 1'b0;
      tx_mode_r <= MODE_BRAIDED;
    end else begin
      tx_run_r  <= tx_run;
      tx_mode_r <= tx_mode;
    end
  end

  assign brd_run = tx_run && (tx_mode == MODE_BRAIDED);
  assign stc_run = tx_run && (tx_mode == MODE_STAIRCASE);

  // Encoder clock gates
  // The encoder of the other mode is held cleared by its stopped run, so its
  // clock stops once the clear has reached it. Both run while the direction
  // is stopped, where a start can take either mode.
  logic brd_enc_enable;
  logic brd_enc_clk;
  logic stc_enc_enable;
  logic stc_enc_clk;

  yf_idle_gate u_brd_enc_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_reset (!tx_run),
      .i_active(brd_run),
      .o_enable(brd_enc_enable),
      .o_clk   (brd_enc_clk)
  );

  yf_idle_gate u_stc_enc_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_reset (!tx_run),
      .i_active(stc_run),
      .o_enable(stc_enc_enable),
      .o_clk   (stc_enc_clk)
  );

  yf_ingress u_ingress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (tx_run),
      .i_mode       (tx_mode),
      .i_tx_tvalid  (i_tx_tvalid),
      .o_tx_tready  (o_tx_tready),
      .i_tx_tdata   (i_tx_tdata),
      .o_group_valid(info_valid),
      .i_group_ready(info_ready),
      .o_group_info (info_group),
      .o_group_first(info_first),
      .o_pair_info  (info_pair),
      .o_underrun   (tx_underrun)
  );

  yf_brd_enc u_brd_enc (
      .i_clk        (brd_enc_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (brd_run),
      .i_info_valid (info_valid),
      .o_info_ready (brd_info_ready),
      .i_info       (info_group),
      .i_info_first (info_first),
      .o_coded_valid(brd_coded_valid),
      .i_coded_ready(coded_ready),
      .o_coded      (brd_coded),
      .o_coded_first(brd_coded_first)
  );

  yf_stc_enc u_stc_enc (
      .i_clk        (stc_enc_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (stc_run),
      .i_info_valid (info_valid),
      .o_info_ready (stc_info_ready),
      .i_info       (info_pair),
      .o_coded_valid(stc_coded_valid),
      .i_coded_ready(coded_ready),
      .o_coded      (stc_coded),
      .o_coded_first(stc_coded_first)
  );

  // Only the encoder of the mode runs, so the other one offers nothing.
  assign info_ready  = brd_info_ready || stc_info_ready;
  assign coded_valid = brd_coded_valid || stc_coded_valid;
  assign coded_group = (tx_mode == MODE_STAIRCASE) ? brd_coded_group_t'(stc_coded) : brd_coded;
  assign coded_first = (tx_mode == MODE_STAIRCASE) ? stc_coded_first : brd_coded_first;

  yf_txfrm u_txfrm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (tx_run),
      .i_mode         (tx_mode),
      .i_coded_valid  (coded_valid),
      .o_coded_ready  (coded_ready),
      .i_coded        (coded_group),
      .i_coded_first  (coded_first),
      .i_inject       (inject_config),
      .o_line_tx_valid(o_line_tx_valid),
      .o_line_tx_data (o_line_tx_data),
      .o_line_tx_pilot(o_line_tx_pilot),
      .i_gang         (gang),
      .i_secondary    (gang_secondary),
      .o_gang_valid   (gang_tx_valid),
      .o_gang_first   (gang_tx_first),
      .o_gang_odd     (gang_tx_odd),
      .o_gang_line    (gang_tx_line),
      .i_gang_valid   (gang_line_valid),
      .i_gang_first   (gang_line_first),
      .i_gang_line    (gang_line)
  );

  // ===========================================================================
  // Receive direction
  // ===========================================================================
  // The framer searches the frames of CTRL.MODE and feeds the decoder of that
  // mode. The other decoder receives nothing, and the egress and the counters
  // take whichever decoder hands over, so a mode change needs no select here.
  // Braided frame beats reach the decoder through the gang, and staircase
  // codewords go straight to their decoder, because a pair is braided only.
  yf_rxfrm #(
      .STAIRCASE(1'b1)
  ) u_rxfrm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (rx_line_run),
      .i_config         (config_q),
      .i_line_valid     (i_line_rx_valid),
      .i_line_llr       (i_line_rx_llr),
      .i_loop_valid     (o_line_tx_valid),
      .i_loop_data      (o_line_tx_data),
      .o_beat           (line_beat),
      .o_beat_first     (line_first),
      .o_lane_llr       (line_llr),
      .o_flush          (line_flush),
      .o_words_valid    (words_valid),
      .o_words_index    (words_index),
      .o_words_llr      (words_llr),
      .o_locked         (rx_locked),
      .o_los            (rx_los),
      .o_lock_event     (rx_lock_event),
      .o_lock_loss_event(rx_lock_loss_event),
      .o_frame_event    (rx_frame_event),
      .i_gang           (gang),
      .i_secondary      (gang_secondary),
      .o_frame_count    (line_count)
  );

  // Decoder clock gates
  // The decoder of the other mode stops once the flush of the mode change
  // has drained it. A change back opens its gate two cycles ahead of the
  // flush from the framer, which then starts it as after any flush. Both run
  // while the direction is stopped, so that the stop reaches both.
  logic brd_dec_enable;
  logic brd_dec_clk;
  logic stc_dec_enable;
  logic stc_dec_clk;

  yf_idle_gate u_brd_dec_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_reset (!rx_run),
      .i_active(config_q.mode == MODE_BRAIDED),
      .o_enable(brd_dec_enable),
      .o_clk   (brd_dec_clk)
  );

  yf_idle_gate u_stc_dec_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_reset (!rx_run),
      .i_active(config_q.mode == MODE_STAIRCASE),
      .o_enable(stc_dec_enable),
      .o_clk   (stc_dec_clk)
  );

  yf_brd_dec u_brd_dec (
      .i_clk              (brd_dec_clk),
      .i_rst_n            (i_rst_n),
      .i_ext_scale        (config_q.ext_scale),
      .i_beat             (frame_beat),
      .i_beat_first       (frame_beat_first),
      .i_lane_llr         (lane_llr),
      .i_flush            (rx_flush),
      .o_row_valid        (row_valid),
      .o_row_first        (row_first),
      .o_row_info         (row_info),
      .o_row_fail         (row_fail),
      .o_row_ones         (row_ones),
      .o_row_zeros        (row_zeros),
      .o_row_uncorrectable(row_uncorrectable),
      .o_row_ones_odd     (row_ones_odd),
      .o_row_zeros_odd    (row_zeros_odd)
  );

  yf_stc_dec u_stc_dec (
      .i_clk               (stc_dec_clk),
      .i_rst_n             (i_rst_n),
      .i_words_valid       (words_valid),
      .i_words_index       (words_index),
      .i_words_llr         (words_llr),
      .i_flush             (line_flush),
      .o_tile_valid        (tile_valid),
      .o_tile_first        (tile_first),
      .o_tile_info         (tile_info),
      .o_tile_row_fail     (tile_row_fail),
      .o_tile_block_fail   (tile_block_fail),
      .o_tile_ones         (tile_ones),
      .o_tile_zeros        (tile_zeros),
      .o_tile_uncorrectable(tile_uncorrectable)
  );

  yf_egress u_egress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (rx_run),
      .i_flush            (rx_flush),
      .i_count_clear      (count_clear),
      .i_row_valid        (row_valid),
      .i_row_first        (row_first),
      .i_row_info         (row_info),
      .i_row_fail         (row_fail),
      .i_words_valid      (words_valid),
      .i_tile_valid       (tile_valid),
      .i_tile_first       (tile_first),
      .i_tile_info        (tile_info),
      .i_tile_row_fail    (tile_row_fail),
      .i_tile_block_fail  (tile_block_fail),
      .o_rx_tvalid        (o_rx_tvalid),
      .i_rx_tready        (i_rx_tready),
      .o_rx_tdata         (o_rx_tdata),
      .o_rx_tuser         (o_rx_tuser),
      .o_drop_event       (fifo_drop_event),
      .o_failed_beat_event(failed_beat_event)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A coder whose gate is closed in a cycle takes no edge at its end, so
  // nothing may enter or leave it in that cycle.
  a_brd_dec_gated_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !brd_dec_enable |-> !frame_beat && !row_valid)
  else $error("yf_top: beat or row at the gated braided decoder");

  a_stc_dec_gated_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stc_dec_enable |-> words_valid == '0 && !tile_valid)
  else $error("yf_top: codewords or tile row at the gated staircase decoder");

  a_brd_enc_gated_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !brd_enc_enable |-> !brd_info_ready && !brd_coded_valid)
  else $error("yf_top: transfer at the gated braided encoder");

  a_stc_enc_gated_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stc_enc_enable |-> !stc_info_ready && !stc_coded_valid)
  else $error("yf_top: transfer at the gated staircase encoder");

  a_gates_open_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !rx_run |-> brd_dec_enable && stc_dec_enable)
  else $error("yf_top: decoder gate closed while the receive direction is in reset");

  a_enc_gates_open_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !tx_run |-> brd_enc_enable && stc_enc_enable)
  else $error("yf_top: encoder gate closed while the transmit direction is in reset");
`endif

endmodule
