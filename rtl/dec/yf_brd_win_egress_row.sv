// =============================================================================
// yf_brd_win_egress_row.sv : frame start and early rows of egress
// =============================================================================

module yf_brd_win_egress_row
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    input  logic i_slot_step,
    output logic o_first,
    output logic o_early
);

  localparam int unsigned FRAME_ROW_W = $clog2(BRD_ROWS_PER_FRAME);

  // frame row of the egress read
  logic [            0:0] unused_frame_class;
  logic [FRAME_ROW_W-1:0] frame_row;
  logic                   history;
  logic [            0:0] unused_frame_next_class;
  logic [FRAME_ROW_W-1:0] unused_frame_next_row;
  logic                   unused_frame_next_history;

  yf_brd_win_ring #(
      .ROWS   (BRD_ROWS_PER_FRAME),
      .CLASSES(1),
      .OFFSET (WIN_EGRESS_SLOTS),
      .ADDR_W (FRAME_ROW_W)
  ) u_frame_row (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_flush),
      .i_step        (i_slot_step),
      .o_class       (unused_frame_class),
      .o_addr        (frame_row),
      .o_history     (history),
      .o_next_class  (unused_frame_next_class),
      .o_next_addr   (unused_frame_next_row),
      .o_next_history(unused_frame_next_history)
  );

  // rows below 21 of a lock
  logic [0:0] unused_early_class;
  logic [0:0] unused_early_addr;
  logic [0:0] unused_early_next_class;
  logic [0:0] unused_early_next_addr;
  logic       unused_early_next_history;

  yf_brd_win_ring #(
      .ROWS   (2),
      .CLASSES(1),
      .OFFSET (WIN_EGRESS_SLOTS + BRD_HISTORY_ROWS),
      .ADDR_W (1)
  ) u_early (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_flush),
      .i_step        (i_slot_step),
      .o_class       (unused_early_class),
      .o_addr        (unused_early_addr),
      .o_history     (o_early),
      .o_next_class  (unused_early_next_class),
      .o_next_addr   (unused_early_next_addr),
      .o_next_history(unused_early_next_history)
  );

  assign o_first = !history && (frame_row == '0);

endmodule
