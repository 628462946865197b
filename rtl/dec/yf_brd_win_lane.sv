// =============================================================================
// yf_brd_win_lane.sv : banks, operand selects and stages of one lane
// =============================================================================

module yf_brd_win_lane
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
#(
    localparam int unsigned SUMS          = 4,
    localparam int unsigned SUM_COUNT_W   = $clog2(BRD_B * BRD_N / SUMS + 1),
    localparam int unsigned CHECK_COUNT_W = $clog2(BRD_B + 1)
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  win_ctrl_t                                             i_ctrl,
    input  logic           [BRD_LANE_BEAT_W-1:0][      LLR_W-1:0] i_llr,
    // soft engines
    output logic           [    SOFT_STAGES-1:0]                  o_soft_valid,
    output llr_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_channel,
    output ext_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_extrinsic,
    output bit_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] o_soft_history,
    input  logic           [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_valid,
    input  ext_component_t [    SOFT_STAGES-1:0][WIN_ENGINES-1:0] i_soft_extrinsic,
    // hard word decoders
    output logic           [WIN_HARD_STAGES-1:0]                  o_hard_valid,
    output bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] o_hard_word,
    input  logic           [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_valid,
    input  bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_word,
    input  bit_component_t [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_mask,
    input  logic           [WIN_HARD_STAGES-1:0][WIN_ENGINES-1:0] i_hard_fail,
    // row hand-over
    output logic           [ BRD_ROW_INFO_W-1:0]                  o_info,
    output logic                                                  o_flag,
    output logic                                                  o_check_fail,
    output logic           [  CHECK_COUNT_W-1:0]                  o_check_count,
    output logic           [           SUMS-1:0][SUM_COUNT_W-1:0] o_ones,
    output logic           [           SUMS-1:0][SUM_COUNT_W-1:0] o_zeros
);

  localparam int unsigned SOFT_DEPTH = WIN_SOFT_ROWS / WIN_CLASSES;
  localparam int unsigned HARD_DEPTH = WIN_HARD_ROWS / WIN_CLASSES;
  localparam int unsigned SOFT_ADDR_W = $clog2(SOFT_DEPTH);
  localparam int unsigned HARD_ADDR_W = $clog2(HARD_DEPTH);
  localparam int unsigned FINAL_ADDR_W = $clog2(WIN_FINAL_ROWS);

  // stage indices
  localparam int unsigned S1 = 0;
  localparam int unsigned S2 = 1;
  localparam int unsigned S3 = 2;
  localparam int unsigned S4 = 3;
  localparam int unsigned S5 = 4;

  localparam llr_block_t HISTORY_BLOCK = {WIN_BLOCK{HISTORY_LLR}};

  logic beat;
  assign beat = i_ctrl.beat;

  // ===========================================================================
  // Arrival
  // ===========================================================================
  llr_block_t [BRD_COLUMNS-1:0] arrival_row;

  yf_brd_win_arrival u_arrival (
      .i_clk          (i_clk),
      .i_beat         (beat),
      .i_llr          (i_llr),
      .i_fill         (i_ctrl.fill),
      .i_buffer       (i_ctrl.buffer),
      .i_chunk_current(i_ctrl.chunk_current),
      .i_chunk_next   (i_ctrl.chunk_next),
      .i_load         (i_ctrl.slot_event[WIN_READ_BEAT]),
      .o_row          (arrival_row)
  );

  // ===========================================================================
  // Operand selects
  // ===========================================================================
  // The counters move on at the end of a slot while the last batch can still
  // be in flight, so each stage keeps its bank classes from the read beat.
  logic [WIN_STAGES-1:0][WIN_CLASSES-1:0]                  back_sel_r;
  logic [WIN_STAGES-1:0][BRD_COLUMNS-1:0][WIN_CLASSES-1:0] front_sel_r;
  logic [WIN_STAGES-1:0][BRD_COLUMNS-1:0]                  front_history_r;

  always_ff @(posedge i_clk) begin
    if (beat && i_ctrl.slot_event[WIN_READ_BEAT]) begin
      for (int unsigned t = 0; t < WIN_STAGES; t++) begin
        back_sel_r[t] <= i_ctrl.read_back[t].class_sel;
        for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
          front_sel_r[t][c]     <= i_ctrl.read_front[t][c].class_sel;
          front_history_r[t][c] <= i_ctrl.read_front[t][c].history;
        end
      end
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic [     WIN_STAGES-1:0]                  back_read;
  logic [     WIN_STAGES-1:0][BRD_COLUMNS-1:0] front_read;
  logic [    SOFT_STAGES-1:0]                  soft_back_write;
  logic [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_front_write;
  logic [WIN_HARD_STAGES-1:0]                  hard_back_write;
  logic [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] hard_front_write;
  logic                                        arrival_write;
  logic                                        egress_read;

  yf_brd_win_requests u_requests (
      .i_ctrl            (i_ctrl),
      .o_back_read       (back_read),
      .o_front_read      (front_read),
      .o_soft_back_write (soft_back_write),
      .o_soft_front_write(soft_front_write),
      .o_hard_back_write (hard_back_write),
      .o_hard_front_write(hard_front_write),
      .o_arrival_write   (arrival_write),
      .o_egress_read     (egress_read)
  );

  // ===========================================================================
  // Soft stage and hard stage write words
  // ===========================================================================
  ext_block_t  [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_back_word;
  ext_block_t  [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] soft_front_word;
  hard_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] hard_back_word;
  hard_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] hard_front_word;

  // ===========================================================================
  // Banks
  // ===========================================================================
  llr_block_t  [    BRD_COLUMNS-1:0][WIN_CLASSES-1:0] llr_q;
  ext_block_t  [    BRD_COLUMNS-1:0][WIN_CLASSES-1:0] back_ext_q;
  ext_block_t  [    BRD_COLUMNS-1:0][WIN_CLASSES-1:0] front_ext_q;
  hard_block_t [    BRD_COLUMNS-1:0][WIN_CLASSES-1:0] hard_q;
  hard_block_t [    BRD_COLUMNS-1:0]                  final_q;

  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
    for (genvar k = 0; k < WIN_CLASSES; k++) begin : g_class
      // LLR: stage 1-3 front, stage 2-4 back, arrival write
      localparam int unsigned LLR_PORTS = 7;
      logic       [LLR_PORTS-1:0]                  llr_request;
      logic       [LLR_PORTS-1:0][SOFT_ADDR_W-1:0] llr_addr;
      llr_block_t [LLR_PORTS-1:0]                  llr_data;

      assign llr_request = {
        arrival_write && i_ctrl.read_back[S1].class_sel[k],
        back_read[S4] && i_ctrl.read_back[S4].class_sel[k],
        front_read[S3][c] && i_ctrl.read_front[S3][c].class_sel[k],
        back_read[S3] && i_ctrl.read_back[S3].class_sel[k],
        front_read[S2][c] && i_ctrl.read_front[S2][c].class_sel[k],
        back_read[S2] && i_ctrl.read_back[S2].class_sel[k],
        front_read[S1][c] && i_ctrl.read_front[S1][c].class_sel[k]
      };
      assign llr_addr = {
        SOFT_ADDR_W'(i_ctrl.read_back[S1].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S4].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S3][c].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S3].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S2][c].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S2].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S1][c].addr)
      };
      always_comb begin
        for (int unsigned p = 0; p < LLR_PORTS; p++) begin
          llr_data[p] = '0;
        end
        llr_data[LLR_PORTS-1] = arrival_row[c];
      end

      yf_brd_win_bank #(
          .WIDTH      ($bits(llr_block_t)),
          .DEPTH      (SOFT_DEPTH),
          .PORTS      (LLR_PORTS),
          .WRITE_PORTS(7'b100_0000)
      ) u_llr (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (llr_request),
          .i_addr      (llr_addr),
          .i_write_data(llr_data),
          .o_read_data (llr_q[c][k])
      );

      // BE: stage 1-3 front, stage 4 back, stage 1-3 back writes
      localparam int unsigned BE_PORTS = 7;
      logic       [BE_PORTS-1:0]                  be_request;
      logic       [BE_PORTS-1:0][SOFT_ADDR_W-1:0] be_addr;
      ext_block_t [BE_PORTS-1:0]                  be_data;

      assign be_request = {
        soft_back_write[S3] && i_ctrl.soft_back[S3].class_sel[k],
        soft_back_write[S2] && i_ctrl.soft_back[S2].class_sel[k],
        soft_back_write[S1] && i_ctrl.soft_back[S1].class_sel[k],
        back_read[S4] && i_ctrl.read_back[S4].class_sel[k],
        front_read[S3][c] && i_ctrl.read_front[S3][c].class_sel[k],
        front_read[S2][c] && i_ctrl.read_front[S2][c].class_sel[k],
        front_read[S1][c] && i_ctrl.read_front[S1][c].class_sel[k]
      };
      assign be_addr = {
        SOFT_ADDR_W'(i_ctrl.soft_back[S3].addr),
        SOFT_ADDR_W'(i_ctrl.soft_back[S2].addr),
        SOFT_ADDR_W'(i_ctrl.soft_back[S1].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S4].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S3][c].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S2][c].addr),
        SOFT_ADDR_W'(i_ctrl.read_front[S1][c].addr)
      };
      always_comb begin
        for (int unsigned p = 0; p < 7; p++) begin
          be_data[p] = '0;
        end
        be_data[6] = soft_back_word[S3][c];
        be_data[5] = soft_back_word[S2][c];
        be_data[4] = soft_back_word[S1][c];
      end

      yf_brd_win_bank #(
          .WIDTH      ($bits(ext_block_t)),
          .DEPTH      (SOFT_DEPTH),
          .PORTS      (BE_PORTS),
          .WRITE_PORTS(7'b111_0000)
      ) u_back_ext (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (be_request),
          .i_addr      (be_addr),
          .i_write_data(be_data),
          .o_read_data (back_ext_q[c][k])
      );

      // FE: stage 2-4 back, stage 1-3 front writes
      localparam int unsigned FE_PORTS = 6;
      logic       [FE_PORTS-1:0]                  fe_request;
      logic       [FE_PORTS-1:0][SOFT_ADDR_W-1:0] fe_addr;
      ext_block_t [FE_PORTS-1:0]                  fe_data;

      assign fe_request = {
        soft_front_write[S3][c] && i_ctrl.soft_front[S3][c].class_sel[k],
        soft_front_write[S2][c] && i_ctrl.soft_front[S2][c].class_sel[k],
        soft_front_write[S1][c] && i_ctrl.soft_front[S1][c].class_sel[k],
        back_read[S4] && i_ctrl.read_back[S4].class_sel[k],
        back_read[S3] && i_ctrl.read_back[S3].class_sel[k],
        back_read[S2] && (c >= WIN_FIRST_FE_COLUMN) && i_ctrl.read_back[S2].class_sel[k]
      };
      assign fe_addr = {
        SOFT_ADDR_W'(i_ctrl.soft_front[S3][c].addr),
        SOFT_ADDR_W'(i_ctrl.soft_front[S2][c].addr),
        SOFT_ADDR_W'(i_ctrl.soft_front[S1][c].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S4].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S3].addr),
        SOFT_ADDR_W'(i_ctrl.read_back[S2].addr)
      };
      always_comb begin
        for (int unsigned p = 0; p < 6; p++) begin
          fe_data[p] = '0;
        end
        fe_data[5] = soft_front_word[S3][c];
        fe_data[4] = soft_front_word[S2][c];
        fe_data[3] = soft_front_word[S1][c];
      end

      yf_brd_win_bank #(
          .WIDTH      ($bits(ext_block_t)),
          .DEPTH      (SOFT_DEPTH),
          .PORTS      (FE_PORTS),
          .WRITE_PORTS(6'b11_1000)
      ) u_front_ext (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (fe_request),
          .i_addr      (fe_addr),
          .i_write_data(fe_data),
          .o_read_data (front_ext_q[c][k])
      );

      // HD: stage 4 front, stage 5 back and front, stage 4 back and front and stage 5 back writes
      localparam int unsigned HD_PORTS = 6;
      logic        [HD_PORTS-1:0]                  hd_request;
      logic        [HD_PORTS-1:0][HARD_ADDR_W-1:0] hd_addr;
      hard_block_t [HD_PORTS-1:0]                  hd_data;

      assign hd_request = {
        hard_back_write[1] && i_ctrl.hard_back[1].class_sel[k],
        hard_front_write[0][c] && i_ctrl.hard_front[0][c].class_sel[k],
        hard_back_write[0] && i_ctrl.hard_back[0].class_sel[k],
        front_read[S5][c] && i_ctrl.read_front[S5][c].class_sel[k],
        back_read[S5] && i_ctrl.read_back[S5].class_sel[k],
        front_read[S4][c] && i_ctrl.read_front[S4][c].class_sel[k]
      };
      assign hd_addr = {
        HARD_ADDR_W'(i_ctrl.hard_back[1].addr),
        HARD_ADDR_W'(i_ctrl.hard_front[0][c].addr),
        HARD_ADDR_W'(i_ctrl.hard_back[0].addr),
        HARD_ADDR_W'(i_ctrl.read_front[S5][c].addr),
        HARD_ADDR_W'(i_ctrl.read_back[S5].addr),
        HARD_ADDR_W'(i_ctrl.read_front[S4][c].addr)
      };
      always_comb begin
        for (int unsigned p = 0; p < 6; p++) begin
          hd_data[p] = '0;
        end
        hd_data[5] = hard_back_word[1][c];
        hd_data[4] = hard_front_word[0][c];
        hd_data[3] = hard_back_word[0][c];
      end

      yf_brd_win_bank #(
          .WIDTH      ($bits(hard_block_t)),
          .DEPTH      (HARD_DEPTH),
          .PORTS      (HD_PORTS),
          .WRITE_PORTS(6'b11_1000)
      ) u_hard (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (hd_request),
          .i_addr      (hd_addr),
          .i_write_data(hd_data),
          .o_read_data (hard_q[c][k])
      );
    end

    // FIN: egress read, stage 5 front write
    logic        [1:0]                   fin_request;
    logic        [1:0][FINAL_ADDR_W-1:0] fin_addr;
    hard_block_t [1:0]                   fin_data;

    assign fin_request = {hard_front_write[1][c], egress_read};
    assign fin_addr = {
      FINAL_ADDR_W'(i_ctrl.hard_front[1][c].addr), FINAL_ADDR_W'(i_ctrl.egress.addr)
    };
    always_comb begin
      fin_data    = '0;
      fin_data[1] = hard_front_word[1][c];
    end

    yf_brd_win_bank #(
        .WIDTH      ($bits(hard_block_t)),
        .DEPTH      (WIN_FINAL_ROWS),
        .PORTS      (2),
        .WRITE_PORTS(2'b10)
    ) u_final (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_beat      (beat),
        .i_request   (fin_request),
        .i_addr      (fin_addr),
        .i_write_data(fin_data),
        .o_read_data (final_q[c])
    );
  end

  // ===========================================================================
  // Operand data
  // ===========================================================================
  // One-hot AND-OR from the macro outputs; history blocks force constants.
  llr_block_t  [WIN_STAGES-1:0][BRD_COLUMNS-1:0] back_llr;
  ext_block_t  [WIN_STAGES-1:0][BRD_COLUMNS-1:0] back_fe;
  ext_block_t  [WIN_STAGES-1:0][BRD_COLUMNS-1:0] back_be;
  hard_block_t [WIN_STAGES-1:0][BRD_COLUMNS-1:0] back_hard;
  llr_block_t  [WIN_STAGES-1:0][BRD_COLUMNS-1:0] front_llr;
  ext_block_t  [WIN_STAGES-1:0][BRD_COLUMNS-1:0] front_be;
  hard_block_t [WIN_STAGES-1:0][BRD_COLUMNS-1:0] front_hard;

  always_comb begin
    for (int unsigned t = 0; t < WIN_STAGES; t++) begin
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        back_llr[t][c]   = '0;
        back_fe[t][c]    = '0;
        back_be[t][c]    = '0;
        back_hard[t][c]  = '0;
        front_llr[t][c]  = '0;
        front_be[t][c]   = '0;
        front_hard[t][c] = '0;
        for (int unsigned k = 0; k < WIN_CLASSES; k++) begin
          back_llr[t][c] |= back_sel_r[t][k] ? llr_q[c][k] : '0;
          back_fe[t][c] |= back_sel_r[t][k] ? front_ext_q[c][k] : '0;
          back_be[t][c] |= back_sel_r[t][k] ? back_ext_q[c][k] : '0;
          back_hard[t][c] |= back_sel_r[t][k] ? hard_q[c][k] : '0;
          if (!front_history_r[t][c]) begin
            front_llr[t][c] |= front_sel_r[t][c][k] ? llr_q[c][k] : '0;
            front_be[t][c] |= front_sel_r[t][c][k] ? back_ext_q[c][k] : '0;
            front_hard[t][c] |= front_sel_r[t][c][k] ? hard_q[c][k] : '0;
          end
        end
        if (front_history_r[t][c]) begin
          front_llr[t][c] = HISTORY_BLOCK;
        end
      end
    end

    // stage 1 back reads the arrival row, and reads without a visible write give zero
    back_llr[S1] = arrival_row;
    for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
      back_fe[S1][c] = '0;
      if (c < WIN_FIRST_FE_COLUMN) begin
        back_fe[S2][c] = '0;
      end
    end
  end

  // ===========================================================================
  // Soft stages
  // ===========================================================================
  for (genvar t = 0; t < SOFT_STAGES; t++) begin : g_soft
    yf_brd_win_soft u_stage (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_beat            (beat),
        .i_batch           (i_ctrl.stage_event[t][WIN_READ_BEAT+WIN_BATCHES:WIN_READ_BEAT+1]),
        .i_capture         (i_ctrl.stage_event[t][WIN_SOFT_CAPTURE+WIN_BATCHES-1:WIN_SOFT_CAPTURE]),
        .i_back_llr        (back_llr[t]),
        .i_back_extrinsic  (back_fe[t]),
        .i_front_llr       (front_llr[t]),
        .i_front_extrinsic (front_be[t]),
        .i_front_history   (front_history_r[t]),
        .o_engine_valid    (o_soft_valid[t]),
        .o_engine_channel  (o_soft_channel[t]),
        .o_engine_extrinsic(o_soft_extrinsic[t]),
        .o_engine_history  (o_soft_history[t]),
        .i_engine_valid    (i_soft_valid[t]),
        .i_engine_extrinsic(i_soft_extrinsic[t]),
        .o_back_write      (soft_back_word[t]),
        .o_front_write     (soft_front_word[t])
    );
  end

  // ===========================================================================
  // Stage 4 conversion
  // ===========================================================================
  hard_block_t [BRD_COLUMNS-1:0] converted;

  yf_brd_win_convert u_convert (
      .i_llr      (back_llr[S4]),
      .i_back_ext (back_be[S4]),
      .i_front_ext(back_fe[S4]),
      .o_block    (converted)
  );

  // ===========================================================================
  // Hard stages
  // ===========================================================================
  hard_block_t merge_back_r;
  hard_block_t merge_front_r;
  logic [WIN_HARD_STAGES-1:0] hard_fail;

  yf_brd_win_hard #(
      .MERGE_FRONT (1'b1),
      .MERGE_COLUMN(0)
  ) u_stage4 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat        (beat),
      .i_batch       (i_ctrl.stage_event[S4][WIN_READ_BEAT+WIN_BATCHES:WIN_READ_BEAT+1]),
      .i_sign_hold   (i_ctrl.stage_event[S4][WIN_SIGN_BEAT]),
      .i_capture     (i_ctrl.stage_event[S4][WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE]),
      .i_back        (converted),
      .i_front       (front_hard[S4]),
      .i_merge       (merge_back_r),
      .o_engine_valid(o_hard_valid[0]),
      .o_engine_word (o_hard_word[0]),
      .i_engine_valid(i_hard_valid[0]),
      .i_engine_word (i_hard_word[0]),
      .i_engine_mask (i_hard_mask[0]),
      .i_engine_fail (i_hard_fail[0]),
      .o_back_write  (hard_back_word[0]),
      .o_front_write (hard_front_word[0]),
      .o_fail        (hard_fail[0])
  );

  yf_brd_win_hard #(
      .MERGE_FRONT (1'b0),
      .MERGE_COLUMN(1)
  ) u_stage5 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat        (beat),
      .i_batch       (i_ctrl.stage_event[S5][WIN_READ_BEAT+WIN_BATCHES:WIN_READ_BEAT+1]),
      .i_sign_hold   (i_ctrl.stage_event[S5][WIN_SIGN_BEAT]),
      .i_capture     (i_ctrl.stage_event[S5][WIN_HARD_CAPTURE+WIN_BATCHES-1:WIN_HARD_CAPTURE]),
      .i_back        (back_hard[S5]),
      .i_front       (front_hard[S5]),
      .i_merge       (merge_front_r),
      .o_engine_valid(o_hard_valid[1]),
      .o_engine_word (o_hard_word[1]),
      .i_engine_valid(i_hard_valid[1]),
      .i_engine_word (i_hard_word[1]),
      .i_engine_mask (i_hard_mask[1]),
      .i_engine_fail (i_hard_fail[1]),
      .o_back_write  (hard_back_word[1]),
      .o_front_write (hard_front_word[1]),
      .o_fail        (hard_fail[1])
  );

  // merge registers: stage 5 back column 0 and stage 4 front column 1 writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.flush) begin
      merge_back_r  <= '0;
      merge_front_r <= '0;
    end else if (beat) begin
      if (hard_back_write[1]) begin
        merge_back_r <= hard_back_word[1][0];
      end
      if (i_ctrl.stage_event[S4][WIN_HARD_ROUND_TRIP]) begin
        merge_front_r <= hard_front_word[0][1];
      end
    end
  end

  // stage 4 failures change nothing
  logic unused_stage4_fail;
  assign unused_stage4_fail = hard_fail[0];

  // ===========================================================================
  // Flags, final check and counts
  // ===========================================================================
  yf_brd_win_final u_final (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (beat),
      .i_clear      (i_ctrl.flush),
      .i_flag_shift (i_ctrl.slot_event[WIN_EGRESS_BEAT]),
      .i_flag_set   (hard_back_write[1] && hard_fail[1]),
      .i_check      (i_ctrl.egress_event[1]),
      .i_sum        (i_ctrl.egress_event[2]),
      .i_final      (final_q),
      .o_info       (o_info),
      .o_flag       (o_flag),
      .o_check_fail (o_check_fail),
      .o_check_count(o_check_count),
      .o_ones       (o_ones),
      .o_zeros      (o_zeros)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // writes never reach a history row
  a_soft_write_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> ((soft_back_write & {i_ctrl.soft_back[S3].history, i_ctrl.soft_back[S2].history,
                                   i_ctrl.soft_back[S1].history}) == '0))
  else $error("yf_brd_win_lane: soft write to a history row");

  a_hard_write_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> ((hard_back_write & {i_ctrl.hard_back[1].history, i_ctrl.hard_back[0].history}) == '0))
  else $error("yf_brd_win_lane: hard write to a history row");

  a_egress_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat && egress_read |-> !i_ctrl.egress.history)
  else $error("yf_brd_win_lane: egress read of a history row");

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_ctrl.flush
  ) |-> merge_back_r == '0 && merge_front_r == '0)
  else $error("yf_brd_win_lane: merge registers left after flush");
`endif

endmodule
