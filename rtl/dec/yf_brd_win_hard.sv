// =============================================================================
// yf_brd_win_hard.sv : hard stage issue, result capture and word merge
// =============================================================================

module yf_brd_win_hard
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    parameter bit          MERGE_FRONT  = 1'b1,
    parameter int unsigned MERGE_COLUMN = 0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_beat,
    input  logic           [WIN_BATCHES-1:0] i_batch,
    input  logic                             i_sign_hold,
    input  logic           [WIN_BATCHES-1:0] i_capture,
    input  hard_block_t    [BRD_COLUMNS-1:0] i_back,
    input  hard_block_t    [BRD_COLUMNS-1:0] i_front,
    input  hard_block_t                      i_merge,
    output logic                             o_engine_valid,
    output bit_component_t [WIN_ENGINES-1:0] o_engine_word,
    input  logic           [WIN_ENGINES-1:0] i_engine_valid,
    input  bit_component_t [WIN_ENGINES-1:0] i_engine_word,
    input  bit_component_t [WIN_ENGINES-1:0] i_engine_mask,
    input  logic           [WIN_ENGINES-1:0] i_engine_fail,
    output hard_block_t    [BRD_COLUMNS-1:0] o_back_write,
    output hard_block_t    [BRD_COLUMNS-1:0] o_front_write,
    output logic                             o_fail
);

  localparam int unsigned HALF = BRD_N;

  // ===========================================================================
  // Batch select and transpose
  // ===========================================================================
  always_comb begin
    o_engine_word = '0;
    for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
          for (int unsigned i = 0; i < BRD_B; i++) begin
            o_engine_word[e][BRD_B*c+i] |=
                i_batch[b] && i_front[c].decision[BRD_B*i+WIN_BATCHES*b+e];
            o_engine_word[e][HALF+BRD_B*c+i] |=
                i_batch[b] && i_back[c].decision[BRD_B*(WIN_BATCHES*b+e)+i];
          end
        end
      end
    end
  end

  assign o_engine_valid = (i_batch != '0);

  // ===========================================================================
  // Channel signs
  // ===========================================================================
  // The read words leave the macro outputs at the next slot, so the signs are
  // taken in the last batch beat and moved to the results with batch 0.
  bit_block_t [BRD_COLUMNS-1:0] back_sign_r;
  bit_block_t [BRD_COLUMNS-1:0] front_sign_r;
  bit_block_t [BRD_COLUMNS-1:0] result_back_sign_r;
  bit_block_t [BRD_COLUMNS-1:0] result_front_sign_r;

  always_ff @(posedge i_clk) begin
    if (i_beat && i_sign_hold) begin
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        back_sign_r[c]  <= i_back[c].sign;
        front_sign_r[c] <= i_front[c].sign;
      end
    end
    if (i_beat && i_capture[0]) begin
      result_back_sign_r  <= back_sign_r;
      result_front_sign_r <= front_sign_r;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  bit_component_t [BRD_B-1:0]            word_r;
  logic           [BRD_B-1:0][BRD_B-1:0] merge_mask_r;
  logic           [BRD_B-1:0]            fail_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        if (i_capture[b]) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            word_r[WIN_BATCHES*b+e] <= i_engine_word[e];
            fail_r[WIN_BATCHES*b+e] <= i_engine_fail[e];
            if (MERGE_FRONT) begin
              merge_mask_r[WIN_BATCHES*b+e] <= i_engine_mask[e][BRD_B*MERGE_COLUMN+:BRD_B];
            end else begin
              merge_mask_r[WIN_BATCHES*b+e] <= i_engine_mask[e][HALF+BRD_B*MERGE_COLUMN+:BRD_B];
            end
          end
        end
      end
    end
  end

  assign o_fail = (fail_r != '0);

  // ===========================================================================
  // Write words
  // ===========================================================================
  // The merge column takes the word the other hard stage wrote one slot
  // earlier and replaces only the bits this decode corrected.
  bit_block_t merge_mask;

  always_comb begin
    for (int unsigned r = 0; r < BRD_B; r++) begin
      for (int unsigned j = 0; j < BRD_B; j++) begin
        merge_mask[MERGE_FRONT?BRD_B*j+r : BRD_B*r+j] = merge_mask_r[r][j];
      end
    end

    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      o_back_write[c].sign  = result_back_sign_r[c];
      o_front_write[c].sign = result_front_sign_r[c];
      for (int unsigned r = 0; r < BRD_B; r++) begin
        for (int unsigned j = 0; j < BRD_B; j++) begin
          o_back_write[c].decision[BRD_B*r+j]  = word_r[r][HALF+BRD_B*c+j];
          o_front_write[c].decision[BRD_B*j+r] = word_r[r][BRD_B*c+j];
        end
      end
    end

    if (MERGE_FRONT) begin
      o_front_write[MERGE_COLUMN].sign = i_merge.sign;
      o_front_write[MERGE_COLUMN].decision = (i_merge.decision & ~merge_mask) |
                                             (o_front_write[MERGE_COLUMN].decision & merge_mask);
    end else begin
      o_back_write[MERGE_COLUMN].sign = i_merge.sign;
      o_back_write[MERGE_COLUMN].decision = (i_merge.decision & ~merge_mask) |
                                            (o_back_write[MERGE_COLUMN].decision & merge_mask);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_batch_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_batch))
  else $error("yf_brd_win_hard: two batches in one beat");

  for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_round_trip
    a_result_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> i_engine_valid[e] == (i_capture != '0))
    else $error("yf_brd_win_hard: engine %0d result off the %0d-beat latency", e, WIN_HARD_LATENCY);
  end
`endif

endmodule
