// ----------------------------------------------------------------------------
// eo_credit_scheduler.sv : best-effort requests, credits and grants
// ----------------------------------------------------------------------------

module eo_credit_scheduler #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
           eo_timer_if.sink                                                 timer,
           eo_port_ctrl_if.unit                                             port_ctrl,
           eo_rx_hdr_if.sched                                               headers,
           eo_cal_sched_if.sched                                            calendar,
           eo_ring_if.sched                                                 ring,
           eo_grant_tx_if.sched                                             grants,
           eo_event_if.sched                                                events,
    output logic                                                            ring_empty,
    output logic                 [          PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_pool,
    input  logic                 [          PORTS-1:0]                      credit_init_write,
    input  logic                 [eo_pkg::COUNT_W-1:0]                      credit_init_value,
    input  logic                 [          PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_init
);
  import eo_pkg::*;

  localparam int INDEX_W = $clog2(PORTS);
  localparam int ROW_ADDR_W = $clog2(SLOTS);

  // Cycles after the row, c(t) + n
  localparam int STAGES = 13;
  localparam int LOAD_STAGE = 1;
  localparam int HOLD_STAGE = 6;
  localparam int RING_STAGE = 7;
  localparam int REFRESH_STAGE = 7;
  localparam int APPLY_STAGE = 8;
  localparam int UPDATE_STAGE = 9;
  localparam int FIELDS_STAGE = 12;

  // Effect delays of the state updates, so each lands in its slot window
  localparam int CREDIT_DELAY = 4;
  localparam int REFUND_DELAY = 2;
  localparam int WRITE_DELAY = 3;

  // Cycles after the crossbar's ring read in T + 34
  localparam int RETURN_STAGE = 1;
  localparam int DEPART_STAGE = 14;

  // Grants in flight per output, at most GRANT_LEAD_MAX + 8
  localparam int FLIGHT_W = LEAD_W + 1;

  if ((1 << INDEX_W) != PORTS || PORTS < 4 || SLOTS % PORTS != 0 ||
      (1 << ROW_ADDR_W) != SLOTS || SLOTS % CONTROL != 0) begin : g_bad_size
    $error("eo_credit_scheduler: PORTS and SLOTS must be powers of two, PORTS >= 4");
  end

  // The strobe is timed from the row, the header valid adds nothing to the
  // request and credit valids, and slot bits above the frame length are zero
  logic unused_inputs;
  assign unused_inputs = ^{timer.cycle, timer.slot, timer.frame, headers.valid, calendar.slot};

  // ==========================================================================
  // Slot pipeline
  // ==========================================================================

  logic [                STAGES:0] stage;
  logic [                STAGES:1] stage_q;
  logic [APPLY_STAGE:LOAD_STAGE+1] grant_coming_q;

  assign stage = {stage_q, calendar.row_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage[STAGES-1:0];
    end
  end

  // ==========================================================================
  // Free ports of the row
  // ==========================================================================
  // An input is reserved when any reserved output selects it. A select of
  // PORTS or above reserves no input at reduced sizes.

  logic [PORTS-1:0] input_reserved;
  logic [PORTS-1:0] schedulable;

  always_comb begin
    input_reserved = '0;
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        if (calendar.reserved[output_index] &&
            calendar.select[output_index] == PORT_W'(input_index)) begin
          input_reserved[input_index] = 1'b1;
        end
      end
    end
  end

  assign schedulable = port_ctrl.rx_active & port_ctrl.tx_active;

  logic [  PORTS-1:0] input_free_q;
  logic [  PORTS-1:0] output_free_q;
  logic               best_effort_row_q;
  logic [INDEX_W-1:0] first_diagonal_q;
  logic [ RING_W-1:0] ring_index_q;
  logic [ LEAD_W-1:0] lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_free_q      <= '0;
      output_free_q     <= '0;
      best_effort_row_q <= 1'b0;
    end else if (calendar.row_valid) begin
      input_free_q      <= ~input_reserved & schedulable & {PORTS{!calendar.control}};
      output_free_q     <= ~calendar.reserved & schedulable & {PORTS{!calendar.control}};
      best_effort_row_q <= port_ctrl.be_enable;
    end
  end

  // The start diagonal moves on by one every frame. A calendar repeats every
  // frame, so a start taken from the slot alone would block the same pairs
  // in every frame.
  always_ff @(posedge clk) begin
    if (calendar.row_valid) begin
      first_diagonal_q <= calendar.frame[INDEX_W-1:0] + calendar.slot[INDEX_W-1:0];
      ring_index_q     <= RING_W'({calendar.frame, calendar.slot[ROW_ADDR_W-1:0]});
      lead_q           <= port_ctrl.grant_lead;
    end
  end

  // ==========================================================================
  // Requests and matching
  // ==========================================================================

  logic [PORTS-1:0][ PORTS-1:0] pair_request;
  logic [PORTS-1:0][ PORTS-1:0] request;
  logic [PORTS-1:0]             pool_ready;
  logic [PORTS-1:0]             match_grant;
  logic [PORTS-1:0][PORT_W-1:0] match_port;

  always_comb begin
    for (int input_index = 0; input_index < PORTS; input_index++) begin
      request[input_index] = pair_request[input_index] & output_free_q & pool_ready &
          {PORTS{input_free_q[input_index] && best_effort_row_q}};
    end
  end

  eo_sched_wavefront #(
      .PORTS(PORTS)
  ) u_wavefront (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (stage[LOAD_STAGE]),
      .request       (request),
      .first_diagonal(first_diagonal_q),
      .grant         (match_grant),
      .grant_port    (match_port)
  );

  // ==========================================================================
  // Grants held for the rest of the slot
  // ==========================================================================
  // Each input walks a refresh pointer over its outputs, one step for every
  // slot that does not grant it, so a busy input still refreshes every pair.

  logic [ PORTS-1:0]              slot_grant_q;
  logic [ PORTS-1:0][ PORT_W-1:0] slot_port_q;
  logic [ PORTS-1:0]              output_grant_q;
  logic [ PORTS-1:0][ PORT_W-1:0] output_select_q;
  logic [RING_W-1:0]              hold_ring_index_q;
  logic [LEAD_W-1:0]              hold_lead_q;
  logic [ PORTS-1:0][INDEX_W-1:0] refresh_pointer_q;
  logic [ PORTS-1:0][INDEX_W-1:0] hold_refresh_port_q;
  logic [ PORTS-1:0]              output_grant;
  logic [ PORTS-1:0][ PORT_W-1:0] output_select;

  always_comb begin
    output_grant  = '0;
    output_select = '0;
    for (int input_index = 0; input_index < PORTS; input_index++) begin
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (match_grant[input_index] && match_port[input_index] == PORT_W'(output_index)) begin
          output_grant[output_index]  = 1'b1;
          output_select[output_index] = output_select[output_index] | PORT_W'(input_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_grant_q        <= '0;
      output_grant_q      <= '0;
      refresh_pointer_q   <= '0;
      hold_refresh_port_q <= '0;
    end else if (stage[HOLD_STAGE]) begin
      slot_grant_q        <= match_grant;
      output_grant_q      <= output_grant;
      hold_refresh_port_q <= refresh_pointer_q;
      for (int port = 0; port < PORTS; port++) begin
        if (!match_grant[port]) refresh_pointer_q[port] <= refresh_pointer_q[port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[HOLD_STAGE]) begin
      slot_port_q       <= match_port;
      output_select_q   <= output_select;
      hold_ring_index_q <= ring_index_q;
      hold_lead_q       <= lead_q;
    end
  end

  // ==========================================================================
  // Grant ring
  // ==========================================================================

  logic ring_idle;
  logic ring_read_hit;

  eo_sched_ring #(
      .PORTS(PORTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (stage[RING_STAGE]),
      .write_index (hold_ring_index_q),
      .write_grant (output_grant_q),
      .write_select(output_select_q),
      .ring        (ring),
      .empty       (ring_idle),
      .read_hit    (ring_read_hit)
  );

  // A slot with any request will grant, because the matching is maximal, so
  // its grants count as held from the cycle after the load. This closes the
  // gap in which a CREDIT_INIT write could pass ahead of them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_coming_q <= '0;
    end else begin
      grant_coming_q <= {
        grant_coming_q[APPLY_STAGE-1:LOAD_STAGE+1], stage[LOAD_STAGE] && request != '0
      };
    end
  end

  // ==========================================================================
  // Update delays
  // ==========================================================================

  logic [CREDIT_DELAY:1][  PORTS-1:0]              credit_valid_q;
  logic [CREDIT_DELAY:1][  PORTS-1:0][COUNT_W-1:0] credit_count_q;
  logic [REFUND_DELAY:1][  PORTS-1:0]              refund_q;
  logic [ WRITE_DELAY:1][  PORTS-1:0]              init_write_q;
  logic [ WRITE_DELAY:1][COUNT_W-1:0]              init_value_q;
  logic [ WRITE_DELAY:1][  PORTS-1:0]              be_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_q <= '0;
      refund_q       <= '0;
      init_write_q   <= '0;
      be_reset_q     <= '0;
    end else begin
      credit_valid_q <= {credit_valid_q[CREDIT_DELAY-1:1], headers.credit_valid};
      refund_q       <= {refund_q[REFUND_DELAY-1:1], ring.refund};
      init_write_q   <= {init_write_q[WRITE_DELAY-1:1], credit_init_write};
      be_reset_q     <= {be_reset_q[WRITE_DELAY-1:1], port_ctrl.be_reset};
    end
  end

  always_ff @(posedge clk) begin
    credit_count_q <= {credit_count_q[CREDIT_DELAY-1:1], headers.credit_count};
    init_value_q   <= {init_value_q[WRITE_DELAY-1:1], credit_init_value};
  end

  logic [  PORTS-1:0]              credit_step;
  logic [  PORTS-1:0][COUNT_W-1:0] credit_count;
  logic [  PORTS-1:0]              refund;
  logic [  PORTS-1:0]              init_write;
  logic [COUNT_W-1:0]              init_value;
  logic [  PORTS-1:0]              be_reset;

  assign credit_step  = credit_valid_q[CREDIT_DELAY];
  assign credit_count = credit_count_q[CREDIT_DELAY];
  assign refund       = refund_q[REFUND_DELAY];
  assign init_write   = init_write_q[WRITE_DELAY];
  assign init_value   = init_value_q[WRITE_DELAY];
  assign be_reset     = be_reset_q[WRITE_DELAY];

  // A CREDIT_INIT write reaches its pool three cycles after the register, and
  // updates still in the window before it clamp to the old value. Writes are
  // APB accesses, so one old value is enough.
  logic                            init_pending;
  logic [COUNT_W-1:0]              old_init_q;
  logic [  PORTS-1:0][COUNT_W-1:0] pool_limit;

  assign init_pending = init_write_q != '0;

  always_ff @(posedge clk) begin
    if (credit_init_write != '0) begin
      for (int port = 0; port < PORTS; port++) begin
        if (credit_init_write[port]) old_init_q <= credit_init[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      pool_limit[port] = (init_write_q[WRITE_DELAY-1][port] || init_write_q[WRITE_DELAY-2][port]) ?
          old_init_q : credit_init[port];
    end
  end

  // ==========================================================================
  // Grants in flight
  // ==========================================================================
  // The grants of an entry are held from its return in T + 35 until T + 48,
  // when those not refunded depart. Entries come every eight cycles, so two
  // are held at most. A refund clears its output in the older entry, or in
  // the newer one when the older has no grant for it. Matched refunds and
  // departures lower the count after the refund delay, so the count and the
  // pool move in the same cycle.

  logic [  DEPART_STAGE:1]               read_stage_q;
  logic [DEPART_STAGE-1:1]               entry_pending_q;
  logic [             1:0][   PORTS-1:0] held_q;
  logic                                  newer_q;
  logic [       PORTS-1:0]               refund_older;
  logic [       PORTS-1:0]               refund_newer;
  logic [       PORTS-1:0]               departure;
  logic [  REFUND_DELAY:1][   PORTS-1:0] resolved_q;
  logic [       PORTS-1:0]               flight_lower;
  logic [       PORTS-1:0]               pool_take;
  logic [       PORTS-1:0][FLIGHT_W-1:0] in_flight_q;
  logic [       PORTS-1:0][FLIGHT_W-1:0] in_flight_next;
  logic [       PORTS-1:0][ COUNT_W-1:0] reset_pool_q;

  assign pool_take    = output_grant_q & {PORTS{stage[APPLY_STAGE]}};
  assign refund_older = ring.refund & held_q[!newer_q];
  assign refund_newer = ring.refund & ~held_q[!newer_q] & held_q[newer_q];
  assign departure    = held_q[!newer_q] & ~ring.refund & {PORTS{read_stage_q[DEPART_STAGE]}};
  assign flight_lower = resolved_q[REFUND_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage_q    <= '0;
      entry_pending_q <= '0;
      held_q          <= '0;
      newer_q         <= 1'b0;
      resolved_q      <= '0;
      in_flight_q     <= '0;
    end else begin
      read_stage_q    <= {read_stage_q[DEPART_STAGE-1:1], ring.read};
      entry_pending_q <= {entry_pending_q[DEPART_STAGE-2:1], ring_read_hit};
      resolved_q      <= {resolved_q[REFUND_DELAY-1:1], refund_older | refund_newer | departure};
      in_flight_q     <= in_flight_next;

      // The older entry is empty when the next one returns
      held_q[newer_q] <= held_q[newer_q] & ~refund_newer;
      if (read_stage_q[DEPART_STAGE]) held_q[!newer_q] <= '0;
      else held_q[!newer_q] <= held_q[!newer_q] & ~refund_older;
      if (read_stage_q[RETURN_STAGE]) begin
        held_q[!newer_q] <= ring.grant_valid;
        newer_q          <= !newer_q;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      in_flight_next[port] = in_flight_q[port];
      if (pool_take[port] && !flight_lower[port]) begin
        in_flight_next[port] = in_flight_q[port] + 1'b1;
      end else if (!pool_take[port] && flight_lower[port]) begin
        in_flight_next[port] = in_flight_q[port] - 1'b1;
      end
    end
  end

  // Pool loaded by a BE_RESET, one cycle ahead to keep the subtraction off
  // the pool path
  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (COUNT_W'(in_flight_next[port]) > credit_init[port]) reset_pool_q[port] <= '0;
      else reset_pool_q[port] <= credit_init[port] - COUNT_W'(in_flight_next[port]);
    end
  end

  // Held from the first grant decided until the last one is refunded or sent
  assign ring_empty = ring_idle && !ring_read_hit && entry_pending_q == '0 && grant_coming_q == '0;

  // ==========================================================================
  // Credit pools
  // ==========================================================================
  // In one cycle a pool takes a CREDIT_INIT write or best-effort reset first,
  // then a credit step, then a refund, each clamped to CREDIT_INIT, and last
  // the grants of the slot whose row came eight cycles earlier.

  logic [PORTS-1:0][COUNT_W-1:0] pool_q;
  logic [PORTS-1:0][COUNT_W-1:0] credit_base_q;
  logic [PORTS-1:0]              credit_wait_q;
  logic [PORTS-1:0]              credit_backward_q;

  logic [PORTS-1:0][COUNT_W-1:0] pool_updated;
  logic [PORTS-1:0][COUNT_W-1:0] pool_next;
  logic [PORTS-1:0][COUNT_W-1:0] credit_base_next;
  logic [PORTS-1:0]              credit_wait_next;
  logic [PORTS-1:0]              credit_excess;
  logic [PORTS-1:0]              refund_excess;
  logic [PORTS-1:0]              credit_backward;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [COUNT_W-1:0] pool;
      logic [COUNT_W-1:0] increase;
      logic [  COUNT_W:0] sum;
      logic [  COUNT_W:0] taken;

      pool                   = pool_q[port];
      credit_base_next[port] = credit_base_q[port];
      credit_wait_next[port] = credit_wait_q[port] || be_reset[port];
      credit_excess[port]    = 1'b0;
      refund_excess[port]    = 1'b0;
      credit_backward[port]  = 1'b0;
      increase               = credit_count[port] - credit_base_q[port];
      sum                    = '0;

      if (init_write[port]) pool = init_value;
      else if (be_reset[port]) pool = reset_pool_q[port];

      if (credit_step[port]) begin
        if (credit_wait_next[port]) begin
          credit_wait_next[port] = 1'b0;
          credit_base_next[port] = credit_count[port];
        end else if (increase[COUNT_W-1]) begin
          credit_backward[port] = 1'b1;
        end else begin
          credit_base_next[port] = credit_count[port];
          sum                    = {1'b0, pool} + {1'b0, increase};
          if (sum > {1'b0, pool_limit[port]}) begin
            pool                = pool_limit[port];
            credit_excess[port] = 1'b1;
          end else begin
            pool = sum[COUNT_W-1:0];
          end
        end
      end

      if (refund[port]) begin
        if (pool >= pool_limit[port]) begin
          pool                = pool_limit[port];
          refund_excess[port] = 1'b1;
        end else begin
          pool = pool + 1'b1;
        end
      end

      // A BE_RESET between the request and the grant can leave the pool empty
      // when a line card has returned more credit than it received. The
      // grant is then taken from zero without wrapping.
      pool_updated[port] = pool;
      taken              = {1'b0, pool} - (COUNT_W + 1)'(pool_take[port]);
      pool_next[port]    = taken[COUNT_W] ? '0 : taken[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_q            <= '0;
      credit_base_q     <= '0;
      credit_wait_q     <= '1;
      credit_backward_q <= '0;
    end else begin
      pool_q            <= pool_next;
      credit_base_q     <= credit_base_next;
      credit_wait_q     <= credit_wait_next;
      credit_backward_q <= credit_backward;
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) pool_ready[port] = pool_q[port] != '0;
  end

  // CREDIT_POOL reads the value of a CREDIT_INIT write or BE_RESET from the
  // cycle after it, ahead of the pool load
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      credit_pool[port] = pool_q[port];
      for (int step = WRITE_DELAY; step >= 1; step--) begin
        if (init_write_q[step][port]) credit_pool[port] = init_value_q[step];
        else if (be_reset_q[step][port]) credit_pool[port] = reset_pool_q[port];
      end
    end
  end

  // ==========================================================================
  // Pair state, one block per input
  // ==========================================================================

  logic [PORTS-1:0][COUNT_W-1:0] grant_count;
  logic [PORTS-1:0][COUNT_W-1:0] refresh_count;
  logic [PORTS-1:0]              refresh_ready;
  logic [PORTS-1:0]              header_error;

  for (genvar input_index = 0; input_index < PORTS; input_index++) begin : g_input
    eo_sched_input #(
        .PORTS(PORTS)
    ) u_input (
        .clk           (clk),
        .rst_n         (rst_n),
        .header_valid  (headers.request_valid[input_index]),
        .header_port   (headers.request_port[input_index]),
        .header_count  (headers.request_count[input_index]),
        .be_reset      (be_reset[input_index]),
        .refresh_cycle (stage[REFRESH_STAGE]),
        .refresh_port  (PORT_W'(hold_refresh_port_q[input_index])),
        .refresh_sample(stage[UPDATE_STAGE]),
        .apply_cycle   (stage[APPLY_STAGE]),
        .apply_grant   (slot_grant_q[input_index]),
        .apply_port    (slot_port_q[input_index]),
        .update_cycle  (stage[UPDATE_STAGE]),
        .request       (pair_request[input_index]),
        .grant_count   (grant_count[input_index]),
        .refresh_count (refresh_count[input_index]),
        .refresh_ready (refresh_ready[input_index]),
        .request_error (header_error[input_index])
    );
  end

  // ==========================================================================
  // Error events
  // ==========================================================================
  // One header can fail its request check and its credit step, and a credit
  // step and a refund can both overflow a pool in one cycle. The events queue
  // so each is counted by its own pulse.

  logic [PORTS-1:0][1:0] request_queue_q;
  logic [PORTS-1:0][1:0] excess_queue_q;
  logic [PORTS-1:0]      request_error_q;
  logic [PORTS-1:0]      credit_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_queue_q <= '0;
      excess_queue_q  <= '0;
      request_error_q <= '0;
      credit_error_q  <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic [2:0] requests;
        logic [2:0] excesses;
        requests = 3'(request_queue_q[port]) + 3'(header_error[port]) + 3'(credit_backward_q[port]);
        excesses = 3'(excess_queue_q[port]) + 3'(credit_excess[port]) + 3'(refund_excess[port]);
        request_error_q[port] <= requests != '0;
        request_queue_q[port] <= (requests == '0) ? 2'd0 : 2'(requests - 1'b1);
        credit_error_q[port]  <= excesses != '0;
        excess_queue_q[port]  <= (excesses == '0) ? 2'd0 : 2'(excesses - 1'b1);
      end
    end
  end

  assign events.request_error = request_error_q;
  assign events.credit_error  = credit_error_q;

  // ==========================================================================
  // Transmit header fields
  // ==========================================================================

  logic                          strobe_q;
  logic [PORTS-1:0]              field_grant_q;
  logic [PORTS-1:0]              field_refresh_q;
  logic [PORTS-1:0][ PORT_W-1:0] field_port_q;
  logic [PORTS-1:0][COUNT_W-1:0] field_count_q;
  logic [PORTS-1:0][ LEAD_W-1:0] field_lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q        <= 1'b0;
      field_grant_q   <= '0;
      field_refresh_q <= '0;
      field_port_q    <= '0;
      field_count_q   <= '0;
      field_lead_q    <= '0;
    end else begin
      strobe_q <= stage[FIELDS_STAGE];
      if (stage[FIELDS_STAGE]) begin
        for (int port = 0; port < PORTS; port++) begin
          field_grant_q[port]   <= slot_grant_q[port];
          field_refresh_q[port] <= !slot_grant_q[port] && refresh_ready[port];
          if (slot_grant_q[port]) begin
            field_port_q[port]  <= slot_port_q[port];
            field_count_q[port] <= grant_count[port];
            field_lead_q[port]  <= hold_lead_q;
          end else begin
            field_port_q[port]  <= PORT_W'(hold_refresh_port_q[port]);
            field_count_q[port] <= refresh_ready[port] ? refresh_count[port] : '0;
            field_lead_q[port]  <= '0;
          end
        end
      end
    end
  end

  assign grants.strobe  = strobe_q;
  assign grants.grant   = field_grant_q;
  assign grants.refresh = field_refresh_q;
  assign grants.port    = field_port_q;
  assign grants.count   = field_count_q;
  assign grants.lead    = field_lead_q;

endmodule
