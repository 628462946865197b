// =============================================================================
// yf_stc_win_decode.sv : staircase pair decode datapath of 16 components
// =============================================================================

module yf_stc_win_decode
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_engine_rst_n,
    input  logic                                        i_beat,
    input  logic                                        i_flush,
    input  stw_issue_t [     STW_TRIP-1:0]              i_issue,
    input  tile_t      [    STW_TILES-1:0][1:0][1:0]    i_hard,
    output tile_line_t                                  o_row_write_tiles,
    output tile_line_t                                  o_column_write_tiles,
    // reject flags of the issue captured in the cycle before
    output logic                                        o_reject_write,
    output logic       [              2:0]              o_reject_slot,
    output logic       [              4:0]              o_reject_q,
    output logic       [ STW_DECODERS-1:0]              o_reject
);

  localparam int unsigned DECODERS = STW_DECODERS;

  stw_issue_t read_issue;
  stw_issue_t input_issue;
  stw_issue_t result_issue;
  stw_issue_t write_issue;
  stw_issue_t last_issue;

  assign read_issue   = i_issue[1];
  assign input_issue  = i_issue[STW_READ_TO_INPUT];
  assign result_issue = i_issue[STW_RESULT];
  assign write_issue  = i_issue[STW_ROW_WRITE];
  assign last_issue   = i_issue[STW_COLUMN_WRITE];

  // ===========================================================================
  // Read registers
  // ===========================================================================
  // Diagonal d of the row read sits in bank (d, P, q mod 2), and of the
  // column read in bank (d, Q, (d - q) mod 2).
  tile_line_t row_read_r;
  tile_line_t column_read_r;

  always_ff @(posedge i_clk) begin
    if (i_beat && read_issue.issue && read_issue.live) begin
      for (int unsigned d = 0; d < STW_TILES; d++) begin
        row_read_r[d]    <= i_hard[d][read_issue.block[0]][read_issue.q[0]];
        column_read_r[d] <= i_hard[d][!read_issue.block[0]][1'(d)^read_issue.q[0]];
      end
    end
  end

  // ===========================================================================
  // Rotation, carry columns and decoder inputs
  // ===========================================================================
  // Components 16q + c take column 16q + c - 2 of the older block. Columns
  // 16q - 2 and 16q - 1 come from the carry of the previous issue.
  tile_line_t                                      row_tiles;
  tile_line_t                                      column_tiles;
  logic       [1:0][STW_FRONT_W-1:0]               carry_r;
  component_t [DECODERS-1:0]                       word_in;
  logic                                            word_valid;

  assign row_tiles    = from_banks(row_read_r, input_issue.q);
  assign column_tiles = input_issue.first ? '0 : from_banks(column_read_r, input_issue.q);
  assign word_valid   = input_issue.issue && input_issue.live;

  always_comb begin
    for (int unsigned c = 0; c < DECODERS; c++) begin
      for (int unsigned t = 0; t < STW_TILES; t++) begin
        for (int unsigned i = 0; i < STC_TILE; i++) begin
          if (c >= 2) begin
            word_in[c][STC_TILE*t+i] = column_tiles[t][STC_TILE*i+c-2];
          end else begin
            word_in[c][STC_TILE*t+i] = (input_issue.q == '0 || input_issue.first) ?
                1'b0 : carry_r[c][STC_TILE*t+i];
          end
        end
      end
      for (int unsigned u = 0; u < STW_TILES; u++) begin
        for (int unsigned k = 0; k < STC_TILE; k++) begin
          if (STC_TILE * u + k < STC_COLUMNS) begin
            word_in[c][STW_FRONT_W+STC_TILE*u+k] = row_tiles[u][STC_TILE*c+k];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat && word_valid) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned t = 0; t < STW_TILES; t++) begin
          for (int unsigned i = 0; i < STC_TILE; i++) begin
            carry_r[h][STC_TILE*t+i] <= column_tiles[t][STC_TILE*i+STC_TILE-2+h];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Word decoders
  // ===========================================================================
  logic       [DECODERS-1:0] out_valid;
  component_t [DECODERS-1:0] out_word;
  component_t [DECODERS-1:0] out_mask;
  logic       [DECODERS-1:0] out_fail;
  logic       [DECODERS-1:0][1:0] out_count;

  for (genvar c = 0; c < DECODERS; c++) begin : g_decoder
    yf_bch_hd_stc #(
        .M   (STC_GF_M),
        .POLY(STC_GF_POLY),
        .N   (STC_COMPONENT_W)
    ) u_decoder (
        .i_clk         (i_clk),
        .i_rst_n       (i_engine_rst_n),
        .i_enable      (i_beat),
        .i_valid       (word_valid),
        .i_word        (word_in[c]),
        .o_valid       (out_valid[c]),
        .o_word        (out_word[c]),
        .o_correct_mask(out_mask[c]),
        .o_fail        (out_fail[c]),
        .o_count       (out_count[c])
    );
  end

  // the window counts corrections from D and G at egress
  logic unused_count;
  assign unused_count = ^out_count;

  // ===========================================================================
  // Result registers
  // ===========================================================================
  // A correction of a known zero, a bit of the two zero rows or of the
  // history block, proves a miscorrection. The component is then rejected
  // and keeps the word as read.
  logic       [DECODERS-1:0] reject;
  component_t [DECODERS-1:0] result_nxt;
  component_t [DECODERS-1:0] result_r;

  always_comb begin
    for (int unsigned c = 0; c < DECODERS; c++) begin
      logic known;
      known = result_issue.first || (result_issue.q == '0 && c < 2);
      reject[c] = out_fail[c] || (known && out_mask[c][STW_FRONT_W-1:0] != '0);
      result_nxt[c] = (known && out_mask[c][STW_FRONT_W-1:0] != '0) ?
          out_word[c] ^ out_mask[c] : out_word[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat && out_valid[0]) begin
      result_r <= result_nxt;
    end
  end

  // ===========================================================================
  // Reject write register
  // ===========================================================================
  // The flags come from the decoder outputs and the known-zero check, so
  // they are registered here, before the write decode of the 3,072 flags.
  logic                reject_write_r;
  logic [         2:0] reject_slot_r;
  logic [         4:0] reject_q_r;
  logic [DECODERS-1:0] reject_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_write_r <= 1'b0;
    end else begin
      reject_write_r <= i_beat && out_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat && out_valid[0]) begin
      reject_slot_r <= result_issue.slot;
      reject_q_r    <= result_issue.q;
      reject_r      <= reject;
    end
  end

  assign o_reject_write = reject_write_r;
  assign o_reject_slot  = reject_slot_r;
  assign o_reject_q     = reject_q_r;
  assign o_reject       = reject_r;

  // ===========================================================================
  // Row write
  // ===========================================================================
  always_comb begin
    logic [STW_ROW_W-1:0] rows;
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      rows[STC_COLUMNS*i+:STC_COLUMNS] = result_r[i][STC_COMPONENT_W-1:STW_FRONT_W];
    end
    o_row_write_tiles = row_to_tiles(rows);
  end

  // ===========================================================================
  // Column hold and column write registers
  // ===========================================================================
  // Tile column u holds columns of components 16u + 2 to 16u + 17. The hold
  // register keeps the 14 of issue u until issue u + 1 brings the last two.
  logic [STW_HOLD_COLUMNS-1:0][STW_FRONT_W-1:0] hold_r;
  tile_line_t                                   column_write_r;
  logic                                         hold_load;
  logic                                         column_load;
  logic                                         column_last;

  assign hold_load   = i_beat && write_issue.issue && write_issue.live && !write_issue.first;
  assign column_load = hold_load && write_issue.q != '0;
  assign column_last = i_beat && last_issue.issue && last_issue.live && !last_issue.first &&
      last_issue.q == '1;

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      for (int unsigned k = 0; k < STW_HOLD_COLUMNS; k++) begin
        hold_r[k] <= result_r[k+2][STW_FRONT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (column_load || column_last) begin
      for (int unsigned t = 0; t < STW_TILES; t++) begin
        for (int unsigned i = 0; i < STC_TILE; i++) begin
          for (int unsigned k = 0; k < STC_TILE; k++) begin
            if (k < STW_HOLD_COLUMNS) begin
              column_write_r[t][STC_TILE*i+k] <= hold_r[k][STC_TILE*t+i];
            end else begin
              column_write_r[t][STC_TILE*i+k] <= column_last ? 1'b0 :
                  result_r[k-STW_HOLD_COLUMNS][STC_TILE*t+i];
            end
          end
        end
      end
    end
  end

  assign o_column_write_tiles = column_write_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // spare columns 510 and 511 of the last tile column
  logic [STW_TILES-1:0][STC_TILE-1:0][STC_TILE-STW_HOLD_COLUMNS-1:0] spare_write;

  always_comb begin
    for (int unsigned t = 0; t < STW_TILES; t++) begin
      for (int unsigned i = 0; i < STC_TILE; i++) begin
        for (int unsigned k = STW_HOLD_COLUMNS; k < STC_TILE; k++) begin
          spare_write[t][i][k-STW_HOLD_COLUMNS] = column_write_r[t][STC_TILE*i+k];
        end
      end
    end
  end

  a_spare_columns_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_rst_n && !i_flush && column_last |=> spare_write == '0)
  else $error("yf_stc_win_decode: spare columns of the last tile column written non-zero");

  a_decoders_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      out_valid == '0 || out_valid == '1)
  else $error("yf_stc_win_decode: word decoders out of step");

  a_results_on_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_beat |-> out_valid[0] == (result_issue.issue && result_issue.live))
  else $error("yf_stc_win_decode: decoder results off the issue schedule");

  a_loads_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(column_load && column_last))
  else $error("yf_stc_win_decode: two column write loads in one beat");

`ifndef FORMAL
  a_results_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_beat && out_valid[0]) |-> !$isunknown({result_nxt, reject}))
  else $error("yf_stc_win_decode: unknown decoder result");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_beat && word_valid) |-> !$isunknown(word_in))
  else $error("yf_stc_win_decode: unknown decoder input");
`endif
`endif

endmodule
