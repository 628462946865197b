// =============================================================================
// yf_brd_win_soft.sv : soft stage issue, transpose and result capture
// =============================================================================

module yf_brd_win_soft
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_beat,
    input  logic           [WIN_BATCHES-1:0] i_batch,
    input  logic           [WIN_BATCHES-1:0] i_capture,
    input  llr_block_t     [BRD_COLUMNS-1:0] i_back_llr,
    input  ext_block_t     [BRD_COLUMNS-1:0] i_back_extrinsic,
    input  llr_block_t     [BRD_COLUMNS-1:0] i_front_llr,
    input  ext_block_t     [BRD_COLUMNS-1:0] i_front_extrinsic,
    input  logic           [BRD_COLUMNS-1:0] i_front_history,
    output logic                             o_engine_valid,
    output llr_component_t [WIN_ENGINES-1:0] o_engine_channel,
    output ext_component_t [WIN_ENGINES-1:0] o_engine_extrinsic,
    output bit_component_t [WIN_ENGINES-1:0] o_engine_history,
    input  logic           [WIN_ENGINES-1:0] i_engine_valid,
    input  ext_component_t [WIN_ENGINES-1:0] i_engine_extrinsic,
    output ext_block_t     [BRD_COLUMNS-1:0] o_back_write,
    output ext_block_t     [BRD_COLUMNS-1:0] o_front_write
);

  localparam int unsigned HALF = BRD_N;

  // ===========================================================================
  // Batch select and transpose
  // ===========================================================================
  // Engine e takes component 4*b + e in batch b. Front bits of a component are
  // a column of each front block and back bits a row of each back block.
  always_comb begin
    o_engine_channel   = '0;
    o_engine_extrinsic = '0;
    o_engine_history   = '0;
    for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
          for (int unsigned i = 0; i < BRD_B; i++) begin
            o_engine_channel[e][BRD_B*c+i] |=
                i_batch[b] ? i_front_llr[c][BRD_B*i+WIN_BATCHES*b+e] : '0;
            o_engine_extrinsic[e][BRD_B*c+i] |=
                i_batch[b] ? i_front_extrinsic[c][BRD_B*i+WIN_BATCHES*b+e] : '0;
            o_engine_channel[e][HALF+BRD_B*c+i] |=
                i_batch[b] ? i_back_llr[c][BRD_B*(WIN_BATCHES*b+e)+i] : '0;
            o_engine_extrinsic[e][HALF+BRD_B*c+i] |=
                i_batch[b] ? i_back_extrinsic[c][BRD_B*(WIN_BATCHES*b+e)+i] : '0;
          end
        end
      end
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        o_engine_history[e][BRD_B*c+:BRD_B] = {BRD_B{i_front_history[c]}};
      end
    end
  end

  assign o_engine_valid = (i_batch != '0);

  // ===========================================================================
  // Results
  // ===========================================================================
  ext_component_t [BRD_B-1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        if (i_capture[b]) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            result_r[WIN_BATCHES*b+e] <= i_engine_extrinsic[e];
          end
        end
      end
    end
  end

  // back words take rows, front words columns
  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned r = 0; r < BRD_B; r++) begin
        for (int unsigned j = 0; j < BRD_B; j++) begin
          o_back_write[c][BRD_B*r+j]  = result_r[r][HALF+BRD_B*c+j];
          o_front_write[c][BRD_B*j+r] = result_r[r][BRD_B*c+j];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_batch_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_batch))
  else $error("yf_brd_win_soft: two batches in one beat");

  // every result arrives exactly the engine latency after its batch
  for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_round_trip
    a_result_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> i_engine_valid[e] == (i_capture != '0))
    else $error("yf_brd_win_soft: engine %0d result off the %0d-beat latency", e, WIN_SOFT_LATENCY);
  end
`endif

endmodule
