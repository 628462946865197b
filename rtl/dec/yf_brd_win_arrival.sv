// =============================================================================
// yf_brd_win_arrival.sv : lane row assembly and arrival row buffer
// =============================================================================

module yf_brd_win_arrival
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_beat,
    input  logic       [  BRD_LANE_BEAT_W-1:0][LLR_W-1:0] i_llr,
    input  logic       [WIN_CHUNK_INDEX_W-1:0]            i_fill,
    input  logic                                          i_buffer,
    input  logic       [   WIN_ROW_CHUNKS-1:0]            i_chunk_current,
    input  logic       [   WIN_ROW_CHUNKS-1:0]            i_chunk_next,
    input  logic                                          i_load,
    output llr_block_t [      BRD_COLUMNS-1:0]            o_row
);

  typedef logic [WIN_CHUNK-1:0][LLR_W-1:0] chunk_t;
  typedef chunk_t [WIN_ROW_CHUNKS-1:0] row_chunks_t;

  // ===========================================================================
  // Rotation to the fill position
  // ===========================================================================
  row_chunks_t placed;
  row_chunks_t rotated;

  always_comb begin
    for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
      placed[p] = (p < WIN_BEAT_CHUNKS) ? i_llr[(p%WIN_BEAT_CHUNKS)*WIN_CHUNK+:WIN_CHUNK] : '0;
    end
  end

  for (genvar b = 0; b < WIN_CHUNK_INDEX_W; b++) begin : g_rotate
    row_chunks_t step_in;
    row_chunks_t step_out;

    if (b == 0) begin : g_first
      assign step_in = placed;
    end else begin : g_next
      assign step_in = g_rotate[b-1].step_out;
    end

    always_comb begin
      for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
        step_out[p] = i_fill[b] ? step_in[(p+WIN_ROW_CHUNKS-2**b)%WIN_ROW_CHUNKS] : step_in[p];
      end
    end
  end

  assign rotated = g_rotate[WIN_CHUNK_INDEX_W-1].step_out;

  // ===========================================================================
  // Assembly buffers
  // ===========================================================================
  row_chunks_t [1:0] assembly_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
        if (i_chunk_current[p]) begin
          assembly_r[i_buffer][p] <= rotated[p];
        end
        if (i_chunk_next[p]) begin
          assembly_r[!i_buffer][p] <= rotated[p];
        end
      end
    end
  end

  // ===========================================================================
  // Arrival row buffer
  // ===========================================================================
  // Loaded in beat 0 of the slot. It feeds the stage 1 back batches and the
  // arrival write in beat 1, so the assembly buffer is free after beat 0.
  llr_block_t [BRD_COLUMNS-1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (i_beat && i_load) begin
      for (int unsigned p = 0; p < WIN_ROW_CHUNKS; p++) begin
        row_r[p%BRD_COLUMNS][(p/BRD_COLUMNS)*WIN_CHUNK+:WIN_CHUNK] <= assembly_r[!i_buffer][p];
      end
    end
  end

  assign o_row = row_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_chunks_apart :
  assert property (@(posedge i_clk) i_beat |-> (i_chunk_current & i_chunk_next) == '0)
  else $error("yf_brd_win_arrival: chunk written to both rows");
`endif

endmodule
