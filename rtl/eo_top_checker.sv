// ----------------------------------------------------------------------------
// eo_top_checker.sv : cell delivery and calendar switchover assertions
// ----------------------------------------------------------------------------

module eo_top_checker #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int BEATS   = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    // Timer and port state
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,
    input logic [          PORTS-1:0] tx_active,

    // Crossbar inputs
    input logic                                           row_valid,
    input logic [eo_pkg::FRAME_W-1:0]                     row_frame,
    input logic [ eo_pkg::SLOT_W-1:0]                     row_slot,
    input logic [          PORTS-1:0][eo_pkg::PORT_W-1:0] row_select,
    input logic [          PORTS-1:0]                     row_reserved,
    input logic [          PORTS-1:0]                     grant_valid,
    input logic [          PORTS-1:0][eo_pkg::PORT_W-1:0] grant_select,
    input logic [          PORTS-1:0]                     cell_first,
    input logic [          PORTS-1:0]                     cell_present,
    input logic [          PORTS-1:0][eo_pkg::TYPE_W-1:0] cell_type,
    input logic [          PORTS-1:0][eo_pkg::DATA_W-1:0] cell_data,

    // Transmit pins
    input logic [PORTS-1:0]                     tx_valid,
    input logic [PORTS-1:0][eo_pkg::DATA_W-1:0] tx_data,

    // Calendar register side
    input logic                                                host_req,
    input logic                                                host_write,
    input logic [ eo_pkg::SLOT_W-1:0]                          host_row,
    input logic [          PORTS-1:0][eo_pkg::CAL_ENTRY_W-1:0] host_entry,
    input logic                                                host_ack,
    input logic                                                host_error,
    input logic [ eo_pkg::LEAD_W-1:0]                          grant_lead,
    input logic [eo_pkg::FRAME_W-1:0]                          switch_frame,
    input logic                                                active_valid,
    input logic                                                active_bank_id,
    input logic                                                armed,
    input logic                                                draining,

    // Spreader writes
    input logic                                               spread_valid,
    input logic                                               spread_ready,
    input logic [eo_pkg::SLOT_W-1:0]                          spread_row,
    input logic [         PORTS-1:0][eo_pkg::CAL_ENTRY_W-1:0] spread_entry,

    // Scheduler row
    input logic                      sched_valid,
    input logic [eo_pkg::SLOT_W-1:0] sched_slot,
    input logic [         PORTS-1:0] sched_reserved
);
  import eo_pkg::*;

  localparam int ROW_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_BITS;
  localparam int PAYLOAD_W = DATA_W - HEADER_W;
  localparam int TAG_LSB = DATA_W - 8 - TAG_W;

  // Cycles from the row take (T + 34) and from the cell arrival (T + 41) to
  // beat 0 at the pins (T + 48)
  localparam int ROW_AGE = TX_PIN_CYCLE - CAL_XBAR_CYCLE;
  localparam int CELL_AGE = TX_PIN_CYCLE - CELL_IF_CYCLE;
  localparam logic [CYCLE_W-1:0] TAKE_CYCLE = CYCLE_W'(CAL_XBAR_CYCLE % CYCLES_PER_SLOT);

  typedef logic [POSITION_W-1:0] position_t;
  typedef cal_entry_t [PORTS-1:0] row_t;

  function automatic logic is_control_row(input logic [SLOT_W-1:0] row);
    return (row & SLOT_W'(CONTROL - 1)) == '0;
  endfunction

  function automatic logic [PORTS-1:0] row_reserved_bits(input row_t row);
    for (int port = 0; port < PORTS; port++) row_reserved_bits[port] = row[port].reserved;
  endfunction

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Settling after reset
  // ==========================================================================
  // Checks that look back to the row take wait until the take came after
  // reset.

  logic [5:0] settle_q;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_q <= '0;
    else if (settle_q != '1) settle_q <= settle_q + 1'b1;
  end

  assign settled = settle_q >= 6'(ROW_AGE + BEATS);

  position_t timer_position;
  position_t sched_position;
  position_t boundary_position;

  assign timer_position = {timer_frame, timer_slot[ROW_BITS-1:0]};
  assign sched_position = timer_position + position_t'(grant_lead) + position_t'(SCHED_READ_AHEAD);
  assign boundary_position = {switch_frame + 1'b1, ROW_BITS'(0)};

  // ==========================================================================
  // Input history
  // ==========================================================================
  // Entry n of a history holds the value of n + 1 cycles ago.

  localparam int ROW_DEPTH = ROW_AGE + BEATS;
  localparam int CELL_DEPTH = CELL_AGE + BEATS;

  logic [PORTS-1:0]             reserved_history    [ ROW_DEPTH];
  logic [PORTS-1:0][PORT_W-1:0] select_history      [ ROW_DEPTH];
  logic [PORTS-1:0]             active_history      [ ROW_DEPTH];
  logic [PORTS-1:0]             grant_history       [ ROW_DEPTH];
  logic [PORTS-1:0][PORT_W-1:0] grant_select_history[ ROW_DEPTH];
  logic [PORTS-1:0]             present_history     [CELL_DEPTH];
  logic [PORTS-1:0][TYPE_W-1:0] type_history        [CELL_DEPTH];
  logic [PORTS-1:0][DATA_W-1:0] data_history        [  CELL_AGE];

  always_ff @(posedge clk) begin
    reserved_history[0]     <= row_reserved;
    select_history[0]       <= row_select;
    active_history[0]       <= tx_active;
    grant_history[0]        <= grant_valid;
    grant_select_history[0] <= grant_select;
    for (int age = 1; age < ROW_DEPTH; age++) begin
      reserved_history[age]     <= reserved_history[age-1];
      select_history[age]       <= select_history[age-1];
      active_history[age]       <= active_history[age-1];
      grant_history[age]        <= grant_history[age-1];
      grant_select_history[age] <= grant_select_history[age-1];
    end

    present_history[0] <= cell_present;
    type_history[0]    <= cell_type;
    for (int age = 1; age < CELL_DEPTH; age++) begin
      present_history[age] <= present_history[age-1];
      type_history[age]    <= type_history[age-1];
    end

    data_history[0] <= cell_data;
    for (int age = 1; age < CELL_AGE; age++) data_history[age] <= data_history[age-1];
  end

  // ==========================================================================
  // Cell delivery, per output and beat
  // ==========================================================================
  // Beat k of the cell of slot t leaves in cycle T + 48 + k. It is the cell of
  // the input that the row names when the output is reserved and the cell is
  // a present TDM cell, or the granted input when the output is in best
  // effort and the cell is a present best-effort cell. Every other slot sends
  // an idle cell.

  for (genvar output_index = 0; output_index < PORTS; output_index++) begin : g_output

    a_beat_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[output_index] |-> int'(timer_cycle) < BEATS)
    else $error("output %0d valid outside the beat cycles", output_index);

    a_zero_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tx_valid[output_index] |-> tx_data[output_index] == '0)
    else $error("output %0d data not zero while not valid", output_index);

    for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
      localparam int ROW_AT = ROW_AGE + beat - 1;
      localparam int CELL_AT = CELL_AGE + beat - 1;

      logic                 reserved;
      logic                 best_effort;
      logic    [PORT_W-1:0] source;
      logic                 present;
      logic    [TYPE_W-1:0] source_type;
      logic                 forward;
      logic    [DATA_W-1:0] pin_beat;
      // verilator lint_off UNUSEDSIGNAL
      logic    [DATA_W-1:0] source_beat;  // the header is rebuilt on transmit
      header_t              pin_header;  // flags, grant and CRC fields are not checked here
      // verilator lint_on UNUSEDSIGNAL

      always_comb begin
        reserved = reserved_history[ROW_AT][output_index];
        best_effort = !reserved && grant_history[ROW_AT-1][output_index] &&
            active_history[ROW_AT][output_index];
        source = reserved ? select_history[ROW_AT][output_index] :
            grant_select_history[ROW_AT-1][output_index];
        present = 1'b0;
        source_type = CELL_IDLE;
        source_beat = '0;
        for (int input_index = 0; input_index < PORTS; input_index++) begin
          if (int'(source) == input_index) begin
            present     = present_history[CELL_AT][input_index];
            source_type = type_history[CELL_AT][input_index];
            source_beat = data_history[CELL_AGE-1][input_index];
          end
        end
        forward = present && ((reserved && source_type == CELL_TDM) ||
                              (best_effort && source_type == CELL_BE));
        pin_beat = tx_data[output_index];
        pin_header = header_t'(pin_beat[DATA_W-1-:HEADER_W]);
      end

      a_send :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled && timer_cycle == CYCLE_W'(beat) |->
          tx_valid[output_index] == active_history[beat][output_index])
      else $error("output %0d beat %0d valid differs from the port enable", output_index, beat);

      if (beat == 0) begin : g_header
        a_forward_header :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && timer_cycle == '0 && tx_valid[output_index] && forward |->
            pin_header.cell_type == source_type &&
            pin_header.tag == source_beat[TAG_LSB+:TAG_W] &&
            pin_beat[PAYLOAD_W-1:0] == source_beat[PAYLOAD_W-1:0])
        else $error("output %0d forwarded cell differs from its source", output_index);

        a_idle_header :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && timer_cycle == '0 && tx_valid[output_index] && !forward |->
            pin_header.cell_type == CELL_IDLE && pin_header.tag == '0 &&
            pin_beat[PAYLOAD_W-1:0] == '0)
        else $error("output %0d idle cell expected", output_index);

        a_departure :
        assert property (@(posedge clk) disable iff (!rst_n)
            timer_cycle == '0 && tx_valid[output_index] |->
            pin_header.frame == timer_frame && pin_header.slot == 16'(timer_slot))
        else $error("output %0d header departure slot is wrong", output_index);
      end else begin : g_payload
        a_forward_beat :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && timer_cycle == CYCLE_W'(beat) && tx_valid[output_index] && forward |->
            pin_beat == source_beat)
        else $error("output %0d beat %0d differs from its source", output_index, beat);

        a_idle_beat :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && timer_cycle == CYCLE_W'(beat) && tx_valid[output_index] && !forward |->
            pin_beat == '0)
        else $error("output %0d beat %0d of an idle cell is not zero", output_index, beat);
      end
    end
  end

  // ==========================================================================
  // Calendar rows for the crossbar
  // ==========================================================================

  position_t row_read_position_q;

  always_ff @(posedge clk) begin
    if (timer_cycle == CYCLE_W'(CAL_XBAR_READ_CYC)) begin
      row_read_position_q <= timer_position - position_t'(XBAR_READ_BEHIND);
    end
  end

  a_cell_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q != '0 |->
      cell_first == {PORTS{timer_cycle == CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT)}})
  else $error("cell beat 0 not exactly in cycle T + 41");

  a_row_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q != '0 |-> row_valid == (timer_cycle == TAKE_CYCLE))
  else $error("calendar row not exactly in cycle T + 34");

  a_row_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && row_valid |-> {row_frame, row_slot[ROW_BITS-1:0]} == row_read_position_q &&
      (row_slot & ~SLOT_W'(SLOTS - 1)) == '0)
  else $error("calendar row for the wrong slot");

  a_row_closed :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && (is_control_row(
      row_slot
  ) || !active_valid) |-> row_reserved == '0)
  else $error("control slot or inactive calendar reserves an output");

  // ==========================================================================
  // Switchover timing
  // ==========================================================================

  logic active_valid_q;
  logic active_bank_q;
  logic swap;
  logic commit_slot;
  logic swap_slot;

  always_ff @(posedge clk) begin
    active_valid_q <= active_valid;
    active_bank_q  <= active_bank_id;
  end

  assign swap = settle_q > 6'd1 &&
      (active_bank_id != active_bank_q || (active_valid && !active_valid_q));
  assign commit_slot = timer_cycle == '0 && sched_position == boundary_position;
  assign swap_slot = timer_cycle == '0 &&
      timer_position == boundary_position + position_t'(XBAR_READ_BEHIND);

  a_active_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q > 6'd1 && active_valid_q |-> active_valid)
  else $error("active calendar lost without reset");

  a_commit_time :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $rose(
      draining
  ) |-> $past(
      armed && commit_slot
  ))
  else $error("switch committed away from the scheduler boundary");

  a_commit_due :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      armed && commit_slot
  ) |-> draining && !armed)
  else $error("armed switch not committed at the scheduler boundary");

  a_swap_time :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> $past(draining && swap_slot))
  else $error("bank roles changed inside a frame");

  a_swap_due :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      draining && swap_slot
  ) |-> swap && !draining)
  else $error("committed switch did not swap at the frame boundary");

  // ==========================================================================
  // Reference bank images
  // ==========================================================================
  // Every row keeps an image of the active and the shadow bank. A register
  // write takes effect at its acknowledge and a spreader write when taken. A
  // row that the spreader writes while a register write to it waits may end
  // up with either, so it becomes unknown. A bank that was never active holds
  // unknown rows when it becomes the shadow.

  row_t             active_image_q    [SLOTS];
  row_t             shadow_image_q    [SLOTS];
  logic [SLOTS-1:0] active_known_q;
  logic [SLOTS-1:0] shadow_known_q;
  logic [SLOTS-1:0] seen_q;
  row_t             seen_row_q        [SLOTS];
  logic             overtaken_q;
  logic             host_write_done;
  logic             spread_write_done;
  logic             host_waiting;
  row_t             presented_row;
  row_t             expected_row;

  // Row bits above the frame length stay zero in the reduced build
  logic             unused_row_bits;
  assign unused_row_bits   = ^{host_row & ~SLOT_W'(SLOTS - 1), spread_row & ~SLOT_W'(SLOTS - 1)};

  assign host_write_done   = host_ack && !host_error && host_req && host_write;
  assign spread_write_done = spread_valid && spread_ready;
  assign host_waiting      = host_req && host_write && !host_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_known_q <= '0;
      shadow_known_q <= '0;
      seen_q         <= '0;
      overtaken_q    <= 1'b0;
    end else begin
      if (host_ack) overtaken_q <= 1'b0;
      else if (host_waiting && spread_write_done &&
               spread_row[ROW_BITS-1:0] == host_row[ROW_BITS-1:0]) begin
        overtaken_q <= 1'b1;
      end

      if (swap) begin
        active_image_q <= shadow_image_q;
        shadow_image_q <= active_image_q;
        active_known_q <= shadow_known_q;
        shadow_known_q <= active_valid_q ? active_known_q : '0;
        seen_q         <= '0;
      end

      if (spread_write_done) begin
        shadow_image_q[spread_row[ROW_BITS-1:0]] <= row_t'(spread_entry);
        shadow_known_q[spread_row[ROW_BITS-1:0]] <= 1'b1;
      end else if (host_write_done) begin
        shadow_image_q[host_row[ROW_BITS-1:0]] <= row_t'(host_entry);
        shadow_known_q[host_row[ROW_BITS-1:0]] <= !overtaken_q;
      end

      if (row_valid && !swap) begin
        seen_q[row_slot[ROW_BITS-1:0]]     <= 1'b1;
        seen_row_q[row_slot[ROW_BITS-1:0]] <= presented_row;
      end
    end
  end

  // Row as the crossbar takes it, select masked where not reserved
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      presented_row[port].reserved = row_reserved[port];
      presented_row[port].select = row_reserved[port] ? row_select[port] : '0;
      expected_row[port].reserved = active_image_q[row_slot[ROW_BITS-1:0]][port].reserved;
      expected_row[port].select    = expected_row[port].reserved ?
          active_image_q[row_slot[ROW_BITS-1:0]][port].select : '0;
    end
  end

  // ==========================================================================
  // Calendar never changes inside a frame
  // ==========================================================================

  a_row_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && seen_q[row_slot[ROW_BITS-1:0]] |->
      presented_row == seen_row_q[row_slot[ROW_BITS-1:0]])
  else $error("calendar row %0d changed without a switchover", row_slot);

  a_row_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && active_valid && active_known_q[row_slot[ROW_BITS-1:0]] &&
      !is_control_row(
      row_slot
  ) |-> presented_row == expected_row)
  else $error("calendar row %0d differs from the row loaded before the switch", row_slot);

  a_sched_row :
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid && !is_control_row(
      sched_slot
  ) && (draining ? shadow_known_q[sched_slot[ROW_BITS-1:0]] :
        active_known_q[sched_slot[ROW_BITS-1:0]] || !active_valid) |-> sched_reserved ==
      (draining ? row_reserved_bits(
      shadow_image_q[sched_slot[ROW_BITS-1:0]]
  ) : active_valid ? row_reserved_bits(
      active_image_q[sched_slot[ROW_BITS-1:0]]
  ) : '0))
  else $error("scheduler row %0d is not from the bank active in its slot", sched_slot);


endmodule

`ifndef SYNTHESIS
bind eo_top eo_top_checker #(
    .PORTS  (PORTS),
    .BEATS  (BEATS),
    .SLOTS  (SLOTS),
    .CONTROL(CONTROL)
) u_top_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .timer_cycle   (timer.cycle),
    .timer_slot    (timer.slot),
    .timer_frame   (timer.frame),
    .tx_active     (port_ctrl.tx_active),
    .row_valid     (cal_xbar.row_valid),
    .row_frame     (cal_xbar.frame),
    .row_slot      (cal_xbar.slot),
    .row_select    (cal_xbar.select),
    .row_reserved  (cal_xbar.reserved),
    .grant_valid   (ring.grant_valid),
    .grant_select  (ring.grant_select),
    .cell_first    (cells.first),
    .cell_present  (cells.present),
    .cell_type     (cells.cell_type),
    .cell_data     (cells.data),
    .tx_valid      (tx_valid),
    .tx_data       (tx_data),
    .host_req      (cal_host.req),
    .host_write    (cal_host.write),
    .host_row      (cal_host.row),
    .host_entry    (cal_host.write_entry),
    .host_ack      (cal_host.ack),
    .host_error    (cal_host.error),
    .grant_lead    (cal_host.grant_lead),
    .switch_frame  (cal_host.switch_frame),
    .active_valid  (cal_host.active_valid),
    .active_bank_id(cal_host.active_bank_id),
    .armed         (cal_host.armed),
    .draining      (cal_host.draining),
    .spread_valid  (cal_write.valid),
    .spread_ready  (cal_write.ready),
    .spread_row    (cal_write.row),
    .spread_entry  (cal_write.entry),
    .sched_valid   (cal_sched.row_valid),
    .sched_slot    (cal_sched.slot),
    .sched_reserved(cal_sched.reserved)
);
`endif
