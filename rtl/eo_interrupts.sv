// ----------------------------------------------------------------------------
// eo_interrupts.sv : port alarms, interrupt status and irq
// ----------------------------------------------------------------------------

module eo_interrupts #(
    parameter int PORTS      = eo_pkg::NUM_PORTS,
    parameter int ALARMS     = 4,
    parameter int INTERRUPTS = 6
) (
    input logic clk,
    input logic rst_n,

    // Set events
    input logic [     PORTS-1:0][ALARMS-1:0] alarm_event,
    input logic [INTERRUPTS-1:1]             interrupt_event,

    // Register writes, applied at the end of the cycle they are asserted in
    input logic                     alarm_clear,
    input logic [$clog2(PORTS)-1:0] alarm_clear_port,
    input logic [       ALARMS-1:0] alarm_clear_bits,
    input logic                     status_clear,
    input logic [   INTERRUPTS-1:1] status_clear_bits,
    input logic                     enable_write,
    input logic [   INTERRUPTS-1:0] enable_value,

    output logic [     PORTS-1:0][ALARMS-1:0] alarm,
    output logic [INTERRUPTS-1:0]             status,
    output logic [INTERRUPTS-1:0]             enable,
    output logic                              irq
);
  localparam int PORT_SELECT_W = $clog2(PORTS);

  logic [     PORTS-1:0][ALARMS-1:0] alarm_q;
  logic [INTERRUPTS-1:1]             status_q;
  logic [INTERRUPTS-1:0]             enable_q;
  logic                              irq_q;

  // ==========================================================================
  // Port alarms
  // ==========================================================================
  // A set event wins over a clear in the same cycle, so no alarm is lost.

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!rst_n) begin
        alarm_q[port] <= '0;
      end else begin
        if (alarm_clear && alarm_clear_port == PORT_SELECT_W'(port)) begin
          alarm_q[port] <= (alarm_q[port] & ~alarm_clear_bits) | alarm_event[port];
        end else begin
          alarm_q[port] <= alarm_q[port] | alarm_event[port];
        end
      end
    end
  end

  // ==========================================================================
  // Interrupt status and enable
  // ==========================================================================
  // Bit 0 is the OR of every port alarm and is cleared only through the port
  // status registers.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      if (status_clear) begin
        status_q <= (status_q & ~status_clear_bits) | interrupt_event;
      end else begin
        status_q <= status_q | interrupt_event;
      end
      if (enable_write) enable_q <= enable_value;
      irq_q <= |(status & enable_q);
    end
  end

  // Event pulses arrive registered, one cycle after the event they report.
  // They are ORed into the visible bits so a bit reads set from the cycle
  // after its event, and irq follows one cycle later.
  assign status = {status_q | interrupt_event, |alarm};
  assign alarm  = alarm_q | alarm_event;
  assign enable = enable_q;
  assign irq    = irq_q;

endmodule
