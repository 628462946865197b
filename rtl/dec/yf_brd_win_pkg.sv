// =============================================================================
// yf_brd_win_pkg.sv : braided window schedule constants and types
// =============================================================================

package yf_brd_win_pkg;

  import yf_pkg::*;

  // ===========================================================================
  // Rings and banks
  // ===========================================================================
  localparam int unsigned WIN_LLR_ROWS = 62;
  localparam int unsigned WIN_BACK_ROWS = 18;
  localparam int unsigned WIN_FRONT_ROWS = 38;
  localparam int unsigned WIN_HARD_ROWS = 42;
  localparam int unsigned WIN_SIGN_ROWS = 57;
  localparam int unsigned WIN_DECISION_DEPTH_BASE = 4;  // H ring of column C is 2C - 4 rows

  localparam int unsigned WIN_PAIR = 2;  // banks of a paired array
  localparam int unsigned WIN_LLR_DEPTH = WIN_LLR_ROWS / WIN_PAIR;  // 31
  localparam int unsigned WIN_BACK_DEPTH = (SOFT_STAGES * WIN_BACK_ROWS) / WIN_PAIR;  // 27
  localparam int unsigned WIN_FRONT_DEPTH = WIN_FRONT_ROWS;  // 38
  localparam int unsigned WIN_HARD_DEPTH = WIN_HARD_ROWS / WIN_PAIR;  // 21
  localparam int unsigned WIN_SIGN_DEPTH = WIN_SIGN_ROWS;  // 57
  localparam int unsigned WIN_ADDR_W = 6;

  // ===========================================================================
  // Beats of a slot
  // ===========================================================================
  localparam int unsigned WIN_SLOT_BEATS = 5;
  localparam int unsigned WIN_ARRIVAL_BEAT = 3;
  localparam int unsigned WIN_EGRESS_BEAT = 3;
  localparam int unsigned WIN_SIGN_LANDING = 1;
  localparam int unsigned WIN_SOFT_LANDING = 5;
  localparam int unsigned WIN_HARD_LANDING = 3;
  localparam int unsigned WIN_EGRESS_SLOTS = 104;
  localparam int unsigned WIN_READ_TO_BATCH = 2;
  localparam int unsigned WIN_RESULT_SETS = 2;
  localparam int unsigned WIN_BATCHES = 4;
  localparam int unsigned WIN_SOFT_LATENCY = SOFT_LATENCY;
  localparam int unsigned WIN_HARD_LATENCY = HARD_LATENCY;

  // ===========================================================================
  // Stages and rows
  // ===========================================================================
  localparam int unsigned WIN_STAGES = 5;
  localparam int unsigned WIN_HARD_STAGES = WIN_STAGES - SOFT_STAGES;
  localparam int unsigned WIN_STAGE_LAG = 20;
  localparam int unsigned WIN_ENGINES = 4;
  localparam int unsigned WIN_FIRST_H_COLUMN = 3;  // stage 4 takes H from here on
  localparam int unsigned WIN_BYPASS_COLUMN = 3;  // stage 3 back FE from stage 2 results
  localparam int unsigned WIN_LIVE_ROWS = BRD_SPAN + 1;  // 22 check rows

  // read beat of every stage, stage 1 first
  function automatic int unsigned read_beat(int unsigned stage);
    case (stage)
      1: return 0;
      2: return 1;
      3: return 2;
      4: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned stage_latency(int unsigned stage);
    return (stage <= SOFT_STAGES) ? WIN_SOFT_LATENCY : WIN_HARD_LATENCY;
  endfunction

  // beats after the slot start: batch select and result capture
  function automatic int unsigned batch_beat(int unsigned stage, int unsigned batch);
    return read_beat(stage) + WIN_READ_TO_BATCH + batch;
  endfunction

  function automatic int unsigned capture_beat(int unsigned stage, int unsigned batch);
    return batch_beat(stage, batch) + stage_latency(stage);
  endfunction

  // trip taps of a decode, from its read (tap 0) to its last soft capture
  localparam int unsigned WIN_TRIP_W = WIN_READ_TO_BATCH + WIN_BATCHES + WIN_SOFT_LATENCY;  // 20
  localparam int unsigned WIN_LOAD = 1;
  localparam int unsigned WIN_SOFT_CAPTURE = WIN_READ_TO_BATCH + WIN_SOFT_LATENCY;  // 16
  localparam int unsigned WIN_HARD_CAPTURE = WIN_READ_TO_BATCH + WIN_HARD_LATENCY;  // 8
  localparam int unsigned WIN_HARD_DONE = WIN_HARD_CAPTURE + WIN_BATCHES;  // 12

  // row offsets from the slot
  function automatic int unsigned back_offset(int unsigned stage);
    return WIN_STAGE_LAG * (stage - 1);
  endfunction

  function automatic int unsigned front_offset(int unsigned stage, int unsigned column);
    return WIN_STAGE_LAG * (stage - 1) + BRD_SPAN - 2 * column;
  endfunction

  function automatic int unsigned decision_rows(int unsigned column);
    return 2 * column - WIN_DECISION_DEPTH_BASE;
  endfunction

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
  localparam int unsigned WIN_CHECK_W = BRD_PARITY_W;

  typedef logic [WIN_BLOCK-1:0][LLR_W-1:0] llr_block_t;
  typedef logic [WIN_BLOCK-1:0][EXT_W-1:0] ext_block_t;
  typedef logic [WIN_BLOCK-1:0] bit_block_t;

  typedef logic [BRD_COMPONENT_W-1:0][LLR_W-1:0] llr_component_t;
  typedef logic [BRD_COMPONENT_W-1:0][EXT_W-1:0] ext_component_t;
  typedef logic [BRD_COMPONENT_W-1:0] bit_component_t;
  typedef logic [WIN_CHECK_W-1:0] check_t;

  localparam logic signed [LLR_W-1:0] HISTORY_LLR = LLR_W'(2 ** (LLR_W - 1) - 1);

  // ===========================================================================
  // Ring positions
  // ===========================================================================
  typedef struct packed {
    logic                  bank;
    logic [WIN_ADDR_W-1:0] addr;
    logic                  history;
  } ring_pos_t;

  typedef ring_pos_t [BRD_COLUMNS-1:0] ring_row_t;

  // first H entry of a column, columns from WIN_FIRST_H_COLUMN packed in order
  function automatic int unsigned decision_base(int unsigned column);
    int unsigned base = 0;
    for (int unsigned c = WIN_FIRST_H_COLUMN; c < column; c++) begin
      base += decision_rows(c);
    end
    return base;
  endfunction

  localparam int unsigned WIN_DECISION_ENTRIES = decision_base(BRD_COLUMNS);  // 30
  localparam int unsigned WIN_DECISION_ENTRY_W = $clog2(decision_rows(BRD_COLUMNS - 1));

  // every agent's position in the current slot
  typedef struct packed {
    ring_row_t [SOFT_STAGES-1:0]     front_llr;
    ring_row_t [SOFT_STAGES-1:0]     front_be;
    ring_pos_t [WIN_STAGES-1:0]      back_llr;
    ring_pos_t [WIN_STAGES-1:0]      back_fe;
    ring_pos_t                       back_be;
    ring_row_t [WIN_HARD_STAGES-1:0] front_hard;
    ring_pos_t                       back_hard;
    ring_pos_t                       egress_hard;
    ring_pos_t                       egress_sign;
    ring_row_t                       decision_read;
    ring_row_t                       decision_write;
    ring_pos_t                       arrival;
    ring_pos_t [SOFT_STAGES-1:0]     be_write;
    ring_row_t [SOFT_STAGES-2:0]     fe_write;
    ring_row_t                       sign_front_write;
    ring_pos_t                       hard_back_write4;
    ring_pos_t                       sign_back_write4;
    ring_row_t                       hard_front_write4;
    ring_pos_t                       hard_back_write5;
    ring_row_t                       hard_front_write5;
  } win_pos_t;

  // ===========================================================================
  // Slot timing
  // ===========================================================================
  typedef struct packed {
    logic                      beat;
    logic                      flush;
    logic [WIN_SLOT_BEATS-1:0] phase;
    logic                      parity;
    logic [WIN_STAGES-1:0]     active;
  } win_time_t;

  // the beat, timing and positions of the next cycle, for the bank registers
  typedef struct packed {
    logic                      beat;
    logic [WIN_SLOT_BEATS-1:0] phase;
    logic [WIN_STAGES-1:0]     active;
    win_pos_t                  pos;
  } win_next_t;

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
