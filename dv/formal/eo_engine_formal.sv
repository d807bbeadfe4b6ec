// ----------------------------------------------------------------------------
// eo_engine_formal.sv : schedule unit decomposition proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_engine_formal #(
    parameter int PORTS   = 4,
    parameter int SLOTS   = 16,
    parameter int CONTROL = 8,
    parameter bit WITHIN  = 1,
    parameter int ENTRY_MAX = 1023
) (
    input logic clk,

    input logic abort_request,
    input logic write_ready,

    // Demand, held constant
    input logic [PORTS*PORTS-1:0][eo_pkg::DEMAND_W-1:0] demand
);
  import eo_pkg::*;

  localparam int ROW_W    = $clog2(PORTS);
  localparam int ENTRIES  = PORTS * PORTS;
  localparam int ENTRY_W  = $clog2(ENTRIES + 1);
  localparam int CAPACITY = SLOTS - SLOTS / CONTROL;
  localparam int SUM_W    = DEMAND_W + ROW_W + 1;

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only, and one run follows it.

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  eo_engine_host_if host ();
  eo_cal_write_if #(.PORTS(PORTS)) calendar ();

  eo_schedule_unit #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .host    (host),
      .calendar(calendar)
  );

  // ==========================================================================
  // Demand
  // ==========================================================================
  // With WITHIN set every line sum is at most C, otherwise the run may end
  // in a demand error.

  logic [ENTRIES-1:0][DEMAND_W-1:0] past_demand;

  always_ff @(posedge clk) past_demand <= demand;

  always_comb begin
    if (rst_n) assume (demand == past_demand);
  end

  always_comb begin
    logic [PORTS-1:0][SUM_W-1:0] row_sum;
    logic [PORTS-1:0][SUM_W-1:0] column_sum;

    row_sum    = '0;
    column_sum = '0;
    for (int row = 0; row < PORTS; row++) begin
      for (int column = 0; column < PORTS; column++) begin
        row_sum[row]       = row_sum[row] + SUM_W'(demand[row*PORTS+column]);
        column_sum[column] = column_sum[column] + SUM_W'(demand[row*PORTS+column]);
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      assume (demand[entry] <= DEMAND_W'(ENTRY_MAX));
    end
    if (WITHIN) begin
      for (int line = 0; line < PORTS; line++) begin
        assume (row_sum[line] <= SUM_W'(CAPACITY));
        assume (column_sum[line] <= SUM_W'(CAPACITY));
      end
    end
  end

  // ==========================================================================
  // Host sequence
  // ==========================================================================
  // Every entry is written in index order, back to back, and then START is
  // pulsed. ABORT is free once the run has started.

  logic [ENTRY_W-1:0] entry_q;
  logic               started_q;
  logic [  ROW_W-1:0] entry_row;
  logic [  ROW_W-1:0] entry_column;

  assign entry_row    = entry_q[2*ROW_W-1:ROW_W];
  assign entry_column = entry_q[ROW_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q   <= '0;
      started_q <= 1'b0;
    end else begin
      if (host.req && host.ack) entry_q <= entry_q + 1'b1;
      if (host.start) started_q <= 1'b1;
    end
  end

  assign host.req          = rst_n && entry_q < ENTRY_W'(ENTRIES);
  assign host.write        = 1'b1;
  assign host.index        = {PORT_W'(entry_row), PORT_W'(entry_column)};
  assign host.write_demand = demand[entry_q[2*ROW_W-1:0]];
  assign host.start        = rst_n && entry_q == ENTRY_W'(ENTRIES) && !started_q;
  assign host.abort        = started_q && abort_request;

  // ==========================================================================
  // Calendar
  // ==========================================================================
  // The shadow takes a write in every cycle of a slot but 0 and 4, where the
  // crossbar and the scheduler read, and may take one in those cycles too.

  logic [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  assign calendar.ready = write_ready;

  always_comb begin
    if (cycle_q != CYCLE_W'(0) && cycle_q != CYCLE_W'(4)) assume (write_ready);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover (host.done_event);
      cover (host.demand_error_event);
      cover (host.done_event && host.perm_count >= 32'(PORTS + 2));
    end
  end

endmodule

`endif
