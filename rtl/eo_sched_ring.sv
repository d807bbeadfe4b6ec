// ----------------------------------------------------------------------------
// eo_sched_ring.sv : grant ring between scheduler and crossbar
// ----------------------------------------------------------------------------

module eo_sched_ring #(
    parameter int PORTS = eo_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Scheduler side
    input logic                                          write,
    input logic [eo_pkg::RING_W-1:0]                     write_index,
    input logic [         PORTS-1:0]                     write_grant,
    input logic [         PORTS-1:0][eo_pkg::PORT_W-1:0] write_select,

    // Crossbar side
    eo_ring_if.sched ring,

    output logic empty,
    output logic read_hit
);
  import eo_pkg::*;

  localparam int ENTRY_W = PORTS * (1 + PORT_W);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  // The RAM is never cleared. An entry counts only while its occupancy bit
  // is set, which a write with any grant sets and the crossbar read clears,
  // so the RAM needs no reset either.

  logic [GRANT_RING_SLOTS-1:0] occupied_q;
  logic                        entry_write;

  assign entry_write = write && write_grant != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '0;
    end else begin
      if (ring.read) occupied_q[ring.index] <= 1'b0;
      if (entry_write) occupied_q[write_index] <= 1'b1;
    end
  end

  assign empty = occupied_q == '0;

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [ENTRY_W-1:0] ram_data;

  eo_ram_1r1w #(
      .DEPTH(GRANT_RING_SLOTS),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .clk          (clk),
      .write_enable (entry_write),
      .write_address(write_index),
      .write_data   ({write_grant, write_select}),
      .read_enable  (ring.read),
      .read_address (ring.index),
      .read_data    (ram_data)
  );

  logic read_q;
  logic read_occupied_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q          <= 1'b0;
      read_occupied_q <= 1'b0;
    end else begin
      read_q          <= ring.read;
      read_occupied_q <= occupied_q[ring.index];
    end
  end

  assign read_hit          = read_q && read_occupied_q;
  assign ring.grant_valid  = ram_data[ENTRY_W-1-:PORTS] & {PORTS{read_hit}};
  assign ring.grant_select = ram_data[PORTS*PORT_W-1:0];

endmodule
