// =============================================================================
// yf_brd_win_requests.sv : bank read and write requests of one lane
// =============================================================================

module yf_brd_win_requests
  import yf_pkg::*;
  import yf_brd_win_pkg::*;
(
    input  win_ctrl_t                                        i_ctrl,
    output logic      [     WIN_STAGES-1:0]                  o_back_read,
    output logic      [     WIN_STAGES-1:0][BRD_COLUMNS-1:0] o_front_read,
    output logic      [    SOFT_STAGES-1:0]                  o_soft_back_write,
    output logic      [    SOFT_STAGES-1:0][BRD_COLUMNS-1:0] o_soft_front_write,
    output logic      [WIN_HARD_STAGES-1:0]                  o_hard_back_write,
    output logic      [WIN_HARD_STAGES-1:0][BRD_COLUMNS-1:0] o_hard_front_write,
    output logic                                             o_arrival_write,
    output logic                                             o_egress_read
);

  localparam int unsigned S3 = 2;

  // ===========================================================================
  // Reads, write-backs, arrival and egress
  // ===========================================================================
  always_comb begin
    for (int unsigned t = 0; t < WIN_STAGES; t++) begin
      o_back_read[t] = i_ctrl.stage_event[t][WIN_READ_BEAT];
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        o_front_read[t][c] = i_ctrl.slot_event[WIN_READ_BEAT] && !i_ctrl.read_front[t][c].history;
      end
    end
    for (int unsigned t = 0; t < SOFT_STAGES; t++) begin
      o_soft_back_write[t] = i_ctrl.stage_event[t][WIN_SOFT_ROUND_TRIP];
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        o_soft_front_write[t][c] = i_ctrl.stage_event[t][WIN_SOFT_ROUND_TRIP] &&
                                   !i_ctrl.soft_front[t][c].history &&
                                   (t != S3 || c >= WIN_FIRST_FE_COLUMN);
      end
    end
    for (int unsigned h = 0; h < WIN_HARD_STAGES; h++) begin
      o_hard_back_write[h] = i_ctrl.stage_event[SOFT_STAGES+h][WIN_HARD_ROUND_TRIP];
      for (int unsigned c = 0; c < BRD_COLUMNS; c++) begin
        o_hard_front_write[h][c] = i_ctrl.stage_event[SOFT_STAGES+h][WIN_HARD_ROUND_TRIP] &&
                                   !i_ctrl.hard_front[h][c].history;
      end
    end
    o_arrival_write = i_ctrl.slot_event[WIN_ARRIVAL_BEAT];
    o_egress_read   = i_ctrl.egress_event[0];
  end

endmodule
