// =============================================================================
// yf_brd_win_pkg.sv : braided window schedule constants and types
// =============================================================================

package yf_brd_win_pkg;

  import yf_pkg::*;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  localparam int unsigned WIN_CLASSES = 6;
  localparam int unsigned WIN_SOFT_ROWS = 66;
  localparam int unsigned WIN_HARD_ROWS = 42;
  localparam int unsigned WIN_FINAL_ROWS = 16;
  localparam int unsigned WIN_READ_BEAT = 0;
  localparam int unsigned WIN_ARRIVAL_BEAT = 1;
  localparam int unsigned WIN_BATCHES = 4;
  localparam int unsigned WIN_SOFT_LATENCY = SOFT_LATENCY;
  localparam int unsigned WIN_HARD_LATENCY = HARD_LATENCY;
  localparam int unsigned WIN_SOFT_ROUND_TRIP = WIN_READ_BEAT + 1 + WIN_BATCHES + WIN_SOFT_LATENCY;
  localparam int unsigned WIN_HARD_ROUND_TRIP = WIN_READ_BEAT + 1 + WIN_BATCHES + WIN_HARD_LATENCY;
  localparam int unsigned WIN_EGRESS_BEAT = WIN_HARD_ROUND_TRIP + 1;
  localparam int unsigned WIN_SOFT_VISIBLE = 4;
  localparam int unsigned WIN_HARD_VISIBLE = 2;

  // beats of a slot pipeline, 0 to the soft write
  localparam int unsigned WIN_TAPS = WIN_SOFT_ROUND_TRIP + 1;

  // first beat of the result captures
  localparam int unsigned WIN_SOFT_CAPTURE = WIN_READ_BEAT + 1 + WIN_SOFT_LATENCY;
  localparam int unsigned WIN_HARD_CAPTURE = WIN_READ_BEAT + 1 + WIN_HARD_LATENCY;

  // hard stages keep the read signs from the last batch beat
  localparam int unsigned WIN_SIGN_BEAT = WIN_READ_BEAT + WIN_BATCHES;

  // egress pipeline in cycles: FIN read beat, checks, sums, output registers
  localparam int unsigned WIN_EGRESS_STEPS = 4;

  // ===========================================================================
  // Stages and rows
  // ===========================================================================
  localparam int unsigned WIN_STAGES = 5;
  localparam int unsigned WIN_HARD_STAGES = WIN_STAGES - SOFT_STAGES;
  localparam int unsigned WIN_STAGE_LAG = 20;
  localparam int unsigned WIN_ENGINES = 4;

  // stage 2 back reads no front extrinsic below this column, stage 3 writes none
  localparam int unsigned WIN_FIRST_FE_COLUMN = 3;
  localparam int unsigned WIN_EGRESS_LAG = (WIN_STAGES - 1) * WIN_STAGE_LAG + BRD_SPAN;  // 101
  localparam int unsigned WIN_LIVE_ROWS = BRD_SPAN + 1;  // 22 flags and check rows

  // rows of a lane counted as 16-LLR chunks
  localparam int unsigned WIN_CHUNK = BRD_B;
  localparam int unsigned WIN_ROW_CHUNKS = BRD_B * BRD_N / WIN_CHUNK;  // 128
  localparam int unsigned WIN_BEAT_CHUNKS = BRD_LANE_BEAT_W / WIN_CHUNK;  // 31
  localparam int unsigned WIN_FIRST_CHUNKS = BRD_LANE_FIRST_W / WIN_CHUNK;  // 5
  localparam int unsigned WIN_CHUNK_INDEX_W = $clog2(WIN_ROW_CHUNKS);

  // ===========================================================================
  // Blocks and words
  // ===========================================================================
  localparam int unsigned WIN_BLOCK = BRD_B * BRD_B;  // 256 positions
  localparam int unsigned WIN_ADDR_W = 4;
  localparam int unsigned WIN_CHECK_W = BRD_PARITY_W;  // S1, S3 and parity

  typedef logic [WIN_BLOCK-1:0][LLR_W-1:0] llr_block_t;
  typedef logic [WIN_BLOCK-1:0][EXT_W-1:0] ext_block_t;
  typedef logic [WIN_BLOCK-1:0] bit_block_t;

  // decision half in the low bits, channel sign half above
  typedef struct packed {
    bit_block_t sign;
    bit_block_t decision;
  } hard_block_t;

  typedef logic [BRD_COMPONENT_W-1:0][LLR_W-1:0] llr_component_t;
  typedef logic [BRD_COMPONENT_W-1:0][EXT_W-1:0] ext_component_t;
  typedef logic [BRD_COMPONENT_W-1:0] bit_component_t;
  typedef logic [WIN_CHECK_W-1:0] check_t;

  localparam logic signed [LLR_W-1:0] HISTORY_LLR = LLR_W'(2 ** (LLR_W - 1) - 1);

  // ===========================================================================
  // Ring positions
  // ===========================================================================
  typedef struct packed {
    logic [WIN_CLASSES-1:0] class_sel;
    logic [WIN_ADDR_W-1:0]  addr;
    logic                   history;
  } ring_pos_t;

  typedef ring_pos_t [BRD_COLUMNS-1:0] ring_row_t;

  // row offset of a stage decode and of its front blocks, from the slot
  function automatic int unsigned back_offset(int unsigned stage);
    return WIN_STAGE_LAG * (stage - 1);
  endfunction

  function automatic int unsigned front_offset(int unsigned stage, int unsigned column);
    return WIN_STAGE_LAG * (stage - 1) + BRD_SPAN - 2 * column;
  endfunction

  // ===========================================================================
  // Window control
  // ===========================================================================
  typedef struct packed {
    logic                                beat;
    logic                                flush;
    logic [WIN_CHUNK_INDEX_W-1:0]        fill;
    logic                                buffer;
    logic [WIN_ROW_CHUNKS-1:0]           chunk_current;
    logic [WIN_ROW_CHUNKS-1:0]           chunk_next;
    logic [WIN_TAPS-1:0]                 slot_event;
    logic [WIN_STAGES-1:0][WIN_TAPS-1:0] stage_event;
    logic [WIN_EGRESS_STEPS-1:0]         egress_event;
    ring_pos_t [WIN_STAGES-1:0]          read_back;
    ring_row_t [WIN_STAGES-1:0]          read_front;
    ring_pos_t [SOFT_STAGES-1:0]         soft_back;
    ring_row_t [SOFT_STAGES-1:0]         soft_front;
    ring_pos_t [WIN_HARD_STAGES-1:0]     hard_back;
    ring_row_t [WIN_HARD_STAGES-1:0]     hard_front;
    ring_pos_t                           egress;
  } win_ctrl_t;

  // ===========================================================================
  // Final check columns
  // ===========================================================================
  // bit k < 255 adds {parity, alpha^(254-k), alpha^(3*(254-k))}, bit 255 the parity only
  function automatic logic [BRD_GF_M-1:0] times_alpha(logic [BRD_GF_M-1:0] value);
    logic [BRD_GF_M:0] shifted;
    shifted = {value, 1'b0};
    if (value[BRD_GF_M-1]) begin
      shifted ^= BRD_GF_POLY;
    end
    return shifted[BRD_GF_M-1:0];
  endfunction

  function automatic check_t [BRD_COMPONENT_W-1:0] check_columns();
    check_t [BRD_COMPONENT_W-1:0] columns;
    logic   [       BRD_GF_M-1:0] s1;
    logic   [       BRD_GF_M-1:0] s3;
    s1 = BRD_GF_M'(1);
    s3 = BRD_GF_M'(1);
    columns[BRD_COMPONENT_W-1] = check_t'(1) << (WIN_CHECK_W - 1);
    for (int k = BRD_COMPONENT_W - 2; k >= 0; k--) begin
      columns[k] = {1'b1, s1, s3};
      s1 = times_alpha(s1);
      s3 = times_alpha(times_alpha(times_alpha(s3)));
    end
    return columns;
  endfunction

  localparam check_t [BRD_COMPONENT_W-1:0] CHECK_COLUMNS = check_columns();

endpackage
