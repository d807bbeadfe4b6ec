// ----------------------------------------------------------------------------
// eo_fa_csr_pkg.sv : adapter register map, fields and access types
// ----------------------------------------------------------------------------

package eo_fa_csr_pkg;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_CONFIG = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_ALIGN = 16'h000C;
  localparam logic [15:0] ADDR_TX_OFFSET = 16'h0010;
  localparam logic [15:0] ADDR_LOCK_STATUS = 16'h0014;
  localparam logic [15:0] ADDR_TIMER = 16'h0018;
  localparam logic [15:0] ADDR_TX_TIMER = 16'h001C;
  localparam logic [15:0] ADDR_SWITCH_FRAME = 16'h0020;
  localparam logic [15:0] ADDR_SWITCH_CTRL = 16'h0024;
  localparam logic [15:0] ADDR_MAP_STATUS = 16'h0028;
  localparam logic [15:0] ADDR_MAP_ACCESS = 16'h0030;
  localparam logic [15:0] ADDR_MAP_DATA = 16'h0034;
  localparam logic [15:0] ADDR_LOCK_THRESHOLD = 16'h0060;
  localparam logic [15:0] ADDR_UNLOCK_THRESHOLD = 16'h0064;
  localparam logic [15:0] ADDR_REACQUIRE_THRESHOLD = 16'h0068;
  localparam logic [15:0] ADDR_LOCK_CELLS = 16'h006C;
  localparam logic [15:0] ADDR_HOLDOVER_SLOTS = 16'h0070;
  localparam logic [15:0] ADDR_INT_STATUS = 16'h0078;
  localparam logic [15:0] ADDR_INT_ENABLE = 16'h007C;

  // Windows, by the address bits above the window
  localparam logic [10:0] PAGE_FILL = 11'h002;  // 0x0040, 8 words
  localparam logic [12:0] PAGE_PLANE_CTRL = 13'h0020;  // 0x0100, 2 words
  localparam logic [12:0] PAGE_PLANE_STATUS = 13'h0024;  // 0x0120
  localparam logic [12:0] PAGE_PLANE_OFFSET = 13'h0028;  // 0x0140
  localparam logic [8:0] PAGE_PLANE_COUNTER = 9'h008;  // 0x0400, 16 words per plane
  localparam logic [3:0] PAGE_CHANNEL = 4'h1;  // 0x1000, 16 words per channel
  localparam logic [3:0] PAGE_CHANNEL_COUNTER = 4'h4;  // 0x4000, 16 words per channel

  localparam logic [31:0] ID_VALUE = 32'h454F_4101;

  localparam int COUNTER_INDEX_W = 4;
  localparam int REGISTER_INDEX_W = 4;
  localparam int FILL_INDEX_W = 3;
  localparam int INTERRUPTS = 5;
  localparam int PLANE_ALARMS = 4;
  localparam int CHANNEL_ALARMS = 8;

  // Channel block, by word offset
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_CTRL = 4'h0;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_STATUS = 4'h1;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_IN_BUFFER = 4'h2;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_OUT_BUFFER = 4'h3;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_CONN_TAG = 4'h4;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_EXPECT_TAG = 4'h5;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_DELAY = 4'h6;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_NOMINAL = 4'h7;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_RANGE = 4'h8;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_LOOP = 4'h9;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_FREQ = 4'hA;
  localparam logic [REGISTER_INDEX_W-1:0] REG_CH_LEVEL = 4'hB;

  // ==========================================================================
  // Field positions
  // ==========================================================================

  localparam int BIT_LOCK_ENABLE = 0;
  localparam int BIT_REF_PLANE = 0;
  localparam int RX_ALIGN_LSB = 8;
  localparam int BIT_TIMER_LOCKED = 0;
  localparam int MISMATCHES_LSB = 8;
  localparam int TIMER_FRAME_LSB = 16;
  localparam int BIT_ARM = 0;
  localparam int BIT_DISARM = 1;
  localparam int BIT_COMMIT_VALID = 2;
  localparam int BIT_ACTIVE_VALID = 0;
  localparam int BIT_ACTIVE_BANK = 1;
  localparam int BIT_SHADOW_VALID = 2;
  localparam int BIT_ARMED = 3;
  localparam int BIT_DRAINING = 4;
  localparam int BIT_EGRESS_ACTIVE_BANK = 5;
  localparam int BIT_MAP_WRITE = 16;
  localparam int BIT_MAP_ACTIVE = 17;
  localparam int BIT_MAP_EGRESS = 18;
  localparam int MAP_PLANE_BITS = 8;
  localparam int BIT_MAP_RESERVED = 7;
  localparam int BIT_RX_EN = 0;
  localparam int BIT_TX_EN = 1;
  localparam int BIT_SYNC = 0;
  localparam int PLANE_ALARM_LSB = 1;
  localparam int BIT_OFFSET_SEEN = 31;
  localparam int BIT_IN_EN = 0;
  localparam int BIT_OUT_EN = 1;
  localparam int BIT_ACQUIRED = 0;
  localparam int BIT_LOCKED = 1;
  localparam int BIT_HOLDOVER = 2;
  localparam int CHANNEL_ALARM_LSB = 8;
  localparam int BUFFER_SIZE_LSB = 16;
  localparam int LOOP_KI_LSB = 8;
  localparam int LEVEL_SPAN_LSB = 16;

  // Interrupt status bits
  localparam int INT_PLANE_ALARM = 0;
  localparam int INT_CHANNEL_ALARM = 1;
  localparam int INT_LOCK_LOSS = 2;
  localparam int INT_SWITCH_DONE = 3;
  localparam int INT_SWITCH_MISSED = 4;

  // Plane alarm bits, CH_STATUS alarm bits from bit 8
  localparam int ALARM_DELINEATION_LOSS = 0;
  localparam int ALARM_SKEW_EARLY = 1;
  localparam int ALARM_SKEW_LATE = 2;
  localparam int ALARM_UNRESERVED = 3;
  localparam int ALARM_IN_OVERFLOW = 0;
  localparam int ALARM_TAG = 1;
  localparam int ALARM_ADAPT = 2;
  localparam int ALARM_OUT_OVERFLOW = 3;
  localparam int ALARM_LATE = 4;
  localparam int ALARM_LOST = 5;
  localparam int ALARM_UNDERRUN = 6;
  localparam int ALARM_UNLOCK = 7;

  // ==========================================================================
  // Access types
  // ==========================================================================

  typedef struct packed {
    logic id;
    logic configuration;
    logic ctrl;
    logic align;
    logic tx_offset;
    logic lock_status;
    logic timer;
    logic tx_timer;
    logic switch_frame;
    logic switch_ctrl;
    logic map_status;
    logic map_access;
    logic map_data;
    logic lock_threshold;
    logic unlock_threshold;
    logic reacquire_threshold;
    logic lock_cells;
    logic holdover_slots;
    logic int_status;
    logic int_enable;
    logic fill;
    logic plane_ctrl;
    logic plane_status;
    logic plane_offset;
    logic plane_counter;
    logic ch_ctrl;
    logic ch_status;
    logic ch_in_buffer;
    logic ch_out_buffer;
    logic ch_conn_tag;
    logic ch_expect_tag;
    logic ch_delay;
    logic ch_nominal;
    logic ch_range;
    logic ch_loop;
    logic ch_freq;
    logic ch_level;
    logic channel_counter;
  } address_hit_t;

  typedef enum logic [1:0] {
    ACCESS_LOCAL,
    ACCESS_CTRL,
    ACCESS_MAP,
    ACCESS_COUNTER
  } access_e;

endpackage
