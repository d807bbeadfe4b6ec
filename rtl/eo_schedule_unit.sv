// ----------------------------------------------------------------------------
// eo_schedule_unit.sv : schedule engine, permutation FIFO and slot spreader
// ----------------------------------------------------------------------------

module eo_schedule_unit #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    eo_engine_host_if.engine host,
    eo_cal_write_if.spreader calendar
);

  localparam int PERM_FIFO_DEPTH = 2;

  eo_perm_if #(.PORTS(PORTS)) engine_perm ();
  eo_perm_if #(.PORTS(PORTS)) spread_perm ();

  eo_schedule_engine #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .host (host),
      .perm (engine_perm)
  );

  eo_perm_fifo #(
      .PORTS(PORTS),
      .DEPTH(PERM_FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (engine_perm),
      .downstream(spread_perm)
  );

  eo_slot_spreader #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_spreader (
      .clk     (clk),
      .rst_n   (rst_n),
      .perm    (spread_perm),
      .calendar(calendar)
  );

endmodule
