// =============================================================================
// yf_brd_win_banks.sv : window banks and read requests of one lane
// =============================================================================

module yf_brd_win_banks
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  win_time_t                                         i_time,
    input  win_pos_t                                          i_pos,
    input  llr_block_t [    BRD_COLUMNS-1:0]                  i_arrival_row,
    // result words
    input  ext_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] i_soft_back,
    input  ext_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] i_soft_front,
    input  bit_block_t [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] i_soft_sign,
    input  bit_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] i_hard_back,
    input  bit_block_t [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] i_hard_front,
    input  bit_block_t [    BRD_COLUMNS-1:0]                  i_stage4_sign,
    // read data
    output llr_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] o_llr,
    output ext_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] o_back_ext,
    output ext_block_t [    BRD_COLUMNS-1:0]                  o_front_ext,
    output bit_block_t [    BRD_COLUMNS-1:0][   WIN_PAIR-1:0] o_hard,
    output bit_block_t [    BRD_COLUMNS-1:0]                  o_sign
);

  localparam int unsigned S1 = 0;
  localparam int unsigned S2 = 1;
  localparam int unsigned S3 = 2;
  localparam int unsigned S4 = 3;

  logic beat;
  logic [WIN_SLOT_BEATS-1:0] phase;

  assign beat  = i_time.beat;
  assign phase = i_time.phase;

  // flush, parity and the H positions serve the lane only
  logic unused_time;
  logic unused_pos;
  assign unused_time = i_time.flush ^ i_time.parity;
  assign unused_pos  = ^{i_pos.decision_read, i_pos.decision_write};

  // ===========================================================================
  // Read requests
  // ===========================================================================
  function automatic logic reads(logic [WIN_STAGES-1:0] active, int unsigned stage,
                                 logic [WIN_SLOT_BEATS-1:0] phase_now, logic history);
    return active[stage-1] && phase_now[read_beat(stage)] && !history;
  endfunction

  function automatic logic writes(logic [WIN_SLOT_BEATS-1:0] phase_now, logic [2:0] write_beat,
                                  logic history);
    return phase_now[write_beat] && !history;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar c = 0; c < BRD_COLUMNS; c++) begin : g_column
    localparam bit LOW = (c < WIN_FIRST_H_COLUMN);

    for (genvar k = 0; k < WIN_PAIR; k++) begin : g_pair
      // L: stage 1 to 3 front, stage 2 to 4 back, arrival
      localparam int unsigned LLR_PORTS = 7;
      logic       [LLR_PORTS-1:0]                            llr_request;
      logic       [LLR_PORTS-1:0][$clog2(WIN_LLR_DEPTH)-1:0] llr_addr;
      llr_block_t [LLR_PORTS-1:0]                            llr_data;

      assign llr_request = {
        writes(phase, 3'(WIN_ARRIVAL_BEAT), i_pos.arrival.history) && i_pos.arrival.bank == k,
        LOW && reads(
            i_time.active, 4, phase, i_pos.back_llr[S4].history
        ) && i_pos.back_llr[S4].bank == k,
        reads(
            i_time.active, 3, phase, i_pos.front_llr[S3][c].history
        ) && i_pos.front_llr[S3][c].bank == k,
        reads(i_time.active, 3, phase, i_pos.back_llr[S3].history) && i_pos.back_llr[S3].bank == k,
        reads(
            i_time.active, 2, phase, i_pos.front_llr[S2][c].history
        ) && i_pos.front_llr[S2][c].bank == k,
        reads(i_time.active, 2, phase, i_pos.back_llr[S2].history) && i_pos.back_llr[S2].bank == k,
        reads(
            i_time.active, 1, phase, i_pos.front_llr[S1][c].history
        ) && i_pos.front_llr[S1][c].bank == k
      };
      assign llr_addr = {
        $clog2(WIN_LLR_DEPTH)'(i_pos.arrival.addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.back_llr[S4].addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.front_llr[S3][c].addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.back_llr[S3].addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.front_llr[S2][c].addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.back_llr[S2].addr),
        $clog2(WIN_LLR_DEPTH)'(i_pos.front_llr[S1][c].addr)
      };
      assign llr_data = {i_arrival_row[c], {(LLR_PORTS - 1) {llr_block_t'('0)}}};

      yf_brd_win_bank #(
          .WIDTH      ($bits(llr_block_t)),
          .DEPTH      (WIN_LLR_DEPTH),
          .PORTS      (LLR_PORTS),
          .WRITE_PORTS(7'b100_0000)
      ) u_llr (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (llr_request),
          .i_addr      (llr_addr),
          .i_write_data(llr_data),
          .o_read_data (o_llr[c][k])
      );

      // BE: stage 1 to 3 front and stage 4 reads, stage 1 to 3 back writes
      localparam int unsigned BE_PORTS = 7;
      logic       [BE_PORTS-1:0]                             be_request;
      logic       [BE_PORTS-1:0][$clog2(WIN_BACK_DEPTH)-1:0] be_addr;
      ext_block_t [BE_PORTS-1:0]                             be_data;

      assign be_request = {
        writes(phase, 3, i_pos.be_write[S3].history) && i_pos.be_write[S3].bank == k,
        writes(phase, 2, i_pos.be_write[S2].history) && i_pos.be_write[S2].bank == k,
        writes(phase, 1, i_pos.be_write[S1].history) && i_pos.be_write[S1].bank == k,
        LOW && reads(i_time.active, 4, phase, i_pos.back_be.history) && i_pos.back_be.bank == k,
        reads(
            i_time.active, 3, phase, i_pos.front_be[S3][c].history
        ) && i_pos.front_be[S3][c].bank == k,
        reads(
            i_time.active, 2, phase, i_pos.front_be[S2][c].history
        ) && i_pos.front_be[S2][c].bank == k,
        reads(
            i_time.active, 1, phase, i_pos.front_be[S1][c].history
        ) && i_pos.front_be[S1][c].bank == k
      };
      assign be_addr = {
        $clog2(WIN_BACK_DEPTH)'(i_pos.be_write[S3].addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.be_write[S2].addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.be_write[S1].addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.back_be.addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.front_be[S3][c].addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.front_be[S2][c].addr),
        $clog2(WIN_BACK_DEPTH)'(i_pos.front_be[S1][c].addr)
      };
      assign be_data = {
        i_soft_back[S3][c],
        i_soft_back[S2][c],
        i_soft_back[S1][c],
        {(BE_PORTS - 3) {ext_block_t'('0)}}
      };

      yf_brd_win_bank #(
          .WIDTH      ($bits(ext_block_t)),
          .DEPTH      (WIN_BACK_DEPTH),
          .PORTS      (BE_PORTS),
          .WRITE_PORTS(7'b111_0000)
      ) u_back_ext (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (be_request),
          .i_addr      (be_addr),
          .i_write_data(be_data),
          .o_read_data (o_back_ext[c][k])
      );

      // D: stage 4 front, stage 5 back and front and egress reads, four writes
      localparam int unsigned HD_PORTS = 8;
      logic       [HD_PORTS-1:0]                             hd_request;
      logic       [HD_PORTS-1:0][$clog2(WIN_HARD_DEPTH)-1:0] hd_addr;
      bit_block_t [HD_PORTS-1:0]                             hd_data;

      assign hd_request = {
        writes(phase, 3, i_pos.hard_back_write5.history) && i_pos.hard_back_write5.bank == k,
        writes(
            phase, 2, i_pos.hard_front_write5[c].history
        ) && i_pos.hard_front_write5[c].bank == k,
        writes(phase, 2, i_pos.hard_back_write4.history) && i_pos.hard_back_write4.bank == k,
        writes(
            phase, 0, i_pos.hard_front_write4[c].history
        ) && i_pos.hard_front_write4[c].bank == k,
        phase[WIN_EGRESS_BEAT] && !i_pos.egress_hard.history && i_pos.egress_hard.bank == k,
        reads(
            i_time.active, 5, phase, i_pos.front_hard[1][c].history
        ) && i_pos.front_hard[1][c].bank == k,
        reads(i_time.active, 5, phase, i_pos.back_hard.history) && i_pos.back_hard.bank == k,
        reads(
            i_time.active, 4, phase, i_pos.front_hard[0][c].history
        ) && i_pos.front_hard[0][c].bank == k
      };
      assign hd_addr = {
        $clog2(WIN_HARD_DEPTH)'(i_pos.hard_back_write5.addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.hard_front_write5[c].addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.hard_back_write4.addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.hard_front_write4[c].addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.egress_hard.addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.front_hard[1][c].addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.back_hard.addr),
        $clog2(WIN_HARD_DEPTH)'(i_pos.front_hard[0][c].addr)
      };
      assign hd_data = {
        i_hard_back[1][c],
        i_hard_front[1][c],
        i_hard_back[0][c],
        i_hard_front[0][c],
        {(HD_PORTS - 4) {bit_block_t'('0)}}
      };

      yf_brd_win_bank #(
          .WIDTH      ($bits(bit_block_t)),
          .DEPTH      (WIN_HARD_DEPTH),
          .PORTS      (HD_PORTS),
          .WRITE_PORTS(8'b1111_0000)
      ) u_hard (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_beat      (beat),
          .i_request   (hd_request),
          .i_addr      (hd_addr),
          .i_write_data(hd_data),
          .o_read_data (o_hard[c][k])
      );
    end

    // FE: stage 2 to 4 back reads, stage 1 and 2 front writes
    localparam int unsigned FE_PORTS = 5;
    localparam int unsigned FE1_BEAT = LOW ? 1 : 0;
    logic       [FE_PORTS-1:0]                              fe_request;
    logic       [FE_PORTS-1:0][$clog2(WIN_FRONT_DEPTH)-1:0] fe_addr;
    ext_block_t [FE_PORTS-1:0]                              fe_data;

    assign fe_request = {
      (c != WIN_BYPASS_COLUMN) && writes(phase, 3, i_pos.fe_write[S2][c].history),
      writes(phase, 3'(FE1_BEAT), i_pos.fe_write[S1][c].history),
      LOW && reads(i_time.active, 4, phase, i_pos.back_fe[S4].history),
      (c != WIN_BYPASS_COLUMN) && reads(i_time.active, 3, phase, i_pos.back_fe[S3].history),
      !LOW && reads(i_time.active, 2, phase, i_pos.back_fe[S2].history)
    };
    assign fe_addr = {
      $clog2(WIN_FRONT_DEPTH)'(i_pos.fe_write[S2][c].addr),
      $clog2(WIN_FRONT_DEPTH)'(i_pos.fe_write[S1][c].addr),
      $clog2(WIN_FRONT_DEPTH)'(i_pos.back_fe[S4].addr),
      $clog2(WIN_FRONT_DEPTH)'(i_pos.back_fe[S3].addr),
      $clog2(WIN_FRONT_DEPTH)'(i_pos.back_fe[S2].addr)
    };
    assign fe_data = {
      i_soft_front[S2][c], i_soft_front[S1][c], {(FE_PORTS - 2) {ext_block_t'('0)}}
    };

    yf_brd_win_bank #(
        .WIDTH      ($bits(ext_block_t)),
        .DEPTH      (WIN_FRONT_DEPTH),
        .PORTS      (FE_PORTS),
        .WRITE_PORTS(5'b11_000)
    ) u_front_ext (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_beat      (beat),
        .i_request   (fe_request),
        .i_addr      (fe_addr),
        .i_write_data(fe_data),
        .o_read_data (o_front_ext[c])
    );

    // G: stage 3 front or stage 4 back writes, egress read
    localparam int unsigned G_PORTS = 2;
    logic       [G_PORTS-1:0]                             g_request;
    logic       [G_PORTS-1:0][$clog2(WIN_SIGN_DEPTH)-1:0] g_addr;
    bit_block_t [G_PORTS-1:0]                             g_data;

    assign g_request = {
      LOW ? writes(
          phase, 0, i_pos.sign_back_write4.history
      ) : writes(
          phase, 0, i_pos.sign_front_write[c].history
      ),
      phase[WIN_EGRESS_BEAT] && !i_pos.egress_sign.history
    };
    assign g_addr = {
      LOW ? $clog2(
          WIN_SIGN_DEPTH
      )'(i_pos.sign_back_write4.addr) : $clog2(
          WIN_SIGN_DEPTH
      )'(i_pos.sign_front_write[c].addr),
      $clog2(WIN_SIGN_DEPTH)'(i_pos.egress_sign.addr)
    };
    assign g_data = {LOW ? i_stage4_sign[c] : i_soft_sign[S3][c], bit_block_t'('0)};

    yf_brd_win_bank #(
        .WIDTH      ($bits(bit_block_t)),
        .DEPTH      (WIN_SIGN_DEPTH),
        .PORTS      (G_PORTS),
        .WRITE_PORTS(2'b10)
    ) u_sign (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_beat      (beat),
        .i_request   (g_request),
        .i_addr      (g_addr),
        .i_write_data(g_data),
        .o_read_data (o_sign[c])
    );
  end


endmodule
