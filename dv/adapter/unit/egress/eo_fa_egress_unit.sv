// ----------------------------------------------------------------------------
// eo_fa_egress_unit.sv : reassembler and playout with flat ports
// ----------------------------------------------------------------------------

module eo_fa_egress_unit #(
    parameter  int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter  int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter  int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter  int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT,
    localparam int ROW_W        = $clog2(BUFFER_WORDS / eo_fa_pkg::LANES)
) (
    input logic clk,
    input logic rst_n,

    // Timer load and settings
    input logic                                             timer_load,
    input logic [      CHANNELS-1:0]                        out_en,
    input logic [      CHANNELS-1:0][eo_fa_pkg::BASE_W-1:0] out_base,
    input logic [      CHANNELS-1:0][eo_fa_pkg::SIZE_W-1:0] out_size,
    input logic [      CHANNELS-1:0][    eo_pkg::TAG_W-1:0] expect_tag,
    input logic [eo_pkg::DATA_W-1:0]                        fill,

    // Egress map row and cells
    input logic                                                              row_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0]                     row_entry,
    input logic                                                              cell_first,
    input logic                  [eo_fa_pkg::PLANES-1:0]                     cell_present,
    input eo_pkg::cell_type_e    [eo_fa_pkg::PLANES-1:0]                     cell_kind,
    input logic                  [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] cell_data,

    // Clock recovery
    input  logic                              nco_load,
    input  logic [              CHANNELS-1:0] nco_tick,
    input  logic [  eo_fa_pkg::CHANNEL_W-1:0] nco_load_channel,
    input  logic [eo_fa_pkg::PHASE_INT_W-1:0] nco_load_phase,
    output logic                              sample_valid,
    output logic [  eo_fa_pkg::CHANNEL_W-1:0] sample_channel,
    output logic                              sample_acquire,
    output logic [ eo_fa_pkg::WORD_NUM_W-1:0] sample_received,
    output logic [     eo_fa_pkg::TIME_W-1:0] sample_timestamp,
    input  logic                              reacquire,
    input  logic [  eo_fa_pkg::CHANNEL_W-1:0] reacquire_channel,

    // Channel state and events
    output logic [         CHANNELS-1:0][   eo_fa_pkg::WORD_NUM_W-1:0] expected,
    output logic [         CHANNELS-1:0][   eo_fa_pkg::WORD_NUM_W-1:0] played,
    output logic [         CHANNELS-1:0]                               acquired,
    output logic [         CHANNELS-1:0]                               acquisition,
    output logic [eo_fa_pkg::PLANES-1:0]                               unreserved,
    output logic [         CHANNELS-1:0]                               cells_received,
    output logic [         CHANNELS-1:0]                               drop_disabled,
    output logic [         CHANNELS-1:0]                               drop_tag,
    output logic [         CHANNELS-1:0]                               drop_adapt,
    output logic [         CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] duplicate,
    output logic [         CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] out_overflow,
    output logic [         CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] late,
    output logic [         CHANNELS-1:0]                               played_word,
    output logic [         CHANNELS-1:0]                               fill_lost,
    output logic [         CHANNELS-1:0]                               fill_underrun,

    // Client egress
    output logic                            cl_tx_valid,
    output logic [eo_fa_pkg::CHANNEL_W-1:0] cl_tx_channel,
    output logic [      eo_pkg::DATA_W-1:0] cl_tx_data,
    output logic                            cl_tx_fill
);

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_map_row_if egress_row ();
  eo_fa_cell_if cells ();
  eo_fa_play_write_if #(
      .CHANNELS(CHANNELS),
      .ROW_W   (ROW_W)
  ) play ();
  eo_fa_sample_if samples ();
  eo_fa_nco_if #(.CHANNELS(CHANNELS)) nco ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  assign timer.load                = timer_load;
  assign config_regs.out_en        = out_en;
  assign config_regs.out_base      = out_base;
  assign config_regs.out_size      = out_size;
  assign config_regs.expect_tag    = expect_tag;
  assign config_regs.fill          = fill;
  assign egress_row.valid          = row_valid;
  assign egress_row.entry          = row_entry;
  assign cells.first               = cell_first;
  assign cells.present             = cell_present;
  assign cells.kind                = cell_kind;
  assign cells.data                = cell_data;
  assign nco.tick                  = nco_tick;
  assign nco.load                  = nco_load;
  assign nco.load_channel          = nco_load_channel;
  assign nco.load_phase            = nco_load_phase;
  assign samples.reacquire         = reacquire;
  assign samples.reacquire_channel = reacquire_channel;

  assign sample_valid              = samples.valid;
  assign sample_channel            = samples.channel;
  assign sample_acquire            = samples.acquire;
  assign sample_received           = samples.received;
  assign sample_timestamp          = samples.timestamp;
  assign expected                  = play.expected;
  assign played                    = play.played;
  assign acquired                  = events.acquired;
  assign acquisition               = events.acquisition;
  assign unreserved                = events.unreserved;
  assign cells_received            = events.cells_received;
  assign drop_disabled             = events.drop_disabled;
  assign drop_tag                  = events.drop_tag;
  assign drop_adapt                = events.drop_adapt;
  assign duplicate                 = events.duplicate;
  assign out_overflow              = events.out_overflow;
  assign late                      = events.late;
  assign played_word               = events.played_word;
  assign fill_lost                 = events.fill_lost;
  assign fill_underrun             = events.fill_underrun;

  // ==========================================================================
  // Units
  // ==========================================================================

  eo_fa_reassembler #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_reassembler (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .config_regs(config_regs),
      .row        (egress_row),
      .cells      (cells),
      .play       (play),
      .samples    (samples),
      .events     (events)
  );

  eo_fa_playout #(
      .CHANNELS    (CHANNELS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_playout (
      .clk          (clk),
      .rst_n        (rst_n),
      .config_regs  (config_regs),
      .nco          (nco),
      .play         (play),
      .events       (events),
      .cl_tx_valid  (cl_tx_valid),
      .cl_tx_channel(cl_tx_channel),
      .cl_tx_data   (cl_tx_data),
      .cl_tx_fill   (cl_tx_fill)
  );

endmodule
