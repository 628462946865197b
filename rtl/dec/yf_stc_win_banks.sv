// =============================================================================
// yf_stc_win_banks.sv : staircase window D and G banks
// =============================================================================

module yf_stc_win_banks
  import yf_pkg::*;
  import yf_ram_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_beat,
    input  logic                                 i_flush,
    input  logic                                 i_lock_start,
    // accesses of the next beat
    input  stw_beat_t                            i_next,
    // write data of this beat
    input  tile_line_t                           i_row_write_tiles,
    input  tile_line_t                           i_column_write_tiles,
    input  tile_line_t                           i_hard_write_tiles,
    // G write data of the next beat
    input  tile_line_t                           i_next_sign_tiles,
    output tile_t      [STW_TILES-1:0][1:0][1:0] o_hard,
    output tile_line_t                           o_sign
);

  // ===========================================================================
  // Rotations of the next beat
  // ===========================================================================
  logic [4:0] row_shift_r;
  logic [4:0] column_shift_r;
  logic [4:0] hard_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      row_shift_r    <= i_next.row_write.index;
      column_shift_r <= i_next.column_write.index;
      hard_shift_r   <= i_next.hard_write.index;
    end
  end

  // ===========================================================================
  // Write data by diagonal
  // ===========================================================================
  tile_line_t row_data;
  tile_line_t column_data;
  tile_line_t hard_data;

  assign row_data    = to_banks(i_row_write_tiles, row_shift_r);
  assign column_data = to_banks(i_column_write_tiles, column_shift_r);
  assign hard_data   = to_banks(i_hard_write_tiles, hard_shift_r);

  // ===========================================================================
  // D banks
  // ===========================================================================
  // Bank (d, p, s) holds tiles of diagonal d of blocks of parity p in tile
  // rows of parity s, 16 words for each of the four block positions. Its
  // enable, address and write source are registered at the macro from the
  // accesses of the next beat, and the macro is enabled in the beat itself.
  localparam int unsigned SOURCES = 6;

  typedef enum logic [2:0] {
    SOURCE_ROW    = 3'b001,
    SOURCE_COLUMN = 3'b010,
    SOURCE_HARD   = 3'b100
  } source_t;

  for (genvar d = 0; d < STW_TILES; d++) begin : g_diagonal
    for (genvar p = 0; p < 2; p++) begin : g_parity
      for (genvar s = 0; s < 2; s++) begin : g_row_parity
        logic    [     SOURCES-1:0] request;
        logic                       enable_nxt;
        logic                       write_nxt;
        logic    [STW_D_ADDR_W-1:0] addr_nxt;
        source_t                    source_nxt;
        logic    [             4:0] column_row_read;
        logic    [             4:0] column_row_write;

        // tile row of a column stream that lands in this diagonal
        assign column_row_read  = 5'(d) - i_next.column_read.index;
        assign column_row_write = 5'(d) - i_next.column_write.index;

        always_comb begin
          request[0] = i_next.row_read.enable && i_next.row_read.block[0] == 1'(p) &&
              i_next.row_read.index[0] == 1'(s);
          request[1] = i_next.row_write.enable && i_next.row_write.block[0] == 1'(p) &&
              i_next.row_write.index[0] == 1'(s);
          request[2] = i_next.column_read.enable && i_next.column_read.block[0] == 1'(p) &&
              column_row_read[0] == 1'(s);
          request[3] = i_next.column_write.enable && i_next.column_write.block[0] == 1'(p) &&
              column_row_write[0] == 1'(s);
          request[4] = i_next.hard_write.enable && i_next.hard_write.block[0] == 1'(p) &&
              i_next.hard_write.index[0] == 1'(s);
          request[5] = i_next.egress_read.enable && i_next.egress_read.block[0] == 1'(p) &&
              i_next.egress_read.index[0] == 1'(s);

          addr_nxt = '0;
          if (request[0]) addr_nxt |= {i_next.row_read.block[2:1], i_next.row_read.index[4:1]};
          if (request[1]) addr_nxt |= {i_next.row_write.block[2:1], i_next.row_write.index[4:1]};
          if (request[2]) addr_nxt |= {i_next.column_read.block[2:1], column_row_read[4:1]};
          if (request[3]) addr_nxt |= {i_next.column_write.block[2:1], column_row_write[4:1]};
          if (request[4]) addr_nxt |= {i_next.hard_write.block[2:1], i_next.hard_write.index[4:1]};
          if (request[5])
            addr_nxt |= {i_next.egress_read.block[2:1], i_next.egress_read.index[4:1]};

          source_nxt = request[1] ? SOURCE_ROW : request[3] ? SOURCE_COLUMN : SOURCE_HARD;
        end

        assign enable_nxt = request != '0;
        assign write_nxt  = request[1] || request[3] || request[4];

        // Registers of one macro. Banks of one class and diagonal parity load
        // equal enables, so they are kept apart to give each macro its own.
        logic                       enable_r;
        logic                       write_r;
        logic    [STW_D_ADDR_W-1:0] addr_r;
        source_t                    source_r;
        logic                       enable;
        tile_t                      write_data;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (!i_rst_n || i_flush) begin
            enable_r <= 1'b0;
          end else if (i_beat) begin
            enable_r <= enable_nxt;
          end
        end

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (i_beat) begin
            write_r  <= write_nxt;
            addr_r   <= addr_nxt;
            source_r <= source_nxt;
          end
        end

        // Reset gates the macro enable, because the first clock edge of reset
        // samples the enable and address registers before they are reset.
        assign enable = i_rst_n && i_beat && enable_r;

        always_comb begin
          case (source_r)
            SOURCE_ROW:    write_data = row_data[d];
            SOURCE_COLUMN: write_data = column_data[d];
            default:       write_data = hard_data[d];
          endcase
        end

        yf_ram_1p #(
            .WIDTH(STW_TILE_W),
            .DEPTH(STW_D_DEPTH),
            .SHAPE(FAKERAM7_64X256)
        ) u_ram (
            .i_clk       (i_clk),
            .i_enable    (enable),
            .i_write     (write_r),
            .i_addr      (addr_r),
            .i_write_data(write_data),
            .o_read_data (o_hard[d][p][s])
        );

`ifndef SYNTHESIS
        a_one_access :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> $onehot0(request))
        else
          $error(
              "yf_stc_win_banks: D bank (%0d, %0d, %0d) has accesses %b in one beat",
              d,
              p,
              s,
              request
          );

        // words written in this lock, so that no read finds an older one
        logic [STW_D_DEPTH-1:0] written_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n || i_lock_start) begin
            written_r <= '0;
          end else if (enable && write_r) begin
            written_r[addr_r] <= 1'b1;
          end
        end

        a_read_written :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            (enable && !write_r) |-> written_r[addr_r])
        else
          $error(
              "yf_stc_win_banks: D bank (%0d, %0d, %0d) word %0d read before its write in this lock",
              d,
              p,
              s,
              addr_r
          );
`endif
      end
    end
  end

  // ===========================================================================
  // G banks
  // ===========================================================================
  // Bank u holds tile column u, 32 words for each of seven blocks. All 32
  // load the same access, and each keeps its own registers.
  logic [STW_G_ADDR_W-1:0] sign_addr_nxt;
  logic                    sign_enable_nxt;

  assign sign_enable_nxt = i_next.sign_write.enable || i_next.sign_read.enable;
  assign sign_addr_nxt   = i_next.sign_write.enable ?
      {i_next.sign_write.block, i_next.sign_write.index} :
      {i_next.sign_read.block, i_next.sign_read.index};

  logic       [STW_TILES-1:0]                   sign_enable_r;
  logic       [STW_TILES-1:0]                   sign_write_r;
  logic       [STW_TILES-1:0][STW_G_ADDR_W-1:0] sign_addr_r;
  tile_line_t                                   sign_data_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sign_enable_r <= '0;
    end else if (i_beat) begin
      sign_enable_r <= {STW_TILES{sign_enable_nxt}};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      sign_write_r <= {STW_TILES{i_next.sign_write.enable}};
      sign_addr_r  <= {STW_TILES{sign_addr_nxt}};
    end
  end

  // write data, loaded only for a write
  always_ff @(posedge i_clk) begin
    if (i_beat && i_next.sign_write.enable) begin
      sign_data_r <= i_next_sign_tiles;
    end
  end

  for (genvar u = 0; u < STW_TILES; u++) begin : g_sign
    yf_ram_1p #(
        .WIDTH(STW_TILE_W),
        .DEPTH(STW_G_DEPTH),
        .SHAPE(FAKERAM7_256X256)
    ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (i_rst_n && i_beat && sign_enable_r[u]),
        .i_write     (sign_write_r[u]),
        .i_addr      (sign_addr_r[u]),
        .i_write_data(sign_data_r[u]),
        .o_read_data (o_sign[u])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic                    sign_enable;
  logic [STW_G_ADDR_W-1:0] sign_addr;
  logic [ STW_G_DEPTH-1:0] sign_written_r;

  assign sign_enable = i_beat && sign_enable_r[0];
  assign sign_addr   = sign_addr_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_lock_start) begin
      sign_written_r <= '0;
    end else if (sign_enable && sign_write_r[0]) begin
      sign_written_r[sign_addr] <= 1'b1;
    end
  end

  a_sign_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sign_enable && !sign_write_r[0]) |-> sign_written_r[sign_addr])
  else $error("yf_stc_win_banks: G word %0d read before its write in this lock", sign_addr);

  a_sign_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> !(i_next.sign_write.enable && i_next.sign_read.enable))
  else $error("yf_stc_win_banks: G read and write in one beat");

  a_sign_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sign_enable |-> sign_addr < STW_G_ADDR_W'(STW_G_DEPTH))
  else $error("yf_stc_win_banks: G block position out of range");

`endif

endmodule
