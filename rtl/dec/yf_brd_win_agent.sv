// =============================================================================
// yf_brd_win_agent.sv : bank and address of one window agent
// =============================================================================

module yf_brd_win_agent
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    parameter int unsigned ROWS   = WIN_LLR_ROWS,
    parameter bit          PAIRED = 1'b1,
    parameter int unsigned OFFSET = 0,
    parameter bit          FLIP   = 1'b0,
    parameter int unsigned BASE   = 0
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_slot_step,
    output ring_pos_t o_pos,
    output ring_pos_t o_pos_next
);

  localparam int unsigned CLASSES = PAIRED ? WIN_PAIR : 1;

  logic [   CLASSES-1:0] class_sel;
  logic [WIN_ADDR_W-1:0] addr;
  logic                  history;
  logic [   CLASSES-1:0] class_next;
  logic [WIN_ADDR_W-1:0] addr_next;
  logic                  history_next;

  yf_brd_win_ring #(
      .ROWS   (ROWS),
      .CLASSES(CLASSES),
      .OFFSET (OFFSET),
      .ADDR_W (WIN_ADDR_W)
  ) u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_flush),
      .i_step        (i_slot_step),
      .o_class       (class_sel),
      .o_addr        (addr),
      .o_history     (history),
      .o_next_class  (class_next),
      .o_next_addr   (addr_next),
      .o_next_history(history_next)
  );

  // A paired array keeps the row parity as its bank. A BE region adds its
  // base, and its bank follows the row plus the stage that owns the region.
  assign o_pos.bank    = class_sel[CLASSES-1] ^ FLIP;
  assign o_pos.addr    = addr + WIN_ADDR_W'(BASE);
  assign o_pos.history = history;

  assign o_pos_next.bank    = class_next[CLASSES-1] ^ FLIP;
  assign o_pos_next.addr    = addr_next + WIN_ADDR_W'(BASE);
  assign o_pos_next.history = history_next;

endmodule
