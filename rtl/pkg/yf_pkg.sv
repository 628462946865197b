// =============================================================================
// yf_pkg.sv : shared types, constants and register fields
// =============================================================================

package yf_pkg;

  // ===========================================================================
  // Line and host beats
  // ===========================================================================
  localparam int unsigned BEAT_W           = 1024;
  localparam int unsigned LLR_W            = 5;
  localparam int unsigned SYMBOL_W         = 8;
  localparam int unsigned SYMBOLS_PER_BEAT = BEAT_W / SYMBOL_W;              // 128
  localparam int unsigned PILOT_PERIOD     = 32;
  localparam int unsigned PILOTS_PER_BEAT  = SYMBOLS_PER_BEAT / PILOT_PERIOD;  // 4
  localparam int unsigned DATA_PER_BEAT    = BEAT_W - PILOTS_PER_BEAT * SYMBOL_W;  // 992
  localparam int unsigned DATA_PER_QUARTER = DATA_PER_BEAT / PILOTS_PER_BEAT;  // 248

  // symbols 0, 32, 64 and 96 carry pilots
  localparam logic [SYMBOLS_PER_BEAT-1:0] PILOT_MASK = {PILOTS_PER_BEAT{32'h0000_0001}};

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SYMBOLS_PER_BEAT-1:0] symbol_mask_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [BEAT_W*LLR_W-1:0] llr_beat_t;

  // ===========================================================================
  // Frame alignment word, pad and pilots
  // ===========================================================================
  localparam int unsigned FAW_W = 128;

  // bit i is data bit i of the first beat of a frame
  localparam logic [FAW_W-1:0] FAW = 128'h2A67_74B1_BDAD_9238_5F2B_9A27_8A18_207F;

  localparam int unsigned PILOT_LFSR_W = 10;

  // taps of x^10 + x^8 + x^4 + x^3 + 1, see p[n] = p[n-2]^p[n-6]^p[n-7]^p[n-10]
  localparam logic [PILOT_LFSR_W-1:0] PILOT_SEED_X = 10'h19E;
  localparam logic [PILOT_LFSR_W-1:0] PILOT_SEED_Y = 10'h0D0;

  // generator bits consumed per beat and polarization
  localparam int unsigned PILOT_BITS_PER_BEAT = 2 * PILOTS_PER_BEAT;  // 8

  // ===========================================================================
  // Scrambler
  // ===========================================================================
  // s[n] = s[n-28] ^ s[n-31], s[0] .. s[30] all ones at the first bit of a frame
  localparam int unsigned SCRAMBLER_W = 31;
  localparam int unsigned SCRAMBLER_TAP = 28;
  localparam logic [SCRAMBLER_W-1:0] SCRAMBLER_SEED = '1;

  // ===========================================================================
  // Modes
  // ===========================================================================
  typedef enum logic {
    MODE_BRAIDED   = 1'b0,
    MODE_STAIRCASE = 1'b1
  } mode_e;

  // ===========================================================================
  // Braided code
  // ===========================================================================
  localparam int unsigned BRD_LANES         = 2;
  localparam int unsigned BRD_B             = 16;
  localparam int unsigned BRD_N             = 128;
  localparam int unsigned BRD_G             = 3;
  localparam int unsigned BRD_COLUMNS       = BRD_N / BRD_B;        // 8 block columns
  localparam int unsigned BRD_COMPONENT_W   = 2 * BRD_N;            // 256
  localparam int unsigned BRD_PARITY_W      = 17;
  localparam int unsigned BRD_BCH_PARITY_W  = 16;
  localparam int unsigned BRD_INFO_W        = BRD_N - BRD_PARITY_W;  // 111 per row
  localparam int unsigned BRD_SPAN          = 2 * BRD_COLUMNS + 2 * BRD_G - 1;  // 21 rows back
  localparam int unsigned BRD_ROWS_PER_PAIR = 2 * BRD_B;            // 32

  // encoder groups: four rows of one block row per lane and cycle
  localparam int unsigned BRD_GROUP_ROWS     = 4;
  localparam int unsigned BRD_GROUPS_PER_ROW = BRD_B / BRD_GROUP_ROWS;  // 4
  localparam int unsigned BRD_GROUP_INFO_W   = BRD_GROUP_ROWS * BRD_INFO_W;  // 444
  localparam int unsigned BRD_GROUP_CODED_W  = BRD_GROUP_ROWS * BRD_N;       // 512

  typedef logic [BRD_LANES-1:0][BRD_GROUP_INFO_W-1:0] brd_info_group_t;
  typedef logic [BRD_LANES-1:0][BRD_GROUP_CODED_W-1:0] brd_coded_group_t;

  // eBCH(256,239) over GF(2^8), x^8 + x^4 + x^3 + x^2 + 1
  localparam int unsigned BRD_GF_M    = 8;
  localparam logic [BRD_GF_M:0] BRD_GF_POLY = 9'h11D;

  // ===========================================================================
  // Braided frame
  // ===========================================================================
  localparam int unsigned BRD_FRAME_BEATS       = 1190;
  localparam int unsigned BRD_PAD_W             = 704;
  localparam int unsigned BRD_FIRST_FEC_W       = DATA_PER_BEAT - FAW_W - BRD_PAD_W;  // 160
  localparam int unsigned BRD_PAIRS_PER_FRAME   = 144;
  localparam int unsigned BRD_GROUPS_PER_FRAME  = BRD_PAIRS_PER_FRAME * BRD_ROWS_PER_PAIR / BRD_GROUP_ROWS;  // 1152
  localparam int unsigned BRD_FRAME_HOST_BEATS  = 999;

  // ===========================================================================
  // Braided receive interfaces
  // ===========================================================================
  localparam int unsigned BRD_LANE_BEAT_W    = DATA_PER_BEAT / BRD_LANES;    // 496 LLRs
  localparam int unsigned BRD_LANE_FIRST_W   = BRD_FIRST_FEC_W / BRD_LANES;  // 80 LLRs
  localparam int unsigned BRD_ROWS_PER_FRAME = 2 * BRD_PAIRS_PER_FRAME;      // 288
  localparam int unsigned BRD_ROW_INFO_W     = BRD_B * BRD_INFO_W;           // 1776 per lane
  localparam int unsigned BRD_HISTORY_ROWS   = BRD_SPAN;                     // rows flagged after lock
  localparam int unsigned EXT_W              = 5;
  localparam int unsigned SOFT_LATENCY       = 14;
  localparam int unsigned HARD_LATENCY       = 6;
  localparam int unsigned ROW_COUNT_W        = 13;  // corrected bits of one row pair
  localparam int unsigned SLOT_COUNT_W       = 6;   // failed components of one slot

  typedef logic [BRD_LANES-1:0][BRD_LANE_BEAT_W-1:0][LLR_W-1:0] brd_lane_llr_t;
  typedef logic [BRD_LANES-1:0][BRD_ROW_INFO_W-1:0] brd_row_info_t;

  // ===========================================================================
  // Staircase code
  // ===========================================================================
  localparam int unsigned STC_ROWS        = 512;
  localparam int unsigned STC_COLUMNS     = 510;
  localparam int unsigned STC_INFO_W      = 478;
  localparam int unsigned STC_PARITY_W    = 32;
  localparam int unsigned STC_COMPONENT_W = STC_ROWS + STC_COLUMNS;           // 1022
  localparam int unsigned STC_MESSAGE_W   = STC_COMPONENT_W - STC_PARITY_W;   // 990
  localparam int unsigned STC_ZERO_ROWS   = 2;                                // on top of the transpose
  localparam int unsigned STC_BLOCK_W     = STC_ROWS * STC_COLUMNS;           // 261120
  localparam int unsigned STC_BLOCK_INFO_W = STC_ROWS * STC_INFO_W;           // 244736

  // BCH(1022,990) over GF(2^10), x^10 + x^3 + 1, generator m1 m3 m5 (x^2 + 1)
  localparam int unsigned STC_GF_M = 10;
  localparam logic [STC_GF_M:0] STC_GF_POLY = 11'h409;
  localparam logic [STC_PARITY_W:0] STC_GENERATOR = 33'h1_120D_555F;
  localparam int unsigned STC_T = 3;

  // Hamming(128,119) inner code
  localparam int unsigned HAM_N        = 128;
  localparam int unsigned HAM_K        = 119;
  localparam int unsigned HAM_PARITY_W = HAM_N - HAM_K;  // 9
  localparam int unsigned HAM_WORDS    = 8;              // inner codewords per cycle

  // staircase window to egress, one tile row of 16 block rows a read
  localparam int unsigned STC_TILE          = 16;
  localparam int unsigned STC_TILE_ROWS     = STC_ROWS / STC_TILE;    // 32 a block
  localparam int unsigned STC_TILE_INFO_W   = STC_TILE * STC_INFO_W;  // 7648
  localparam int unsigned STC_TILE_COUNT_W  = 16;  // corrected bits of a tile row
  localparam int unsigned STC_TILE_FAIL_W   = 5;   // failing row components, 0 to 16
  localparam int unsigned HAM_WORD_INDEX_W  = 15;  // inner codeword of a frame

  typedef logic [STC_TILE_INFO_W-1:0] stc_tile_info_t;

  // ===========================================================================
  // Staircase frame
  // ===========================================================================
  localparam int unsigned STC_FRAME_BEATS      = 2268;
  localparam int unsigned STC_FRAME_HOST_BEATS = 1912;
  localparam int unsigned STC_BLOCKS_PER_FRAME = 8;
  localparam int unsigned STC_PAD_W            = 2584;   // zero bits after the last block
  localparam int unsigned HAM_WORDS_PER_FRAME  = 17576;
  localparam int unsigned STC_FIRST_FEC_W      = DATA_PER_BEAT - FAW_W;  // 864

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNTER_W  = 48;

  localparam logic [31:0] ID_VALUE      = 32'h5946_4543;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0300;

  typedef enum logic [APB_ADDR_W-1:0] {
    REG_ID          = 12'h000,
    REG_VERSION     = 12'h004,
    REG_CTRL        = 12'h008,
    REG_STATUS      = 12'h00C,
    REG_INT_STATUS  = 12'h010,
    REG_INT_ENABLE  = 12'h014,
    REG_ALIGN       = 12'h020,
    REG_PILOT_CHECK = 12'h024,
    REG_LOS_TIMEOUT = 12'h028,
    REG_EXT_SCALE   = 12'h030,
    REG_INJECT_CTRL = 12'h040,
    REG_INJECT_RATE = 12'h044,
    REG_INJECT_SEED = 12'h048,
    REG_ALARM_INTERVAL = 12'h050,
    REG_SD_SET      = 12'h054,
    REG_SD_CLEAR    = 12'h058,
    REG_SF_SET      = 12'h05C,
    REG_CNT_CTRL    = 12'h060,
    REG_CNT_BASE    = 12'h080
  } reg_addr_e;

  // counters, two words each from REG_CNT_BASE
  typedef enum logic [2:0] {
    CNT_CORRECTED_ONES  = 3'd0,
    CNT_CORRECTED_ZEROS = 3'd1,
    CNT_UNCORRECTABLE   = 3'd2,
    CNT_FAILED_BEATS    = 3'd3,
    CNT_RX_FRAMES       = 3'd4,
    CNT_LOCK_LOSSES     = 3'd5,
    CNT_FIFO_DROPS      = 3'd6,
    CNT_TX_UNDERRUNS    = 3'd7
  } counter_e;

  localparam int unsigned COUNTERS = 8;

  // CTRL fields
  localparam int unsigned CTRL_MODE          = 0;
  localparam int unsigned CTRL_TX_ENABLE     = 4;
  localparam int unsigned CTRL_RX_ENABLE     = 5;
  localparam int unsigned CTRL_TX_SOFT_RESET = 8;
  localparam int unsigned CTRL_RX_SOFT_RESET = 9;
  localparam int unsigned CTRL_LOOPBACK      = 12;

  // STATUS fields
  localparam int unsigned STATUS_TX_ACTIVE = 0;
  localparam int unsigned STATUS_TX_MODE   = 1;
  localparam int unsigned STATUS_RX_LOCKED = 4;
  localparam int unsigned STATUS_SD        = 8;
  localparam int unsigned STATUS_SF        = 9;

  // interrupt causes
  localparam int unsigned INT_CAUSES      = 7;
  localparam int unsigned INT_TX_UNDERRUN = 0;
  localparam int unsigned INT_RX_LOCK     = 1;
  localparam int unsigned INT_RX_LOCK_LOSS = 2;
  localparam int unsigned INT_RX_LOS      = 3;
  localparam int unsigned INT_FIFO_DROP   = 4;
  localparam int unsigned INT_SD          = 5;
  localparam int unsigned INT_SF          = 6;

  // causes that have a source in this release
  localparam logic [INT_CAUSES-1:0] INT_IMPLEMENTED = 7'b111_1111;

  // ALIGN fields
  localparam int unsigned LOCK_COUNT_W    = 4;
  localparam int unsigned LOSS_COUNT_W    = 4;
  localparam int unsigned FAW_TOLERANCE_W = 7;

  // PILOT_CHECK and LOS_TIMEOUT fields
  localparam int unsigned PILOT_WINDOW_W    = 8;
  localparam int unsigned PILOT_THRESHOLD_W = 12;
  localparam int unsigned LOS_TIMEOUT_W     = 16;

  // EXT_SCALE fields, factor = value / 16
  localparam int unsigned SOFT_STAGES = 3;
  localparam int unsigned EXT_SCALE_W = 5;

  // error injector: 32 lanes of 32 bits, xorshift32 per lane
  localparam int unsigned INJECT_LANES      = 32;
  localparam int unsigned INJECT_LANE_W     = BEAT_W / INJECT_LANES;
  localparam int unsigned INJECT_BASE_W     = 24;
  localparam int unsigned INJECT_SPREAD_W   = 5;
  localparam int unsigned INJECT_SEED_W     = 32;
  localparam int unsigned INJECT_BASE_MIN   = 32;
  localparam int unsigned INJECT_SPREAD_MAX = 23;
  localparam logic [INJECT_SEED_W-1:0] INJECT_LANE_KEY = 32'h9E37_79B9;

  // alarm interval and thresholds
  localparam int unsigned ALARM_INTERVAL_W = 24;
  localparam int unsigned SD_THRESHOLD_W   = 32;
  localparam int unsigned SF_THRESHOLD_W   = 24;

  typedef struct packed {
    logic                       enable;
    mode_e                      mode;
    logic [INJECT_BASE_W-1:0]   base;
    logic [INJECT_SPREAD_W-1:0] spread;
    logic [INJECT_SEED_W-1:0]   seed;
  } inject_config_t;

  typedef struct packed {
    mode_e                                mode;
    logic                                 tx_enable;
    logic                                 rx_enable;
    logic                                 tx_soft_reset;
    logic                                 rx_soft_reset;
    logic                                 loopback;
    logic [LOCK_COUNT_W-1:0]              lock_count;
    logic [LOSS_COUNT_W-1:0]              loss_count;
    logic [FAW_TOLERANCE_W-1:0]           faw_tolerance;
    logic [PILOT_WINDOW_W-1:0]            pilot_window;
    logic [PILOT_THRESHOLD_W-1:0]         pilot_threshold;
    logic [LOS_TIMEOUT_W-1:0]             los_timeout;
    logic [SOFT_STAGES-1:0][EXT_SCALE_W-1:0] ext_scale;
  } config_t;

  // injector and alarm settings, kept inside yf_regs
  typedef struct packed {
    logic                        inject_enable;
    logic [INJECT_BASE_W-1:0]    inject_base;
    logic [INJECT_SPREAD_W-1:0]  inject_spread;
    logic [INJECT_SEED_W-1:0]    inject_seed;
    logic [ALARM_INTERVAL_W-1:0] alarm_interval;
    logic [SD_THRESHOLD_W-1:0]   sd_set;
    logic [SD_THRESHOLD_W-1:0]   sd_clear;
    logic [SF_THRESHOLD_W-1:0]   sf_set;
  } monitor_config_t;

  // ===========================================================================
  // 800G gang
  // ===========================================================================
  // secondary line FAW, the complement of the primary's
  localparam logic [FAW_W-1:0] FAW_SECONDARY = ~FAW;

  // frame counter in the braided pad, repeated over pad bits 128 to 831
  localparam int unsigned GANG_COUNT_W      = 16;
  localparam int unsigned GANG_COUNT_COPIES = BRD_PAD_W / GANG_COUNT_W;  // 44

  // exchanged data groups: odd groups of 32 data bits, 16 lane LLRs per lane
  localparam int unsigned GANG_GROUP_W     = 32;
  localparam int unsigned GANG_GROUPS      = DATA_PER_BEAT / GANG_GROUP_W;  // 31 per beat
  localparam int unsigned GANG_SLOTS       = (GANG_GROUPS + 1) / 2;         // 16 exchanged at most
  localparam int unsigned GANG_UNIT_W      = GANG_GROUP_W / BRD_LANES;      // 16 LLRs per lane
  localparam int unsigned GANG_PAD_GROUPS  = (FAW_W + BRD_PAD_W) / GANG_GROUP_W;  // 26 in beat 0
  localparam int unsigned GANG_TX_XCHG_W   = GANG_SLOTS * GANG_GROUP_W;     // 512 bits
  localparam int unsigned GANG_RX_XCHG_W   = GANG_SLOTS * GANG_GROUP_W * LLR_W;  // 2560 bits

  // deskew
  localparam int unsigned GANG_LEAD_MAX    = 32;  // S_MAX, beats
  localparam int unsigned GANG_DESKEW_BEATS = 64;
  localparam int unsigned GANG_LEAD_W      = 16;  // GANG_LEAD.LEAD, two's complement

  typedef logic [GANG_SLOTS-1:0][BRD_LANES-1:0][GANG_UNIT_W-1:0][LLR_W-1:0] gang_rx_xchg_t;
  typedef logic [GANG_SLOTS-1:0][GANG_GROUP_W-1:0] gang_tx_xchg_t;

  // Every field crosses between the instances through one register at the
  // sender and one at the receiver, and an instance takes its own fields
  // through two registers as well.
  typedef struct packed {
    // pair state, all 0 while the sender is in reset
    logic                    present;   // GANG.ENABLE
    logic                    primary;   // GANG.PRIMARY
    logic                    braided;   // CTRL.MODE is braided
    logic                    tx;        // TX_ENABLE and not TX_SOFT_RESET
    logic                    rx;        // RX_ENABLE and not RX_SOFT_RESET
    // transmit exchange
    logic                    tx_valid;
    gang_tx_xchg_t           tx_data;
    // receive line events of the framer
    logic                    line_beat;
    logic                    line_first;
    logic [GANG_COUNT_W-1:0] line_count;
    logic                    line_locked;
    logic                    line_flush;
    // receive exchange
    logic                    rx_valid;
    gang_rx_xchg_t           rx_data;
    // corrected bits of the odd block columns of a row pair
    logic                    row_valid;
    logic [ROW_COUNT_W-1:0]  row_ones;
    logic [ROW_COUNT_W-1:0]  row_zeros;
  } gang_link_t;

  // gang registers, decoded by yf_gang from GANG_BASE
  localparam logic [APB_ADDR_W-1:0] GANG_BASE   = 12'h200;
  localparam logic [APB_ADDR_W-1:0] GANG_WINDOW = 12'h0FF;  // 0x200 to 0x2FF

  typedef enum logic [APB_ADDR_W-1:0] {
    REG_GANG            = 12'h200,
    REG_GANG_STATUS     = 12'h204,
    REG_GANG_LEAD       = 12'h208,
    REG_GANG_INT_STATUS = 12'h210,
    REG_GANG_INT_ENABLE = 12'h214
  } gang_reg_addr_e;

  // GANG fields
  localparam int unsigned GANG_ENABLE  = 0;
  localparam int unsigned GANG_PRIMARY = 1;

  // GANG_STATUS fields
  localparam int unsigned GANG_STATUS_PARTNER    = 0;
  localparam int unsigned GANG_STATUS_FORMED     = 1;
  localparam int unsigned GANG_STATUS_LOCKED     = 2;
  localparam int unsigned GANG_STATUS_LEAD_VALID = 3;
  localparam int unsigned GANG_STATUS_TX_RUN     = 4;
  localparam int unsigned GANG_STATUS_RX_RUN     = 5;

  // GANG_INT_STATUS causes
  localparam int unsigned GANG_INT_CAUSES  = 4;
  localparam int unsigned GANG_INT_PARTNER = 0;
  localparam int unsigned GANG_INT_LEAD    = 1;
  localparam int unsigned GANG_INT_FLUSH   = 2;
  localparam int unsigned GANG_INT_LOCK    = 3;

endpackage
