// ----------------------------------------------------------------------------
// eo_fa_ingress_lint.sv : ingress buffer and segmenter with sized interfaces
// ----------------------------------------------------------------------------
// A unit with interface ports takes the interfaces' default sizes when it is
// the top, so the proof-size lint runs through this wrapper.

module eo_fa_ingress_lint #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL      = eo_pkg::CONTROL_PERIOD,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                            cl_rx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] cl_rx_channel,
    input logic [      eo_pkg::DATA_W-1:0] cl_rx_data,

    output logic                                              be_announce_valid,
    output logic [  eo_pkg::FRAME_W-1:0]                      be_announce_frame,
    output logic [   eo_pkg::SLOT_W-1:0]                      be_announce_slot,
    output logic [eo_fa_pkg::PLANES-1:0]                      be_announce_reserved,
    output logic [eo_fa_pkg::PLANES-1:0]                      be_announce_active,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_request_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][ eo_pkg::PORT_W-1:0] be_request_port,
    input  logic [eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_request_count,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_credit_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_credit_count,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_cell_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][  eo_pkg::TAG_W-1:0] be_cell_tag,
    input  logic [eo_fa_pkg::PLANES-1:0][ eo_pkg::DATA_W-1:0] be_cell_data,

    output logic [eo_fa_pkg::PLANES-1:0]                     fab_tx_valid,
    output logic [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] fab_tx_data
);

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  eo_fa_ingress #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .timer        (timer),
      .config_regs  (config_regs),
      .cl_rx_valid  (cl_rx_valid),
      .cl_rx_channel(cl_rx_channel),
      .cl_rx_data   (cl_rx_data),
      .takes        (takes),
      .events       (events)
  );

  eo_fa_segmenter #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_segmenter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timer               (timer),
      .config_regs         (config_regs),
      .row                 (ingress_row),
      .takes               (takes),
      .events              (events),
      .be_announce_valid   (be_announce_valid),
      .be_announce_frame   (be_announce_frame),
      .be_announce_slot    (be_announce_slot),
      .be_announce_reserved(be_announce_reserved),
      .be_announce_active  (be_announce_active),
      .be_request_valid    (be_request_valid),
      .be_request_port     (be_request_port),
      .be_request_count    (be_request_count),
      .be_credit_valid     (be_credit_valid),
      .be_credit_count     (be_credit_count),
      .be_cell_valid       (be_cell_valid),
      .be_cell_tag         (be_cell_tag),
      .be_cell_data        (be_cell_data),
      .fab_tx_valid        (fab_tx_valid),
      .fab_tx_data         (fab_tx_data)
  );

endmodule
