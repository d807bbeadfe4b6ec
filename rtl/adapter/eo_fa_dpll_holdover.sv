// ----------------------------------------------------------------------------
// eo_fa_dpll_holdover.sv : clock recovery last slots and holdover check
// ----------------------------------------------------------------------------

module eo_fa_dpll_holdover #(
    parameter  int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter  int WINDOW       = 8,
    localparam int CHANNEL_BITS = $clog2(CHANNELS)
) (
    input logic clk,
    input logic rst_n,

    // Local time of the cycle and settings
    input logic [         CHANNEL_BITS-1:0] time_channel,
    input logic [eo_fa_pkg::HOLDOVER_W-1:0] slot_count,
    input logic                             timer_load,
    input logic [eo_fa_pkg::HOLDOVER_W-1:0] holdover_slots,

    // Last slot write, x + 1 of every sample
    input logic                    slot_write,
    input logic [CHANNEL_BITS-1:0] slot_channel,

    // Samples presented from y - 6 to y + 1, seen in y + 1
    input logic [WINDOW-1:0]                   sample_valid,
    input logic [WINDOW-1:0][CHANNEL_BITS-1:0] sample_channel,

    // Channel state and requests in y + 1
    input logic [CHANNELS-1:0] tracking,
    input logic [CHANNELS-1:0] out_en,
    input logic                sample_request,

    // Holdover entry, y + 1
    output logic                    entry,
    output logic [CHANNEL_BITS-1:0] entry_channel
);
  import eo_fa_pkg::*;

  localparam int SLOT_COUNT_W = HOLDOVER_W;

  // ==========================================================================
  // Last slots
  // ==========================================================================

  logic [SLOT_COUNT_W-1:0] last_slot;

  eo_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(SLOT_COUNT_W)
  ) u_last_slots (
      .clk          (clk),
      .write_enable (slot_write),
      .write_address(slot_channel),
      .write_data   (slot_count),
      .read_enable  (1'b1),
      .read_address (time_channel),
      .read_data    (last_slot)
  );

  // ==========================================================================
  // Check
  // ==========================================================================
  // Channel c is checked in every cycle y whose local time modulo CHANNELS is
  // c. Its last slot is read in y and the entry is decided in y + 1.

  logic [CHANNEL_BITS-1:0] check_channel_q;
  logic [SLOT_COUNT_W-1:0] check_slots_q;
  logic [SLOT_COUNT_W-1:0] elapsed;
  logic                    recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_channel_q <= '0;
      check_slots_q   <= '0;
    end else begin
      check_channel_q <= time_channel;
      check_slots_q   <= slot_count;
    end
  end

  always_comb begin
    recent = 1'b0;
    for (int sample = 0; sample < WINDOW; sample ++) begin
      if (sample_valid[sample] && sample_channel[sample] == check_channel_q) recent = 1'b1;
    end
  end

  assign elapsed = check_slots_q - last_slot;
  assign entry = elapsed >= holdover_slots && tracking[check_channel_q] &&
      out_en[check_channel_q] && !timer_load && !recent && !sample_request;
  assign entry_channel = check_channel_q;

endmodule
