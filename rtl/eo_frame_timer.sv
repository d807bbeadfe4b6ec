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
  logic [CYCLE_W-1:0] cycle_d;
  logic [ SLOT_W-1:0] slot_d;
  logic [FRAME_W-1:0] frame_d;

  // Next state
  always_comb begin
    cycle_d = cycle_q;
    slot_d  = slot_q;
    frame_d = frame_q;
    if (!rst_n) begin
      cycle_d = '0;
      slot_d  = '0;
      frame_d = '0;
    end else begin
      cycle_d = (cycle_q == CYCLE_W'(LAST_CYCLE)) ? '0 : cycle_q + 1'b1;
      if (cycle_q == CYCLE_W'(LAST_CYCLE)) begin
        slot_d = (slot_q == SLOT_W'(LAST_SLOT)) ? '0 : slot_q + 1'b1;
        if (slot_q == SLOT_W'(LAST_SLOT)) frame_d = frame_q + 1'b1;
      end
      if (frame_load) frame_d = frame_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      slot_q  <= '0;
      frame_q <= '0;
    end else begin
      cycle_q <= cycle_d;
      slot_q  <= slot_d;
      frame_q <= frame_d;
    end
  end

  assign timer.cycle      = cycle_q;
  assign timer.slot       = slot_q;
  assign timer.frame      = frame_q;
  assign timer.next_cycle = cycle_d;
  assign timer.next_slot  = slot_d;
  assign timer.next_frame = frame_d;

endmodule
