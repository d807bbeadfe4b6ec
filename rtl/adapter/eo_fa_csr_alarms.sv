// ----------------------------------------------------------------------------
// eo_fa_csr_alarms.sv : sticky alarm bits with write-one-to-clear
// ----------------------------------------------------------------------------

module eo_fa_csr_alarms #(
    parameter  int UNITS    = 2,
    parameter  int ALARMS   = 4,
    localparam int SELECT_W = $clog2(UNITS)
) (
    input logic clk,
    input logic rst_n,

    // Set events, in the cycle they are counted
    input logic [UNITS-1:0][ALARMS-1:0] alarm_event,

    // Register write, in the cycle the access completes
    input logic                clear,
    input logic [SELECT_W-1:0] clear_unit,
    input logic [  ALARMS-1:0] clear_bits,

    output logic [UNITS-1:0][ALARMS-1:0] alarm,
    output logic [UNITS-1:0][ALARMS-1:0] alarm_next,
    output logic                         any_alarm,
    output logic                         any_alarm_next
);

  logic [UNITS-1:0][ALARMS-1:0] alarm_q;

  // A clear takes effect from the cycle after its completion and leaves
  // exactly the events counted from then on, as a counter clear does, so an
  // event in the completing cycle is cleared with the bits it names.
  always_ff @(posedge clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (!rst_n) begin
        alarm_q[unit] <= '0;
      end else if (clear && clear_unit == SELECT_W'(unit)) begin
        alarm_q[unit] <= (alarm_q[unit] | alarm_event[unit]) & ~clear_bits;
      end else begin
        alarm_q[unit] <= alarm_q[unit] | alarm_event[unit];
      end
    end
  end

  // Read data takes the bits as they stand after the current cycle's events
  assign alarm          = alarm_q;
  assign alarm_next     = alarm_q | alarm_event;
  assign any_alarm      = |alarm_q;
  assign any_alarm_next = |alarm_next;

endmodule
