// ----------------------------------------------------------------------------
// eo_switch_formal.sv : crossbar and transmit delivery proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_switch_formal #(
    parameter int PORTS = 4,
    parameter int BEATS = 2,
    parameter int SLOTS = 16
) (
    input logic clk,

    // Deskewed cells
    input logic [PORTS-1:0]                     cell_present,
    input logic [PORTS-1:0][eo_pkg::TYPE_W-1:0] cell_type,
    input logic [PORTS-1:0][ eo_pkg::TAG_W-1:0] cell_tag,
    input logic [PORTS-1:0]                     cell_bit,

    // Port controls, calendar rows, grant ring and grant fields
    input logic [PORTS-1:0]                      tx_active,
    input logic [PORTS-1:0]                      row_reserved,
    input logic [PORTS-1:0][ eo_pkg::PORT_W-1:0] row_select,
    input logic [PORTS-1:0]                      grant_valid,
    input logic [PORTS-1:0][ eo_pkg::PORT_W-1:0] grant_select,
    input logic [PORTS-1:0]                      grant_new,
    input logic [PORTS-1:0]                      grant_refresh,
    input logic [PORTS-1:0][ eo_pkg::PORT_W-1:0] grant_port,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] grant_count,
    input logic [PORTS-1:0][ eo_pkg::LEAD_W-1:0] grant_lead,

    // Watched cell, held constant
    input logic [         $clog2(PORTS)-1:0] watch_input,
    input logic [         $clog2(PORTS)-1:0] watch_output,
    input logic [       eo_pkg::FRAME_W-1:0] watch_frame,
    input logic [         $clog2(SLOTS)-1:0] watch_slot,
    input logic [         $clog2(BEATS)-1:0] watch_beat,
    input logic [$clog2(eo_pkg::DATA_W)-1:0] watch_bit,
    input logic [         eo_pkg::TAG_W-1:0] watch_tag
);
  import eo_pkg::*;

  localparam int ROW_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_BITS;
  localparam int PAYLOAD_W = DATA_W - HEADER_W;
  localparam int BEAT_INDEX_W = $clog2(BEATS);
  localparam int TAG_LSB = DATA_W - 8 - TAG_W;

  localparam logic [CYCLE_W-1:0] TAKE_CYCLE = CYCLE_W'(CAL_XBAR_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] ARRIVE_CYCLE = CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(CYCLES_PER_SLOT - 1);
  localparam logic [CYCLE_W-1:0] GRANT_CYCLE = CYCLE_W'(CYCLES_PER_SLOT - 5);

  typedef logic [POSITION_W-1:0] position_t;

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only.

  logic rst_n = 1'b0;
  logic checking_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    checking_q <= rst_n;
  end

  eo_timer_if timer ();
  eo_port_ctrl_if #(.PORTS(PORTS)) port_ctrl ();
  eo_event_if #(.PORTS(PORTS)) events ();
  eo_cell_if #(.PORTS(PORTS)) cells ();
  eo_xbar_tx_if #(.PORTS(PORTS)) switched ();
  eo_cal_xbar_if #(.PORTS(PORTS)) cal_xbar ();
  eo_ring_if #(.PORTS(PORTS)) ring ();
  eo_grant_tx_if #(.PORTS(PORTS)) grants ();

  logic [PORTS-1:0]             tx_valid;
  logic [PORTS-1:0][DATA_W-1:0] tx_data;

  eo_frame_timer #(
      .SLOTS_PER_FRAME(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_load (1'b0),
      .frame_value('0),
      .timer      (timer)
  );

  eo_crossbar #(
      .PORTS(PORTS),
      .BEATS(BEATS),
      .SLOTS(SLOTS)
  ) u_crossbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .timer    (timer),
      .port_ctrl(port_ctrl),
      .calendar (cal_xbar),
      .ring     (ring),
      .cells    (cells),
      .switched (switched),
      .events   (events)
  );

  eo_tx_bank #(
      .PORTS(PORTS),
      .BEATS(BEATS),
      .SLOTS(SLOTS)
  ) u_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .timer    (timer),
      .port_ctrl(port_ctrl),
      .switched (switched),
      .grants   (grants),
      .events   (events),
      .tx_valid (tx_valid),
      .tx_data  (tx_data)
  );

  position_t timer_position;
  position_t row_position;

  assign timer_position = {timer.frame, timer.slot[ROW_BITS-1:0]};
  assign row_position = timer_position - position_t'(XBAR_READ_BEHIND);

  // Port controls
  assign port_ctrl.rx_active = '1;
  assign port_ctrl.tx_active = tx_active;
  assign port_ctrl.be_reset = '0;
  assign port_ctrl.be_enable = 1'b1;
  assign port_ctrl.grant_lead = LEAD_W'(GRANT_LEAD_RESET);

  // Calendar rows in cycle T + 34, for the slot four behind the timer
  always_comb begin
    cal_xbar.row_valid = rst_n && timer.cycle == TAKE_CYCLE;
    cal_xbar.frame     = row_position[POSITION_W-1-:FRAME_W];
    cal_xbar.slot      = SLOT_W'(row_position[ROW_BITS-1:0]);
    cal_xbar.select    = row_select;
    cal_xbar.reserved  = row_reserved;
  end

  // Grant ring entries and transmit grant fields in cycle T(d) - 5
  assign ring.grant_valid     = grant_valid;
  assign ring.grant_select    = grant_select;
  assign grants.strobe        = timer.cycle == GRANT_CYCLE;
  assign grants.grant         = grant_new;
  assign grants.refresh       = grant_refresh;
  assign grants.port          = grant_port;
  assign grants.count         = grant_count;
  assign grants.lead          = grant_lead;
  assign events.request_error = '0;
  assign events.credit_error  = '0;

  // Deskewed cells in cycle T + 41 on every port at once. Only the tag and
  // one data bit of each beat are free.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [DATA_W-1:0] beat;
      beat = '0;
      if (timer.cycle == ARRIVE_CYCLE) beat[TAG_LSB+:TAG_W] = cell_tag[port];
      if (timer.cycle == ARRIVE_CYCLE + CYCLE_W'(watch_beat)) beat[watch_bit] = cell_bit[port];
      cells.first[port]     = timer.cycle == ARRIVE_CYCLE;
      cells.present[port]   = cell_present[port];
      cells.cell_type[port] = cell_type[port];
      cells.data[port]      = beat;
    end
  end

  // ==========================================================================
  // Environment assumptions
  // ==========================================================================

  logic                           held_q = 1'b0;
  logic      [ $clog2(PORTS)-1:0] held_input;
  logic      [ $clog2(PORTS)-1:0] held_output;
  logic      [       FRAME_W-1:0] held_frame;
  logic      [      ROW_BITS-1:0] held_slot;
  logic      [  BEAT_INDEX_W-1:0] held_beat;
  logic      [$clog2(DATA_W)-1:0] held_bit;
  logic      [         TAG_W-1:0] held_tag;
  position_t                      watch_position;
  logic                           arrive_slot;

  assign watch_position = {watch_frame, watch_slot};
  assign arrive_slot = timer_position ==
      watch_position + position_t'(CELL_IF_CYCLE / CYCLES_PER_SLOT);

  always_ff @(posedge clk) begin
    held_q      <= 1'b1;
    held_input  <= watch_input;
    held_output <= watch_output;
    held_frame  <= watch_frame;
    held_slot   <= watch_slot;
    held_beat   <= watch_beat;
    held_bit    <= watch_bit;
    held_tag    <= watch_tag;
  end

  always_comb begin
    if (held_q) begin
      assume (watch_input == held_input && watch_output == held_output);
      assume (watch_frame == held_frame && watch_slot == held_slot);
      assume (watch_beat == held_beat && watch_bit == held_bit && watch_tag == held_tag);
    end
    assume (watch_tag != '0);
    assume (watch_beat != '0 || watch_bit < PAYLOAD_W);

    // Only the watched input in the watched slot carries the watched tag
    for (int port = 0; port < PORTS; port++) begin
      if (cell_tag[port] == watch_tag) assume (port == int'(watch_input) && arrive_slot);
    end
  end

  // ==========================================================================
  // Reference output mode and cell for the watched slot
  // ==========================================================================

  logic              take_cycle;
  logic              grant_cycle;
  logic              arrive_cycle;
  logic              send_cycle;
  logic              row_reserved_q;
  logic [PORT_W-1:0] row_select_q;
  logic              active_at_take_q;
  logic              grant_valid_q;
  logic [PORT_W-1:0] grant_select_q;
  logic              mode_best_effort;
  logic [PORT_W-1:0] source;
  logic              source_present_q;
  logic [TYPE_W-1:0] source_type_q;
  logic [ TAG_W-1:0] source_tag_q;
  logic              source_bit_q;
  logic              send_q;
  logic              taken_q = 1'b0;

  assign take_cycle   = timer_position == watch_position + position_t'(XBAR_READ_BEHIND) &&
      timer.cycle == TAKE_CYCLE;
  assign grant_cycle  = timer_position == watch_position + position_t'(XBAR_READ_BEHIND) &&
      timer.cycle == TAKE_CYCLE + 1'b1;
  assign arrive_cycle = arrive_slot && timer.cycle == ARRIVE_CYCLE;
  assign send_cycle = arrive_slot && timer.cycle == LAST_CYCLE;

  assign mode_best_effort = !row_reserved_q && grant_valid_q && active_at_take_q;
  assign source = row_reserved_q ? row_select_q : grant_select_q;

  // Slots whose row was taken before reset are not checked
  always_ff @(posedge clk) begin
    if (!rst_n) taken_q <= 1'b0;
    else if (take_cycle) taken_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take_cycle) begin
      row_reserved_q   <= row_reserved[watch_output];
      row_select_q     <= row_select[watch_output];
      active_at_take_q <= tx_active[watch_output];
    end
    if (grant_cycle) begin
      grant_valid_q  <= grant_valid[watch_output];
      grant_select_q <= grant_select[watch_output];
    end
    if (arrive_cycle) begin
      source_present_q <= source < PORT_W'(PORTS) && cell_present[source[$clog2(PORTS)-1:0]];
      source_type_q    <= cell_type[source[$clog2(PORTS)-1:0]];
      source_tag_q     <= cell_tag[source[$clog2(PORTS)-1:0]];
    end
    if (arrive_slot && timer.cycle == ARRIVE_CYCLE + CYCLE_W'(watch_beat)) begin
      source_bit_q <= cell_bit[source[$clog2(PORTS)-1:0]];
    end
    if (send_cycle) send_q <= tx_active[watch_output];
  end

  logic expect_forward;
  logic from_watched;

  assign expect_forward = source_present_q &&
      ((row_reserved_q && source_type_q == CELL_TDM) ||
       (mode_best_effort && source_type_q == CELL_BE));
  assign from_watched = (row_reserved_q || mode_best_effort) && source == PORT_W'(watch_input);

  // ==========================================================================
  // Transmit pins of the watched output
  // ==========================================================================

  logic                 out_valid;
  logic    [DATA_W-1:0] out_data;
  header_t              out_header;
  logic                 depart_slot;
  logic                 beat_cycle;
  logic    [ PORTS-1:0] sending_q = '0;
  logic    [TYPE_W-1:0] out_type_q;
  logic    [TYPE_W-1:0] out_type;

  assign out_valid   = tx_valid[watch_output];
  assign out_data    = tx_data[watch_output];
  assign out_header  = header_t'(out_data[DATA_W-1-:HEADER_W]);
  assign depart_slot = timer_position == watch_position + position_t'(XBAR_DELAY_SLOTS);
  assign beat_cycle  = int'(timer.cycle) < BEATS;
  assign out_type    = (timer.cycle == '0) ? out_header.cell_type : out_type_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sending_q <= '0;
    else if (timer.cycle == LAST_CYCLE) sending_q <= tx_active;
    if (timer.cycle == '0) out_type_q <= out_header.cell_type;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (checking_q) begin
      // Frame timer range
      assert (timer.slot < SLOT_W'(SLOTS));

      // Beats only in the first BEATS cycles of a slot, zero when not valid
      assert (out_valid == (beat_cycle && sending_q[watch_output]));
      if (!out_valid) assert (out_data == '0);

      // Every header carries its departure slot, idle cells a zero tag and
      // zero payload
      if (out_valid && timer.cycle == '0) begin
        assert (out_header.frame == timer.frame);
        assert (out_header.slot == 16'(timer.slot));
        assert (out_header.flags[FLAG_FS] == (timer.slot == '0));
        assert (out_header.flags[FLAG_CV]);
        assert (out_header.cell_type inside {CELL_IDLE, CELL_TDM, CELL_BE});
        if (out_header.cell_type == CELL_IDLE) assert (out_header.tag == '0);
      end
      if (out_valid && timer.cycle == CYCLE_W'(watch_beat) && out_type == CELL_IDLE) begin
        assert (!out_data[watch_bit]);
      end

      // Cell of the watched slot leaves exactly six slots later
      if (depart_slot && beat_cycle && send_q && taken_q) begin
        if (expect_forward) begin
          if (timer.cycle == '0) begin
            assert (out_header.cell_type == source_type_q);
            assert (out_header.tag == source_tag_q);
          end
          if (timer.cycle == CYCLE_W'(watch_beat)) assert (out_data[watch_bit] == source_bit_q);
        end else begin
          if (timer.cycle == '0) assert (out_header.cell_type == CELL_IDLE);
          if (timer.cycle == CYCLE_W'(watch_beat)) assert (!out_data[watch_bit]);
        end
      end

      // Ring entry t read in cycle T + 34 only, as the ring proof assumes
      assert (ring.read == (timer.cycle == TAKE_CYCLE));
      if (ring.read) assert (ring.index == row_position[RING_W-1:0]);

      // The watched cell appears on no other output and in no other slot
      if (out_valid && timer.cycle == '0 && out_header.cell_type != CELL_IDLE &&
          out_header.tag == watch_tag) begin
        assert (depart_slot && taken_q && expect_forward && from_watched);
      end
    end
  end

endmodule

`endif
