// ----------------------------------------------------------------------------
// eo_slot_spreader_checker.sv : spreader index and calendar write checks
// ----------------------------------------------------------------------------

module eo_slot_spreader_checker #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    // Permutation side
    input logic                        perm_valid,
    input logic                        perm_ready,
    input logic [eo_pkg::DEMAND_W-1:0] perm_weight,
    input logic                        flush,
    input logic                        finished,

    // Calendar side
    input logic                                    calendar_valid,
    input logic                                    calendar_ready,
    input logic               [eo_pkg::SLOT_W-1:0] calendar_row,
    input eo_pkg::cal_entry_t [         PORTS-1:0] calendar_entry,

    // Position
    input logic [eo_pkg::SLOT_W-1:0] index,
    input logic [eo_pkg::SLOT_W-1:0] offset
);
  import eo_pkg::*;

  localparam int CAPACITY = SLOTS - SLOTS / CONTROL;
  localparam int ROW_ADDR_W = $clog2(SLOTS);

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Rows written in this run
  // ==========================================================================

  logic [SLOTS-1:0] written_q;
  logic             take;
  logic             all_data_rows;

  assign take = calendar_valid && calendar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) written_q <= '0;
    else if (take) written_q[ROW_ADDR_W'(calendar_row)] <= 1'b1;
  end

  always_comb begin
    all_data_rows = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot % CONTROL != 0 && !written_q[slot] && !(take && calendar_row == SLOT_W'(slot))) begin
        all_data_rows = 1'b0;
      end
    end
  end

`ifndef FORMAL

  a_index_bound :
  assert property (@(posedge clk) disable iff (!rst_n) index <= SLOT_W'(CAPACITY));

  a_index_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_valid |-> index < SLOT_W'(CAPACITY) && offset < SLOT_W'(perm_weight));

  a_pop_on_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_valid && perm_ready |-> offset == SLOT_W'(perm_weight) - 1'b1);

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      calendar_valid && !calendar_ready
  ) |-> calendar_valid && $stable(
      calendar_row
  ) && $stable(
      calendar_entry
  ));

  a_data_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      calendar_valid |->
      (SLOT_W + 1)'(calendar_row) < (SLOT_W + 1)'(SLOTS) && !is_control_slot(
      calendar_row, CONTROL
  ));

  a_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !written_q[ROW_ADDR_W'(calendar_row)]);

  a_finished_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> all_data_rows && index == SLOT_W'(CAPACITY));

  a_finished_unflushed :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !finished);

`endif

endmodule

`ifndef SYNTHESIS
bind eo_slot_spreader eo_slot_spreader_checker #(
    .PORTS  (PORTS),
    .SLOTS  (SLOTS),
    .CONTROL(CONTROL)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .perm_valid    (perm.valid),
    .perm_ready    (perm.ready),
    .perm_weight   (perm.weight),
    .flush         (perm.flush),
    .finished      (perm.finished),
    .calendar_valid(calendar.valid),
    .calendar_ready(calendar.ready),
    .calendar_row  (calendar.row),
    .calendar_entry(calendar.entry),
    .index         (index_q),
    .offset        (offset_q)
);
`endif
