// =============================================================================
// yf_brd_win_hard.sv : hard stage inputs, result sets and word merge
// =============================================================================

module yf_brd_win_hard
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    parameter bit          MERGE_FRONT  = 1'b1,
    parameter int unsigned MERGE_COLUMN = 0,
    parameter bit          BACK_DIRECT  = 1'b0
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_beat,
    input  logic                                 i_flush,
    // input registers
    input  logic                                 i_load,
    input  bit_block_t     [    BRD_COLUMNS-1:0] i_back,
    input  bit_block_t     [    BRD_COLUMNS-1:0] i_front,
    // engines
    input  logic           [    WIN_BATCHES-1:0] i_next_batch,
    output logic                                 o_engine_valid,
    output bit_component_t [    WIN_ENGINES-1:0] o_engine_word,
    input  logic           [    WIN_ENGINES-1:0] i_engine_valid,
    input  bit_component_t [    WIN_ENGINES-1:0] i_engine_word,
    input  bit_component_t [    WIN_ENGINES-1:0] i_engine_mask,
    input  logic           [    WIN_ENGINES-1:0] i_engine_fail,
    // result sets
    input  logic           [    WIN_BATCHES-1:0] i_capture,
    input  logic                                 i_capture_set,
    input  logic                                 i_next_write_set,
    input  bit_block_t                           i_merge,
    output bit_block_t     [    BRD_COLUMNS-1:0] o_back_write,
    output bit_block_t     [    BRD_COLUMNS-1:0] o_front_write,
    output logic           [WIN_RESULT_SETS-1:0] o_fail
);

  localparam int unsigned HALF = BRD_N;

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // Stage 4 forms its back blocks from its own registers in the batch beats.
  bit_block_t [BRD_COLUMNS-1:0] back;
  bit_block_t [BRD_COLUMNS-1:0] front_r;

  always_ff @(posedge i_clk) begin
    if (i_beat && i_load) begin
      front_r <= i_front;
    end
  end

  if (BACK_DIRECT) begin : g_back_direct
    assign back = i_back;
  end else begin : g_back_register
    bit_block_t [BRD_COLUMNS-1:0] back_r;

    always_ff @(posedge i_clk) begin
      if (i_beat && i_load) begin
        back_r <= i_back;
      end
    end

    assign back = back_r;
  end

  // ===========================================================================
  // Batch select
  // ===========================================================================
  // As in the soft stages, every engine and column takes a registered copy of
  // the select, loaded a beat early, so that no path runs from the trip
  // register through the transpose to the engines. The copies carry keep so
  // that synthesis does not join them back into one register.
  logic [WIN_ENGINES-1:0][BRD_COLUMNS-1:0][WIN_BATCHES-1:0] batch;

  for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_select_engine
    for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_select_column
      (* keep *) logic [WIN_BATCHES-1:0] select_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush) begin
          select_r <= '0;
        end else if (i_beat) begin
          select_r <= i_next_batch;
        end
      end

      assign batch[e][c] = select_r;
    end
  end

  // ===========================================================================
  // Transpose
  // ===========================================================================
  always_comb begin
    o_engine_word = '0;
    for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
          for (int unsigned i = 0; i < BRD_B; i++) begin
            o_engine_word[e][BRD_B*c+i] |= batch[e][c][b] && front_r[c][BRD_B*i+WIN_BATCHES*b+e];
            o_engine_word[e][HALF+BRD_B*c+i] |= batch[e][c][b] && back[c][BRD_B*(WIN_BATCHES*b+e)+i];
          end
        end
      end
    end
  end

  assign o_engine_valid = (batch[0][0] != '0);

  // ===========================================================================
  // Result sets
  // ===========================================================================
  bit_component_t [WIN_RESULT_SETS-1:0][BRD_B-1:0]            word_r;
  logic           [WIN_RESULT_SETS-1:0][BRD_B-1:0][BRD_B-1:0] merge_mask_r;
  logic           [WIN_RESULT_SETS-1:0][BRD_B-1:0]            fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fail_r <= '0;
    end else if (i_beat) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        if (i_capture[b]) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            fail_r[i_capture_set][WIN_BATCHES*b+e] <= i_engine_fail[e];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        if (i_capture[b]) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            word_r[i_capture_set][WIN_BATCHES*b+e] <= i_engine_word[e];
            if (MERGE_FRONT) begin
              merge_mask_r[i_capture_set][WIN_BATCHES*b+e] <=
                  i_engine_mask[e][BRD_B*MERGE_COLUMN+:BRD_B];
            end else begin
              merge_mask_r[i_capture_set][WIN_BATCHES*b+e] <=
                  i_engine_mask[e][HALF+BRD_B*MERGE_COLUMN+:BRD_B];
            end
          end
        end
      end
    end
  end

  // a decode fails when one of its components fails
  always_comb begin
    for (int unsigned k = 0; k < WIN_RESULT_SETS; k++) begin
      o_fail[k] = (fail_r[k] != '0);
    end
  end

  // ===========================================================================
  // Write words
  // ===========================================================================
  // The set select reaches every write bit, so each row takes a registered
  // copy of its own, loaded from the set of the next cycle.
  logic [BRD_B-1:0] write_set;

  for (genvar r = 0; r < BRD_B; r++) begin : g_set_row
    (* keep *) logic set_r;

    always_ff @(posedge i_clk) begin
      set_r <= i_next_write_set;
    end

    assign write_set[r] = set_r;
  end

  // The merge column takes the word that the other hard stage wrote for the
  // slot before and replaces only the bits that this decode corrected.
  bit_block_t merge_mask;

  always_comb begin
    for (int unsigned r = 0; r < BRD_B; r++) begin
      for (int unsigned j = 0; j < BRD_B; j++) begin
        merge_mask[MERGE_FRONT?BRD_B*j+r : BRD_B*r+j] = merge_mask_r[write_set[r]][r][j];
      end
    end

    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned r = 0; r < BRD_B; r++) begin
        for (int unsigned j = 0; j < BRD_B; j++) begin
          o_back_write[c][BRD_B*r+j]  = word_r[write_set[r]][r][HALF+BRD_B*c+j];
          o_front_write[c][BRD_B*j+r] = word_r[write_set[r]][r][BRD_B*c+j];
        end
      end
    end

    if (MERGE_FRONT) begin
      o_front_write[MERGE_COLUMN] = (i_merge & ~merge_mask) |
                                    (o_front_write[MERGE_COLUMN] & merge_mask);
    end else begin
      o_back_write[MERGE_COLUMN] = (i_merge & ~merge_mask) |
                                   (o_back_write[MERGE_COLUMN] & merge_mask);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_batch_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_next_batch))
  else $error("yf_brd_win_hard: two batches in one beat");

  for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_round_trip
    a_result_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> i_engine_valid[e] == (i_capture != '0))
    else $error("yf_brd_win_hard: engine %0d result off the %0d-beat latency", e, WIN_HARD_LATENCY);
  end
`endif

endmodule
