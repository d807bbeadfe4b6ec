// ----------------------------------------------------------------------------
// eo_sched_ring_checker.sv : grant ring entries written and read once
// ----------------------------------------------------------------------------

module eo_sched_ring_checker #(
    parameter  int PORTS   = eo_pkg::NUM_PORTS,
    localparam int ENTRIES = 1 << eo_pkg::RING_W
) (
    input logic clk,
    input logic rst_n,

    // Scheduler side
    input logic                                          write,
    input logic [eo_pkg::RING_W-1:0]                     write_index,
    input logic [         PORTS-1:0]                     write_grant,
    input logic [         PORTS-1:0][eo_pkg::PORT_W-1:0] write_select,

    // Crossbar side
    input logic                                          read,
    input logic [eo_pkg::RING_W-1:0]                     read_index,
    input logic [         PORTS-1:0]                     grant_valid,
    input logic [         PORTS-1:0][eo_pkg::PORT_W-1:0] grant_select,
    input logic                                          empty
);
  import eo_pkg::*;

  // ==========================================================================
  // Entry model
  // ==========================================================================
  // A write without any grant leaves the entry alone. A read clears the entry
  // and returns its contents one cycle later.

  logic [ENTRIES-1:0][PORTS-1:0]             entry_valid_q;
  logic [ENTRIES-1:0][PORTS-1:0][PORT_W-1:0] entry_select_q;
  logic                                      grant_write;

  assign grant_write = write && write_grant != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      if (read) entry_valid_q[read_index] <= '0;
      if (grant_write) entry_valid_q[write_index] <= write_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_write) entry_select_q[write_index] <= write_select;
  end

  logic                         read_q;
  logic [PORTS-1:0]             expected_valid_q;
  logic [PORTS-1:0][PORT_W-1:0] expected_select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    expected_valid_q  <= entry_valid_q[read_index];
    expected_select_q <= entry_select_q[read_index];
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic entry_free;
  logic read_match;
  logic empty_match;

  assign entry_free  = entry_valid_q[write_index] == '0 || (read && read_index == write_index);
  assign empty_match = empty == (entry_valid_q == '0);

  always_comb begin
    read_match = grant_valid == expected_valid_q;
    for (int port = 0; port < PORTS; port++) begin
      if (expected_valid_q[port] && grant_select[port] != expected_select_q[port]) begin
        read_match = 1'b0;
      end
    end
  end

`ifndef FORMAL

  // ==========================================================================
  // Concurrent properties
  // ==========================================================================

  a_ring_single :
  assert property (@(posedge clk) disable iff (!rst_n) grant_write |-> entry_free);

  a_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> read_match);

  a_ring_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_match);

`else

  // ==========================================================================
  // Formal properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && grant_write) begin
      a_ring_single : assert (entry_free);
    end
    if (rst_n && read_q) begin
      a_ring_read : assert (read_match);
    end
    if (rst_n) begin
      a_ring_empty : assert (empty_match);
    end
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_sched_ring eo_sched_ring_checker #(
    .PORTS(PORTS)
) u_ring_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write       (write),
    .write_index (write_index),
    .write_grant (write_grant),
    .write_select(write_select),
    .read        (ring.read),
    .read_index  (ring.index),
    .grant_valid (ring.grant_valid),
    .grant_select(ring.grant_select),
    .empty       (empty)
);
`endif
