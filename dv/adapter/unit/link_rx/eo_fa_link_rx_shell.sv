// ----------------------------------------------------------------------------
// eo_fa_link_rx_shell.sv : link receiver with flat ports, for lint and tests
// ----------------------------------------------------------------------------

module eo_fa_link_rx_shell #(
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,
    input logic rx_en,

    // Local timer
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,
    input logic [eo_pkg::CYCLE_W-1:0] timer_next_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_next_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_next_frame,

    // Fabric receive pins
    input logic                      fab_rx_valid,
    input logic [eo_pkg::DATA_W-1:0] fab_rx_data,

    // Good headers
    output logic                           header_valid,
    output logic [    eo_pkg::FRAME_W-1:0] header_frame,
    output logic [     eo_pkg::SLOT_W-1:0] header_slot,
    output logic [eo_fa_pkg::OFFSET_W-1:0] header_offset,
    output logic                           sync,

    // Deskewed cell
    output logic                                    cell_first,
    output logic                                    cell_present,
    output eo_pkg::cell_type_e                      cell_kind,
    output logic               [eo_pkg::DATA_W-1:0] cell_data,

    // Events
    output logic rx_good,
    output logic rx_crc_error,
    output logic rx_drop,
    output logic delineation_loss,
    output logic skew_early,
    output logic skew_late,

    // Best-effort receive pins
    output logic                        be_rx_header_valid,
    output logic [eo_pkg::HEADER_W-1:0] be_rx_header,
    output logic                        be_rx_beat_valid,
    output logic [  eo_pkg::BEAT_W-1:0] be_rx_beat,
    output logic [  eo_pkg::DATA_W-1:0] be_rx_data
);

  eo_fa_timer_if timer ();

  // Timer fields the receiver does not read
  assign timer.local_time    = '0;
  assign timer.load          = 1'b0;
  assign timer.tx_cycle      = '0;
  assign timer.tx_slot       = '0;
  assign timer.tx_frame      = '0;
  assign timer.tx_next_cycle = '0;
  assign timer.tx_next_slot  = '0;
  assign timer.tx_next_frame = '0;
  assign timer.tx_load       = 1'b0;
  assign timer.locked        = 1'b0;
  assign timer.mismatches    = '0;
  assign timer.lock_loss     = 1'b0;

  assign timer.cycle         = timer_cycle;
  assign timer.slot          = timer_slot;
  assign timer.frame         = timer_frame;
  assign timer.next_cycle    = timer_next_cycle;
  assign timer.next_slot     = timer_next_slot;
  assign timer.next_frame    = timer_next_frame;

  eo_fa_link_rx #(
      .BEATS(BEATS),
      .SLOTS(SLOTS)
  ) u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_en             (rx_en),
      .timer             (timer),
      .fab_rx_valid      (fab_rx_valid),
      .fab_rx_data       (fab_rx_data),
      .header_valid      (header_valid),
      .header_frame      (header_frame),
      .header_slot       (header_slot),
      .header_offset     (header_offset),
      .sync              (sync),
      .cell_first        (cell_first),
      .cell_present      (cell_present),
      .cell_kind         (cell_kind),
      .cell_data         (cell_data),
      .rx_good           (rx_good),
      .rx_crc_error      (rx_crc_error),
      .rx_drop           (rx_drop),
      .delineation_loss  (delineation_loss),
      .skew_early        (skew_early),
      .skew_late         (skew_late),
      .be_rx_header_valid(be_rx_header_valid),
      .be_rx_header      (be_rx_header),
      .be_rx_beat_valid  (be_rx_beat_valid),
      .be_rx_beat        (be_rx_beat),
      .be_rx_data        (be_rx_data)
  );

endmodule
