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
    input logic calendar_valid
);

  localparam int FILL_W = $clog2(DEPTH + 1) + 1;

  // Occupancy kept apart from the FIFO pointers
  logic [FILL_W-1:0] fill_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) fill_q <= '0;
    else fill_q <= fill_q + FILL_W'(push) - FILL_W'(pop);
  end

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
    .calendar_valid(calendar.valid)
);
`endif
