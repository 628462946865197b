// =============================================================================
// egress_fifo_order.sv : proof harness for the output FIFO order and drops
// =============================================================================

module egress_fifo_order
  import yf_ram_pkg::*;
#(
    parameter int unsigned DATA_W = 2,
    parameter int unsigned DEPTH  = 8
) (
    input logic              clk,
    input logic              rst_n_in,
    input logic              run,
    input logic              beat_valid,
    input logic [DATA_W-1:0] beat_data,
    input logic              beat_fail,
    input logic              ready,
    input logic              watch
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;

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
  // One data column per bit, in registers, so that the RAM columns and their
  // port registers take the same paths as the macro columns of the design.
  logic              tvalid;
  logic [DATA_W-1:0] tdata;
  logic              tuser;
  logic              drop_event;
  logic              failed_beat_event;

  yf_egress_fifo #(
      .DATA_W      (DATA_W),
      .DEPTH       (DEPTH),
      .COLUMN_W    (1),
      .COLUMN_SHAPE(RAM_REGISTERS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_run              (run),
      .i_beat_valid       (beat_valid),
      .i_beat_data        (beat_data),
      .i_beat_fail        (beat_fail),
      .o_rx_tvalid        (tvalid),
      .i_rx_tready        (ready),
      .o_rx_tdata         (tdata),
      .o_rx_tuser         (tuser),
      .o_drop_event       (drop_event),
      .o_failed_beat_event(failed_beat_event)
  );

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================
  // A beat offered in one cycle enters in the next. It is taken when fewer
  // than DEPTH beats are held, whatever the host does in that cycle, and the
  // next beat taken after a drop is flagged.
  logic               in_valid_r;
  logic [ DATA_W-1:0] in_data_r;
  logic               in_fail_r;
  logic [COUNT_W-1:0] occupancy_r;
  logic               drop_pending_r;
  logic               expected_drop_r;
  logic               expected_failed_r;
  logic               pop;
  logic               take;
  logic               drop;
  logic               entry_flag;

  assign pop        = tvalid && ready;
  assign take       = in_valid_r && (occupancy_r != COUNT_W'(DEPTH));
  assign drop       = in_valid_r && (occupancy_r == COUNT_W'(DEPTH));
  assign entry_flag = in_fail_r || drop_pending_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      in_valid_r     <= 1'b0;
      occupancy_r    <= '0;
      drop_pending_r <= 1'b0;
    end else begin
      in_valid_r  <= beat_valid;
      occupancy_r <= occupancy_r + COUNT_W'(take) - COUNT_W'(pop);
      if (drop) begin
        drop_pending_r <= 1'b1;
      end else if (take) begin
        drop_pending_r <= 1'b0;
      end
    end
    in_data_r <= beat_data;
    in_fail_r <= beat_fail;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_drop_r   <= 1'b0;
      expected_failed_r <= 1'b0;
    end else begin
      expected_drop_r   <= drop && run;
      expected_failed_r <= pop && tuser;
    end
  end

  // ===========================================================================
  // One watched entry
  // ===========================================================================
  // Any beat taken may be picked, so the entry stands for every entry. It must
  // reach the head after exactly the entries ahead of it, with its data and
  // flag, and stay there until the host takes it.
  logic               watched_r;
  logic [ DATA_W-1:0] watched_data_r;
  logic               watched_flag_r;
  logic [COUNT_W-1:0] ahead_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      watched_r <= 1'b0;
    end else if (!watched_r) begin
      if (take && watch) begin
        watched_r      <= 1'b1;
        watched_data_r <= in_data_r;
        watched_flag_r <= entry_flag;
        ahead_r        <= occupancy_r - COUNT_W'(pop);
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
  // Valid follows the reference occupancy, so a beat entering an empty FIFO
  // is valid in the next cycle and the head never empties while beats are
  // held.
  a_valid_is_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (occupancy_r != '0));

  a_occupancy_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_r <= COUNT_W'(DEPTH));

  a_user_low_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid || !tuser);

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event == expected_drop_r);

  a_failed_beat_event :
  assert property (@(posedge clk) disable iff (!rst_n) failed_beat_event == expected_failed_r);

  a_watched_held :
  assert property (@(posedge clk) disable iff (!rst_n) !watched_r || ahead_r < occupancy_r);

  a_watched_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watched_r && ahead_r == '0) || (tdata == watched_data_r && tuser == watched_flag_r));

endmodule
