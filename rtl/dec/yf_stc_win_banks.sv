// =============================================================================
// yf_stc_win_banks.sv : staircase window D and G banks
// =============================================================================

module yf_stc_win_banks
  import yf_pkg::*;
  import yf_ram_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_beat,
    input  logic                                  i_lock_start,
    input  stw_access_t                           i_row_read,
    input  stw_access_t                           i_row_write,
    input  tile_line_t                            i_row_write_tiles,
    input  stw_access_t                           i_column_read,
    input  stw_access_t                           i_column_write,
    input  tile_line_t                            i_column_write_tiles,
    input  stw_access_t                           i_hard_write,
    input  tile_line_t                            i_hard_write_tiles,
    input  stw_access_t                           i_egress_read,
    input  stw_access_t                           i_sign_write,
    input  tile_line_t                            i_sign_write_tiles,
    input  stw_access_t                           i_sign_read,
    output tile_t       [STW_TILES-1:0][1:0][1:0] o_hard,
    output tile_line_t                            o_sign
);

  // ===========================================================================
  // Write data by diagonal
  // ===========================================================================
  tile_line_t row_data;
  tile_line_t column_data;
  tile_line_t hard_data;

  assign row_data    = to_banks(i_row_write_tiles, i_row_write.index);
  assign column_data = to_banks(i_column_write_tiles, i_column_write.index);
  assign hard_data   = to_banks(i_hard_write_tiles, i_hard_write.index);

  // ===========================================================================
  // D banks
  // ===========================================================================
  // Bank (d, p, s) holds tiles of diagonal d of blocks of parity p in tile
  // rows of parity s, 16 words for each of the four block positions.
  localparam int unsigned SOURCES = 6;

  for (genvar d = 0; d < STW_TILES; d++) begin : g_diagonal
    for (genvar p = 0; p < 2; p++) begin : g_parity
      for (genvar s = 0; s < 2; s++) begin : g_row_parity
        logic [SOURCES-1:0]     request;
        logic                   enable;
        logic                   write;
        logic [STW_D_ADDR_W-1:0] addr;
        tile_t                  write_data;
        logic [4:0]             column_row_read;
        logic [4:0]             column_row_write;

        // tile row of a column stream that lands in this diagonal
        assign column_row_read  = 5'(d) - i_column_read.index;
        assign column_row_write = 5'(d) - i_column_write.index;

        always_comb begin
          request[0] = i_row_read.enable && i_row_read.block[0] == 1'(p) &&
              i_row_read.index[0] == 1'(s);
          request[1] = i_row_write.enable && i_row_write.block[0] == 1'(p) &&
              i_row_write.index[0] == 1'(s);
          request[2] = i_column_read.enable && i_column_read.block[0] == 1'(p) &&
              column_row_read[0] == 1'(s);
          request[3] = i_column_write.enable && i_column_write.block[0] == 1'(p) &&
              column_row_write[0] == 1'(s);
          request[4] = i_hard_write.enable && i_hard_write.block[0] == 1'(p) &&
              i_hard_write.index[0] == 1'(s);
          request[5] = i_egress_read.enable && i_egress_read.block[0] == 1'(p) &&
              i_egress_read.index[0] == 1'(s);

          addr = '0;
          if (request[0]) addr |= {i_row_read.block[2:1], i_row_read.index[4:1]};
          if (request[1]) addr |= {i_row_write.block[2:1], i_row_write.index[4:1]};
          if (request[2]) addr |= {i_column_read.block[2:1], column_row_read[4:1]};
          if (request[3]) addr |= {i_column_write.block[2:1], column_row_write[4:1]};
          if (request[4]) addr |= {i_hard_write.block[2:1], i_hard_write.index[4:1]};
          if (request[5]) addr |= {i_egress_read.block[2:1], i_egress_read.index[4:1]};

          write_data = '0;
          if (request[1]) write_data |= row_data[d];
          if (request[3]) write_data |= column_data[d];
          if (request[4]) write_data |= hard_data[d];
        end

        assign enable = i_beat && request != '0;
        assign write  = request[1] || request[3] || request[4];

        yf_ram_1p #(
            .WIDTH(STW_TILE_W),
            .DEPTH(STW_D_DEPTH),
            .SHAPE(FAKERAM7_64X256)
        ) u_ram (
            .i_clk       (i_clk),
            .i_enable    (enable),
            .i_write     (write),
            .i_addr      (addr),
            .i_write_data(write_data),
            .o_read_data (o_hard[d][p][s])
        );

`ifndef SYNTHESIS
        a_one_access :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> $onehot0(request))
        else $error("yf_stc_win_banks: D bank (%0d, %0d, %0d) has accesses %b in one beat",
                    d, p, s, request);

        // words written in this lock, so that no read finds an older one
        logic [STW_D_DEPTH-1:0] written_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n || i_lock_start) begin
            written_r <= '0;
          end else if (enable && write) begin
            written_r[addr] <= 1'b1;
          end
        end

        a_read_written :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            (enable && !write) |-> written_r[addr])
        else $error("yf_stc_win_banks: D bank (%0d, %0d, %0d) word %0d read before its write in this lock",
                    d, p, s, addr);
`endif
      end
    end
  end

  // ===========================================================================
  // G banks
  // ===========================================================================
  // Bank u holds tile column u, 32 words for each of seven blocks.
  for (genvar u = 0; u < STW_TILES; u++) begin : g_sign
    logic [STW_G_ADDR_W-1:0] addr;

    assign addr = i_sign_write.enable ? {i_sign_write.block, i_sign_write.index} :
        {i_sign_read.block, i_sign_read.index};

    yf_ram_1p #(
        .WIDTH(STW_TILE_W),
        .DEPTH(STW_G_DEPTH),
        .SHAPE(FAKERAM7_256X256)
    ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (i_sign_write.enable || i_sign_read.enable),
        .i_write     (i_sign_write.enable),
        .i_addr      (addr),
        .i_write_data(i_sign_write_tiles[u]),
        .o_read_data (o_sign[u])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [STW_G_DEPTH-1:0] sign_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_lock_start) begin
      sign_written_r <= '0;
    end else if (i_sign_write.enable) begin
      sign_written_r[{i_sign_write.block, i_sign_write.index}] <= 1'b1;
    end
  end

  a_sign_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sign_read.enable |-> sign_written_r[{i_sign_read.block, i_sign_read.index}])
  else $error("yf_stc_win_banks: G word of block %0d tile row %0d read before its write in this lock",
              i_sign_read.block, i_sign_read.index);

  a_sign_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_sign_write.enable && i_sign_read.enable))
  else $error("yf_stc_win_banks: G read and write in one beat");

  a_sign_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sign_write.enable || i_sign_read.enable) |->
      (i_sign_write.enable ? i_sign_write.block : i_sign_read.block) < 3'(STW_SIGN_BLOCKS))
  else $error("yf_stc_win_banks: G block position out of range");
`endif

endmodule
