// =============================================================================
// yf_brd_win_soft.sv : soft stage inputs, transpose and result sets
// =============================================================================

module yf_brd_win_soft
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    parameter bit DECISIONS = 1'b0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_beat,
    input  logic                             i_flush,
    // input registers
    input  logic                             i_load,
    input  llr_block_t     [BRD_COLUMNS-1:0] i_back_llr,
    input  ext_block_t     [BRD_COLUMNS-1:0] i_back_extrinsic,
    input  llr_block_t     [BRD_COLUMNS-1:0] i_front_llr,
    input  ext_block_t     [BRD_COLUMNS-1:0] i_front_extrinsic,
    input  logic           [BRD_COLUMNS-1:0] i_front_history,
    // engines
    input  logic           [WIN_BATCHES-1:0] i_next_batch,
    output logic                             o_engine_valid,
    output llr_component_t [WIN_ENGINES-1:0] o_engine_channel,
    output ext_component_t [WIN_ENGINES-1:0] o_engine_extrinsic,
    output bit_component_t [WIN_ENGINES-1:0] o_engine_history,
    input  logic           [WIN_ENGINES-1:0] i_engine_valid,
    input  ext_component_t [WIN_ENGINES-1:0] i_engine_extrinsic,
    // result sets
    input  logic           [WIN_BATCHES-1:0] i_capture,
    input  logic                             i_capture_set,
    input  logic                             i_next_write_set,
    output ext_block_t     [BRD_COLUMNS-1:0] o_back_write,
    output ext_block_t     [BRD_COLUMNS-1:0] o_front_write,
    output bit_block_t     [BRD_COLUMNS-1:0] o_sign_write,
    // stage 4 decisions of columns 3 to 7
    output logic                             o_decision_valid,
    output bit_block_t     [BRD_COLUMNS-1:0] o_decision
);

  localparam int unsigned HALF = BRD_N;
  localparam int unsigned SUM_W = LLR_W + 1;
  localparam int unsigned FRONT_H = BRD_B * (BRD_COLUMNS - WIN_FIRST_H_COLUMN);  // 80 positions

  // ===========================================================================
  // Input registers
  // ===========================================================================
  llr_block_t [BRD_COLUMNS-1:0] back_llr_r;
  ext_block_t [BRD_COLUMNS-1:0] back_extrinsic_r;
  llr_block_t [BRD_COLUMNS-1:0] front_llr_r;
  ext_block_t [BRD_COLUMNS-1:0] front_extrinsic_r;
  logic       [BRD_COLUMNS-1:0] front_history_r;

  always_ff @(posedge i_clk) begin
    if (i_beat && i_load) begin
      back_llr_r        <= i_back_llr;
      back_extrinsic_r  <= i_back_extrinsic;
      front_llr_r       <= i_front_llr;
      front_extrinsic_r <= i_front_extrinsic;
      front_history_r   <= i_front_history;
    end
  end

  // ===========================================================================
  // Batch select
  // ===========================================================================
  // The select of the batch beat reaches about 10,000 gates of the transpose,
  // so every engine and column takes a registered copy of its own, loaded a
  // beat early from the select of the next beat. The copies carry keep so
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
                batch[e][c][b] ? front_llr_r[c][BRD_B*i+WIN_BATCHES*b+e] : '0;
            o_engine_extrinsic[e][BRD_B*c+i] |=
                batch[e][c][b] ? front_extrinsic_r[c][BRD_B*i+WIN_BATCHES*b+e] : '0;
            o_engine_channel[e][HALF+BRD_B*c+i] |=
                batch[e][c][b] ? back_llr_r[c][BRD_B*(WIN_BATCHES*b+e)+i] : '0;
            o_engine_extrinsic[e][HALF+BRD_B*c+i] |=
                batch[e][c][b] ? back_extrinsic_r[c][BRD_B*(WIN_BATCHES*b+e)+i] : '0;
          end
        end
      end
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        o_engine_history[e][BRD_B*c+:BRD_B] = {BRD_B{front_history_r[c]}};
      end
    end
  end

  assign o_engine_valid = (batch[0][0] != '0);

  // ===========================================================================
  // Result sets
  // ===========================================================================
  ext_component_t [WIN_RESULT_SETS-1:0][BRD_B-1:0] result_r;
  ext_component_t [          BRD_B-1:0]            result;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
        if (i_capture[b]) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            result_r[i_capture_set][WIN_BATCHES*b+e] <= i_engine_extrinsic[e];
          end
        end
      end
    end
  end

  // The set select reaches every result bit, so each row takes a registered
  // copy of its own, loaded from the set of the next cycle.
  for (genvar r = 0; r < BRD_B; r++) begin : g_set_row
    (* keep *) logic set_r;

    always_ff @(posedge i_clk) begin
      set_r <= i_next_write_set;
    end

    assign result[r] = result_r[set_r][r];
  end

  // back words take rows, front words columns
  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned r = 0; r < BRD_B; r++) begin
        for (int unsigned j = 0; j < BRD_B; j++) begin
          o_back_write[c][BRD_B*r+j]  = result[r][HALF+BRD_B*c+j];
          o_front_write[c][BRD_B*j+r] = result[r][BRD_B*c+j];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4 decisions
  // ===========================================================================
  if (DECISIONS) begin : g_decisions
    typedef logic signed [SUM_W-1:0] sum_t;
    typedef sum_t [WIN_ENGINES-1:0][FRONT_H-1:0] sum_batch_t;

    // channel plus back extrinsic of the front positions, delayed with the batch
    sum_batch_t                        sum_nxt;
    sum_batch_t [WIN_SOFT_LATENCY-1:0] sum_r;
    logic       [WIN_SOFT_LATENCY-1:0] sum_valid_r;

    always_comb begin
      for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
        for (int unsigned p = 0; p < FRONT_H; p++) begin
          sum_nxt[e][p] = sum_t'($signed(o_engine_channel[e][BRD_B*WIN_FIRST_H_COLUMN+p])) +
              sum_t'($signed(o_engine_extrinsic[e][BRD_B*WIN_FIRST_H_COLUMN+p]));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        sum_valid_r <= '0;
      end else if (i_beat) begin
        sum_valid_r <= {sum_valid_r[WIN_SOFT_LATENCY-2:0], o_engine_valid};
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_beat) begin
        sum_r <= {sum_r[WIN_SOFT_LATENCY-2:0], sum_nxt};
      end
    end

    // decisions of batches 0 to 2 wait for the last
    logic [WIN_BATCHES-2:0][WIN_ENGINES-1:0][FRONT_H-1:0] staged_r;
    logic [WIN_ENGINES-1:0][    FRONT_H-1:0]              decided;

    always_comb begin
      for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
        for (int unsigned p = 0; p < FRONT_H; p++) begin
          logic signed [SUM_W:0] total;
          total = (SUM_W + 1)'(sum_r[WIN_SOFT_LATENCY-1][e][p]) +
              (SUM_W + 1)'($signed(i_engine_extrinsic[e][BRD_B*WIN_FIRST_H_COLUMN+p]));
          decided[e][p] = total[SUM_W];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        staged_r <= '0;
      end else if (i_beat) begin
        for (int unsigned b = 0; b < WIN_BATCHES - 1; b++) begin
          if (i_capture[b]) begin
            staged_r[b] <= decided;
          end
        end
      end
    end

    // component r = 4*b + e holds column r of each front block
    always_comb begin
      o_decision = '0;
      for (int unsigned c = WIN_FIRST_H_COLUMN; c < BRD_COLUMNS; c++) begin
        for (int unsigned b = 0; b < WIN_BATCHES; b++) begin
          for (int unsigned e = 0; e < WIN_ENGINES; e++) begin
            for (int unsigned i = 0; i < BRD_B; i++) begin
              o_decision[c][BRD_B*i+WIN_BATCHES*b+e] =
                  (b == WIN_BATCHES - 1) ?
                  decided[e][BRD_B*(c-WIN_FIRST_H_COLUMN)+i] :
                  staged_r[b][e][BRD_B*(c-WIN_FIRST_H_COLUMN)+i];
            end
          end
        end
      end
    end

    assign o_decision_valid = i_beat && i_capture[WIN_BATCHES-1];

`ifndef SYNTHESIS
    a_sums_follow_batches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> sum_valid_r[WIN_SOFT_LATENCY-1] == (i_capture != '0))
    else $error("yf_brd_win_soft: decision sums off the engine latency");
`endif
  end else begin : g_no_decisions
    logic unused_flush;
    assign unused_flush     = i_flush;
    assign o_decision_valid = 1'b0;
    assign o_decision       = '0;
  end

  // channel signs of the front blocks, written to G from the input registers
  always_comb begin
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      for (int unsigned p = 0; p < WIN_BLOCK; p++) begin
        o_sign_write[c][p] = front_llr_r[c][p][LLR_W-1];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_batch_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_next_batch))
  else $error("yf_brd_win_soft: two batches in one beat");

  // every copy of the select holds the same batch
  a_batch_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch == {(WIN_ENGINES * BRD_COLUMNS) {batch[0][0]}})
  else $error("yf_brd_win_soft: copies of the batch select differ");

  // every result arrives exactly the engine latency after its batch
  for (genvar e = 0; e < WIN_ENGINES; e++) begin : g_round_trip
    a_result_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> i_engine_valid[e] == (i_capture != '0))
    else $error("yf_brd_win_soft: engine %0d result off the %0d-beat latency", e, WIN_SOFT_LATENCY);
  end
`endif

endmodule
