// ----------------------------------------------------------------------------
// eo_tx_bank.sv : transmit ports of the element
// ----------------------------------------------------------------------------

module eo_tx_bank #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    eo_timer_if.sink     timer,
    eo_port_ctrl_if.unit port_ctrl,
    eo_xbar_tx_if.tx     switched,
    eo_grant_tx_if.tx    grants,
    eo_event_if.tx       events,

    output logic [PORTS-1:0]                     tx_valid,
    output logic [PORTS-1:0][eo_pkg::DATA_W-1:0] tx_data
);
  import eo_pkg::*;

  localparam int GROUPS = (PORTS + TIMER_GROUP_PORTS - 1) / TIMER_GROUP_PORTS;

  // ==========================================================================
  // Timer copies
  // ==========================================================================
  // One copy per group of ports, loaded from the timer's next state and kept
  // apart in synthesis, as in the receive bank.

  logic [GROUPS-1:0][CYCLE_W-1:0] cycle_q;
  logic [GROUPS-1:0][ SLOT_W-1:0] slot_q;
  logic [GROUPS-1:0][FRAME_W-1:0] frame_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_timer
    (* keep *)
    always_ff @(posedge clk) begin
      cycle_q[group] <= timer.next_cycle;
      slot_q[group]  <= timer.next_slot;
      frame_q[group] <= timer.next_frame;
    end
  end

  // Ports read only the copies
  logic unused_timer;
  assign unused_timer = ^{timer.cycle, timer.slot, timer.frame};

  // ==========================================================================
  // Ports
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    eo_tx_port #(
        .BEATS(BEATS),
        .SLOTS(SLOTS)
    ) u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .timer_cycle       (cycle_q[port/TIMER_GROUP_PORTS]),
        .timer_slot        (slot_q[port/TIMER_GROUP_PORTS]),
        .timer_frame       (frame_q[port/TIMER_GROUP_PORTS]),
        .tx_active         (port_ctrl.tx_active[port]),
        .cell_first        (switched.first[port]),
        .cell_kind         (switched.kind[port]),
        .cell_data         (switched.data[port]),
        .grant_strobe      (grants.strobe),
        .grant_new         (grants.grant[port]),
        .grant_refresh     (grants.refresh[port]),
        .grant_port        (grants.port[port]),
        .grant_count       (grants.count[port]),
        .grant_lead        (grants.lead[port]),
        .tx_valid          (tx_valid[port]),
        .tx_data           (tx_data[port]),
        .sent_data         (events.tx_data[port]),
        .sent_idle         (events.tx_idle[port]),
        .unsent_best_effort(events.tx_unsent[port])
    );
  end

endmodule
