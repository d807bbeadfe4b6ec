// ----------------------------------------------------------------------------
// eo_fa_slot_maps_shell.sv : slot maps with flat ports, for lint and tests
// ----------------------------------------------------------------------------

module eo_fa_slot_maps_shell #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int SLOTS    = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL  = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    // Timers
    input logic [eo_pkg::CYCLE_W-1:0] timer_next_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_next_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_next_frame,
    input logic [eo_pkg::CYCLE_W-1:0] timer_tx_next_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_tx_next_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_tx_next_frame,
    input logic                       timer_load,
    input logic                       timer_tx_load,

    // Row access
    input  logic                                          host_req,
    input  logic                                          host_write,
    input  logic                                          host_active,
    input  logic                                          host_egress,
    input  logic                  [   eo_pkg::SLOT_W-1:0] host_row,
    input  eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] host_write_entry,
    output logic                                          host_ack,
    output logic                                          host_error,
    output eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] host_read_entry,

    // Switchover control and status
    input  logic                                   ctrl_req,
    input  eo_pkg::ctrl_op_e                       ctrl_op,
    input  logic             [eo_pkg::FRAME_W-1:0] ctrl_frame,
    output logic                                   ctrl_ack,
    output logic                                   ctrl_error,
    output logic             [eo_pkg::FRAME_W-1:0] switch_frame,
    output logic                                   active_valid,
    output logic                                   active_bank,
    output logic                                   egress_active_bank,
    output logic                                   shadow_valid,
    output logic                                   armed,
    output logic                                   draining,
    output logic                                   switch_done,
    output logic                                   switch_missed,

    // Rows
    output logic                                          ingress_valid,
    output eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] ingress_entry,
    output logic                                          egress_valid,
    output eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] egress_entry
);

  eo_fa_timer_if timer ();
  eo_fa_map_host_if host ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_map_row_if egress_row ();

  // Timer fields the maps do not read
  assign timer.cycle         = '0;
  assign timer.slot          = '0;
  assign timer.frame         = '0;
  assign timer.local_time    = '0;
  assign timer.tx_cycle      = '0;
  assign timer.tx_slot       = '0;
  assign timer.tx_frame      = '0;
  assign timer.locked        = 1'b0;
  assign timer.mismatches    = '0;
  assign timer.lock_loss     = 1'b0;

  assign timer.next_cycle    = timer_next_cycle;
  assign timer.next_slot     = timer_next_slot;
  assign timer.next_frame    = timer_next_frame;
  assign timer.tx_next_cycle = timer_tx_next_cycle;
  assign timer.tx_next_slot  = timer_tx_next_slot;
  assign timer.tx_next_frame = timer_tx_next_frame;
  assign timer.load          = timer_load;
  assign timer.tx_load       = timer_tx_load;

  assign host.req            = host_req;
  assign host.write          = host_write;
  assign host.active         = host_active;
  assign host.egress         = host_egress;
  assign host.row            = host_row;
  assign host.write_entry    = host_write_entry;
  assign host.ctrl_req       = ctrl_req;
  assign host.ctrl_op        = ctrl_op;
  assign host.ctrl_frame     = ctrl_frame;

  eo_fa_slot_maps #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_maps (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .host       (host),
      .ingress_row(ingress_row),
      .egress_row (egress_row)
  );

  assign host_ack           = host.ack;
  assign host_error         = host.error;
  assign host_read_entry    = host.read_entry;
  assign ctrl_ack           = host.ctrl_ack;
  assign ctrl_error         = host.ctrl_error;
  assign switch_frame       = host.switch_frame;
  assign active_valid       = host.active_valid;
  assign active_bank        = host.active_bank;
  assign egress_active_bank = host.egress_active_bank;
  assign shadow_valid       = host.shadow_valid;
  assign armed              = host.armed;
  assign draining           = host.draining;
  assign switch_done        = host.switch_done;
  assign switch_missed      = host.switch_missed;
  assign ingress_valid      = ingress_row.valid;
  assign ingress_entry      = ingress_row.entry;
  assign egress_valid       = egress_row.valid;
  assign egress_entry       = egress_row.entry;

endmodule
