// ----------------------------------------------------------------------------
// eo_calendar_store.sv : calendar banks and frame-aligned switchover
// ----------------------------------------------------------------------------

module eo_calendar_store #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic                    clk,
    input logic                    rst_n,
          eo_timer_if.sink         timer,
          eo_cal_host_if.calendar  host,
          eo_cal_write_if.calendar spread,
          eo_cal_xbar_if.calendar  xbar,
          eo_cal_sched_if.calendar sched
);
  import eo_pkg::*;

  localparam int BANKS = 2;
  localparam int ROW_W = PORTS * CAL_ENTRY_W;
  localparam int ROW_ADDR_W = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_ADDR_W;
  localparam int LAST_CYCLE = CYCLES_PER_SLOT - 1;

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef cal_entry_t [PORTS-1:0] cal_row_t;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_WAIT,
    HOST_READ,
    HOST_ACK
  } host_state_e;

  // Positions are {frame, slot} binary numbers, so the frame must be a power
  // of two slots long and the control period must divide it.
  if ((1 << ROW_ADDR_W) != SLOTS || SLOTS % CONTROL != 0) begin : g_bad_size
    $error("SLOTS must be a power of two and a multiple of CONTROL");
  end

  // ==========================================================================
  // Slot schedule
  // ==========================================================================
  // The store decodes its own timer copy, loaded from the timer's next state
  // and kept apart in synthesis. The port schedule and the crossbar row
  // address are registered one cycle ahead, so the bank pins see flops
  // through one AND-OR level. The timer leaves reset at zero.

  logic      [CYCLE_W-1:0] cycle_q;
  logic      [ SLOT_W-1:0] slot_q;
  logic      [FRAME_W-1:0] frame_q;
  logic                    slot_end;
  logic      [CYCLE_W-1:0] ahead_cycle;
  row_addr_t               ahead_row;
  logic                    xbar_cycle;
  logic                    sched_cycle;
  logic                    free_cycle;
  logic                    last_cycle;
  row_addr_t               xbar_address;
  position_t               timer_position;
  position_t               sched_lead;
  position_t               xbar_position;
  position_t               sched_position;

  (* keep *)
  always_ff @(posedge clk) begin
    cycle_q <= timer.next_cycle;
    slot_q  <= timer.next_slot;
    frame_q <= timer.next_frame;
  end

  assign slot_end    = cycle_q == CYCLE_W'(LAST_CYCLE);
  assign ahead_cycle = rst_n ? cycle_q + 1'b1 : '0;
  assign ahead_row   = rst_n ? slot_q[ROW_ADDR_W-1:0] + row_addr_t'(slot_end) : '0;

  always_ff @(posedge clk) begin
    xbar_cycle   <= ahead_cycle == CYCLE_W'(CAL_XBAR_READ_CYC);
    sched_cycle  <= ahead_cycle == CYCLE_W'(CAL_SCHED_READ_CYC);
    last_cycle   <= ahead_cycle == CYCLE_W'(LAST_CYCLE);
    xbar_address <= ahead_row - row_addr_t'(XBAR_READ_BEHIND);
  end

  assign free_cycle     = !xbar_cycle && !sched_cycle;

  assign timer_position = {frame_q, slot_q[ROW_ADDR_W-1:0]};
  assign sched_lead     = position_t'(host.grant_lead) + position_t'(SCHED_READ_AHEAD);
  assign xbar_position  = timer_position - position_t'(XBAR_READ_BEHIND);
  assign sched_position = timer_position + sched_lead;

  // The store reads only its copy, and slot and row bits above the frame
  // length stay zero in the proof build
  logic unused_row_bits;
  assign unused_row_bits = ^{timer.cycle, timer.slot, timer.frame, slot_q, spread.row};

  // ==========================================================================
  // Switchover control
  // ==========================================================================

  logic                    active_bank_q;
  logic                    active_valid_q;
  logic                    shadow_valid_q;
  logic                    armed_q;
  logic                    draining_q;
  logic      [FRAME_W-1:0] switch_frame_q;
  position_t               commit_position_q;
  logic                    swap_cycle_q;
  logic                    ctrl_ack_q;
  logic                    ctrl_error_q;
  logic                    switch_done_q;
  logic                    switch_missed_q;

  logic                    op_arm;
  logic                    op_disarm;
  logic                    op_commit_valid;
  logic                    op_switch_frame;
  logic                    arm_ready;
  logic                    boundary_ahead;
  logic                    arm_accept;
  logic                    arm_missed;
  logic                    disarm_accept;
  logic                    commit_valid_accept;
  logic                    frame_accept;
  logic                    ctrl_refused;
  logic                    commit_now;
  logic                    host_write_accept;
  logic      [FRAME_W-1:0] next_switch_frame;
  position_t               lead_offset;
  position_t               boundary_distance;
  position_t               boundary_before;
  position_t               pre_swap_position;

  // Commit position
  // The timer slot whose scheduler position is (F + 1, 0) is registered, so
  // the arm window and the commit compare the timer against one flop. It
  // uses GRANT_LEAD of the cycle before, which is current at any arm because
  // two APB accesses are never in adjacent cycles. The offset SLOTS - G - 3
  // wraps below zero in the proof build.
  assign next_switch_frame = frame_accept ? host.ctrl_frame : switch_frame_q;
  assign lead_offset = position_t'(SLOTS) - sched_lead;

  // Requested operation
  assign op_arm = host.ctrl_req && host.ctrl_op == CTRL_ARM;
  assign op_disarm = host.ctrl_req && host.ctrl_op == CTRL_DISARM;
  assign op_commit_valid = host.ctrl_req && host.ctrl_op == CTRL_COMMIT_VALID;
  assign op_switch_frame = host.ctrl_req && host.ctrl_op == CTRL_SWITCH_FRAME;

  // Arm window: the scheduler is at most half the position range before
  // (F, SLOTS - 1), so the distance to (F + 1, 0) is 1 to half the range
  assign boundary_distance = commit_position_q - timer_position;
  assign boundary_before = boundary_distance - 1'b1;
  assign boundary_ahead = !boundary_before[POSITION_W-1];

  // Decisions
  assign commit_now = armed_q && xbar_cycle && timer_position == commit_position_q;
  assign arm_ready = shadow_valid_q && !host.engine_busy && !armed_q && !draining_q;
  assign arm_accept = op_arm && arm_ready && boundary_ahead;
  assign arm_missed = op_arm && arm_ready && !boundary_ahead;
  assign disarm_accept = op_disarm && armed_q && !commit_now;
  assign commit_valid_accept = op_commit_valid && !armed_q && !draining_q && !host.engine_busy;
  assign frame_accept = op_switch_frame && !armed_q && !draining_q;
  assign ctrl_refused = host.ctrl_req &&
      !(arm_accept || disarm_accept || commit_valid_accept || frame_accept);

  // Swap lookahead
  // The swap flag is registered in the last cycle of slot (F + 1, 3) so the
  // crossbar read in the next cycle selects its bank from a flop. The timer
  // cannot be loaded while draining, so the next slot is known.
  assign pre_swap_position = {switch_frame_q + 1'b1, row_addr_t'(XBAR_READ_BEHIND - 1)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank_q     <= 1'b1;
      active_valid_q    <= 1'b0;
      shadow_valid_q    <= 1'b0;
      armed_q           <= 1'b0;
      draining_q        <= 1'b0;
      switch_frame_q    <= '0;
      commit_position_q <= '0;
      swap_cycle_q      <= 1'b0;
      ctrl_ack_q        <= 1'b0;
      ctrl_error_q      <= 1'b0;
      switch_done_q     <= 1'b0;
      switch_missed_q   <= 1'b0;
    end else begin
      ctrl_ack_q        <= host.ctrl_req;
      ctrl_error_q      <= ctrl_refused;
      switch_missed_q   <= arm_missed;
      switch_done_q     <= swap_cycle_q;
      swap_cycle_q      <= draining_q && last_cycle && timer_position == pre_swap_position;
      commit_position_q <= {next_switch_frame, row_addr_t'(0)} + lead_offset;

      if (frame_accept) switch_frame_q <= host.ctrl_frame;

      if (arm_accept) armed_q <= 1'b1;
      if (disarm_accept) armed_q <= 1'b0;

      if (commit_now) begin
        armed_q    <= 1'b0;
        draining_q <= 1'b1;
      end

      if (swap_cycle_q) begin
        draining_q     <= 1'b0;
        active_bank_q  <= !active_bank_q;
        active_valid_q <= 1'b1;
      end

      // The engine reports its own completion through COMMIT_VALID, and
      // a start or an abort holds the shadow invalid while it is busy.
      if (swap_cycle_q || host.engine_busy || host_write_accept) shadow_valid_q <= 1'b0;
      else if (commit_valid_accept) shadow_valid_q <= 1'b1;
    end
  end

  assign host.ctrl_ack       = ctrl_ack_q;
  assign host.ctrl_error     = ctrl_error_q;
  assign host.switch_frame   = switch_frame_q;
  assign host.active_valid   = active_valid_q;
  assign host.active_bank_id = active_bank_q;
  assign host.shadow_valid   = shadow_valid_q;
  assign host.armed          = armed_q;
  assign host.draining       = draining_q;
  assign host.switch_done    = switch_done_q;
  assign host.switch_missed  = switch_missed_q;

  // ==========================================================================
  // Bank roles
  // ==========================================================================
  // The crossbar moves to the new bank in the swap cycle, the scheduler from
  // the cycle after the commit.

  logic shadow_bank;
  logic xbar_bank;
  logic sched_bank;
  logic sched_calendar;

  assign shadow_bank    = !active_bank_q;
  assign xbar_bank      = active_bank_q ^ swap_cycle_q;
  assign sched_bank     = active_bank_q ^ draining_q;
  assign sched_calendar = active_valid_q || draining_q;

  // ==========================================================================
  // Row access from the registers
  // ==========================================================================

  host_state_e host_state_q;
  logic        host_error_q;
  logic        host_write_q;
  logic        host_active_q;
  logic        host_passed_q;
  logic        host_bank_q;
  cal_row_t    host_read_q;

  logic        host_start;
  logic        host_control_row;
  logic        host_write_refused;
  logic        host_read_refused;
  logic        host_refused;
  logic        host_waiting;
  logic        host_on_shadow;
  logic        host_bank;
  logic        host_first;
  logic        host_grant;
  logic        spread_take;

  assign host_start = host_state_q == HOST_IDLE && host.req;
  assign host_control_row = is_control_slot(host.row, CONTROL);
  assign host_write_refused = host.active_bank || host_control_row || armed_q || draining_q ||
      host.engine_busy;
  assign host_read_refused = host.active_bank && !active_valid_q;
  assign host_refused = host.write ? host_write_refused : host_read_refused;
  assign host_write_accept = host_start && host.write && !host_write_refused;

  // Arbitration
  // The spreader wins a free cycle of the shadow, except once it has already
  // taken one from a waiting access, so an access waits at most one win.
  assign host_waiting = host_state_q == HOST_WAIT;
  assign host_on_shadow = !host_active_q;
  assign host_bank = host_active_q ? active_bank_q : shadow_bank;
  assign host_first = host_waiting && host_on_shadow && host_passed_q;
  assign spread.ready = free_cycle && !armed_q && !draining_q && !host_first;
  assign spread_take = spread.valid && spread.ready;
  assign host_grant = host_waiting && free_cycle && !(host_on_shadow && spread_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state_q  <= HOST_IDLE;
      host_error_q  <= 1'b0;
      host_write_q  <= 1'b0;
      host_active_q <= 1'b0;
      host_passed_q <= 1'b0;
    end else begin
      host_passed_q <= host_waiting && !host_grant &&
          (host_passed_q || (host_on_shadow && spread_take));

      unique case (host_state_q)
        HOST_IDLE: begin
          if (host.req) begin
            host_error_q  <= host_refused;
            host_write_q  <= host.write;
            host_active_q <= host.active_bank;
            host_state_q  <= host_refused ? HOST_ACK : HOST_WAIT;
          end
        end
        HOST_WAIT: begin
          if (host_grant) host_state_q <= HOST_READ;
        end
        HOST_READ: host_state_q <= HOST_ACK;
        HOST_ACK:  host_state_q <= HOST_IDLE;
        default:   host_state_q <= HOST_IDLE;
      endcase
    end
  end

  assign host.ack        = host_state_q == HOST_ACK;
  assign host.error      = host_error_q;
  assign host.read_entry = host_read_q;

  // ==========================================================================
  // Banks
  // ==========================================================================

  row_addr_t                        sched_address;
  row_addr_t                        spread_address;
  row_addr_t                        host_address;
  logic      [BANKS-1:0]            xbar_access;
  logic      [BANKS-1:0]            sched_access;
  logic      [BANKS-1:0]            spread_access;
  logic      [BANKS-1:0]            host_access;
  logic      [BANKS-1:0]            bank_enable;
  logic      [BANKS-1:0]            bank_write;
  row_addr_t [BANKS-1:0]            bank_address;
  logic      [BANKS-1:0][ROW_W-1:0] bank_write_data;
  logic      [BANKS-1:0][ROW_W-1:0] bank_read_data;

  assign sched_address  = sched_position[ROW_ADDR_W-1:0];
  assign spread_address = spread.row[ROW_ADDR_W-1:0];
  assign host_address   = host.row[ROW_ADDR_W-1:0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign xbar_access[bank] = xbar_cycle && xbar_bank == 1'(bank);
    assign sched_access[bank] = sched_cycle && sched_bank == 1'(bank);
    assign spread_access[bank] = spread_take && shadow_bank == 1'(bank);
    assign host_access[bank] = host_grant && host_bank == 1'(bank);

    // Requests are exclusive, so the address is a plain AND-OR select.
    assign bank_enable[bank] = xbar_access[bank] || sched_access[bank] || spread_access[bank] ||
        host_access[bank];
    assign bank_write[bank] = spread_access[bank] || (host_access[bank] && host_write_q);
    assign bank_address[bank] = ({ROW_ADDR_W{xbar_access[bank]}} & xbar_address) |
        ({ROW_ADDR_W{sched_access[bank]}} & sched_address) |
        ({ROW_ADDR_W{spread_access[bank]}} & spread_address) |
        ({ROW_ADDR_W{host_access[bank]}} & host_address);
    assign bank_write_data[bank] = spread_access[bank] ? spread.entry : host.write_entry;

    eo_ram_sp #(
        .DEPTH        (SLOTS),
        .WIDTH        (ROW_W),
        .FALLING_INPUT(1'b1)
    ) u_ram (
        .clk       (clk),
        .enable    (bank_enable[bank]),
        .write     (bank_write[bank]),
        .address   (bank_address[bank]),
        .write_data(bank_write_data[bank]),
        .read_data (bank_read_data[bank])
    );
  end

  // Register read data
  always_ff @(posedge clk) begin
    if (host_grant) host_bank_q <= host_bank;
    if (host_state_q == HOST_READ && !host_write_q) host_read_q <= bank_read_data[host_bank_q];
  end

  // ==========================================================================
  // Crossbar port
  // ==========================================================================

  logic                                xbar_read_q;
  logic                                xbar_bank_q;
  logic                                xbar_open_q;
  position_t                           xbar_position_q;
  logic                                xbar_valid_q;
  cal_row_t                            xbar_row;

  logic      [FRAME_W-1:0]             xbar_frame_q;
  logic      [ SLOT_W-1:0]             xbar_slot_q;
  logic      [  PORTS-1:0][PORT_W-1:0] xbar_select_q;
  logic      [  PORTS-1:0]             xbar_reserved_q;

  assign xbar_row = bank_read_data[xbar_bank_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xbar_read_q  <= 1'b0;
      xbar_valid_q <= 1'b0;
    end else begin
      xbar_read_q  <= xbar_cycle;
      xbar_valid_q <= xbar_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_cycle) begin
      xbar_bank_q     <= xbar_bank;
      xbar_open_q     <= active_valid_q && !is_control_slot(SLOT_W'(xbar_address), CONTROL);
      xbar_position_q <= xbar_position;
    end

    if (xbar_read_q) begin
      xbar_frame_q <= xbar_position_q[POSITION_W-1-:FRAME_W];
      xbar_slot_q  <= SLOT_W'(xbar_position_q[ROW_ADDR_W-1:0]);
      for (int port = 0; port < PORTS; port++) begin
        xbar_select_q[port]   <= xbar_open_q ? xbar_row[port].select : '0;
        xbar_reserved_q[port] <= xbar_open_q && xbar_row[port].reserved;
      end
    end
  end

  assign xbar.row_valid = xbar_valid_q;
  assign xbar.frame     = xbar_frame_q;
  assign xbar.slot      = xbar_slot_q;
  assign xbar.select    = xbar_select_q;
  assign xbar.reserved  = xbar_reserved_q;

  // ==========================================================================
  // Scheduler port
  // ==========================================================================

  logic                                sched_read_q;
  logic                                sched_bank_q;
  logic                                sched_open_q;
  logic                                sched_control_q;
  position_t                           sched_position_q;
  logic                                sched_valid_q;
  cal_row_t                            sched_row;

  logic      [FRAME_W-1:0]             sched_frame_q;
  logic      [ SLOT_W-1:0]             sched_slot_q;
  logic                                sched_row_control_q;
  logic      [  PORTS-1:0]             sched_reserved_q;
  logic      [  PORTS-1:0][PORT_W-1:0] sched_select_q;

  assign sched_row = bank_read_data[sched_bank_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_read_q  <= 1'b0;
      sched_valid_q <= 1'b0;
    end else begin
      sched_read_q  <= sched_cycle;
      sched_valid_q <= sched_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_cycle) begin
      sched_bank_q     <= sched_bank;
      sched_control_q  <= is_control_slot(SLOT_W'(sched_address), CONTROL);
      sched_open_q     <= sched_calendar;
      sched_position_q <= sched_position;
    end

    if (sched_read_q) begin
      sched_frame_q       <= sched_position_q[POSITION_W-1-:FRAME_W];
      sched_slot_q        <= SLOT_W'(sched_position_q[ROW_ADDR_W-1:0]);
      sched_row_control_q <= sched_control_q;
      for (int port = 0; port < PORTS; port++) begin
        sched_reserved_q[port] <= sched_open_q && !sched_control_q && sched_row[port].reserved;
        sched_select_q[port]   <= sched_row[port].select;
      end
    end
  end

  assign sched.row_valid = sched_valid_q;
  assign sched.frame     = sched_frame_q;
  assign sched.slot      = sched_slot_q;
  assign sched.control   = sched_row_control_q;
  assign sched.reserved  = sched_reserved_q;
  assign sched.select    = sched_select_q;

endmodule
