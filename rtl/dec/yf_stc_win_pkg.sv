// =============================================================================
// yf_stc_win_pkg.sv : staircase window schedule constants and types
// =============================================================================

package yf_stc_win_pkg;

  import yf_pkg::*;

  // ===========================================================================
  // Tiles and banks
  // ===========================================================================
  localparam int unsigned STW_TILES = STC_ROWS / STC_TILE;  // 32 a tile row or column
  localparam int unsigned STW_TILE_W = STC_TILE * STC_TILE;  // 256
  localparam int unsigned STW_ROW_W = STC_TILE * STC_COLUMNS;  // 8160 bits of a tile row
  localparam int unsigned STW_RING_W = 2 * STW_ROW_W;  // two arrival tile rows
  localparam int unsigned STW_D_DEPTH = 64;
  localparam int unsigned STW_D_ADDR_W = 6;
  localparam int unsigned STW_G_DEPTH = 224;  // seven blocks of 32 tile rows
  localparam int unsigned STW_G_ADDR_W = 8;
  localparam int unsigned STW_DECODERS = STC_TILE;
  localparam int unsigned STW_FRONT_W = STC_ROWS;  // component bits from the older block
  localparam int unsigned STW_HOLD_COLUMNS = STC_TILE - 2;
  localparam int unsigned STW_SYNDROME_W = STC_PARITY_W;
  localparam int unsigned STW_PAIR_SLOTS = 6;  // reject flags of six pairs
  localparam int unsigned STW_SIGN_BLOCKS = 7;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  localparam int unsigned STW_PAIRS = 5;
  localparam int unsigned STW_WINDOW = 49;
  localparam int unsigned STW_GROUP = 8;
  localparam int unsigned STW_GAP = 2;
  localparam int unsigned STW_GROUPS = STW_TILES / STW_GROUP;  // 4
  localparam int unsigned STW_READ_TO_INPUT = 2;
  localparam int unsigned STW_WORD_LATENCY = 6;
  localparam int unsigned STW_RESULT = STW_READ_TO_INPUT + STW_WORD_LATENCY;  // 8
  localparam int unsigned STW_ROW_WRITE = 9;
  localparam int unsigned STW_COLUMN_WRITE = 10;
  localparam int unsigned STW_TRIP = STW_COLUMN_WRITE + 2;  // issue stages 0 to 11
  localparam int unsigned STW_HAM_LATENCY = 6;
  localparam int unsigned STW_EGRESS_START = 50;
  localparam int unsigned STW_EGRESS_PITCH = 8;
  localparam int unsigned STW_EGRESS_PERIODS = 5;
  localparam int unsigned STW_PERIOD_BEAT_W = 9;
  localparam int unsigned STW_HANDOVER = 4;  // cycles from egress read to o_tile_valid

  // ===========================================================================
  // Frame positions
  // ===========================================================================
  localparam int unsigned STW_FRAME_ROWS = STC_BLOCKS_PER_FRAME * STW_TILES;  // 256 tile rows
  localparam int unsigned STW_PAD_WORD = (STC_BLOCKS_PER_FRAME * STC_BLOCK_W) / HAM_K;  // 17554
  localparam int unsigned STW_PAD_BIT = (STC_BLOCKS_PER_FRAME * STC_BLOCK_W) - STW_PAD_WORD * HAM_K;

  // first inner codeword whose first staircase bit lies in block b
  function automatic int unsigned block_first_word(int unsigned block);
    return (block * STC_BLOCK_W + HAM_K - 1) / HAM_K;
  endfunction

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [STW_TILE_W-1:0] tile_t;
  typedef tile_t [STW_TILES-1:0] tile_line_t;
  typedef logic [STW_SYNDROME_W-1:0] syndrome_t;
  typedef logic [STC_COMPONENT_W-1:0] component_t;

  // one issue of a pair decode as it moves through the pipeline
  typedef struct packed {
    logic       issue;  // a read beat of a pair window
    logic       live;   // the pair exists, so the decode takes place
    logic       first;  // pair 0, whose older block is the zero history
    logic [2:0] block;  // pair index mod 8
    logic [2:0] slot;   // reject flag slot of the pair
    logic [4:0] q;
  } stw_issue_t;

  // one access of a tile row or tile column
  typedef struct packed {
    logic       enable;
    logic [2:0] block;  // block index mod 8, or mod 7 in G
    logic [4:0] index;  // tile row, or tile column of a column access
  } stw_access_t;

  // decode accesses of one beat and the D classes they reserve
  typedef struct packed {
    stw_access_t     row_read;
    stw_access_t     row_write;
    stw_access_t     column_read;
    stw_access_t     column_write;
    logic [1:0][1:0] busy;
  } stw_decode_t;

  // arrival and egress accesses of one beat
  typedef struct packed {
    stw_access_t hard_write;
    stw_access_t egress_read;
    stw_access_t sign_write;
    stw_access_t sign_read;
  } stw_slots_t;

  // every tile access of one beat
  typedef struct packed {
    stw_access_t row_read;
    stw_access_t row_write;
    stw_access_t column_read;
    stw_access_t column_write;
    stw_access_t hard_write;
    stw_access_t egress_read;
    stw_access_t sign_write;
    stw_access_t sign_read;
  } stw_beat_t;

  // ===========================================================================
  // Remainders of the component code
  // ===========================================================================
  typedef syndrome_t [STC_COMPONENT_W-1:0] remainder_table_t;

  // entry k holds x^k mod g(x)
  function automatic remainder_table_t power_remainders();
    remainder_table_t        table_out;
    logic [STC_PARITY_W:0] value = (STC_PARITY_W + 1)'(1);
    for (int unsigned k = 0; k < STC_COMPONENT_W; k++) begin
      table_out[k] = value[STC_PARITY_W-1:0];
      value = value << 1;
      if (value[STC_PARITY_W]) begin
        value ^= STC_GENERATOR;
      end
    end
    return table_out;
  endfunction

  localparam remainder_table_t STW_REMAINDERS = power_remainders();

  // a * x^shift mod g(x), for shift up to 990
  function automatic syndrome_t shift_remainder(syndrome_t value, int unsigned shift);
    syndrome_t result = '0;
    for (int unsigned j = 0; j < STW_SYNDROME_W; j++) begin
      if (value[j]) begin
        result ^= STW_REMAINDERS[shift+j];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Tile rotation
  // ===========================================================================
  // A tile line stored from tile row or column x puts tile k in bank diagonal
  // (k + x) mod 32.
  function automatic tile_line_t to_banks(tile_line_t tiles, logic [4:0] shift);
    tile_line_t banks;
    for (int unsigned d = 0; d < STW_TILES; d++) begin
      banks[d] = tiles[5'(d)-shift];
    end
    return banks;
  endfunction

  function automatic tile_line_t from_banks(tile_line_t banks, logic [4:0] shift);
    tile_line_t tiles;
    for (int unsigned k = 0; k < STW_TILES; k++) begin
      tiles[k] = banks[5'(k)+shift];
    end
    return tiles;
  endfunction

  // tile row as 16 block rows of 510 bits into 32 tiles, spare columns zero
  function automatic tile_line_t row_to_tiles(logic [STW_ROW_W-1:0] row);
    tile_line_t tiles = '0;
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      for (int unsigned u = 0; u < STW_TILES; u++) begin
        for (int unsigned k = 0; k < STC_TILE; k++) begin
          if (STC_TILE * u + k < STC_COLUMNS) begin
            tiles[u][STC_TILE*i+k] = row[STC_COLUMNS*i+STC_TILE*u+k];
          end
        end
      end
    end
    return tiles;
  endfunction

  function automatic logic [STW_ROW_W-1:0] tiles_to_row(tile_line_t tiles);
    logic [STW_ROW_W-1:0] row;
    for (int unsigned i = 0; i < STC_TILE; i++) begin
      for (int unsigned u = 0; u < STW_TILES; u++) begin
        for (int unsigned k = 0; k < STC_TILE; k++) begin
          if (STC_TILE * u + k < STC_COLUMNS) begin
            row[STC_COLUMNS*i+STC_TILE*u+k] = tiles[u][STC_TILE*i+k];
          end
        end
      end
    end
    return row;
  endfunction

  // ===========================================================================
  // Counters without modulo
  // ===========================================================================
  function automatic logic [2:0] slot_add(logic [2:0] slot, logic [3:0] step);
    logic [4:0] sum = 5'(slot) + 5'(step);
    if (sum >= 5'(2 * STW_PAIR_SLOTS)) sum = sum - 5'(2 * STW_PAIR_SLOTS);
    if (sum >= 5'(STW_PAIR_SLOTS)) sum = sum - 5'(STW_PAIR_SLOTS);
    return sum[2:0];
  endfunction

  function automatic logic [2:0] sign_block_next(logic [2:0] block);
    return (block == 3'(STW_SIGN_BLOCKS - 1)) ? 3'd0 : block + 3'd1;
  endfunction

endpackage
