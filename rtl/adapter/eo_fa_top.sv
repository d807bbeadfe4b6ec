// ----------------------------------------------------------------------------
// eo_fa_top.sv : line-card fabric adapter
// ----------------------------------------------------------------------------

module eo_fa_top #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL      = eo_pkg::CONTROL_PERIOD,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Client ingress
    input logic                            cl_rx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] cl_rx_channel,
    input logic [      eo_pkg::DATA_W-1:0] cl_rx_data,

    // Client egress
    output logic                            cl_tx_valid,
    output logic [eo_fa_pkg::CHANNEL_W-1:0] cl_tx_channel,
    output logic [      eo_pkg::DATA_W-1:0] cl_tx_data,
    output logic                            cl_tx_fill,

    // Fabric links
    output logic [eo_fa_pkg::PLANES-1:0]                     fab_tx_valid,
    output logic [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] fab_tx_data,
    input  logic [eo_fa_pkg::PLANES-1:0]                     fab_rx_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] fab_rx_data,

    // Best-effort port, transmit side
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

    // Best-effort port, receive side
    output logic [eo_fa_pkg::PLANES-1:0]                       be_rx_header_valid,
    output logic [eo_fa_pkg::PLANES-1:0][eo_pkg::HEADER_W-1:0] be_rx_header,
    output logic [eo_fa_pkg::PLANES-1:0]                       be_rx_beat_valid,
    output logic [eo_fa_pkg::PLANES-1:0][  eo_pkg::BEAT_W-1:0] be_rx_beat,
    output logic [eo_fa_pkg::PLANES-1:0][  eo_pkg::DATA_W-1:0] be_rx_data,

    // APB
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int ROW_W = $clog2(BUFFER_WORDS / LANES);

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_rx_header_if headers ();
  eo_fa_cell_if cells ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_map_row_if egress_row ();
  eo_fa_map_host_if map_host ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_play_write_if #(
      .CHANNELS(CHANNELS),
      .ROW_W   (ROW_W)
  ) play ();
  eo_fa_sample_if samples ();
  eo_fa_nco_if #(.CHANNELS(CHANNELS)) nco ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_dpll_host_if #(.CHANNELS(CHANNELS)) dpll_host ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  // ==========================================================================
  // Timer and lock
  // ==========================================================================

  eo_fa_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .config_regs(config_regs),
      .headers    (headers),
      .timer      (timer)
  );

  // ==========================================================================
  // Link receive
  // ==========================================================================

  logic [PLANES-1:0] cell_first;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_link
    eo_fa_link_rx #(
        .BEATS(BEATS),
        .SLOTS(SLOTS)
    ) u_link (
        .clk               (clk),
        .rst_n             (rst_n),
        .rx_en             (config_regs.rx_en[plane]),
        .timer             (timer),
        .fab_rx_valid      (fab_rx_valid[plane]),
        .fab_rx_data       (fab_rx_data[plane]),
        .header_valid      (headers.valid[plane]),
        .header_frame      (headers.frame[plane]),
        .header_slot       (headers.slot[plane]),
        .header_offset     (headers.offset[plane]),
        .sync              (headers.sync[plane]),
        .cell_first        (cell_first[plane]),
        .cell_present      (cells.present[plane]),
        .cell_kind         (cells.kind[plane]),
        .cell_data         (cells.data[plane]),
        .rx_good           (events.rx_good[plane]),
        .rx_crc_error      (events.rx_crc_error[plane]),
        .rx_drop           (events.rx_drop[plane]),
        .delineation_loss  (events.delineation_loss[plane]),
        .skew_early        (events.skew_early[plane]),
        .skew_late         (events.skew_late[plane]),
        .be_rx_header_valid(be_rx_header_valid[plane]),
        .be_rx_header      (be_rx_header[plane]),
        .be_rx_beat_valid  (be_rx_beat_valid[plane]),
        .be_rx_beat        (be_rx_beat[plane]),
        .be_rx_data        (be_rx_data[plane])
    );
  end

  // Both planes read their deskew entries in the same cycles
  assign cells.first = cell_first[0];

  logic unused_first;
  assign unused_first = ^cell_first[PLANES-1:1];

  // ==========================================================================
  // Slot maps
  // ==========================================================================

  eo_fa_slot_maps #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_maps (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .host       (map_host),
      .ingress_row(ingress_row),
      .egress_row (egress_row)
  );

  // ==========================================================================
  // Ingress path
  // ==========================================================================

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

  // ==========================================================================
  // Egress path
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

  eo_fa_dpll #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS)
  ) u_dpll (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .config_regs(config_regs),
      .samples    (samples),
      .nco        (nco),
      .host       (dpll_host)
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

  // ==========================================================================
  // Control and status
  // ==========================================================================

  eo_fa_csr #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .CONTROL     (CONTROL),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .timer      (timer),
      .headers    (headers),
      .config_regs(config_regs),
      .maps       (map_host),
      .dpll       (dpll_host),
      .events     (events),
      .levels     (takes),
      .counts     (play)
  );

endmodule
