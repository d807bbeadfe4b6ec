// ----------------------------------------------------------------------------
// eo_sched_input.sv : request and grant counters of one input
// ----------------------------------------------------------------------------

module eo_sched_input #(
    parameter int PORTS = eo_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Request field of this input's receive port
    input logic                       header_valid,
    input logic [ eo_pkg::PORT_W-1:0] header_port,
    input logic [eo_pkg::COUNT_W-1:0] header_count,

    // Best-effort reset, in its effect cycle
    input logic be_reset,

    // Slot steps
    input logic                      refresh_cycle,
    input logic [eo_pkg::PORT_W-1:0] refresh_port,
    input logic                      refresh_sample,
    input logic                      apply_cycle,
    input logic                      apply_grant,
    input logic [eo_pkg::PORT_W-1:0] apply_port,
    input logic                      update_cycle,

    // Request bits for the next matching
    output logic [PORTS-1:0] request,

    // Header fields of the slot
    output logic [eo_pkg::COUNT_W-1:0] grant_count,
    output logic [eo_pkg::COUNT_W-1:0] refresh_count,
    output logic                       refresh_ready,

    output logic request_error
);
  import eo_pkg::*;

  localparam int INDEX_W = $clog2(PORTS);
  localparam int HEADER_DELAY = 3;

  typedef struct packed {
    logic [COUNT_W-1:0] request;
    logic [COUNT_W-1:0] grant;
  } counters_t;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] port;
    logic [COUNT_W-1:0] count;
  } header_t;

  typedef enum logic [1:0] {
    ACCESS_NONE,
    ACCESS_HEADER,
    ACCESS_REFRESH,
    ACCESS_UPDATE
  } access_e;

  // ==========================================================================
  // Header delay
  // ==========================================================================
  // A header reads its counters three cycles after the valid pulse and is
  // decided in the fourth, which is its effect cycle. The fixed delay keeps
  // every header in its own slot window.

  header_t header_in;
  header_t header_q  [HEADER_DELAY+1];

  assign header_in.valid = header_valid && int'(header_port) < PORTS;
  assign header_in.port  = INDEX_W'(header_port);
  assign header_in.count = header_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= HEADER_DELAY; stage++) header_q[stage] <= '0;
    end else begin
      header_q[0] <= header_in;
      for (int stage = 1; stage <= HEADER_DELAY; stage++) header_q[stage] <= header_q[stage-1];
    end
  end

  logic               header_read;
  logic               header_next;
  logic [INDEX_W-1:0] header_read_port;
  logic [INDEX_W-1:0] decide_port;
  logic [COUNT_W-1:0] decide_count;

  assign header_next      = header_q[HEADER_DELAY-2].valid;
  assign header_read      = header_q[HEADER_DELAY-1].valid;
  assign header_read_port = header_q[HEADER_DELAY-1].port;
  assign decide_port      = header_q[HEADER_DELAY].port;
  assign decide_count     = header_q[HEADER_DELAY].count;

  // Unused high port bits at reduced sizes
  logic unused_port_bits;
  assign unused_port_bits = ^{refresh_port, apply_port};

  // ==========================================================================
  // Counter RAM port schedule
  // ==========================================================================
  // Headers always take the read port. The refresh read moves one cycle
  // earlier when a header holds the second cycle, and the grant update one
  // cycle later when a header holds the first. Headers of one port are at
  // least two cycles apart, so one of the two cycles is always free.

  logic                  refresh_late_q;
  logic                  update_late_q;
  logic                  refresh_read;
  logic                  update_read;
  access_e               access;
  logic    [INDEX_W-1:0] read_port;

  logic                  in_flight_q;
  logic                  in_flight_cancel_q;
  logic                  in_flight_kept_q;
  logic    [INDEX_W-1:0] in_flight_port_q;
  logic    [COUNT_W-1:0] in_flight_count_q;

  assign refresh_read = (refresh_cycle && header_next) || refresh_late_q;
  assign update_read  = in_flight_q && ((update_cycle && !header_read) || update_late_q);

  always_comb begin
    access    = ACCESS_NONE;
    read_port = '0;
    if (header_read) begin
      access    = ACCESS_HEADER;
      read_port = header_read_port;
    end else if (refresh_read) begin
      access    = ACCESS_REFRESH;
      read_port = INDEX_W'(refresh_port);
    end else if (update_read) begin
      access    = ACCESS_UPDATE;
      read_port = in_flight_port_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_late_q <= 1'b0;
      update_late_q  <= 1'b0;
    end else begin
      refresh_late_q <= refresh_cycle && !header_next;
      update_late_q  <= in_flight_q && update_cycle && header_read;
    end
  end

  // ==========================================================================
  // Counter RAM and forwarding
  // ==========================================================================
  // Every write follows its read by one cycle. The RAM returns old data for a
  // read of the address written in the same cycle, so that write is kept and
  // forwarded.

  logic                    write_enable;
  logic      [INDEX_W-1:0] write_port;
  counters_t               write_data;
  counters_t               ram_data;

  eo_ram_1r1w #(
      .DEPTH(PORTS),
      .WIDTH($bits(counters_t))
  ) u_counters (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_port),
      .write_data   (write_data),
      .read_enable  (access != ACCESS_NONE),
      .read_address (read_port),
      .read_data    (ram_data)
  );

  access_e                 access_q;
  logic      [INDEX_W-1:0] read_port_q;
  logic                    forward_q;
  counters_t               forward_data_q;
  counters_t               counters;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q    <= ACCESS_NONE;
      read_port_q <= '0;
      forward_q   <= 1'b0;
    end else begin
      access_q    <= access;
      read_port_q <= read_port;
      forward_q   <= write_enable && write_port == read_port;
    end
  end

  always_ff @(posedge clk) begin
    forward_data_q <= write_data;
  end

  assign counters = forward_q ? forward_data_q : ram_data;

  // ==========================================================================
  // Pair flags
  // ==========================================================================
  // outstanding >= 1 and >= 2 from the counters as written. A grant in flight
  // is not yet in the RAM, so its pair requests with the >= 2 flag.

  logic [PORTS-1:0] baseline_wait_q;
  logic [PORTS-1:0] outstanding_q;
  logic [PORTS-1:0] outstanding_two_q;
  logic [PORTS-1:0] in_flight_match;
  logic [PORTS-1:0] in_flight_pair;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      in_flight_match[port] = in_flight_q && in_flight_port_q == INDEX_W'(port);
      in_flight_pair[port] = in_flight_match[port] && !in_flight_cancel_q;
      request[port] = !baseline_wait_q[port] &&
          (in_flight_pair[port] ? outstanding_two_q[port] : outstanding_q[port]);
    end
  end

  // ==========================================================================
  // Decisions
  // ==========================================================================

  logic               header_step;
  logic               update_step;
  logic               header_wait;
  logic               header_in_flight;
  logic [COUNT_W-1:0] known_grant;
  logic [COUNT_W-1:0] request_step;
  logic [COUNT_W-1:0] grant_lead;
  logic [COUNT_W-1:0] held;
  logic               header_refused;
  logic               header_baseline;
  logic               header_accept;
  logic [COUNT_W-1:0] update_grant;
  logic [COUNT_W-1:0] update_held;

  assign header_step      = access_q == ACCESS_HEADER;
  assign update_step      = access_q == ACCESS_UPDATE;

  // A reset in the effect cycle of a header is taken first
  assign header_wait      = baseline_wait_q[decide_port] || be_reset;
  assign header_in_flight = in_flight_pair[decide_port];
  assign known_grant      = counters.grant + COUNT_W'(header_in_flight);
  assign request_step     = decide_count - counters.request;
  assign grant_lead       = decide_count - known_grant;
  assign held             = decide_count - counters.grant;
  assign header_refused   = request_step[COUNT_W-1] || grant_lead[COUNT_W-1];
  assign header_baseline  = header_step && header_wait;
  assign header_accept    = header_step && !header_wait && !header_refused;

  assign update_grant     = in_flight_cancel_q ? counters.grant : counters.grant + 1'b1;
  assign update_held      = counters.request - update_grant;

  always_comb begin
    write_enable = 1'b0;
    write_port   = read_port_q;
    write_data   = counters;
    if (header_baseline) begin
      write_enable       = 1'b1;
      write_data.request = decide_count;
      write_data.grant   = decide_count;
    end else if (header_accept) begin
      write_enable       = 1'b1;
      write_data.request = decide_count;
    end else if (update_step) begin
      write_enable     = 1'b1;
      write_data.grant = update_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      baseline_wait_q   <= '1;
      outstanding_q     <= '0;
      outstanding_two_q <= '0;
      request_error     <= 1'b0;
    end else begin
      request_error <= header_step && !header_wait && header_refused;

      if (header_baseline) begin
        baseline_wait_q[read_port_q]   <= 1'b0;
        outstanding_q[read_port_q]     <= 1'b0;
        outstanding_two_q[read_port_q] <= 1'b0;
      end else if (header_accept) begin
        outstanding_q[read_port_q]     <= held != '0;
        outstanding_two_q[read_port_q] <= held > COUNT_W'(1);
      end else if (update_step) begin
        outstanding_q[read_port_q]     <= update_held != '0;
        outstanding_two_q[read_port_q] <= update_held > COUNT_W'(1);
      end

      // Every pair of the input waits again, except one loaded in this cycle
      if (be_reset) begin
        for (int port = 0; port < PORTS; port++) begin
          if (!(header_baseline && read_port_q == INDEX_W'(port))) baseline_wait_q[port] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Grant in flight
  // ==========================================================================
  // Set in the cycle the grant takes effect and cleared by its RAM update. A
  // best-effort reset in the same window keeps the counter as the reset and
  // baseline left it. A baseline load of the pair after that cycle replaces
  // the count, so the update then leaves the counter alone as well and the
  // count sent is kept here from before the load.

  logic reset_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_window_q     <= 1'b0;
      in_flight_q        <= 1'b0;
      in_flight_cancel_q <= 1'b0;
      in_flight_kept_q   <= 1'b0;
      in_flight_port_q   <= '0;
      in_flight_count_q  <= '0;
    end else begin
      if (apply_cycle) reset_window_q <= 1'b0;
      else if (be_reset) reset_window_q <= 1'b1;

      if (apply_cycle) begin
        in_flight_q        <= apply_grant;
        in_flight_cancel_q <= reset_window_q || be_reset;
        in_flight_kept_q   <= 1'b0;
        in_flight_port_q   <= INDEX_W'(apply_port);
      end else if (update_step) begin
        in_flight_q <= 1'b0;
      end

      if (header_baseline && in_flight_match[decide_port] && !in_flight_kept_q) begin
        in_flight_cancel_q <= 1'b1;
        in_flight_kept_q   <= 1'b1;
        in_flight_count_q  <= counters.grant + COUNT_W'(!in_flight_cancel_q);
      end
    end
  end

  // ==========================================================================
  // Header fields
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_count   <= '0;
      refresh_count <= '0;
      refresh_ready <= 1'b0;
    end else begin
      if (update_step) grant_count <= in_flight_kept_q ? in_flight_count_q : update_grant;
      if (access_q == ACCESS_REFRESH) refresh_count <= counters.grant;
      if (refresh_sample) refresh_ready <= !baseline_wait_q[INDEX_W'(refresh_port)];
    end
  end

endmodule
