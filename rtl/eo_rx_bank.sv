// ----------------------------------------------------------------------------
// eo_rx_bank.sv : receive ports of the element
// ----------------------------------------------------------------------------

module eo_rx_bank #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [PORTS-1:0]                     rx_valid,
    input logic [PORTS-1:0][eo_pkg::DATA_W-1:0] rx_data,

    eo_timer_if.sink     timer,
    eo_port_ctrl_if.unit port_ctrl,
    eo_cell_if.rx        cells,
    eo_rx_hdr_if.rx      headers,
    eo_event_if.rx       events
);
  import eo_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int GROUPS = (PORTS + TIMER_GROUP_PORTS - 1) / TIMER_GROUP_PORTS;

  // ==========================================================================
  // Timer copies
  // ==========================================================================
  // Every group of ports decodes its own copy, so no timer net runs across
  // the bank. The copies load the timer's next state, which holds zero through
  // reset, and keep stops synthesis merging them back into one.

  logic [GROUPS-1:0][  CYCLE_W-1:0] cycle_q;
  logic [GROUPS-1:0][SLOT_BITS-1:0] slot_q;
  logic [GROUPS-1:0][  FRAME_W-1:0] frame_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_timer
    (* keep *)
    always_ff @(posedge clk) begin
      cycle_q[group] <= timer.next_cycle;
      slot_q[group]  <= timer.next_slot[SLOT_BITS-1:0];
      frame_q[group] <= timer.next_frame;
    end
  end

  // Ports read only the copies, and slot bits above the frame length stay
  // zero in the proof build
  logic unused_timer;
  assign unused_timer = ^{timer.cycle, timer.slot, timer.frame, timer.next_slot};

  // ==========================================================================
  // Ports
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    eo_rx_port #(
        .BEATS(BEATS),
        .SLOTS(SLOTS)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .rx_valid        (rx_valid[port]),
        .rx_data         (rx_data[port]),
        .rx_active       (port_ctrl.rx_active[port]),
        .timer_cycle     (cycle_q[port/TIMER_GROUP_PORTS]),
        .timer_slot      (slot_q[port/TIMER_GROUP_PORTS]),
        .timer_frame     (frame_q[port/TIMER_GROUP_PORTS]),
        .cell_first      (cells.first[port]),
        .cell_present    (cells.present[port]),
        .cell_type       (cells.cell_type[port]),
        .cell_data       (cells.data[port]),
        .header_valid    (headers.valid[port]),
        .request_valid   (headers.request_valid[port]),
        .request_port    (headers.request_port[port]),
        .request_count   (headers.request_count[port]),
        .credit_valid    (headers.credit_valid[port]),
        .credit_count    (headers.credit_count[port]),
        .rx_good         (events.rx_good[port]),
        .rx_crc_error    (events.rx_crc_error[port]),
        .rx_drop         (events.rx_drop[port]),
        .delineation_loss(events.delineation_loss[port]),
        .skew_early      (events.skew_early[port]),
        .skew_late       (events.skew_late[port]),
        .sync            (events.sync[port])
    );
  end

endmodule
