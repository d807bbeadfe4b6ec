// ----------------------------------------------------------------------------
// eo_frame_timer.sv : cycle, slot and frame counters
// ----------------------------------------------------------------------------

module eo_frame_timer #(
    parameter int SLOTS_PER_FRAME = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    // Frame number load, only while the element is disabled
    input logic                       frame_load,
    input logic [eo_pkg::FRAME_W-1:0] frame_value,

    eo_timer_if.source timer
);
  import eo_pkg::*;

  localparam int LAST_CYCLE = CYCLES_PER_SLOT - 1;
  localparam int LAST_SLOT = SLOTS_PER_FRAME - 1;

  logic [CYCLE_W-1:0] cycle_q;
  logic [ SLOT_W-1:0] slot_q;
  logic [FRAME_W-1:0] frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      slot_q  <= '0;
      frame_q <= '0;
    end else begin
      cycle_q <= (cycle_q == CYCLE_W'(LAST_CYCLE)) ? '0 : cycle_q + 1'b1;
      if (cycle_q == CYCLE_W'(LAST_CYCLE)) begin
        slot_q <= (slot_q == SLOT_W'(LAST_SLOT)) ? '0 : slot_q + 1'b1;
        if (slot_q == SLOT_W'(LAST_SLOT)) frame_q <= frame_q + 1'b1;
      end
      if (frame_load) frame_q <= frame_value;
    end
  end

  assign timer.cycle = cycle_q;
  assign timer.slot  = slot_q;
  assign timer.frame = frame_q;

endmodule
