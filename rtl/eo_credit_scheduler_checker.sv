// ----------------------------------------------------------------------------
// eo_credit_scheduler_checker.sv : grant, pool and ring assertions
// ----------------------------------------------------------------------------

module eo_credit_scheduler_checker #(
    parameter  int PORTS    = eo_pkg::NUM_PORTS,
    localparam int FLIGHT_W = eo_pkg::LEAD_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,

    // Row and port state
    input logic                                 row_valid,
    input logic                                 row_control,
    input logic [PORTS-1:0]                     row_reserved,
    input logic [PORTS-1:0][eo_pkg::PORT_W-1:0] row_select,
    input logic [PORTS-1:0]                     rx_active,
    input logic [PORTS-1:0]                     tx_active,
    input logic                                 be_enable,
    input logic [PORTS-1:0]                     header_valid,

    // Matching
    input logic                                 load,
    input logic                                 hold,
    input logic [PORTS-1:0][         PORTS-1:0] request,
    input logic [PORTS-1:0]                     match_grant,
    input logic [PORTS-1:0][eo_pkg::PORT_W-1:0] match_port,

    // Pools
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] pool,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] pool_updated,
    input logic [PORTS-1:0]                      pool_take,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_init,
    input logic                                  init_pending,
    input logic [PORTS-1:0]                      init_write,
    input logic [PORTS-1:0]                      be_reset,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] pool_next,

    // Grants in flight
    input logic [eo_pkg::LEAD_W-1:0]               grant_lead,
    input logic                                    ring_empty,
    input logic [         PORTS-1:0][FLIGHT_W-1:0] in_flight,
    input logic [         PORTS-1:0][FLIGHT_W-1:0] in_flight_next,
    input logic [         PORTS-1:0]               flight_lower,
    input logic [         PORTS-1:0]               refund,
    input logic [         PORTS-1:0]               ring_refund,
    input logic [               1:0][   PORTS-1:0] held,

    // Grant ring
    input logic                      ring_write,
    input logic [eo_pkg::RING_W-1:0] ring_write_index,
    input logic [         PORTS-1:0] ring_write_grant,
    input logic                      ring_read,
    input logic [eo_pkg::RING_W-1:0] ring_read_index,
    input logic [         PORTS-1:0] ring_grant_valid,

    // Transmit fields
    input logic             strobe,
    input logic [PORTS-1:0] field_grant,
    input logic [PORTS-1:0] field_refresh
);
  import eo_pkg::*;

  localparam int INDEX_W = $clog2(PORTS);
  localparam logic [CYCLE_W-1:0] STROBE_CYCLE = CYCLE_W'(CYCLES_PER_SLOT - 5);

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Row seen by the matching
  // ==========================================================================
  // The free ports are rebuilt here from the row, so a grant is checked
  // against the row and the port state rather than against the request
  // matrix alone.

  logic [PORTS-1:0]            input_free_q;
  logic [PORTS-1:0]            output_free_q;
  logic                        best_effort_q;
  logic [PORTS-1:0][PORTS-1:0] request_q;
  logic [PORTS-1:0]            pool_ready_q;
  logic                        loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_free_q  <= '0;
      output_free_q <= '0;
      best_effort_q <= 1'b0;
      request_q     <= '0;
      pool_ready_q  <= '0;
      loaded_q      <= 1'b0;
    end else begin
      if (row_valid) begin
        for (int port = 0; port < PORTS; port++) begin
          logic reserved_input;
          reserved_input = 1'b0;
          for (int output_index = 0; output_index < PORTS; output_index++) begin
            if (row_reserved[output_index] && int'(row_select[output_index]) == port) begin
              reserved_input = 1'b1;
            end
          end
          input_free_q[port] <= !row_control && !reserved_input && rx_active[port] &&
              tx_active[port];
          output_free_q[port] <= !row_control && !row_reserved[port] && rx_active[port] &&
              tx_active[port];
        end
        best_effort_q <= be_enable;
      end
      if (load) begin
        request_q <= request;
        for (int port = 0; port < PORTS; port++) pool_ready_q[port] <= pool[port] != '0;
        loaded_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Matching
  // ==========================================================================

  logic [PORTS-1:0] output_grants_ok;
  logic [PORTS-1:0] output_matched;
  logic             maximal;

  always_comb begin
    output_matched = '0;
    for (int input_index = 0; input_index < PORTS; input_index++) begin
      if (match_grant[input_index] && int'(match_port[input_index]) < PORTS) begin
        output_matched[INDEX_W'(match_port[input_index])] = 1'b1;
      end
    end
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      int count;
      count = 0;
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        if (match_grant[input_index] && int'(match_port[input_index]) == output_index) begin
          count++;
        end
      end
      output_grants_ok[output_index] = count <= 1;
    end
    maximal = 1'b1;
    for (int input_index = 0; input_index < PORTS; input_index++) begin
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (request_q[input_index][output_index] && !match_grant[input_index] &&
            !output_matched[output_index]) begin
          maximal = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Grants in flight
  // ==========================================================================
  // A BE_RESET leaves pool and count summing to CREDIT_INIT. A departure in
  // the same cycle has already left the count, so it is added back. Every
  // refund must find a grant held for its output.

  logic [PORTS-1:0] flight_bounded;
  logic [PORTS-1:0] reset_balanced;
  logic [PORTS-1:0] reset_checked;
  logic [      1:0] ring_empty_q;

  // A BE_RESET after the request was formed may empty a pool that an excess
  // credit had raised, and the grant is then taken from zero
  localparam int GRANT_WINDOW = 7;

  logic [GRANT_WINDOW-1:0][PORTS-1:0] reset_window_q;
  logic [       PORTS-1:0]            reset_since_load;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      flight_bounded[port] = (FLIGHT_W + 1)'(in_flight[port]) <= (FLIGHT_W + 1)'(grant_lead) + 'd8;
      reset_checked[port] = be_reset[port] && !init_write[port] &&
          COUNT_W'(in_flight[port]) <= credit_init[port] &&
          !(pool_take[port] && pool_updated[port] == '0);
      reset_balanced[port] = (COUNT_W + 1)'(pool_next[port]) +
          (COUNT_W + 1)'(in_flight_next[port]) +
          (COUNT_W + 1)'(flight_lower[port] && !refund[port]) ==
          (COUNT_W + 1)'(credit_init[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_empty_q   <= '0;
      reset_window_q <= '0;
    end else begin
      ring_empty_q   <= {ring_empty_q[0], ring_empty};
      reset_window_q <= {reset_window_q[GRANT_WINDOW-2:0], be_reset};
    end
  end

  always_comb begin
    reset_since_load = be_reset;
    for (int step = 0; step < GRANT_WINDOW; step++) begin
      reset_since_load = reset_since_load | reset_window_q[step];
    end
  end

`ifndef FORMAL

  for (genvar input_index = 0; input_index < PORTS; input_index++) begin : g_input
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold && loaded_q && match_grant[input_index] |->
        int'(match_port[input_index]) < PORTS &&
        request_q[input_index][INDEX_W'(match_port[input_index])])
    else $error("input %0d granted a pair it did not request", input_index);

    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold && loaded_q && match_grant[input_index] |->
        best_effort_q && input_free_q[input_index] && output_free_q[INDEX_W'(match_port[input_index])] &&
        pool_ready_q[INDEX_W'(match_port[input_index])])
    else $error("input %0d granted without a free pair or credit", input_index);

    a_header_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
        header_valid[input_index]
    ) |-> !header_valid[input_index])
    else $error("port %0d headers in adjacent cycles", input_index);
  end

  a_output_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold && loaded_q |-> &output_grants_ok)
  else $error("an output granted twice in one slot");

  a_maximal :
  assert property (@(posedge clk) disable iff (!rst_n) hold && loaded_q |-> maximal)
  else $error("matching is not maximal");

  for (genvar port = 0; port < PORTS; port++) begin : g_pool
    a_pool_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_pending |-> pool[port] <= credit_init[port])
    else $error("pool %0d above CREDIT_INIT", port);

    a_pool_positive :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_take[port] && !reset_since_load[port] |-> pool_updated[port] != '0)
    else $error("pool %0d taken below zero", port);

    a_flight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) flight_bounded[port])
    else $error("output %0d has %0d grants in flight", port, in_flight[port]);

    a_flight_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        flight_lower[port] |-> in_flight[port] != '0)
    else $error("output %0d refunded or sent with no grant in flight", port);

    a_reset_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_checked[port] |-> reset_balanced[port])
    else $error("BE_RESET of port %0d left pool and grants in flight apart", port);
  end

  a_refund_matched :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_refund & ~held[0] & ~held[1]) == '0)
  else $error("refund with no grant held for its output");

  a_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_write != '0 |-> in_flight == '0)
  else $error("CREDIT_INIT write with grants in flight");

  a_flight_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ring_empty_q[1] |-> in_flight == '0)
  else $error("grants in flight two cycles after RING_EMPTY");

`endif

  // ==========================================================================
  // Grant ring
  // ==========================================================================

  logic [GRANT_RING_SLOTS-1:0] occupied_q;
  logic                        read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '0;
      read_q     <= 1'b0;
    end else begin
      read_q <= ring_read;
      if (ring_read) occupied_q[ring_read_index] <= 1'b0;
      if (ring_write && ring_write_grant != '0) occupied_q[ring_write_index] <= 1'b1;
    end
  end

`ifndef FORMAL

  a_ring_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write && ring_write_grant != '0 |-> !occupied_q[ring_write_index])
  else $error("ring entry %0d written while it holds grants", ring_write_index);

  a_ring_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write && ring_read |-> ring_write_index != ring_read_index)
  else $error("ring entry read and written in one cycle");

  a_ring_valid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !read_q |-> ring_grant_valid == '0)
  else $error("ring grants outside the read return cycle");

  // ==========================================================================
  // Transmit fields
  // ==========================================================================

  a_strobe_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |-> timer_cycle == STROBE_CYCLE)
  else $error("grant strobe outside cycle 3 of the slot");

  a_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(strobe) |-> !strobe)
  else $error("grant strobe held");

  a_grant_or_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe |-> (field_grant & field_refresh) == '0)
  else $error("grant and refresh for one port");

`else

  // ==========================================================================
  // Proof properties
  // ==========================================================================


  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (hold && loaded_q) begin
        assert (&output_grants_ok);
        assert (maximal);
        for (int input_index = 0; input_index < PORTS; input_index++) begin
          if (match_grant[input_index]) begin
            assert (request_q[input_index][INDEX_W'(match_port[input_index])]);
            assert (best_effort_q && input_free_q[input_index]);
            assert (output_free_q[INDEX_W'(match_port[input_index])]);
            assert (pool_ready_q[INDEX_W'(match_port[input_index])]);
          end
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (!init_pending) assert (pool[port] <= credit_init[port]);
        if (pool_take[port] && !reset_since_load[port]) assert (pool_updated[port] != '0);
        assert (flight_bounded[port]);
        if (flight_lower[port]) assert (in_flight[port] != '0);
        if (reset_checked[port]) assert (reset_balanced[port]);
      end
      assert ((ring_refund & ~held[0] & ~held[1]) == '0);
      if (init_write != '0) assert (in_flight == '0);
      if (ring_empty_q[1]) assert (in_flight == '0);
      if (ring_write && ring_write_grant != '0) assert (!occupied_q[ring_write_index]);
      if (!read_q) assert (ring_grant_valid == '0);
      if (strobe) assert ((field_grant & field_refresh) == '0);
    end
  end

`endif

endmodule

`ifndef SYNTHESIS
`ifndef FORMAL
bind eo_credit_scheduler eo_credit_scheduler_checker #(
    .PORTS(PORTS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .timer_cycle     (timer.cycle),
    .row_valid       (calendar.row_valid),
    .row_control     (calendar.control),
    .row_reserved    (calendar.reserved),
    .row_select      (calendar.select),
    .rx_active       (port_ctrl.rx_active),
    .tx_active       (port_ctrl.tx_active),
    .be_enable       (port_ctrl.be_enable),
    .header_valid    (headers.valid),
    .load            (stage[1]),
    .hold            (stage[6]),
    .request         (request),
    .match_grant     (match_grant),
    .match_port      (match_port),
    .pool            (pool_q),
    .pool_updated    (pool_updated),
    .pool_take       (pool_take),
    .credit_init     (credit_init),
    .init_pending    (init_pending),
    .init_write      (init_write),
    .be_reset        (be_reset),
    .pool_next       (pool_next),
    .grant_lead      (port_ctrl.grant_lead),
    .ring_empty      (ring_empty),
    .in_flight       (in_flight_q),
    .in_flight_next  (in_flight_next),
    .flight_lower    (flight_lower),
    .refund          (refund),
    .ring_refund     (ring.refund),
    .held            (held_q),
    .ring_write      (stage[7]),
    .ring_write_index(hold_ring_index_q),
    .ring_write_grant(output_grant_q),
    .ring_read       (ring.read),
    .ring_read_index (ring.index),
    .ring_grant_valid(ring.grant_valid),
    .strobe          (grants.strobe),
    .field_grant     (grants.grant),
    .field_refresh   (grants.refresh)
);
`endif
`endif
