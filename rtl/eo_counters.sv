// ----------------------------------------------------------------------------
// eo_counters.sv : per-port event counters with pre-counters
// ----------------------------------------------------------------------------

module eo_counters #(
    parameter int PORTS    = eo_pkg::NUM_PORTS,
    parameter int COUNTERS = 9,
    parameter int INDEX_W  = 4,
    parameter int VALUE_W  = 32,
    parameter int EVENT_W  = 1
) (
    input logic clk,
    input logic rst_n,

    // Events, one count per counter and cycle
    input logic [PORTS-1:0][COUNTERS-1:0][EVENT_W-1:0] event_pulse,

    // Register read
    input  logic                     read_start,
    input  logic [$clog2(PORTS)-1:0] read_port,
    input  logic [      INDEX_W-1:0] read_index,
    output logic                     read_done,
    output logic [      VALUE_W-1:0] read_value,

    // Register clear
    input logic                     clear,
    input logic [$clog2(PORTS)-1:0] clear_port,
    input logic [      INDEX_W-1:0] clear_index
);
  localparam int ADDR_W = $clog2(PORTS);
  localparam int WORD_W = COUNTERS * VALUE_W;

  // A port is flushed once in every PORTS flush reads, and a counter read
  // takes the RAM read port for at most two of the six or more cycles that its
  // access lasts. Two spare bits keep the pre-count clear of wrapping, and a
  // multi-bit event adds the width of its largest count.
  localparam int EVENT_MAX = 2 ** EVENT_W - 1;
  localparam int PENDING_W = ADDR_W + 2 + $clog2(EVENT_MAX);

  typedef logic [ADDR_W-1:0] port_addr_t;

  // ==========================================================================
  // Pre-counters
  // ==========================================================================
  // stale_q marks a RAM value that no longer counts: every counter after reset
  // and a cleared counter until its port is flushed. Reads and the flush take
  // zero in its place, so the first flush round doubles as the clearing sweep.
  // The flush takes a port's pre-counts in the cycle it reads the RAM word and
  // writes the sum one cycle later.

  logic       [   PORTS-1:0][ COUNTERS-1:0][PENDING_W-1:0] pending_q;
  logic       [   PORTS-1:0][ COUNTERS-1:0]                stale_q;

  port_addr_t                                              flush_pointer_q;
  logic                                                    flush_read;
  logic                                                    flush_write_q;
  port_addr_t                                              flush_port_q;
  logic       [COUNTERS-1:0][PENDING_W-1:0]                flush_pending_q;
  logic       [COUNTERS-1:0]                               flush_stale_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < COUNTERS; index++) begin
        if (!rst_n) begin
          pending_q[port][index] <= '0;
          stale_q[port][index]   <= 1'b1;
        end else if (clear && clear_port == port_addr_t'(port) && clear_index == INDEX_W'(index)) begin
          pending_q[port][index] <= '0;
          stale_q[port][index]   <= 1'b1;
        end else if (flush_read && flush_pointer_q == port_addr_t'(port)) begin
          pending_q[port][index] <= PENDING_W'(event_pulse[port][index]);
          stale_q[port][index]   <= 1'b0;
        end else begin
          pending_q[port][index] <= pending_q[port][index] + PENDING_W'(event_pulse[port][index]);
        end
      end
    end
  end

  // ==========================================================================
  // Counter RAM
  // ==========================================================================
  // One word holds the nine counters of a port. The register read has the read
  // port whenever it needs it, and the flush reads in all remaining cycles.

  logic                    ram_read_host;
  port_addr_t              ram_read_address;
  logic       [WORD_W-1:0] ram_read_data;
  logic       [WORD_W-1:0] ram_write_data;

  eo_ram_1r1w #(
      .DEPTH(PORTS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk          (clk),
      .write_enable (flush_write_q),
      .write_address(flush_port_q),
      .write_data   (ram_write_data),
      .read_enable  (1'b1),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // ==========================================================================
  // Round-robin flush
  // ==========================================================================

  assign flush_read = !ram_read_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pointer_q <= '0;
      flush_write_q   <= 1'b0;
      flush_port_q    <= '0;
    end else begin
      flush_write_q <= flush_read;
      flush_port_q  <= flush_pointer_q;
      if (flush_read) begin
        flush_pointer_q <= (flush_pointer_q == port_addr_t'(PORTS - 1)) ? '0 : flush_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_read) begin
      flush_pending_q <= pending_q[flush_pointer_q];
      flush_stale_q   <= stale_q[flush_pointer_q];
    end
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_flush
    logic [VALUE_W-1:0] stored;
    assign stored = flush_stale_q[index] ? '0 : ram_read_data[index*VALUE_W+:VALUE_W];
    assign ram_write_data[index*VALUE_W+:VALUE_W] = stored + VALUE_W'(flush_pending_q[index]);
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  // A flush that writes the port in the cycle of the RAM read would leave the
  // old word in the read data and an emptied pre-count. The read is then
  // repeated one cycle later, which sees the flushed word, so a counter never
  // steps back or counts an event twice. The repeat cannot meet a flush again
  // because the flush read was held off in the cycle before.

  logic                       read_request_q;
  port_addr_t                 read_port_q;
  logic       [  INDEX_W-1:0] read_index_q;
  logic                       flush_hit;
  logic                       retry_q;
  logic                       sample_q;
  logic                       sum_q;
  logic       [  VALUE_W-1:0] base_q;
  logic       [PENDING_W-1:0] pending_sample_q;

  assign ram_read_host    = read_request_q || retry_q;
  assign ram_read_address = ram_read_host ? read_port_q : flush_pointer_q;
  assign flush_hit        = flush_write_q && flush_port_q == read_port_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_request_q <= 1'b0;
      read_port_q    <= '0;
      read_index_q   <= '0;
      retry_q        <= 1'b0;
      sample_q       <= 1'b0;
      sum_q          <= 1'b0;
    end else begin
      read_request_q <= read_start;
      if (read_start) begin
        read_port_q  <= read_port;
        read_index_q <= read_index;
      end
      retry_q  <= ram_read_host && flush_hit;
      sample_q <= ram_read_host && !flush_hit;
      sum_q    <= sample_q;
    end
  end

  // Value and pre-count are taken in the same cycle
  always_ff @(posedge clk) begin
    if (sample_q) begin
      base_q <= stale_q[read_port_q][read_index_q] ? '0 :
          ram_read_data[read_index_q*VALUE_W+:VALUE_W];
      pending_sample_q <= pending_q[read_port_q][read_index_q];
    end
  end

  assign read_done  = sum_q;
  assign read_value = base_q + VALUE_W'(pending_sample_q);

endmodule
