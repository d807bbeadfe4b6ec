// ----------------------------------------------------------------------------
// eo_perm_fifo.sv : permutation FIFO between engine and spreader
// ----------------------------------------------------------------------------

module eo_perm_fifo #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    eo_perm_if.sink   upstream,
    eo_perm_if.source downstream
);
  import eo_pkg::*;

  localparam int POINTER_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int ENTRY_W = DEMAND_W + PORTS * (PORT_W + DEMAND_W);

  if (DEPTH != 1 << POINTER_W || DEPTH < 2) begin : g_depth_check
    $error("eo_perm_fifo: DEPTH must be a power of two of at least 2");
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // The head entry is held in the RAM read register, so an entry counts as
  // stored until it is fetched there.

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [   FILL_W-1:0] stored_q;
  logic                 head_valid_q;
  logic                 push;
  logic                 pop;
  logic                 fetch;

  assign push  = upstream.valid && upstream.ready;
  assign pop   = downstream.valid && downstream.ready;
  assign fetch = stored_q != '0 && (!head_valid_q || pop);

  always_ff @(posedge clk) begin
    if (!rst_n || upstream.flush) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      head_valid_q    <= 1'b0;
    end else begin
      if (push) write_pointer_q <= write_pointer_q + 1'b1;
      if (fetch) read_pointer_q <= read_pointer_q + 1'b1;
      stored_q <= stored_q + FILL_W'(push) - FILL_W'(fetch);
      if (fetch) head_valid_q <= 1'b1;
      else if (pop) head_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [ENTRY_W-1:0] write_entry;
  logic [ENTRY_W-1:0] head_entry;

  assign write_entry = {upstream.weight, upstream.select, upstream.count};

  eo_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk          (clk),
      .write_enable (push),
      .write_address(write_pointer_q),
      .write_data   (write_entry),
      .read_enable  (fetch),
      .read_address (read_pointer_q),
      .read_data    (head_entry)
  );

  // ==========================================================================
  // Ports
  // ==========================================================================

  assign upstream.ready = FILL_W'(stored_q + FILL_W'(head_valid_q)) < FILL_W'(DEPTH);
  assign upstream.idle = stored_q == '0 && !head_valid_q && downstream.idle;
  assign upstream.finished = downstream.finished;

  assign downstream.valid = head_valid_q;
  assign {downstream.weight, downstream.select, downstream.count} = head_entry;
  assign downstream.flush = upstream.flush;

endmodule
