// ----------------------------------------------------------------------------
// eo_fa_ingress_formal.sv : ingress buffer and segmenter proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_ingress_formal #(
    parameter int CHANNELS     = 4,
    parameter int BEATS        = 2,
    parameter int SLOTS        = 16,
    parameter int CONTROL      = 8,
    parameter int BUFFER_WORDS = 32
) (
    input logic clk,

    // Timer, lock and settings, free in every cycle
    input logic                                                                         tx_load,
    input logic                  [eo_pkg::CYCLE_W+$clog2(SLOTS)-1:0]                    tx_value,
    input logic                                                                         locked,
    input logic                  [            eo_fa_pkg::TIME_W-1:0]                    local_time,
    input logic                  [            eo_fa_pkg::PLANES-1:0]                    tx_en,
    input logic                  [                     CHANNELS-1:0]                    in_en,
    input logic                  [                     CHANNELS-1:0][eo_pkg::TAG_W-1:0] conn_tag,
    input logic                                                                         row_valid,
    input eo_fa_pkg::map_entry_t [            eo_fa_pkg::PLANES-1:0]                    row_entry,

    // Pins
    input logic                                                 cl_rx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0]                      cl_rx_channel,
    input logic [      eo_pkg::DATA_W-1:0]                      cl_rx_data,
    input logic [   eo_fa_pkg::PLANES-1:0]                      be_request_valid,
    input logic [   eo_fa_pkg::PLANES-1:0][ eo_pkg::PORT_W-1:0] be_request_port,
    input logic [   eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_request_count,
    input logic [   eo_fa_pkg::PLANES-1:0]                      be_credit_valid,
    input logic [   eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_credit_count,
    input logic [   eo_fa_pkg::PLANES-1:0]                      be_cell_valid,
    input logic [   eo_fa_pkg::PLANES-1:0][  eo_pkg::TAG_W-1:0] be_cell_tag,
    input logic [   eo_fa_pkg::PLANES-1:0][ eo_pkg::DATA_W-1:0] be_cell_data
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int TIMER_W = CYCLE_W + $clog2(SLOTS);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Units
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  logic                           be_announce_valid;
  logic [FRAME_W-1:0]             be_announce_frame;
  logic [ SLOT_W-1:0]             be_announce_slot;
  logic [ PLANES-1:0]             be_announce_reserved;
  logic [ PLANES-1:0]             be_announce_active;
  logic [ PLANES-1:0]             fab_tx_valid;
  logic [ PLANES-1:0][DATA_W-1:0] fab_tx_data;

  // Transmit timer within one frame, with loads to any position
  logic [TIMER_W-1:0]             tx_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tx_count_q <= '0;
    else if (tx_load) tx_count_q <= tx_value;
    else tx_count_q <= tx_count_q + 1'b1;
  end

  assign timer.tx_cycle   = tx_count_q[CYCLE_W-1:0];
  assign timer.tx_slot    = SLOT_W'(tx_count_q[TIMER_W-1:CYCLE_W]);
  assign timer.tx_frame   = '0;
  assign timer.tx_load    = tx_load && rst_n;
  assign timer.locked     = locked;
  assign timer.local_time = local_time;

  // Regions of one row each, channel c at row c
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_config
    assign config_regs.in_base[channel] = BASE_W'(channel);
    assign config_regs.in_size[channel] = '0;
  end

  assign config_regs.in_en    = in_en;
  assign config_regs.tx_en    = tx_en;
  assign config_regs.conn_tag = conn_tag;

  // Map rows never name a channel out of range or reserve a control slot
  assign ingress_row.valid    = row_valid;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_row
    assign ingress_row.entry[plane].reserved = row_entry[plane].reserved;
    assign ingress_row.entry[plane].channel  = row_entry[plane].channel % CHANNEL_W'(CHANNELS);
  end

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

`endif
