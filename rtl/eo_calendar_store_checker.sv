// ----------------------------------------------------------------------------
// eo_calendar_store_checker.sv : calendar store bank and switchover checks
// ----------------------------------------------------------------------------

module eo_calendar_store_checker #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    // Timer
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,

    // Row access
    input logic                      host_req,
    input logic                      host_write,
    input logic                      host_active_bank,
    input logic [eo_pkg::SLOT_W-1:0] host_row,
    input logic                      host_ack,
    input logic                      host_error,

    // Switchover control and status
    input logic                       ctrl_req,
    input logic [                1:0] ctrl_op,
    input logic                       ctrl_ack,
    input logic                       ctrl_error,
    input logic [ eo_pkg::LEAD_W-1:0] grant_lead,
    input logic                       engine_busy,
    input logic [eo_pkg::FRAME_W-1:0] switch_frame,
    input logic                       active_valid,
    input logic                       active_bank_id,
    input logic                       shadow_valid,
    input logic                       armed,
    input logic                       draining,
    input logic                       switch_done,
    input logic                       switch_missed,

    // Spreader
    input logic                      spread_valid,
    input logic                      spread_ready,
    input logic [eo_pkg::SLOT_W-1:0] spread_row,

    // Crossbar and scheduler ports
    input logic                       xbar_row_valid,
    input logic [eo_pkg::FRAME_W-1:0] xbar_frame,
    input logic [ eo_pkg::SLOT_W-1:0] xbar_slot,
    input logic [          PORTS-1:0] xbar_reserved,
    input logic                       sched_row_valid,
    input logic [eo_pkg::FRAME_W-1:0] sched_frame,
    input logic [ eo_pkg::SLOT_W-1:0] sched_slot,
    input logic                       sched_control,
    input logic [          PORTS-1:0] sched_reserved,

    // Bank requests and RAM ports
    input logic [1:0] xbar_access,
    input logic [1:0] sched_access,
    input logic [1:0] spread_access,
    input logic [1:0] host_access,
    input logic [1:0] bank_enable,
    input logic [1:0] bank_write
);
  import eo_pkg::*;

  localparam int ROW_ADDR_W = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_ADDR_W;
  localparam int ACK_LIMIT = 16;
  localparam int WAIT_W = $clog2(ACK_LIMIT) + 1;
  localparam int XBAR_PORT_CYCLE = CAL_XBAR_READ_CYC + 2;
  localparam int SCHED_PORT_CYCLE = CAL_SCHED_READ_CYC + 2;

  typedef logic [POSITION_W-1:0] position_t;

  localparam position_t HALF_RANGE = position_t'(1) << (POSITION_W - 1);

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Reference positions
  // ==========================================================================

  logic      xbar_cycle;
  logic      sched_cycle;
  position_t timer_position;
  position_t sched_position;
  position_t boundary;
  position_t swap_position;
  position_t arm_distance;
  logic      arm_expected;
  logic      arm_position_late;
  logic      xbar_slot_control;
  logic      sched_slot_control;

  assign xbar_cycle = timer_cycle == CYCLE_W'(CAL_XBAR_READ_CYC);
  assign sched_cycle = timer_cycle == CYCLE_W'(CAL_SCHED_READ_CYC);
  assign timer_position = {timer_frame, timer_slot[ROW_ADDR_W-1:0]};
  assign sched_position = timer_position + position_t'(grant_lead) + position_t'(SCHED_READ_AHEAD);
  assign boundary = {switch_frame + 1'b1, ROW_ADDR_W'(0)};
  assign swap_position = boundary + position_t'(XBAR_READ_BEHIND);

  // Arm rules recomputed from the scheduler position
  assign arm_distance = boundary - sched_position;
  assign arm_position_late = arm_distance == '0 || arm_distance > HALF_RANGE;
  assign arm_expected = shadow_valid && !engine_busy && !armed && !draining;

  // Control slots of the presented rows
  assign xbar_slot_control = is_control_slot(xbar_slot, CONTROL);
  assign sched_slot_control = is_control_slot(sched_slot, CONTROL);

  // Switch points and operations
  logic commit_point;
  logic swap_point;
  logic active_bank_id_q;
  logic bank_swapped;
  logic op_arm;
  logic op_disarm;
  logic op_commit_valid;
  logic arm_accept;
  logic arm_missed;
  logic spread_control_row;
  logic spread_row_outside;

  assign commit_point       = armed && xbar_cycle && sched_position == boundary;
  assign swap_point         = draining && xbar_cycle && timer_position == swap_position;
  assign bank_swapped       = past_valid_q && active_bank_id != active_bank_id_q;
  assign op_arm             = ctrl_req && ctrl_op == CTRL_ARM;
  assign op_disarm          = ctrl_req && ctrl_op == CTRL_DISARM;
  assign op_commit_valid    = ctrl_req && ctrl_op == CTRL_COMMIT_VALID;
  assign arm_accept         = op_arm && arm_expected && !arm_position_late;
  assign arm_missed         = op_arm && arm_expected && arm_position_late;
  assign spread_control_row = is_control_slot(spread_row, CONTROL);
  assign spread_row_outside = 32'(spread_row) >= SLOTS;

  // ==========================================================================
  // Observed bank roles
  // ==========================================================================
  // The bank read in cycle 0 is taken as the crossbar's and the bank read in
  // cycle 4 as the scheduler's, independent of the store's own role flags.

  logic      xbar_bank_q;
  logic      sched_bank_q;
  logic      xbar_seen_q;
  logic      sched_seen_q;
  position_t xbar_label_q;
  position_t sched_label_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xbar_bank_q   <= 1'b0;
      sched_bank_q  <= 1'b0;
      xbar_seen_q   <= 1'b0;
      sched_seen_q  <= 1'b0;
      xbar_label_q  <= '0;
      sched_label_q <= '0;
    end else begin
      if (xbar_cycle) begin
        xbar_bank_q  <= bank_enable[1];
        xbar_seen_q  <= 1'b1;
        xbar_label_q <= timer_position - position_t'(XBAR_READ_BEHIND);
      end
      if (sched_cycle) begin
        sched_bank_q  <= bank_enable[1];
        sched_seen_q  <= 1'b1;
        sched_label_q <= sched_position;
      end
    end
  end

  // ==========================================================================
  // Row access tracking
  // ==========================================================================

  logic [WAIT_W-1:0] host_wait_q;
  logic              host_busy_q;
  logic              host_refuse_q;
  logic              host_refuse_now;
  logic              host_refuse;
  logic              host_control_row;

  assign host_control_row = is_control_slot(host_row, CONTROL);
  assign host_refuse_now = host_write ?
      (host_active_bank || host_control_row || armed || draining || engine_busy) :
      (host_active_bank && !active_valid);
  assign host_refuse = host_busy_q ? host_refuse_q : host_refuse_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q   <= '0;
      host_busy_q   <= 1'b0;
      host_refuse_q <= 1'b0;
    end else begin
      host_busy_q <= host_req && !host_ack;
      if (host_req && !host_busy_q) host_refuse_q <= host_refuse_now;

      if (!host_req || host_ack) host_wait_q <= '0;
      else if (host_wait_q != WAIT_W'(ACK_LIMIT)) host_wait_q <= host_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                       ctrl_refuse;
  logic                       ctrl_refuse_q;
  logic                       arm_accept_q;
  logic                       arm_missed_q;
  logic                       op_commit_valid_q;
  logic [ eo_pkg::LEAD_W-1:0] grant_lead_q;
  logic [eo_pkg::FRAME_W-1:0] switch_frame_q;
  logic [ eo_pkg::SLOT_W+1:0] host_fields_q;
  logic [ eo_pkg::SLOT_W-1:0] spread_row_q;

  always_comb begin
    unique case (1'b1)
      op_arm:          ctrl_refuse = !arm_accept;
      op_disarm:       ctrl_refuse = !armed || commit_point;
      op_commit_valid: ctrl_refuse = armed || draining || engine_busy;
      default:         ctrl_refuse = armed || draining;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_refuse_q     <= 1'b0;
      arm_accept_q      <= 1'b0;
      arm_missed_q      <= 1'b0;
      op_commit_valid_q <= 1'b0;
    end else begin
      ctrl_refuse_q     <= ctrl_refuse;
      arm_accept_q      <= arm_accept;
      arm_missed_q      <= arm_missed;
      op_commit_valid_q <= op_commit_valid;
    end
    active_bank_id_q <= active_bank_id;
    grant_lead_q     <= grant_lead;
    switch_frame_q   <= switch_frame;
    host_fields_q    <= {host_write, host_active_bank, host_row};
    spread_row_q     <= spread_row;
  end

`ifndef FORMAL

  // ==========================================================================
  // Bank access
  // ==========================================================================

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [3:0] requests;
    assign requests = {
      xbar_access[bank], sched_access[bank], spread_access[bank], host_access[bank]
    };

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(requests));

    a_enable_matches :
    assert property (@(posedge clk) disable iff (!rst_n) bank_enable[bank] == |requests);
  end

  a_fixed_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_cycle || sched_cycle |-> bank_enable[0] != bank_enable[1] && bank_write == '0);

  a_fixed_no_others :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_cycle || sched_cycle |-> host_access == '0 && spread_access == '0);

  a_free_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xbar_cycle || sched_cycle) |-> xbar_access == '0 && sched_access == '0);

  // ==========================================================================
  // Calendar never changes inside a frame
  // ==========================================================================

  a_xbar_bank_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_cycle && xbar_seen_q && bank_enable[1] != xbar_bank_q |->
      timer_slot == SLOT_W'(XBAR_READ_BEHIND));

  a_no_write_xbar_bank :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_seen_q |-> !bank_write[xbar_bank_q]);

  a_no_write_sched_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seen_q |-> !bank_write[sched_bank_q]);

  a_no_write_active :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_write[active_bank_id]);

  a_no_write_switching :
  assert property (@(posedge clk) disable iff (!rst_n) armed || draining |-> bank_write == '0);

  // ==========================================================================
  // Switchover
  // ==========================================================================

  a_armed_or_draining :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && draining));

  a_commit_position :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $rose(
      draining
  ) |-> $past(
      commit_point
  ));

  a_commit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      commit_point
  ) |-> draining && !armed);

  a_swap_position :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swapped |-> $past(swap_point));

  a_swap_taken :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      swap_point
  ) |-> bank_swapped && !draining && active_valid && !shadow_valid);

  a_swap_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_point |-> bank_enable[!active_bank_id] && !bank_enable[active_bank_id]);

  a_switch_done :
  assert property (@(posedge clk) disable iff (!rst_n) switch_done == bank_swapped);

  a_active_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> !$fell(active_valid));

  a_shadow_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $rose(
      shadow_valid
  ) |-> op_commit_valid_q);

  a_shadow_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      engine_busy
  ) |-> !shadow_valid);

  // ==========================================================================
  // Control operations
  // ==========================================================================

  a_ctrl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      ctrl_req
  ) |-> ctrl_ack);

  a_ctrl_ack_only :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && ctrl_ack |-> $past(
      ctrl_req
  ));

  a_ctrl_error :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ack |-> ctrl_error == ctrl_refuse_q);

  a_arm_state :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      op_arm && !armed
  ) |-> armed == arm_accept_q);

  a_arm_missed :
  assert property (@(posedge clk) disable iff (!rst_n) switch_missed == arm_missed_q);

  a_disarm_state :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(op_disarm) |-> !armed);

  a_switch_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      armed || draining
  ) |-> switch_frame == switch_frame_q);

  // GRANT_LEAD is refused while armed or draining, and the arm window reads
  // the value of the cycle before the arm.
  a_grant_lead_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && (armed || draining || op_arm) |-> grant_lead == grant_lead_q);

  // ==========================================================================
  // Row access
  // ==========================================================================

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req |-> host_wait_q < WAIT_W'(ACK_LIMIT));

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_req);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      host_req && !host_ack
  ) |-> host_req);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_busy_q |-> {host_write, host_active_bank, host_row} == host_fields_q);

  a_access_error :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_error == host_refuse);

  a_refused_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_busy_q && host_refuse_q |-> host_access == '0);

  a_write_clears_valid :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      host_req && !host_busy_q && host_write && !host_refuse_now
  ) |-> !shadow_valid);

  // ==========================================================================
  // Spreader
  // ==========================================================================

  a_spread_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      spread_valid && !spread_ready
  ) |-> spread_valid && spread_row == spread_row_q);

  a_spread_data_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      spread_valid |-> !spread_control_row && !spread_row_outside);

  a_spread_engine_busy :
  assert property (@(posedge clk) disable iff (!rst_n) spread_valid |-> engine_busy);

  a_spread_not_switching :
  assert property (@(posedge clk) disable iff (!rst_n) armed || draining |-> !spread_ready);

  // ==========================================================================
  // Read ports
  // ==========================================================================

  a_xbar_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_row_valid == (timer_cycle == CYCLE_W'(XBAR_PORT_CYCLE)));

  a_xbar_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_row_valid |-> {xbar_frame, xbar_slot[ROW_ADDR_W-1:0]} == xbar_label_q);

  a_xbar_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_row_valid |-> 32'(xbar_slot) < SLOTS);

  a_xbar_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_row_valid && (xbar_slot_control || !active_valid) |-> xbar_reserved == '0);

  a_sched_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_valid == (timer_cycle == CYCLE_W'(SCHED_PORT_CYCLE)));

  a_sched_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_valid |-> {sched_frame, sched_slot[ROW_ADDR_W-1:0]} == sched_label_q);

  a_sched_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) sched_row_valid |-> 32'(sched_slot) < SLOTS);

  a_sched_control :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_valid |-> sched_control == sched_slot_control);

  a_sched_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_valid && (sched_control || !(active_valid || draining)) |-> sched_reserved == '0);

`else

  // ==========================================================================
  // Proof properties
  // ==========================================================================
  // Immediate forms of the frame properties for Yosys, which reads no
  // implication. The crossbar's bank changes only in cycle 0 of slot 4, and
  // neither the crossbar's nor the scheduler's bank is ever written.

  always_ff @(posedge clk) begin
    if (rst_n && xbar_seen_q) begin
      if (xbar_cycle) begin
        assert (bank_enable[0] != bank_enable[1] && bank_write == '0);
        assert (bank_enable[1] == xbar_bank_q || timer_slot == SLOT_W'(XBAR_READ_BEHIND));
      end
      assert (!bank_write[xbar_bank_q]);
    end
    if (rst_n && sched_seen_q) begin
      assert (!bank_write[sched_bank_q]);
    end
  end

`endif

endmodule

// Yosys ignores bind, so a formal harness instantiates the checker itself and
// reaches the bank signals by hierarchical name.
`ifndef SYNTHESIS
`ifndef FORMAL
bind eo_calendar_store eo_calendar_store_checker #(
    .PORTS  (PORTS),
    .SLOTS  (SLOTS),
    .CONTROL(CONTROL)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .timer_cycle     (timer.cycle),
    .timer_slot      (timer.slot),
    .timer_frame     (timer.frame),
    .host_req        (host.req),
    .host_write      (host.write),
    .host_active_bank(host.active_bank),
    .host_row        (host.row),
    .host_ack        (host.ack),
    .host_error      (host.error),
    .ctrl_req        (host.ctrl_req),
    .ctrl_op         (host.ctrl_op),
    .ctrl_ack        (host.ctrl_ack),
    .ctrl_error      (host.ctrl_error),
    .grant_lead      (host.grant_lead),
    .engine_busy     (host.engine_busy),
    .switch_frame    (host.switch_frame),
    .active_valid    (host.active_valid),
    .active_bank_id  (host.active_bank_id),
    .shadow_valid    (host.shadow_valid),
    .armed           (host.armed),
    .draining        (host.draining),
    .switch_done     (host.switch_done),
    .switch_missed   (host.switch_missed),
    .spread_valid    (spread.valid),
    .spread_ready    (spread.ready),
    .spread_row      (spread.row),
    .xbar_row_valid  (xbar.row_valid),
    .xbar_frame      (xbar.frame),
    .xbar_slot       (xbar.slot),
    .xbar_reserved   (xbar.reserved),
    .sched_row_valid (sched.row_valid),
    .sched_frame     (sched.frame),
    .sched_slot      (sched.slot),
    .sched_control   (sched.control),
    .sched_reserved  (sched.reserved),
    .xbar_access     (xbar_access),
    .sched_access    (sched_access),
    .spread_access   (spread_access),
    .host_access     (host_access),
    .bank_enable     (bank_enable),
    .bank_write      (bank_write)
);
`endif
`endif
