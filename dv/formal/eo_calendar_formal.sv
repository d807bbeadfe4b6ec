// ----------------------------------------------------------------------------
// eo_calendar_formal.sv : calendar store switchover proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_calendar_formal #(
    parameter int PORTS   = 4,
    parameter int SLOTS   = 16,
    parameter int CONTROL = 8
) (
    input logic clk,

    // Register side
    input logic                                 host_req,
    input logic                                 host_write,
    input logic                                 host_active_bank,
    input logic [           eo_pkg::SLOT_W-1:0] host_row,
    input logic [PORTS*eo_pkg::CAL_ENTRY_W-1:0] host_entry,
    input logic                                 ctrl_req,
    input logic [                          1:0] ctrl_op,
    input logic [          eo_pkg::FRAME_W-1:0] ctrl_frame,
    input logic [           eo_pkg::LEAD_W-1:0] grant_lead,
    input logic                                 engine_busy,
    input logic                                 frame_load,
    input logic [          eo_pkg::FRAME_W-1:0] frame_value,

    // Spreader
    input logic                                 spread_valid,
    input logic [           eo_pkg::SLOT_W-1:0] spread_row,
    input logic [PORTS*eo_pkg::CAL_ENTRY_W-1:0] spread_entry,

    // Watched row, held constant
    input logic [$clog2(SLOTS)-1:0] watch_slot
);
  import eo_pkg::*;

  localparam int ROW_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_BITS;
  localparam int HALF_RANGE = 1 << (POSITION_W - 1);

  // Cycles from a bank read to its row on the crossbar or scheduler port
  localparam int PORT_DELAY = 2;

  typedef logic [POSITION_W-1:0] position_t;
  typedef cal_entry_t [PORTS-1:0] row_t;

  function automatic logic is_control_row(input logic [SLOT_W-1:0] row);
    return (row & SLOT_W'(CONTROL - 1)) == '0;
  endfunction

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only. The proof does not cover a reset
  // in the middle of a switchover.

  logic rst_n = 1'b0;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    rst_n    <= 1'b1;
    checking <= rst_n;
  end

  eo_timer_if timer ();
  eo_cal_host_if #(.PORTS(PORTS)) host ();
  eo_cal_write_if #(.PORTS(PORTS)) spread ();
  eo_cal_xbar_if #(.PORTS(PORTS)) xbar ();
  eo_cal_sched_if #(.PORTS(PORTS)) sched ();

  eo_frame_timer #(
      .SLOTS_PER_FRAME(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_load (frame_load),
      .frame_value(frame_value),
      .timer      (timer)
  );

  eo_calendar_store #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_calendar (
      .clk   (clk),
      .rst_n (rst_n),
      .timer (timer),
      .host  (host),
      .spread(spread),
      .xbar  (xbar),
      .sched (sched)
  );

  assign host.req         = host_req;
  assign host.write       = host_write;
  assign host.active_bank = host_active_bank;
  assign host.row         = host_row;
  assign host.write_entry = host_entry;
  assign host.ctrl_req    = ctrl_req;
  assign host.ctrl_op     = ctrl_op_e'(ctrl_op);
  assign host.ctrl_frame  = ctrl_frame;
  assign host.grant_lead  = grant_lead;
  assign host.engine_busy = engine_busy;

  assign spread.valid     = spread_valid;
  assign spread.row       = spread_row;
  assign spread.entry     = spread_entry;

  // ==========================================================================
  // Positions
  // ==========================================================================

  position_t timer_position;
  position_t row_position;
  position_t sched_position;
  position_t boundary_position;
  position_t last_position;
  position_t swap_position;
  logic      watch_control;

  assign timer_position = {timer.frame, timer.slot[ROW_BITS-1:0]};
  assign row_position = timer_position - position_t'(XBAR_READ_BEHIND);
  assign sched_position = timer_position + position_t'(grant_lead) + position_t'(SCHED_READ_AHEAD);
  assign boundary_position = {host.switch_frame + 1'b1, ROW_BITS'(0)};
  assign last_position = {host.switch_frame, ROW_BITS'(SLOTS - 1)};
  assign swap_position = boundary_position + position_t'(XBAR_READ_BEHIND);
  assign watch_control = is_control_row(SLOT_W'(watch_slot));

  // ==========================================================================
  // Register protocol assumptions
  // ==========================================================================
  // One APB access at a time, so row accesses, switchover operations and
  // frame loads never overlap and never come in adjacent cycles.

  logic row_pending_q = 1'b0;
  logic past_ctrl_req = 1'b0;
  logic past_valid = 1'b0;
  logic [LEAD_W-1:0] past_grant_lead;
  logic [FRAME_W-1:0] past_ctrl_frame;
  logic past_armed = 1'b0;
  logic past_draining = 1'b0;
  logic past_engine_busy = 1'b0;
  logic past_host_req = 1'b0;
  logic past_host_write;
  logic past_host_active_bank;
  logic [SLOT_W-1:0] past_host_row;
  logic [PORTS*CAL_ENTRY_W-1:0] past_host_entry;
  logic [ROW_BITS-1:0] past_watch_slot;

  always_ff @(posedge clk) begin
    row_pending_q         <= host_req && !host.ack;
    past_ctrl_req         <= ctrl_req;
    past_valid            <= 1'b1;
    past_grant_lead       <= grant_lead;
    past_ctrl_frame       <= ctrl_frame;
    past_armed            <= host.armed;
    past_draining         <= host.draining;
    past_engine_busy      <= engine_busy;
    past_host_req         <= host_req;
    past_host_write       <= host_write;
    past_host_active_bank <= host_active_bank;
    past_host_row         <= host_row;
    past_host_entry       <= host_entry;
    past_watch_slot       <= watch_slot;
  end

  always_comb begin
    if (!rst_n) assume (!host_req && !ctrl_req && !frame_load && !spread_valid);
    assume (host_row < SLOT_W'(SLOTS));
    assume (spread_row < SLOT_W'(SLOTS));
    assume (grant_lead >= LEAD_W'(GRANT_LEAD_MIN) && grant_lead <= LEAD_W'(GRANT_LEAD_MAX));

    // Row access held with stable fields until its acknowledge
    if (row_pending_q) begin
      assume (host_req);
      assume (host_write == past_host_write);
      assume (host_active_bank == past_host_active_bank);
      assume (host_row == past_host_row);
      assume (host_entry == past_host_entry);
    end

    // Switchover operations and frame loads
    if (ctrl_req) begin
      assume (!host_req && !past_host_req && !past_ctrl_req);
      assume (!past_valid || grant_lead == past_grant_lead);
    end
    if (frame_load) begin
      assume (!host_req && !ctrl_req && !host.armed && !host.draining);
    end

    // GRANT_LEAD writes and engine starts are refused while armed or draining
    if (past_valid && (past_armed || past_draining || host.armed || host.draining)) begin
      assume (grant_lead == past_grant_lead);
      assume (!engine_busy || past_engine_busy);
    end

    // Watched row
    if (past_valid) assume (watch_slot == past_watch_slot);
  end

  // ==========================================================================
  // Reference bank images of the watched row
  // ==========================================================================
  // The shadow image follows every accepted write to the watched row. At the
  // swap the images trade places. Rows never written since reset are unknown,
  // and so is a row that the spreader writes while a register write to it is
  // waiting, because the two may be served in either order. A spreader write
  // in the acknowledge cycle of a register write lands after it.

  logic swap_seen;
  logic model_active_q = 1'b0;
  logic active_known_q = 1'b0;
  logic shadow_known_q = 1'b0;
  row_t active_image_q;
  row_t shadow_image_q;
  logic past_active_bank;
  logic past_active_valid = 1'b0;
  logic host_write_watched;
  logic host_write_done;
  logic host_overtaken_q = 1'b0;
  logic spread_write_done;

  assign swap_seen = checking &&
      (host.active_bank_id != past_active_bank || (host.active_valid && !past_active_valid));
  assign host_write_watched = host_req && host_write && host_row[ROW_BITS-1:0] == watch_slot;
  assign host_write_done = host.ack && !host.error && host_write_watched;
  assign spread_write_done = spread_valid && spread.ready && spread_row[ROW_BITS-1:0] == watch_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || host.ack) host_overtaken_q <= 1'b0;
    else if (host_write_watched && spread_write_done) host_overtaken_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    past_active_bank  <= host.active_bank_id;
    past_active_valid <= host.active_valid;

    if (swap_seen) model_active_q <= 1'b1;

    // A spreader write may land in the swap cycle, on the bank that has just
    // become the shadow
    if (swap_seen) begin
      active_image_q <= shadow_image_q;
      active_known_q <= shadow_known_q;
    end
    if (spread_write_done && rst_n) begin
      shadow_image_q <= row_t'(spread_entry);
      shadow_known_q <= 1'b1;
    end else if (host_write_done && rst_n) begin
      shadow_image_q <= row_t'(host_entry);
      shadow_known_q <= !host_overtaken_q;
    end else if (swap_seen) begin
      shadow_image_q <= active_image_q;
      shadow_known_q <= active_known_q && model_active_q;
    end
  end

  // ==========================================================================
  // Row seen by the crossbar
  // ==========================================================================

  logic row_watched;
  logic row_seen_q = 1'b0;
  row_t row_seen;
  row_t row_last_q;

  assign row_watched = xbar.row_valid && xbar.slot == SLOT_W'(watch_slot);

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      row_seen[port].reserved = xbar.reserved[port];
      row_seen[port].select   = xbar.reserved[port] ? xbar.select[port] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (swap_seen) row_seen_q <= 1'b0;
    else if (row_watched && rst_n) row_seen_q <= 1'b1;
    if (row_watched) row_last_q <= row_seen;
  end

  // ==========================================================================
  // Expected register decisions
  // ==========================================================================

  logic arm_ahead;
  logic arm_ready;
  logic commit_due;
  logic expect_error;
  logic expect_missed;
  logic expect_error_q;
  logic expect_missed_q;
  logic expect_frame_q;
  logic row_write_refused;
  logic row_refused;
  logic row_refused_q;
  logic row_starting;
  position_t arm_distance;

  assign arm_distance = last_position - sched_position;
  assign arm_ahead = arm_distance < position_t'(HALF_RANGE);
  assign arm_ready = host.shadow_valid && !engine_busy && !host.armed && !host.draining;
  assign commit_due = host.armed && timer.cycle == '0 && sched_position == boundary_position;

  always_comb begin
    expect_missed = 1'b0;
    unique case (ctrl_op_e'(ctrl_op))
      CTRL_ARM: begin
        expect_error  = !(arm_ready && arm_ahead);
        expect_missed = arm_ready && !arm_ahead;
      end
      CTRL_DISARM:       expect_error = !host.armed || commit_due;
      CTRL_COMMIT_VALID: expect_error = host.armed || host.draining || engine_busy;
      default:           expect_error = host.armed || host.draining;
    endcase
  end

  assign row_starting = host_req && !row_pending_q;
  assign row_write_refused = host_active_bank || is_control_row(
      host_row
  ) || host.armed || host.draining || engine_busy;
  assign row_refused = host_write ? row_write_refused : host_active_bank && !host.active_valid;

  always_ff @(posedge clk) begin
    expect_error_q  <= expect_error;
    expect_missed_q <= ctrl_req && expect_missed;
    expect_frame_q  <= ctrl_req && ctrl_op_e'(ctrl_op) == CTRL_SWITCH_FRAME && !expect_error;
    if (row_starting) row_refused_q <= row_refused;
  end

  // ==========================================================================
  // Timer-relative history
  // ==========================================================================

  position_t row_read_q;
  position_t sched_read_q;
  logic past_commit_due = 1'b0;
  logic past_swap_due = 1'b0;
  logic past_swap_slot = 1'b0;
  logic past_commit_slot = 1'b0;

  // Positions are taken at the bank read, since a frame load may follow it
  always_ff @(posedge clk) begin
    if (timer.cycle == CYCLE_W'(CAL_XBAR_READ_CYC)) row_read_q <= row_position;
    if (timer.cycle == CYCLE_W'(CAL_SCHED_READ_CYC)) sched_read_q <= sched_position;
    past_commit_due <= commit_due;
    past_swap_due <= host.draining && timer.cycle == CYCLE_W'(0) && timer_position == swap_position;
    past_swap_slot <= timer.cycle == CYCLE_W'(0) && timer_position == swap_position;
    past_commit_slot <= timer.cycle == CYCLE_W'(0) && sched_position == boundary_position;
  end

  // ==========================================================================
  // Switchover properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (checking) begin
      // Arm, disarm, commit-valid and switch-frame decisions
      if (past_ctrl_req) begin
        assert (host.ctrl_ack);
        assert (host.ctrl_error == expect_error_q);
        assert (host.switch_missed == expect_missed_q);
      end else begin
        assert (!host.ctrl_ack);
        assert (!host.switch_missed);
      end
      if (expect_frame_q) assert (host.switch_frame == past_ctrl_frame);

      // Armed only by an accepted arm
      if (host.armed && !past_armed) assert (past_ctrl_req && !host.ctrl_error);

      // Commit exactly where the scheduler reaches (F + 1, 0)
      if (host.draining && !past_draining) assert (past_armed && past_commit_slot);
      if (past_commit_due) assert (host.draining && !host.armed);

      // Swap exactly at the crossbar read of (F + 1, 0)
      if (swap_seen) assert (past_draining && past_swap_slot);
      if (past_swap_due) assert (swap_seen && !host.draining);
      assert (host.active_valid || !past_active_valid);

      // Row access refusals
      if (host.ack) assert (host.error == row_refused_q);
    end
  end

  // ==========================================================================
  // Row properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (checking) begin
      // Crossbar row in cycle T + 34 for the slot four behind the timer
      assert (xbar.row_valid == (timer.cycle == CYCLE_W'(CAL_XBAR_READ_CYC + PORT_DELAY)));
      if (xbar.row_valid) begin
        assert ({xbar.frame, xbar.slot} == {row_read_q[POSITION_W-1-:FRAME_W],
                                            SLOT_W'(row_read_q[ROW_BITS-1:0])});
        if (is_control_row(xbar.slot) || !model_active_q) assert (xbar.reserved == '0);
      end

      // Watched row constant between swaps and equal to the loaded row
      if (row_watched && row_seen_q) assert (row_seen == row_last_q);
      if (row_watched && model_active_q && active_known_q && !watch_control) begin
        for (int port = 0; port < PORTS; port++) begin
          assert (xbar.reserved[port] == active_image_q[port].reserved);
          if (xbar.reserved[port]) assert (xbar.select[port] == active_image_q[port].select);
        end
      end

      // Scheduler row from the bank that will be active in its slot
      assert (sched.row_valid == (timer.cycle == CYCLE_W'(CAL_SCHED_READ_CYC + PORT_DELAY)));
      if (sched.row_valid) begin
        assert ({sched.frame, sched.slot} == {sched_read_q[POSITION_W-1-:FRAME_W],
                                              SLOT_W'(sched_read_q[ROW_BITS-1:0])});
        assert (sched.control == is_control_row(sched.slot));
        if (sched.control) assert (sched.reserved == '0);
      end
      if (sched.row_valid && sched.slot == SLOT_W'(watch_slot) && !watch_control) begin
        if (host.draining && shadow_known_q) begin
          for (int port = 0; port < PORTS; port++) begin
            assert (sched.reserved[port] == shadow_image_q[port].reserved);
          end
        end else if (!host.draining && model_active_q && active_known_q) begin
          for (int port = 0; port < PORTS; port++) begin
            assert (sched.reserved[port] == active_image_q[port].reserved);
          end
        end else if (!host.draining && !model_active_q) begin
          assert (sched.reserved == '0);
        end
      end
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // These tie the reference images to the bank RAMs and the swap flag inside
  // the calendar store, so that k-induction closes. The bank roles change
  // one cycle before the images trade places. A row is written to the
  // RAM when the access is granted and acknowledged two cycles later. The
  // store's HOST_READ and HOST_ACK states are the two highest codes of its
  // access state, which hierarchical names cannot reach as enum members.

  logic host_in_flight;
  row_t active_ram_row;
  row_t shadow_ram_row;
  row_t active_presented;

  assign host_in_flight = u_calendar.host_state_q >= 2'd2 && !u_calendar.host_error_q &&
      host_write_watched;

  always_comb begin
    if (host.active_bank_id) begin
      active_ram_row = row_t'(u_calendar.g_bank[1].u_ram.memory[watch_slot]);
      shadow_ram_row = row_t'(u_calendar.g_bank[0].u_ram.memory[watch_slot]);
    end else begin
      active_ram_row = row_t'(u_calendar.g_bank[0].u_ram.memory[watch_slot]);
      shadow_ram_row = row_t'(u_calendar.g_bank[1].u_ram.memory[watch_slot]);
    end
    for (int port = 0; port < PORTS; port++) begin
      active_presented[port].reserved = host.active_valid && !watch_control &&
          active_ram_row[port].reserved;
      active_presented[port].select = active_presented[port].reserved ?
          active_ram_row[port].select : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      assert (timer.slot < SLOT_W'(SLOTS));
      assert ((model_active_q || swap_seen) == host.active_valid);
      if (u_calendar.swap_cycle_q) begin
        assert (host.draining && timer.cycle == '0 && timer_position == swap_position);
      end
      if (swap_seen) begin
        if (shadow_known_q) assert (active_ram_row == shadow_image_q);
        if (active_known_q && model_active_q) assert (shadow_ram_row == active_image_q);
      end else begin
        if (active_known_q) assert (active_ram_row == active_image_q);
        if (host_in_flight && !host_overtaken_q)
          assert (shadow_ram_row == row_t'(host_entry));
          else if (!host_in_flight && shadow_known_q) assert (shadow_ram_row == shadow_image_q);
      end
      if (row_seen_q && !swap_seen) assert (row_last_q == active_presented);
    end
  end

endmodule

`endif
