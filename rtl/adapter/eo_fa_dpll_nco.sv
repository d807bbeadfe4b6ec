// ----------------------------------------------------------------------------
// eo_fa_dpll_nco.sv : clock recovery NCO bank
// ----------------------------------------------------------------------------

module eo_fa_dpll_nco #(
    parameter  int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    localparam int CHANNEL_BITS = $clog2(CHANNELS)
) (
    input logic clk,
    input logic rst_n,

    // Loop write
    input logic                          write,
    input logic [      CHANNEL_BITS-1:0] write_channel,
    input logic [eo_fa_pkg::PHASE_W-1:0] write_phase,
    input logic [ eo_fa_pkg::FREQ_W-1:0] write_frequency,

    // Pipeline reads
    input  logic [      CHANNEL_BITS-1:0] frequency_channel,
    output logic [ eo_fa_pkg::FREQ_W-1:0] frequency_read,
    input  logic [      CHANNEL_BITS-1:0] phase_channel,
    output logic [eo_fa_pkg::PHASE_W-1:0] phase_read,

    // Bank registers
    output logic [CHANNELS-1:0]                        tick,
    output logic [CHANNELS-1:0][eo_fa_pkg::FREQ_W-1:0] frequency
);
  import eo_fa_pkg::*;

  localparam int FRACTION_W = PHASE_W - PHASE_INT_W;

  if (FRACTION_W != FREQ_W) begin : g_bad_format
    $error("eo_fa_dpll_nco: the frequency word must match the phase fraction");
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // Each register holds the value of the following cycle, so the carry of
  // the step is registered as the tick of the cycle it belongs to. A loop
  // write replaces the step, because the written phase already includes it.

  logic [CHANNELS-1:0][PHASE_W-1:0] phase_q;
  logic [CHANNELS-1:0][ FREQ_W-1:0] frequency_q;
  logic [CHANNELS-1:0]              tick_q;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic                   written;
    logic                   carry;
    logic [ FRACTION_W-1:0] fraction_sum;
    logic [PHASE_INT_W-1:0] integer_next;

    assign written = write && write_channel == CHANNEL_BITS'(channel);
    assign {carry, fraction_sum} = {1'b0, phase_q[channel][FRACTION_W-1:0]} +
        {1'b0, frequency_q[channel]};
    assign integer_next = phase_q[channel][PHASE_W-1:FRACTION_W] + PHASE_INT_W'(carry);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_q[channel]     <= '0;
        frequency_q[channel] <= '0;
        tick_q[channel]      <= 1'b0;
      end else if (written) begin
        phase_q[channel]     <= write_phase;
        frequency_q[channel] <= write_frequency;
        tick_q[channel]      <= 1'b0;
      end else begin
        phase_q[channel] <= {integer_next, fraction_sum};
        tick_q[channel]  <= carry;
      end
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  assign frequency_read = frequency_q[frequency_channel];
  assign phase_read     = phase_q[phase_channel];
  assign tick           = tick_q;
  assign frequency      = frequency_q;

endmodule
