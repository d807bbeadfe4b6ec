// ----------------------------------------------------------------------------
// eo_sched_smoke.sv : bring-up smoke test of the credit scheduler
// ----------------------------------------------------------------------------

module eo_sched_smoke #(
    parameter int PORTS   = 32,
    parameter int SLOTS   = 1024,
    parameter int CONTROL = 64,
    parameter int LEAD    = 4,
    parameter int CREDITS = 6,
    parameter int RUN_SLOTS = 3000
);
  import eo_pkg::*;

  localparam int ROW_ADDR_W = $clog2(SLOTS);
  localparam int INDEX_W = $clog2(PORTS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  eo_timer_if timer ();
  eo_port_ctrl_if #(.PORTS(PORTS)) port_ctrl ();
  eo_rx_hdr_if #(.PORTS(PORTS)) headers ();
  eo_cal_sched_if #(.PORTS(PORTS)) calendar ();
  eo_ring_if #(.PORTS(PORTS)) ring ();
  eo_grant_tx_if #(.PORTS(PORTS)) grants ();
  eo_event_if #(.PORTS(PORTS)) events ();

  logic                          ring_empty;
  logic [PORTS-1:0][COUNT_W-1:0] credit_pool;
  logic [PORTS-1:0]              credit_init_write;
  logic [COUNT_W-1:0]            credit_init_value;
  logic [PORTS-1:0][COUNT_W-1:0] credit_init;

  eo_credit_scheduler #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .timer            (timer),
      .port_ctrl        (port_ctrl),
      .headers          (headers),
      .calendar         (calendar),
      .ring             (ring),
      .grants           (grants),
      .events           (events),
      .ring_empty       (ring_empty),
      .credit_pool      (credit_pool),
      .credit_init_write(credit_init_write),
      .credit_init_value(credit_init_value),
      .credit_init      (credit_init)
  );

  // ==========================================================================
  // Frame timer and calendar rows
  // ==========================================================================

  logic [CYCLE_W-1:0] cycle_q;
  logic [SLOT_W-1:0]  slot_q;
  logic [FRAME_W-1:0] frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      slot_q  <= '0;
      frame_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == 3'd7) begin
        if (slot_q == SLOT_W'(SLOTS - 1)) begin
          slot_q  <= '0;
          frame_q <= frame_q + 1'b1;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  assign timer.cycle = cycle_q;
  assign timer.slot  = slot_q;
  assign timer.frame = frame_q;

  function automatic int position(int frame, int slot);
    return (frame * SLOTS + slot) & ((1 << (FRAME_W + ROW_ADDR_W)) - 1);
  endfunction

  int unsigned seed = 1;

  always_ff @(posedge clk) begin
    calendar.row_valid <= 1'b0;
    if (rst_n && cycle_q == 3'd5) begin
      int row_position;
      int permutation[PORTS];
      row_position = position(int'(frame_q), int'(slot_q)) + LEAD + 3;
      calendar.row_valid <= 1'b1;
      calendar.frame     <= FRAME_W'(row_position / SLOTS);
      calendar.slot      <= SLOT_W'(row_position % SLOTS);
      calendar.control   <= (row_position % CONTROL) == 0;
      for (int port = 0; port < PORTS; port++) permutation[port] = port;
      for (int port = PORTS - 1; port > 0; port--) begin
        int other;
        int swap;
        other = int'($urandom(seed) % (port + 1));
        seed = seed + 1;
        swap = permutation[port];
        permutation[port] = permutation[other];
        permutation[other] = swap;
      end
      for (int port = 0; port < PORTS; port++) begin
        calendar.reserved[port] <= (row_position % CONTROL) != 0 && ($urandom % 2) == 0;
        calendar.select[port]   <= PORT_W'(permutation[port]);
      end
    end
  end

  // ==========================================================================
  // Line cards
  // ==========================================================================
  // Each input keeps a backlog per output and reports its cumulative request
  // count for one output per slot. Each output returns a credit for every
  // grant the crossbar used.

  int requested[PORTS][PORTS];
  int granted[PORTS][PORTS];
  int returned[PORTS];
  int send_cycle[PORTS];
  int refresh_pointer[PORTS];
  int grants_total;
  int refresh_total;
  int refunds_total;
  int errors;
  logic reporting;
  logic backlog;

  always_ff @(posedge clk) begin
    headers.valid         <= '0;
    headers.request_valid <= '0;
    headers.credit_valid  <= '0;
    if (rst_n && reporting) begin
      for (int port = 0; port < PORTS; port++) begin
        if (int'(cycle_q) == send_cycle[port]) begin
          int output_index;
          output_index = (int'(slot_q) + port) % PORTS;
          if (backlog && $urandom % 4 != 0) requested[port][output_index] += 1 + int'($urandom % 2);
          headers.valid[port]         <= 1'b1;
          headers.request_valid[port] <= 1'b1;
          headers.request_port[port]  <= PORT_W'(output_index);
          headers.request_count[port] <= COUNT_W'(requested[port][output_index]);
          headers.credit_valid[port]  <= 1'b1;
          headers.credit_count[port]  <= COUNT_W'(returned[port]);
        end
      end
    end
  end

  // ==========================================================================
  // Crossbar side of the ring
  // ==========================================================================

  int expect_input[int][PORTS];
  logic read_q;
  int read_position_q;
  logic [PORTS-1:0] refund_next;

  always_ff @(posedge clk) begin
    ring.read   <= 1'b0;
    ring.refund <= '0;
    if (rst_n && cycle_q == 3'd1) begin
      int read_position;
      read_position = position(int'(frame_q), int'(slot_q)) - 4;
      ring.read  <= 1'b1;
      ring.index <= RING_W'(read_position);
      read_position_q <= read_position;
    end
    if (rst_n && cycle_q == 3'd2) ring.refund <= refund_next;
    read_q <= ring.read;
    if (read_q) begin
      refund_next <= '0;
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        int expected;
        expected = -1;
        if (expect_input.exists(read_position_q)) expected = expect_input[read_position_q][output_index];
        if (ring.grant_valid[output_index]) begin
          if (int'(ring.grant_select[output_index]) != expected) begin
            $error("ring slot %0d output %0d holds input %0d, expected %0d", read_position_q,
                   output_index, ring.grant_select[output_index], expected);
            errors++;
          end
          if ($urandom % 8 == 0) begin
            refund_next[output_index] <= 1'b1;
            refunds_total++;
          end else begin
            returned[output_index]++;
          end
        end else if (expected >= 0) begin
          $error("ring slot %0d output %0d lost its grant", read_position_q, output_index);
          errors++;
        end
      end
      expect_input.delete(read_position_q);
    end
  end

  // ==========================================================================
  // Transmit fields
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n && grants.strobe) begin
      int depart;
      int slot_position;
      depart = position(int'(frame_q), int'(slot_q)) + 1;
      slot_position = depart + LEAD;
      if (cycle_q != 3'd3) begin
        $error("strobe in cycle %0d", cycle_q);
        errors++;
      end
      for (int port = 0; port < PORTS; port++) begin
        int output_index;
        output_index = int'(grants.port[port]);
        if (grants.grant[port]) begin
          granted[port][output_index]++;
          grants_total++;
          if (int'(grants.count[port]) != (granted[port][output_index] & 16'hFFFF)) begin
            $error("input %0d grant count %0d, expected %0d", port, grants.count[port],
                   granted[port][output_index]);
            errors++;
          end
          if (granted[port][output_index] > requested[port][output_index]) begin
            $error("input %0d output %0d granted beyond its requests", port, output_index);
            errors++;
          end
          if (int'(grants.lead[port]) != LEAD) begin
            $error("input %0d lead %0d", port, grants.lead[port]);
            errors++;
          end
          if (!expect_input.exists(slot_position)) begin
            for (int other = 0; other < PORTS; other++) expect_input[slot_position][other] = -1;
          end
          expect_input[slot_position][output_index] = port;
        end else begin
          if (grants.refresh[port]) begin
            refresh_total++;
            if (output_index != refresh_pointer[port] ||
                int'(grants.count[port]) != (granted[port][output_index] & 16'hFFFF)) begin
              $error("input %0d refresh port %0d count %0d, expected port %0d count %0d", port,
                     output_index, grants.count[port], refresh_pointer[port],
                     granted[port][refresh_pointer[port]]);
              errors++;
            end
          end
          refresh_pointer[port] = (refresh_pointer[port] + 1) % PORTS;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    port_ctrl.rx_active  = '1;
    port_ctrl.tx_active  = '1;
    port_ctrl.be_reset   = '0;
    port_ctrl.be_enable  = 1'b0;
    port_ctrl.grant_lead = LEAD_W'(LEAD);
    credit_init_write    = '0;
    credit_init_value    = '0;
    credit_init          = '0;
    calendar.row_valid   = 1'b0;
    ring.read            = 1'b0;
    ring.index           = '0;
    ring.refund          = '0;
    refund_next          = '0;
    reporting            = 1'b0;
    backlog              = 1'b0;
    errors               = 0;
    grants_total         = 0;
    refresh_total        = 0;
    refunds_total        = 0;
    for (int port = 0; port < PORTS; port++) begin
      send_cycle[port] = int'($urandom % 8);
      refresh_pointer[port] = 0;
      returned[port] = 0;
      for (int other = 0; other < PORTS; other++) begin
        requested[port][other] = 100 * port + other;
        granted[port][other] = 100 * port + other;
      end
    end

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Pools
    for (int port = 0; port < PORTS; port++) begin
      credit_init[port] <= COUNT_W'(CREDITS);
      credit_init_write[port] <= 1'b1;
      credit_init_value <= COUNT_W'(CREDITS);
      @(posedge clk);
      credit_init_write <= '0;
      @(posedge clk);
    end

    // Baselines, then best effort on
    reporting <= 1'b1;
    repeat (8 * 2 * PORTS) @(posedge clk);
    backlog <= 1'b1;
    port_ctrl.be_enable <= 1'b1;
    repeat (8 * RUN_SLOTS) @(posedge clk);

    port_ctrl.be_enable <= 1'b0;
    repeat (8 * (LEAD + 12)) @(posedge clk);
    if (!ring_empty) begin
      $error("ring not empty after best effort was disabled");
      errors++;
    end
    repeat (8 * 4) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      if (int'(credit_pool[port]) != CREDITS) begin
        $error("pool %0d holds %0d of %0d after draining", port, credit_pool[port], CREDITS);
        errors++;
      end
    end
    if (grants_total == 0 || refresh_total == 0) begin
      $error("no grants (%0d) or refreshes (%0d)", grants_total, refresh_total);
      errors++;
    end
    $display("grants %0d refreshes %0d refunds %0d errors %0d", grants_total, refresh_total,
             refunds_total, errors);
    if (errors == 0) $display("PASS sched smoke");
    else $display("FAIL sched smoke");
    $finish;
  end

  always_ff @(posedge clk) begin
    if (rst_n && (events.request_error != '0 || events.credit_error != '0)) begin
      $error("unexpected error event %h %h", events.request_error, events.credit_error);
      errors++;
    end
  end

endmodule
