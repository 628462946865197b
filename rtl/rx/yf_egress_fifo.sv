// =============================================================================
// yf_egress_fifo.sv : host beat FIFO with bypass and drop
// =============================================================================

module yf_egress_fifo
  import yf_pkg::*;
#(
    parameter int unsigned            DATA_W       = BEAT_W,
    parameter int unsigned            DEPTH        = 64,
    parameter int unsigned            COLUMN_W     = 64,
    parameter yf_ram_pkg::ram_shape_e COLUMN_SHAPE = yf_ram_pkg::FAKEREGFILE_64X64,
    localparam int unsigned           HELD_W       = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_run,
    input  logic              i_beat_valid,
    input  logic [DATA_W-1:0] i_beat_data,
    input  logic              i_beat_fail,
    output logic              o_rx_tvalid,
    input  logic              i_rx_tready,
    output logic [DATA_W-1:0] o_rx_tdata,
    output logic              o_rx_tuser,
    output logic              o_drop_event,
    output logic              o_failed_beat_event,
    output logic [HELD_W-1:0] o_held
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // The FIFO holds DEPTH host beats, 64 in the design, counting the head and
  // skid registers. The RAM keeps a power-of-two depth so that its addresses
  // wrap by themselves, and at most 62 of its words are in use. The order
  // proof takes a narrow and shallow FIFO in registers.
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned RAM_DEPTH = DEPTH;
  localparam int unsigned RAM_USED = DEPTH - STAGE_DEPTH;
  localparam int unsigned ENTRY_W = DATA_W + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RAM_COUNT_W = $clog2(RAM_USED + 1);
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // one column per register file macro, and the flags in registers
  localparam int unsigned DATA_COLUMNS = DATA_W / COLUMN_W;  // 16
  localparam int unsigned COLUMNS = DATA_COLUMNS + 1;

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  typedef logic [ENTRY_W-1:0] entry_t;

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The inputs give the host beat of the next cycle. It is registered here so
  // that the register holding it drives the write data pins of the RAM, and
  // its flag already holds the mark of a drop before it.
  logic   beat_valid_r;
  entry_t in_entry_r;
  logic   drop_pending_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      in_entry_r <= {i_beat_fail || drop_pending_nxt, i_beat_data};
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  // count_r holds every beat taken and not yet transferred. stage_count_r
  // counts the head and skid registers, read_pending_r a RAM read whose word
  // arrives this cycle and ram_count_r the words left in the RAM. full_r and
  // ram_held_r are the compares of the two counts, registered.
  logic [      COUNT_W-1:0] count_r;
  logic [      COUNT_W-1:0] count_nxt;
  logic                     full_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;
  logic [STAGE_COUNT_W-1:0] stage_count_nxt;
  logic [  RAM_COUNT_W-1:0] ram_count_r;
  logic [  RAM_COUNT_W-1:0] ram_count_nxt;
  logic                     ram_held_r;
  logic [       ADDR_W-1:0] write_addr_r;
  logic [       ADDR_W-1:0] write_addr_nxt;
  logic [       ADDR_W-1:0] read_addr_r;
  logic [       ADDR_W-1:0] read_addr_nxt;
  logic                     read_pending_r;
  logic                     head_valid_r;
  logic                     drop_pending_r;

  logic                     pop;
  logic                     take;
  logic                     drop;
  logic                     room;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic [STAGE_COUNT_W-1:0] stage_kept;

  assign pop = o_rx_tvalid && i_rx_tready;
  assign take = beat_valid_r && !full_r;
  assign drop = beat_valid_r && full_r;
  assign stage_kept = stage_count_r - STAGE_COUNT_W'(pop);

  // A new beat skips the RAM when the RAM is empty and the registers have
  // room after the word arriving from the RAM. A RAM read is started only when
  // its word will find room, so the head never waits for the RAM while it
  // holds words.
  assign room = (stage_kept + STAGE_COUNT_W'(read_pending_r)) < STAGE_COUNT_W'(STAGE_DEPTH);
  assign bypass = take && !ram_held_r && room;
  assign ram_write = take && !bypass;
  assign ram_read = ram_held_r && room;

  always_comb begin
    count_nxt        = count_r + COUNT_W'(take) - COUNT_W'(pop);
    stage_count_nxt  = stage_kept + STAGE_COUNT_W'(read_pending_r) + STAGE_COUNT_W'(bypass);
    ram_count_nxt    = ram_count_r + RAM_COUNT_W'(ram_write) - RAM_COUNT_W'(ram_read);
    write_addr_nxt   = write_addr_r;
    read_addr_nxt    = read_addr_r;
    drop_pending_nxt = drop_pending_r;

    if (ram_write) begin
      write_addr_nxt = write_addr_r + 1'b1;
    end

    if (ram_read) begin
      read_addr_nxt = read_addr_r + 1'b1;
    end

    if (drop) begin
      drop_pending_nxt = 1'b1;
    end else if (take) begin
      drop_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      count_r        <= '0;
      full_r         <= 1'b0;
      stage_count_r  <= '0;
      ram_count_r    <= '0;
      ram_held_r     <= 1'b0;
      write_addr_r   <= '0;
      read_addr_r    <= '0;
      read_pending_r <= 1'b0;
      head_valid_r   <= 1'b0;
      drop_pending_r <= 1'b0;
    end else begin
      count_r        <= count_nxt;
      full_r         <= (count_nxt == FULL_COUNT);
      stage_count_r  <= stage_count_nxt;
      ram_count_r    <= ram_count_nxt;
      ram_held_r     <= (ram_count_nxt != '0);
      write_addr_r   <= write_addr_nxt;
      read_addr_r    <= read_addr_nxt;
      read_pending_r <= ram_read;
      head_valid_r   <= (stage_count_nxt != '0);
      drop_pending_r <= drop_pending_nxt;
    end
  end

  // beats left at the end of the cycle, which a stop discards
  assign o_held = count_nxt;

  // ===========================================================================
  // Port registers
  // ===========================================================================
  // Every column has its own copy of the enables and addresses, loaded from
  // the next values of the counts and addresses, so that no macro pin hangs
  // on logic or shares a driver with another column. Ready is kept out of the
  // RAM enables. The RAM is read whenever it holds a word, and the read is
  // taken only when the word has room, so an untaken read repeats next cycle.
  // Every beat taken is written, and the write address moves on only when the
  // beat did not bypass the RAM. The written word is always free, because the
  // RAM never holds more than 62 words. An unknown enable spoils every word of
  // a macro, so the enables are reset.
  logic [COLUMNS-1:0]             column_read_r;
  logic [COLUMNS-1:0][ADDR_W-1:0] column_read_addr_r;
  logic [COLUMNS-1:0]             column_write_r;
  logic [COLUMNS-1:0][ADDR_W-1:0] column_write_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      column_read_r       <= '0;
      column_read_addr_r  <= '0;
      column_write_r      <= '0;
      column_write_addr_r <= '0;
    end else begin
      column_read_r       <= {COLUMNS{ram_count_nxt != '0}};
      column_read_addr_r  <= {COLUMNS{read_addr_nxt}};
      column_write_r      <= {COLUMNS{i_beat_valid && (count_nxt != FULL_COUNT)}};
      column_write_addr_r <= {COLUMNS{write_addr_nxt}};
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  entry_t ram_entry;

  for (genvar c = 0; c < DATA_COLUMNS; c++) begin : g_column
    yf_ram_1r1w #(
        .WIDTH(COLUMN_W),
        .DEPTH(RAM_DEPTH),
        .SHAPE(COLUMN_SHAPE)
    ) u_ram (
        .i_clk       (i_clk),
        .i_read      (column_read_r[c]),
        .i_read_addr (column_read_addr_r[c]),
        .o_read_data (ram_entry[COLUMN_W*c+:COLUMN_W]),
        .i_write     (column_write_r[c]),
        .i_write_addr(column_write_addr_r[c]),
        .i_write_data(in_entry_r[COLUMN_W*c+:COLUMN_W])
    );
  end

  yf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(RAM_DEPTH)
  ) u_flags (
      .i_clk       (i_clk),
      .i_read      (column_read_r[DATA_COLUMNS]),
      .i_read_addr (column_read_addr_r[DATA_COLUMNS]),
      .o_read_data (ram_entry[DATA_W]),
      .i_write     (column_write_r[DATA_COLUMNS]),
      .i_write_addr(column_write_addr_r[DATA_COLUMNS]),
      .i_write_data(in_entry_r[DATA_W])
  );

  // ===========================================================================
  // Head and skid registers
  // ===========================================================================
  // Entries in age order: the kept head, the kept skid, the RAM word and the
  // bypassed beat. The first two of them fill the head and the skid.
  entry_t head_r;
  entry_t head_nxt;
  entry_t skid_r;
  entry_t skid_nxt;
  entry_t arrival;

  assign arrival = read_pending_r ? ram_entry : in_entry_r;

  always_comb begin
    head_nxt = head_r;
    skid_nxt = skid_r;

    if (stage_count_r == '0 || pop) begin
      if (stage_count_r == STAGE_COUNT_W'(STAGE_DEPTH)) begin
        head_nxt = skid_r;
        skid_nxt = arrival;
      end else begin
        head_nxt = arrival;
        skid_nxt = in_entry_r;
      end
    end else if (stage_count_r == STAGE_COUNT_W'(1)) begin
      skid_nxt = arrival;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    skid_r <= skid_nxt;
  end

  // The input register loads only with a beat, so the flag of an empty head
  // can be unknown or left over and is held low.
  assign o_rx_tvalid = head_valid_r;
  assign o_rx_tdata  = head_r[DATA_W-1:0];
  assign o_rx_tuser  = head_valid_r && head_r[DATA_W];

  // ===========================================================================
  // Events
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_event        <= 1'b0;
      o_failed_beat_event <= 1'b0;
    end else begin
      o_drop_event        <= drop && i_run;
      o_failed_beat_event <= pop && o_rx_tuser;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DATA_W % COLUMN_W != 0 || DEPTH != 2 ** $clog2(DEPTH)) begin : g_shape
    $error("yf_egress_fifo: DATA_W must be whole columns and DEPTH a power of two");
  end

  logic   check_stall_r;
  entry_t check_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_stall_r <= 1'b0;
    end else begin
      check_stall_r <= o_rx_tvalid && !i_rx_tready && i_run;
    end
    check_head_r <= head_r;
  end

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_stall_r |-> o_rx_tvalid && head_r == check_head_r)
  else $error("yf_egress_fifo: stream changed before ready");

  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == COUNT_W'(stage_count_r) + COUNT_W'(read_pending_r) + COUNT_W'(ram_count_r))
  else $error("yf_egress_fifo: occupancy does not match its parts");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= FULL_COUNT && ram_count_r <= RAM_COUNT_W'(RAM_USED))
  else $error("yf_egress_fifo: overflow");

  a_ram_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_write |-> ram_count_r < RAM_COUNT_W'(RAM_USED) || ram_read)
  else $error("yf_egress_fifo: write into a full RAM");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0)
  else $error("yf_egress_fifo: transfer from an empty FIFO");

  a_ram_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> ram_count_r != '0)
  else $error("yf_egress_fifo: read from an empty RAM");

  a_skid_full_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_count_r == STAGE_COUNT_W'(STAGE_DEPTH) |-> !read_pending_r)
  else $error("yf_egress_fifo: RAM word arrives at full head and skid");

  a_valid_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tvalid == (stage_count_r != '0))
  else $error("yf_egress_fifo: valid does not match the head and skid count");

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_count_r <= STAGE_COUNT_W'(STAGE_DEPTH)
      && stage_kept + STAGE_COUNT_W'(read_pending_r) + STAGE_COUNT_W'(bypass)
         <= STAGE_COUNT_W'(STAGE_DEPTH))
  else $error("yf_egress_fifo: head and skid overfilled");

  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tvalid == (count_r != '0))
  else $error("yf_egress_fifo: head empty while beats are held");

  // The registered compares and every port register copy match the counts
  // and addresses that they stand for.
  a_compares_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_r == (count_r == FULL_COUNT) && ram_held_r == (ram_count_r != '0))
  else $error("yf_egress_fifo: registered compare differs from its count");

  a_port_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      column_read_r == {COLUMNS{ram_held_r}}
      && column_read_addr_r == {COLUMNS{read_addr_r}}
      && column_write_r == {COLUMNS{take}}
      && column_write_addr_r == {COLUMNS{write_addr_r}})
  else $error("yf_egress_fifo: port register differs from the FIFO state");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_beat_valid, i_rx_tready}
  ))
  else $error("yf_egress_fifo: unknown run, valid or ready");
`endif

endmodule
