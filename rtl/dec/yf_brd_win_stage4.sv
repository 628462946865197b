// =============================================================================
// yf_brd_win_stage4.sv : stage 4 conversion, H select and hard stage
// =============================================================================

module yf_brd_win_stage4
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_beat,
    input  logic                                      i_flush,
    input  logic           [          WIN_TRIP_W-1:0] i_trip,
    input  logic           [          WIN_TRIP_W-1:0] i_trip_set,
    input  logic                                      i_next_write_set,
    input  llr_block_t     [  WIN_FIRST_H_COLUMN-1:0] i_llr,
    input  ext_block_t     [  WIN_FIRST_H_COLUMN-1:0] i_back_ext,
    input  ext_block_t     [  WIN_FIRST_H_COLUMN-1:0] i_front_ext,
    input  bit_block_t     [         BRD_COLUMNS-1:0] i_front,
    input  bit_block_t     [WIN_DECISION_ENTRIES-1:0] i_decision,
    input  ring_row_t                                 i_decision_pos,
    input  bit_block_t                                i_merge,
    input  logic                                      i_merge_load,
    output logic                                      o_engine_valid,
    output bit_component_t [         WIN_ENGINES-1:0] o_engine_word,
    input  logic           [         WIN_ENGINES-1:0] i_engine_valid,
    input  bit_component_t [         WIN_ENGINES-1:0] i_engine_word,
    input  bit_component_t [         WIN_ENGINES-1:0] i_engine_mask,
    input  logic           [         WIN_ENGINES-1:0] i_engine_fail,
    output bit_block_t     [         BRD_COLUMNS-1:0] o_back_write,
    output bit_block_t     [         BRD_COLUMNS-1:0] o_sign_write,
    output bit_block_t     [         BRD_COLUMNS-1:0] o_front_write,
    output logic           [     WIN_RESULT_SETS-1:0] o_fail
);

  localparam int unsigned SUM_W = LLR_W + 2;

  logic load;

  assign load = i_beat && i_trip[WIN_LOAD];

  // ===========================================================================
  // Conversion of columns 0 to 2
  // ===========================================================================
  // The decisions are formed ahead of the input registers, so that only the
  // transpose lies between a register and the engine words.
  bit_block_t [WIN_FIRST_H_COLUMN-1:0] converted;
  bit_block_t [WIN_FIRST_H_COLUMN-1:0] converted_r;
  bit_block_t [WIN_FIRST_H_COLUMN-1:0] sign_r;

  always_comb begin
    for (int unsigned c = 0; c < WIN_FIRST_H_COLUMN; c++) begin
      for (int unsigned p = 0; p < WIN_BLOCK; p++) begin
        logic signed [SUM_W-1:0] total;
        total = SUM_W'($signed(i_llr[c][p])) + SUM_W'($signed(i_back_ext[c][p])) +
            SUM_W'($signed(i_front_ext[c][p]));
        converted[c][p] = total[SUM_W-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      converted_r <= converted;
      for (int unsigned c = 0; c < WIN_FIRST_H_COLUMN; c++) begin
        for (int unsigned p = 0; p < WIN_BLOCK; p++) begin
          sign_r[c][p] <= i_llr[c][p][LLR_W-1];
        end
      end
    end
  end

  // ===========================================================================
  // H select
  // ===========================================================================
  // Columns 4 to 7 read their H entry at the load and hold it for the four
  // batches, so that no address decode lies in front of the engine words.
  // Their entries are written at least seven slots ahead and not again until
  // after batch 3. Column 3 keeps a live read in the batch beats, because its
  // entry is written at the same edge as the load when five 4-beat slots
  // follow the stage 3 decode.
  localparam int unsigned FIRST_HELD_COLUMN = WIN_FIRST_H_COLUMN + 1;

  bit_block_t [BRD_COLUMNS-1:WIN_FIRST_H_COLUMN] decision_back;

  for (genvar c = WIN_FIRST_H_COLUMN; c < BRD_COLUMNS; c++) begin : g_decision
    localparam int unsigned ROWS = decision_rows(c);

    bit_block_t [ROWS-1:0] column;
    logic       [ROWS-1:0] row_hit;

    assign column = i_decision[decision_base(c)+:ROWS];

    always_comb begin
      for (int unsigned k = 0; k < ROWS; k++) begin
        row_hit[k] = (i_decision_pos[c].addr == WIN_ADDR_W'(k));
      end
    end

    if (c < FIRST_HELD_COLUMN) begin : g_live
      logic [ROWS-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (load) begin
          row_r <= row_hit;
        end
      end

      always_comb begin
        decision_back[c] = '0;
        for (int unsigned k = 0; k < ROWS; k++) begin
          decision_back[c] |= {WIN_BLOCK{row_r[k]}} & column[k];
        end
      end
    end else begin : g_held
      bit_block_t entry;
      bit_block_t entry_r;

      always_comb begin
        entry = '0;
        for (int unsigned k = 0; k < ROWS; k++) begin
          entry |= {WIN_BLOCK{row_hit[k]}} & column[k];
        end
      end

      always_ff @(posedge i_clk) begin
        if (load) begin
          entry_r <= entry;
        end
      end

      assign decision_back[c] = entry_r;

      // held entry against H in every batch beat
`ifndef SYNTHESIS
      logic       [ROWS-1:0] check_row_r;
      bit_block_t            current;

      always_ff @(posedge i_clk) begin
        if (load) begin
          check_row_r <= row_hit;
        end
      end

      always_comb begin
        current = '0;
        for (int unsigned k = 0; k < ROWS; k++) begin
          current |= {WIN_BLOCK{check_row_r[k]}} & column[k];
        end
      end

      a_held_entry :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_beat && i_trip[WIN_READ_TO_BATCH+:WIN_BATCHES] != '0) |-> entry_r == current)
      else $error("yf_brd_win_stage4: H entry of column %0d changed before batch 3", c);
`endif
    end
  end

  // ===========================================================================
  // Back blocks
  // ===========================================================================
  bit_block_t [BRD_COLUMNS-1:0] back;

  always_comb begin
    back         = '0;
    o_sign_write = '0;
    for (int unsigned c = 0; c < WIN_FIRST_H_COLUMN; c++) begin
      back[c]         = converted_r[c];
      o_sign_write[c] = sign_r[c];
    end
    for (int unsigned c = WIN_FIRST_H_COLUMN; c < BRD_COLUMNS; c++) begin
      back[c] = decision_back[c];
    end
  end

  // ===========================================================================
  // Merge register
  // ===========================================================================
  // The stage 5 back word of column 0 is captured here rather than in the lane,
  // so that the merge into the front write starts at a register of this stage.
  bit_block_t merge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      merge_r <= '0;
    end else if (i_beat && i_merge_load) begin
      merge_r <= i_merge;
    end
  end

  // ===========================================================================
  // Hard stage
  // ===========================================================================
  yf_brd_win_hard #(
      .MERGE_FRONT (1'b1),
      .MERGE_COLUMN(0),
      .BACK_DIRECT (1'b1)
  ) u_hard (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_beat(i_beat),
      .i_flush(i_flush),
      .i_load(i_trip[WIN_LOAD]),
      .i_back(back),
      .i_front(i_front),
      .i_next_batch(i_trip[WIN_READ_TO_BATCH-1+:WIN_BATCHES]),
      .o_engine_valid(o_engine_valid),
      .o_engine_word(o_engine_word),
      .i_engine_valid(i_engine_valid),
      .i_engine_word(i_engine_word),
      .i_engine_mask(i_engine_mask),
      .i_engine_fail(i_engine_fail),
      .i_capture(i_trip[WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE]),
      .i_capture_set    (|(i_trip_set[WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE] &
                           i_trip[WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE])),
      .i_next_write_set(i_next_write_set),
      .i_merge(merge_r),
      .o_back_write(o_back_write),
      .o_front_write(o_front_write),
      .o_fail(o_fail)
  );

  // only the capture taps pick a result set
  logic unused_trip_set;
  assign unused_trip_set = ^{
    i_trip_set[WIN_TRIP_W-1:WIN_HARD_DONE], i_trip_set[WIN_HARD_CAPTURE-1:0]
  };

  // columns 0 to 2 have no H
  logic unused_decision_pos;
  assign unused_decision_pos = ^i_decision_pos[WIN_FIRST_H_COLUMN-1:0];

endmodule
