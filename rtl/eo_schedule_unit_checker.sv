// ----------------------------------------------------------------------------
// eo_schedule_unit_checker.sv : permutation FIFO and busy coverage checks
// ----------------------------------------------------------------------------

module eo_schedule_unit_checker #(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic busy,
    input logic push,
    input logic pop,
    input logic flush,
    input logic spreader_idle,
    input logic spreader_valid,
    input logic calendar_valid,

    // Sequence registers that outlast a run
    input logic sequence_idle,
    input logic check_idle,
    input logic check_reading,
    input logic check_data,
    input logic check_stuff,
    input logic search_idle,
    input logic pair_load,
    input logic level_valid,
    input logic fifo_stored
);

  localparam int FILL_W = $clog2(DEPTH + 1) + 1;

  // Occupancy kept apart from the FIFO pointers
  logic [FILL_W-1:0] fill_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) fill_q <= '0;
    else fill_q <= fill_q + FILL_W'(push) - FILL_W'(pop);
  end

  // Idle between runs
  logic busy_q;
  logic registers_idle;

  always_ff @(posedge clk) busy_q <= rst_n && busy;

  assign registers_idle = sequence_idle && check_idle && search_idle && !check_reading &&
      !check_data && !check_stuff && !pair_load && !level_valid && !fifo_stored && spreader_idle &&
      !spreader_valid;

`ifndef FORMAL

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) push |-> fill_q < FILL_W'(DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> fill_q != '0);

  a_fifo_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FILL_W'(DEPTH));

  a_write_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) calendar_valid |-> busy);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> fill_q == '0 && spreader_idle && !spreader_valid);

  a_idle_registers :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !busy_q |-> registers_idle);

`else

  always @(posedge clk) begin
    if (rst_n && !busy && !busy_q) a_idle_registers : assert (registers_idle);
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_schedule_unit eo_schedule_unit_checker #(
    .DEPTH(PERM_FIFO_DEPTH)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (host.busy),
    .push          (engine_perm.valid && engine_perm.ready),
    .pop           (spread_perm.valid && spread_perm.ready),
    .flush         (engine_perm.flush),
    .spreader_idle (spread_perm.idle),
    .spreader_valid(spread_perm.valid),
    .calendar_valid(calendar.valid),
    // Idle is the first state of the engine, check and search sequences
    .sequence_idle (u_engine.state_q == '0),
    .check_idle    (u_engine.u_check.state_q == '0),
    .check_reading (u_engine.u_check.reading_q),
    .check_data    (u_engine.u_check.data_valid_q),
    .check_stuff   (u_engine.u_check.stuff_valid),
    .search_idle   (u_engine.u_search.state_q == '0),
    .pair_load     (u_engine.u_pairs.load_q != '0),
    .level_valid   (u_engine.u_pairs.level_valid_q),
    .fifo_stored   (u_fifo.stored_q != '0)
);
`endif
