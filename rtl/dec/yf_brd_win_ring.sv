// =============================================================================
// yf_brd_win_ring.sv : ring position counter of one window agent
// =============================================================================

module yf_brd_win_ring #(
    parameter int unsigned ROWS    = 66,
    parameter int unsigned CLASSES = 6,
    parameter int unsigned OFFSET  = 0,
    parameter int unsigned ADDR_W  = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_step,
    output logic [CLASSES-1:0] o_class,
    output logic [ ADDR_W-1:0] o_addr,
    output logic               o_history
);

  localparam int unsigned DEPTH = ROWS / CLASSES;
  localparam int unsigned LEAD_W = $clog2(OFFSET + 2);

  // the row before the first slot is -1 - OFFSET
  localparam int FIRST_ROW = -1 - int'(OFFSET);
  localparam int unsigned FIRST_POS = unsigned'(((FIRST_ROW % int'(ROWS)) + int'(ROWS)) % int'(ROWS));

  localparam logic [CLASSES-1:0] FIRST_CLASS = CLASSES'(1) << (FIRST_POS % CLASSES);
  localparam logic [ADDR_W-1:0] FIRST_ADDR = ADDR_W'(FIRST_POS / CLASSES);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [LEAD_W-1:0] FIRST_LEAD = LEAD_W'(OFFSET + 1);

  // ===========================================================================
  // Class, address and history lead
  // ===========================================================================
  logic [CLASSES-1:0] class_r;
  logic [ ADDR_W-1:0] addr_r;
  logic [ LEAD_W-1:0] lead_r;
  logic               wrap;

  assign wrap = class_r[CLASSES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      class_r <= FIRST_CLASS;
      addr_r  <= FIRST_ADDR;
      lead_r  <= FIRST_LEAD;
    end else if (i_step) begin
      class_r <= CLASSES'({class_r, class_r[CLASSES-1]});
      if (wrap) begin
        addr_r <= (addr_r == LAST_ADDR) ? '0 : addr_r + 1'b1;
      end
      if (lead_r != '0) begin
        lead_r <= lead_r - 1'b1;
      end
    end
  end

  assign o_class   = class_r;
  assign o_addr    = addr_r;
  assign o_history = (lead_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  int slot_shadow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_shadow <= -1;
    end else if (i_step) begin
      slot_shadow <= slot_shadow + 1;
    end
  end

  function automatic int unsigned ring_pos(int row);
    return unsigned'(((row % int'(ROWS)) + int'(ROWS)) % int'(ROWS));
  endfunction

  if (ROWS % CLASSES != 0) begin : g_shape
    $error("yf_brd_win_ring: ROWS must be a multiple of CLASSES");
  end

  a_class_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(class_r))
  else $error("yf_brd_win_ring: class not one-hot");

  a_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (class_r == CLASSES'(1) << (ring_pos(
      slot_shadow - int'(OFFSET)
  ) % CLASSES)) && (addr_r == ADDR_W'(ring_pos(
      slot_shadow - int'(OFFSET)
  ) / CLASSES)))
  else $error("yf_brd_win_ring: position differs from row %0d", slot_shadow - int'(OFFSET));

  a_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_history == (slot_shadow < int'(OFFSET)))
  else $error("yf_brd_win_ring: history flag differs from row %0d", slot_shadow - int'(OFFSET));
`endif

endmodule
