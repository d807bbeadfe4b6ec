// ----------------------------------------------------------------------------
// eo_engine_formal.sv : schedule unit decomposition proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_engine_formal #(
    parameter int PORTS   = 4,
    parameter int SLOTS   = 16,
    parameter int CONTROL = 8,
    parameter int SOURCE  = 0
) (
    input logic clk,

    input logic abort_request,
    input logic write_ready,

    // Demand or table choice, held constant
    input logic [PORTS*PORTS-1:0][eo_pkg::DEMAND_W-1:0] free_demand,
    input logic [                                  2:0] choice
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
  // SOURCE picks the demand: 0 free with every line sum at most C, 1 free
  // with at least one line above C, 2 one of the proof-size matrices below.
  // Solvers do not finish a free demand at four ports beyond the first
  // permutations, so the table gives whole runs at four ports.

  localparam int SOURCE_WITHIN = 0;
  localparam int SOURCE_OVER   = 1;
  localparam int SOURCE_TABLE  = 2;
  localparam int TABLE_SIZE    = 6;

  typedef logic [15:0][DEMAND_W-1:0] matrix_t;

  // Rows are input 3 down to input 0, columns output 3 down to output 0
  localparam matrix_t TABLE[TABLE_SIZE] = '{
      '{10'd2, 10'd1, 10'd5, 10'd2,  10'd2, 10'd4, 10'd2, 10'd2,
        10'd4, 10'd4, 10'd1, 10'd1,  10'd3, 10'd2, 10'd2, 10'd2},
      '{10'd1, 10'd5, 10'd1, 10'd4,  10'd3, 10'd4, 10'd3, 10'd1,
        10'd1, 10'd3, 10'd5, 10'd2,  10'd2, 10'd1, 10'd2, 10'd5},
      '{10'd2, 10'd2, 10'd4, 10'd5,  10'd5, 10'd4, 10'd2, 10'd1,
        10'd3, 10'd4, 10'd4, 10'd1,  10'd2, 10'd2, 10'd1, 10'd7},
      '{10'd1, 10'd3, 10'd3, 10'd3,  10'd3, 10'd2, 10'd3, 10'd3,
        10'd1, 10'd4, 10'd3, 10'd4,  10'd2, 10'd3, 10'd3, 10'd3},
      '{10'd0, 10'd0, 10'd0, 10'd0,  10'd0, 10'd0, 10'd0, 10'd0,
        10'd0, 10'd0, 10'd0, 10'd0,  10'd0, 10'd0, 10'd0, 10'd0},
      '{10'd0, 10'd0, 10'd2, 10'd0,  10'd0, 10'd0, 10'd0, 10'd0,
        10'd0, 10'd14, 10'd0, 10'd0,  10'd0, 10'd0, 10'd0, 10'd3}
  };

  logic [ENTRIES-1:0][DEMAND_W-1:0] demand;
  logic [ENTRIES-1:0][DEMAND_W-1:0] past_demand;
  logic [          2:0]             past_choice;

  always_ff @(posedge clk) begin
    past_demand <= free_demand;
    past_choice <= choice;
  end

  always_comb begin
    if (rst_n) assume (free_demand == past_demand && choice == past_choice);
  end

  if (SOURCE == SOURCE_TABLE) begin : g_table
    if (PORTS != 4) $error("eo_engine_formal: the demand table is for four ports");
    always_comb begin
      demand = '0;
      for (int entry = 0; entry < TABLE_SIZE; entry++) begin
        if (choice == 3'(entry)) demand = TABLE[entry];
      end
      assume (choice < 3'(TABLE_SIZE));
    end
  end else begin : g_free
    assign demand = free_demand;
  end

  always_comb begin
    logic [PORTS-1:0][SUM_W-1:0] row_sum;
    logic [PORTS-1:0][SUM_W-1:0] column_sum;
    logic                        over;

    row_sum    = '0;
    column_sum = '0;
    for (int row = 0; row < PORTS; row++) begin
      for (int column = 0; column < PORTS; column++) begin
        row_sum[row]       = row_sum[row] + SUM_W'(demand[row*PORTS+column]);
        column_sum[column] = column_sum[column] + SUM_W'(demand[row*PORTS+column]);
      end
    end
    over = 1'b0;
    for (int line = 0; line < PORTS; line++) begin
      if (row_sum[line] > SUM_W'(CAPACITY) || column_sum[line] > SUM_W'(CAPACITY)) over = 1'b1;
    end
    if (SOURCE == SOURCE_WITHIN) assume (!over);
    if (SOURCE == SOURCE_OVER) assume (over);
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
