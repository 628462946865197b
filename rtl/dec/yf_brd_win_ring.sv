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
    output logic               o_history,
    // position of the next cycle
    output logic [CLASSES-1:0] o_next_class,
    output logic [ ADDR_W-1:0] o_next_addr,
    output logic               o_next_history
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
  logic [CLASSES-1:0] class_nxt;
  logic [ ADDR_W-1:0] addr_nxt;
  logic [ LEAD_W-1:0] lead_nxt;
  logic               wrap;

  assign wrap = class_r[CLASSES-1];

  always_comb begin
    class_nxt = class_r;
    addr_nxt  = addr_r;
    lead_nxt  = lead_r;
    if (!i_rst_n || i_clear) begin
      class_nxt = FIRST_CLASS;
      addr_nxt  = FIRST_ADDR;
      lead_nxt  = FIRST_LEAD;
    end else if (i_step) begin
      class_nxt = CLASSES'({class_r, class_r[CLASSES-1]});
      if (wrap) begin
        addr_nxt = (addr_r == LAST_ADDR) ? '0 : addr_r + 1'b1;
      end
      if (lead_r != '0) begin
        lead_nxt = lead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    class_r <= class_nxt;
    addr_r  <= addr_nxt;
    lead_r  <= lead_nxt;
  end

  assign o_class        = class_r;
  assign o_addr         = addr_r;
  assign o_history      = (lead_r != '0);
  assign o_next_class   = class_nxt;
  assign o_next_addr    = addr_nxt;
  assign o_next_history = (lead_nxt != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The proofs read every property outside the FORMAL guard, so each is one
  // expression and uses no integer shadow count.
  localparam int unsigned CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam int unsigned INDEX_W = $clog2(ROWS + OFFSET + 2);

  logic [CLASS_W-1:0] class_index;
  logic [INDEX_W-1:0] history_sum;
  logic               history_aligned;

  always_comb begin
    class_index = '0;
    for (int unsigned k = 0; k < CLASSES; k++) begin
      if (class_r[k]) begin
        class_index |= CLASS_W'(k);
      end
    end
  end

  // ring position plus history lead, a multiple of ROWS while in history
  assign history_sum = INDEX_W'(addr_r) * INDEX_W'(CLASSES) + INDEX_W'(class_index) +
      INDEX_W'(lead_r);

  always_comb begin
    history_aligned = 1'b0;
    for (int unsigned k = 0; k * ROWS < ROWS + OFFSET + 2; k++) begin
      if (history_sum == INDEX_W'(k * ROWS)) begin
        history_aligned = 1'b1;
      end
    end
  end

  if (ROWS % CLASSES != 0) begin : g_shape
    $error("yf_brd_win_ring: ROWS must be a multiple of CLASSES");
  end

  a_class_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      class_r != '0 && (class_r & (class_r - 1'b1)) == '0)
  else $error("yf_brd_win_ring: class not one-hot");

  if (2 ** ADDR_W > DEPTH) begin : g_addr
    a_addr_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_r <= LAST_ADDR)
    else $error("yf_brd_win_ring: address %0d past the ring", addr_r);
  end

  if (2 ** LEAD_W > OFFSET + 2) begin : g_lead
    a_lead_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_r <= FIRST_LEAD)
    else $error("yf_brd_win_ring: history lead %0d above its start", lead_r);
  end

  a_lead_counts_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      !i_rst_n || i_clear
  ) || lead_r <= $past(
      lead_r
  ))
  else $error("yf_brd_win_ring: history lead grew without a clear");

  a_history_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_r == '0 || history_aligned)
  else $error("yf_brd_win_ring: history row -%0d not at its ring position", lead_r);

  // exact row against a free-running count, simulation only
`ifndef FORMAL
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
`endif

endmodule
