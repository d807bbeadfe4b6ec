// ----------------------------------------------------------------------------
// eo_fa_pkg.sv : fabric adapter parameters, fields and types
// ----------------------------------------------------------------------------

package eo_fa_pkg;
  import eo_pkg::*;

  // ==========================================================================
  // Production sizes
  // ==========================================================================
  // Defaults of the matching module parameters. Field widths stay at
  // production size in every build.

  localparam int PLANES = 2;
  localparam int NUM_CHANNELS = 64;
  localparam int BUFFER_WORDS_DEFAULT = 2048;
  localparam int LANES = 8;
  localparam int REGION_WORDS_MAX = 256;
  localparam int PLANE_COUNTERS = 10;
  localparam int CHANNEL_COUNTERS = 14;

  // ==========================================================================
  // Field widths
  // ==========================================================================

  localparam int CHANNEL_W = 6;
  localparam int WORD_NUM_W = 16;
  localparam int WORDS_W = 4;
  localparam int TIME_W = 24;
  localparam int OFFSET_W = 16;
  localparam int TX_OFFSET_W = 10;
  localparam int ALIGN_W = 5;
  localparam int BASE_W = 8;
  localparam int SIZE_W = 3;
  localparam int LEVEL_W = 9;
  localparam int GENERATION_W = 2;
  localparam int PLAY_TAG_W = GENERATION_W + WORD_NUM_W - 3;
  localparam int MISMATCH_W = 3;
  localparam int EVENT_COUNT_W = 3;
  localparam int FILL_WORDS = 8;

  // Clock recovery
  localparam int PHASE_W = 48;
  localparam int PHASE_INT_W = 16;
  localparam int FREQ_W = 32;
  localparam int INTEGRAL_W = 48;
  localparam int DELAY_W = 24;
  localparam int SHIFT_W = 5;
  localparam int THRESHOLD_W = 16;
  localparam int LOCK_CELLS_W = 8;
  localparam int HOLDOVER_W = 16;

  // ==========================================================================
  // Register limits and reset values
  // ==========================================================================

  localparam int RX_ALIGN_MIN = 7;
  localparam int RX_ALIGN_MAX = 31;
  localparam int RX_ALIGN_RESET = 19;
  localparam int TX_OFFSET_LIMIT = 256;
  localparam int LOCK_MISMATCH_LIMIT = 7;
  localparam int SIZE_CODE_MAX = 5;

  localparam logic [THRESHOLD_W-1:0] LOCK_THRESHOLD_RESET = 16'h0080;
  localparam logic [THRESHOLD_W-1:0] UNLOCK_THRESHOLD_RESET = 16'h0200;
  localparam logic [THRESHOLD_W-1:0] REACQUIRE_THRESHOLD_RESET = 16'h0800;
  localparam logic [LOCK_CELLS_W-1:0] LOCK_CELLS_RESET = 8'd64;
  localparam logic [HOLDOVER_W-1:0] HOLDOVER_SLOTS_RESET = 16'd1024;

  // ==========================================================================
  // Timing, in cycles from the start T of a slot
  // ==========================================================================
  // Transmit steps count from T of the transmit timer's slot and are
  // negative. Receive and egress steps count from T of the local slot that
  // the cell is stamped with. Beat 0 of a cell at offset o reaches the pins
  // in T + RX_WINDOW_OFFSET + o (eo_pkg), and its header is reported two
  // cycles later.

  localparam int TX_MAP_READ = -40;
  localparam int TX_MAP_ROW = -38;
  localparam int TX_ACTIVE_SAMPLE = -33;
  localparam int TX_ANNOUNCE = -32;
  localparam int TX_ANSWER = -16;
  localparam int TX_TAG_SAMPLE = -10;
  localparam int TX_TAKE_FORM = -9;
  localparam int TX_TAKE = -8;
  localparam int TX_BE_BEAT = -8;
  localparam int TX_LEVEL_FALL = -7;
  localparam int TX_READ_PLANE0 = -7;
  localparam int TX_READ_PLANE1 = -6;
  localparam int TX_WORDS_PLANE0 = -2;
  localparam int TX_WORDS_PLANE1 = -1;
  localparam int TX_MAP_AHEAD_SLOTS = 5;
  localparam int TX_FIRST_SLOT = 5;

  localparam int RX_HEADER_REPORT = 2;
  localparam int RX_LOAD_LEAD = 3;
  localparam int RX_DESKEW_READ = 39;
  localparam int RX_DESKEW_TAG = 40;
  localparam int RX_CELL = 41;

  localparam int EG_MAP_READ = 32;
  localparam int EG_MAP_ROW = 34;
  localparam int EG_CHECK_PLANE0 = 48;
  localparam int EG_CHECK_PLANE1 = 49;
  localparam int EG_MAP_BEHIND_SLOTS = 10;

  localparam int IN_DECIDE = 1;
  localparam int IN_WRITE = 3;
  localparam int PLAY_READ = 2;
  localparam int PLAY_PIN = 4;

  // ==========================================================================
  // Slot map row
  // ==========================================================================

  typedef struct packed {
    logic                 reserved;
    logic [CHANNEL_W-1:0] channel;
  } map_entry_t;

  // ==========================================================================
  // Adaptation header
  // ==========================================================================
  // Cell bytes 16 to 31, bits 127:0 of beat 0. The CRC covers bytes 16 to 29
  // with the header's polynomial, so eo_pkg::crc16_parallel applies to bits
  // 127:16 as it stands.

  typedef struct packed {
    logic [2:0]            zero_high;
    logic                  ts_valid;
    logic [WORDS_W-1:0]    words;
    logic [WORD_NUM_W-1:0] sent;
    logic [WORD_NUM_W-1:0] received;
    logic [TIME_W-1:0]     timestamp;
    logic [47:0]           zero_low;
    logic [CRC_W-1:0]      crc;
  } adapt_header_t;

  // ==========================================================================
  // Counter indices
  // ==========================================================================

  typedef enum int {
    PLANE_RX_GOOD          = 0,
    PLANE_RX_CRC_ERROR     = 1,
    PLANE_RX_DROP          = 2,
    PLANE_DELINEATION_LOSS = 3,
    PLANE_SKEW_EARLY       = 4,
    PLANE_SKEW_LATE        = 5,
    PLANE_UNRESERVED       = 6,
    PLANE_TX_TDM           = 7,
    PLANE_TX_BE            = 8,
    PLANE_TX_IDLE          = 9
  } plane_counter_e;

  typedef enum int {
    CHANNEL_IN_WORDS       = 0,
    CHANNEL_IN_DROP        = 1,
    CHANNEL_CELLS_SENT     = 2,
    CHANNEL_CELLS_RECEIVED = 3,
    CHANNEL_DROP_DISABLED  = 4,
    CHANNEL_DROP_TAG       = 5,
    CHANNEL_DROP_ADAPT     = 6,
    CHANNEL_DUPLICATE      = 7,
    CHANNEL_OUT_OVERFLOW   = 8,
    CHANNEL_LATE           = 9,
    CHANNEL_PLAYED         = 10,
    CHANNEL_FILL_LOST      = 11,
    CHANNEL_FILL_UNDERRUN  = 12,
    CHANNEL_ACQUISITIONS   = 13
  } channel_counter_e;

  // ==========================================================================
  // Sizes derived from the parameters
  // ==========================================================================

  // Timestamp range: the local timer's whole range where it is below 2^24
  function automatic int time_width(input int slots);
    return (19 + $clog2(slots) < TIME_W) ? 19 + $clog2(slots) : TIME_W;
  endfunction

  // Largest region size code: 256 words, or a quarter of the buffer
  function automatic int size_code_max(input int buffer_words);
    int region_max;
    region_max = (buffer_words / 4 < REGION_WORDS_MAX) ? buffer_words / 4 : REGION_WORDS_MAX;
    return $clog2(region_max) - 3;
  endfunction

  // Local time of a timer value, modulo 2^TIME_W; the caller keeps the low
  // time_width(slots) bits
  function automatic logic [TIME_W-1:0] local_time(
      input logic [FRAME_W-1:0] frame, input logic [SLOT_W-1:0] slot,
      input logic [CYCLE_W-1:0] cycle, input int slots);
    logic [FRAME_W+SLOT_W+CYCLE_W-1:0] position;
    position = ({frame, SLOT_W'(0), CYCLE_W'(0)} >> (SLOT_W - $clog2(slots))) |
        {FRAME_W'(0), slot, cycle};
    return TIME_W'(position);
  endfunction

endpackage
