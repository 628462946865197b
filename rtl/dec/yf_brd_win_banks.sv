// =============================================================================
// yf_brd_win_banks.sv : window banks and read requests of one lane
// =============================================================================

module yf_brd_win_banks
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  win_next_t                                         i_next,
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

  // Every request is that of the next cycle, and the registers at the macros
  // hold it for the cycle itself.
  logic                          beat;
  logic     [WIN_SLOT_BEATS-1:0] phase;
  logic     [    WIN_STAGES-1:0] active;
  win_pos_t                      pos;

  assign beat   = i_next.beat;
  assign phase  = i_next.phase;
  assign active = i_next.active;
  assign pos    = i_next.pos;

  // the H positions serve the lane only
  logic unused_pos;
  assign unused_pos = ^{pos.decision_read, pos.decision_write};

  // ===========================================================================
  // Read requests
  // ===========================================================================
  function automatic logic reads(logic [WIN_STAGES-1:0] active_now, int unsigned stage,
                                 logic [WIN_SLOT_BEATS-1:0] phase_now, logic history);
    return active_now[stage-1] && phase_now[read_beat(stage)] && !history;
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
        writes(phase, 3'(WIN_ARRIVAL_BEAT), pos.arrival.history) && pos.arrival.bank == k,
        LOW && reads(active, 4, phase, pos.back_llr[S4].history) && pos.back_llr[S4].bank == k,
        reads(active, 3, phase, pos.front_llr[S3][c].history) && pos.front_llr[S3][c].bank == k,
        reads(active, 3, phase, pos.back_llr[S3].history) && pos.back_llr[S3].bank == k,
        reads(active, 2, phase, pos.front_llr[S2][c].history) && pos.front_llr[S2][c].bank == k,
        reads(active, 2, phase, pos.back_llr[S2].history) && pos.back_llr[S2].bank == k,
        reads(active, 1, phase, pos.front_llr[S1][c].history) && pos.front_llr[S1][c].bank == k
      };
      assign llr_addr = {
        $clog2(WIN_LLR_DEPTH)'(pos.arrival.addr),
        $clog2(WIN_LLR_DEPTH)'(pos.back_llr[S4].addr),
        $clog2(WIN_LLR_DEPTH)'(pos.front_llr[S3][c].addr),
        $clog2(WIN_LLR_DEPTH)'(pos.back_llr[S3].addr),
        $clog2(WIN_LLR_DEPTH)'(pos.front_llr[S2][c].addr),
        $clog2(WIN_LLR_DEPTH)'(pos.back_llr[S2].addr),
        $clog2(WIN_LLR_DEPTH)'(pos.front_llr[S1][c].addr)
      };
      assign llr_data = {i_arrival_row[c], {(LLR_PORTS - 1) {llr_block_t'('0)}}};

      yf_brd_win_bank #(
          .WIDTH      ($bits(llr_block_t)),
          .DEPTH      (WIN_LLR_DEPTH),
          .PORTS      (LLR_PORTS),
          .WRITE_PORTS(7'b100_0000)
      ) u_llr (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_next_beat   (beat),
          .i_next_request(llr_request),
          .i_next_addr   (llr_addr),
          .i_write_data  (llr_data),
          .o_read_data   (o_llr[c][k])
      );

      // BE: stage 1 to 3 front and stage 4 reads, stage 1 to 3 back writes
      localparam int unsigned BE_PORTS = 7;
      logic       [BE_PORTS-1:0]                             be_request;
      logic       [BE_PORTS-1:0][$clog2(WIN_BACK_DEPTH)-1:0] be_addr;
      ext_block_t [BE_PORTS-1:0]                             be_data;

      assign be_request = {
        writes(phase, 3, pos.be_write[S3].history) && pos.be_write[S3].bank == k,
        writes(phase, 2, pos.be_write[S2].history) && pos.be_write[S2].bank == k,
        writes(phase, 1, pos.be_write[S1].history) && pos.be_write[S1].bank == k,
        LOW && reads(active, 4, phase, pos.back_be.history) && pos.back_be.bank == k,
        reads(active, 3, phase, pos.front_be[S3][c].history) && pos.front_be[S3][c].bank == k,
        reads(active, 2, phase, pos.front_be[S2][c].history) && pos.front_be[S2][c].bank == k,
        reads(active, 1, phase, pos.front_be[S1][c].history) && pos.front_be[S1][c].bank == k
      };
      assign be_addr = {
        $clog2(WIN_BACK_DEPTH)'(pos.be_write[S3].addr),
        $clog2(WIN_BACK_DEPTH)'(pos.be_write[S2].addr),
        $clog2(WIN_BACK_DEPTH)'(pos.be_write[S1].addr),
        $clog2(WIN_BACK_DEPTH)'(pos.back_be.addr),
        $clog2(WIN_BACK_DEPTH)'(pos.front_be[S3][c].addr),
        $clog2(WIN_BACK_DEPTH)'(pos.front_be[S2][c].addr),
        $clog2(WIN_BACK_DEPTH)'(pos.front_be[S1][c].addr)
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
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_next_beat   (beat),
          .i_next_request(be_request),
          .i_next_addr   (be_addr),
          .i_write_data  (be_data),
          .o_read_data   (o_back_ext[c][k])
      );

      // D: stage 4 front, stage 5 back and front and egress reads, four writes
      localparam int unsigned HD_PORTS = 8;
      logic       [HD_PORTS-1:0]                             hd_request;
      logic       [HD_PORTS-1:0][$clog2(WIN_HARD_DEPTH)-1:0] hd_addr;
      bit_block_t [HD_PORTS-1:0]                             hd_data;

      assign hd_request = {
        writes(phase, 3, pos.hard_back_write5.history) && pos.hard_back_write5.bank == k,
        writes(phase, 2, pos.hard_front_write5[c].history) && pos.hard_front_write5[c].bank == k,
        writes(phase, 2, pos.hard_back_write4.history) && pos.hard_back_write4.bank == k,
        writes(phase, 0, pos.hard_front_write4[c].history) && pos.hard_front_write4[c].bank == k,
        phase[WIN_EGRESS_BEAT] && !pos.egress_hard.history && pos.egress_hard.bank == k,
        reads(active, 5, phase, pos.front_hard[1][c].history) && pos.front_hard[1][c].bank == k,
        reads(active, 5, phase, pos.back_hard.history) && pos.back_hard.bank == k,
        reads(active, 4, phase, pos.front_hard[0][c].history) && pos.front_hard[0][c].bank == k
      };
      assign hd_addr = {
        $clog2(WIN_HARD_DEPTH)'(pos.hard_back_write5.addr),
        $clog2(WIN_HARD_DEPTH)'(pos.hard_front_write5[c].addr),
        $clog2(WIN_HARD_DEPTH)'(pos.hard_back_write4.addr),
        $clog2(WIN_HARD_DEPTH)'(pos.hard_front_write4[c].addr),
        $clog2(WIN_HARD_DEPTH)'(pos.egress_hard.addr),
        $clog2(WIN_HARD_DEPTH)'(pos.front_hard[1][c].addr),
        $clog2(WIN_HARD_DEPTH)'(pos.back_hard.addr),
        $clog2(WIN_HARD_DEPTH)'(pos.front_hard[0][c].addr)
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
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_next_beat   (beat),
          .i_next_request(hd_request),
          .i_next_addr   (hd_addr),
          .i_write_data  (hd_data),
          .o_read_data   (o_hard[c][k])
      );
    end

    // FE: stage 2 to 4 back reads, stage 1 and 2 front writes
    localparam int unsigned FE_PORTS = 5;
    localparam int unsigned FE1_BEAT = LOW ? 1 : 0;
    logic       [FE_PORTS-1:0]                              fe_request;
    logic       [FE_PORTS-1:0][$clog2(WIN_FRONT_DEPTH)-1:0] fe_addr;
    ext_block_t [FE_PORTS-1:0]                              fe_data;

    assign fe_request = {
      (c != WIN_BYPASS_COLUMN) && writes(phase, 3, pos.fe_write[S2][c].history),
      writes(phase, 3'(FE1_BEAT), pos.fe_write[S1][c].history),
      LOW && reads(active, 4, phase, pos.back_fe[S4].history),
      (c != WIN_BYPASS_COLUMN) && reads(active, 3, phase, pos.back_fe[S3].history),
      !LOW && reads(active, 2, phase, pos.back_fe[S2].history)
    };
    assign fe_addr = {
      $clog2(WIN_FRONT_DEPTH)'(pos.fe_write[S2][c].addr),
      $clog2(WIN_FRONT_DEPTH)'(pos.fe_write[S1][c].addr),
      $clog2(WIN_FRONT_DEPTH)'(pos.back_fe[S4].addr),
      $clog2(WIN_FRONT_DEPTH)'(pos.back_fe[S3].addr),
      $clog2(WIN_FRONT_DEPTH)'(pos.back_fe[S2].addr)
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
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_next_beat   (beat),
        .i_next_request(fe_request),
        .i_next_addr   (fe_addr),
        .i_write_data  (fe_data),
        .o_read_data   (o_front_ext[c])
    );

    // G: stage 3 front or stage 4 back writes, egress read
    localparam int unsigned G_PORTS = 2;
    logic       [G_PORTS-1:0]                             g_request;
    logic       [G_PORTS-1:0][$clog2(WIN_SIGN_DEPTH)-1:0] g_addr;
    bit_block_t [G_PORTS-1:0]                             g_data;

    assign g_request = {
      LOW ? writes(
          phase, 0, pos.sign_back_write4.history
      ) : writes(
          phase, 0, pos.sign_front_write[c].history
      ),
      phase[WIN_EGRESS_BEAT] && !pos.egress_sign.history
    };
    assign g_addr = {
      LOW ? $clog2(
          WIN_SIGN_DEPTH
      )'(pos.sign_back_write4.addr) : $clog2(
          WIN_SIGN_DEPTH
      )'(pos.sign_front_write[c].addr),
      $clog2(WIN_SIGN_DEPTH)'(pos.egress_sign.addr)
    };
    assign g_data = {LOW ? i_stage4_sign[c] : i_soft_sign[S3][c], bit_block_t'('0)};

    yf_brd_win_bank #(
        .WIDTH      ($bits(bit_block_t)),
        .DEPTH      (WIN_SIGN_DEPTH),
        .PORTS      (G_PORTS),
        .WRITE_PORTS(2'b10)
    ) u_sign (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_next_beat   (beat),
        .i_next_request(g_request),
        .i_next_addr   (g_addr),
        .i_write_data  (g_data),
        .o_read_data   (o_sign[c])
    );
  end


endmodule
