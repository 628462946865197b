// =============================================================================
// yf_fifo.sv : flop-based first-word-fall-through FIFO
// =============================================================================

module yf_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] write_ptr_nxt;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [  PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // A clear drops a push or pop of the same cycle.
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt  = read_ptr_r;
    count_nxt     = count_r;

    if (i_clear) begin
      write_ptr_nxt = '0;
      read_ptr_nxt  = '0;
      count_nxt     = '0;
    end else begin
      if (i_push) begin
        write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
      end

      if (i_pop) begin
        read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
      end

      if (i_push && !i_pop) begin
        count_nxt = count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_nxt = count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      count_r     <= count_nxt;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [WIDTH-1:0] entry_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_push && !i_clear) begin
      entry_r[write_ptr_r] <= i_data;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_data  = entry_r[read_ptr_r];
  assign o_full  = (count_r == FULL_COUNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The proofs read these too, so each property is one expression.
  logic [  PTR_W:0] read_plus_count;
  logic [PTR_W-1:0] write_ptr_expected;

  assign read_plus_count = (PTR_W + 1)'(read_ptr_r) + (PTR_W + 1)'(count_r);
  assign write_ptr_expected = (read_plus_count >= (PTR_W + 1)'(DEPTH)) ?
      PTR_W'(read_plus_count - (PTR_W + 1)'(DEPTH)) : PTR_W'(read_plus_count);

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || !o_full)
  else $error("yf_fifo: push while full");

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || !o_empty)
  else $error("yf_fifo: pop while empty");

  a_pointer_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ptr_r == write_ptr_expected)
  else
    $error(
        "yf_fifo: write pointer %0d is not %0d entries ahead of read pointer %0d",
        write_ptr_r,
        count_r,
        read_ptr_r
    );

  // the count follows the pushes and pops, as the order proof states it
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_rst_n) || count_r == ($past(
      i_clear
  ) ? '0 : COUNT_W'($past(count_r) + COUNT_W'($past(i_push)) - COUNT_W'($past(i_pop)))))
  else $error("yf_fifo: count is not the last count plus pushes minus pops");

  if (2 ** COUNT_W > DEPTH + 1) begin : g_count
    a_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
    else $error("yf_fifo: count past depth");
  end

  if (2 ** PTR_W > DEPTH) begin : g_pointer
    a_pointers_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_ptr_r <= LAST_SLOT && read_ptr_r <= LAST_SLOT)
    else $error("yf_fifo: pointer past the last slot");
  end

`ifndef FORMAL
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_clear, i_push, i_pop}))
  else $error("yf_fifo: unknown clear, push or pop");
`endif

  if (DEPTH == 0) begin : g_depth
    $error("yf_fifo: DEPTH must be at least 1");
  end
`endif

endmodule
