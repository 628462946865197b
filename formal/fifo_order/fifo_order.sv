// =============================================================================
// fifo_order.sv : proof harness for the flop FIFO pointers and order
// =============================================================================

module fifo_order #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n_in,
    input logic             clear,
    input logic             push,
    input logic             pop,
    input logic [WIDTH-1:0] data,
    input logic             watch
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Reset in the first cycle, then free
  // ===========================================================================
  // The proof starts from this value, so the flag keeps its initializer.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && rst_n_in;

  // ===========================================================================
  // FIFO under test
  // ===========================================================================
  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  yf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_push (push),
      .i_data (data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (out_data),
      .o_empty(empty),
      .o_count(count)
  );

  // The writer and reader keep the handshake, as a_push_not_full and
  // a_pop_not_empty in the FIFO demand.
  always_comb begin
    assume (!push || !full);
    assume (!pop || !empty);
  end

  // ===========================================================================
  // Writes minus reads
  // ===========================================================================
  logic [COUNT_W:0] occupancy_r;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= occupancy_r + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  // ===========================================================================
  // One watched entry
  // ===========================================================================
  // Any push may be picked, so the entry stands for every entry. It must
  // come out after exactly the entries that were ahead of it, with its data.
  logic               watched_r;
  logic [  WIDTH-1:0] watched_data_r;
  logic [COUNT_W-1:0] ahead_r;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      watched_r <= 1'b0;
    end else if (!watched_r) begin
      if (push && watch) begin
        watched_r      <= 1'b1;
        watched_data_r <= data;
        ahead_r        <= COUNT_W'(occupancy_r) - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_r == '0) begin
        watched_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_count_is_writes_minus_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(count) == occupancy_r);

  a_occupancy_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_r <= (COUNT_W + 1)'(DEPTH));

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      full == (occupancy_r == (COUNT_W + 1)'(DEPTH)) && empty == (occupancy_r == '0));

  a_watched_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watched_r || (COUNT_W + 1)'(ahead_r) < occupancy_r);

  a_watched_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_r && ahead_r == '0) || out_data == watched_data_r);

endmodule
