// ----------------------------------------------------------------------------
// eo_fa_slot_maps.sv : ingress and egress slot maps with switchover
// ----------------------------------------------------------------------------

module eo_fa_slot_maps #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int SLOTS    = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL  = eo_pkg::CONTROL_PERIOD
) (
    input logic                  clk,
    input logic                  rst_n,
          eo_fa_timer_if.sink    timer,
          eo_fa_map_host_if.maps host,
          eo_fa_map_row_if.maps  ingress_row,
          eo_fa_map_row_if.maps  egress_row
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int MAPS = 2;
  localparam int INGRESS = 0;
  localparam int EGRESS = 1;
  localparam int BANKS = 2;
  localparam int ROW_ADDR_W = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_ADDR_W;
  localparam int ROW_W = PLANES * $bits(map_entry_t);
  localparam int LAST_CYCLE = CYCLES_PER_SLOT - 1;
  localparam int READ_CYCLE = EG_MAP_READ % CYCLES_PER_SLOT;

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef map_entry_t [PLANES-1:0] map_row_t;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_WAIT,
    HOST_READ,
    HOST_ACK
  } host_state_e;

  // Positions are {frame, slot} binary numbers, and both maps read in the
  // same cycle of their slots and present the row two cycles later
  if ((1 << ROW_ADDR_W) != SLOTS || SLOTS % CONTROL != 0 ||
      CHANNELS > 2 ** CHANNEL_W) begin : g_bad_size
    $error("eo_fa_slot_maps: SLOTS, CONTROL or CHANNELS out of range");
  end

  if ((TX_MAP_READ - READ_CYCLE) % CYCLES_PER_SLOT != 0 ||
      TX_MAP_ROW - TX_MAP_READ != EG_MAP_ROW - EG_MAP_READ ||
      EG_MAP_ROW - EG_MAP_READ != 2) begin : g_bad_schedule
    $error("eo_fa_slot_maps: map read schedule out of step");
  end

  // ==========================================================================
  // Timer copies and read schedule
  // ==========================================================================
  // The copies load the timers' next state, so they equal the timers in
  // every cycle. The read flags and row addresses are registered one cycle
  // ahead from the next state, so the bank pins see flops through one AND-OR
  // level and a read follows a timer load from its first cycle.

  logic      [CYCLE_W-1:0] cycle_q;
  row_addr_t               slot_q;
  logic      [FRAME_W-1:0] frame_q;
  logic      [CYCLE_W-1:0] tx_cycle_q;
  row_addr_t               tx_slot_q;
  logic      [FRAME_W-1:0] tx_frame_q;
  position_t               local_position;
  position_t               tx_position;
  logic      [   MAPS-1:0] read_q;
  row_addr_t [   MAPS-1:0] read_address_q;

  (* keep *)
  always_ff @(posedge clk) begin
    cycle_q    <= timer.next_cycle;
    slot_q     <= timer.next_slot[ROW_ADDR_W-1:0];
    frame_q    <= timer.next_frame;
    tx_cycle_q <= timer.tx_next_cycle;
    tx_slot_q  <= timer.tx_next_slot[ROW_ADDR_W-1:0];
    tx_frame_q <= timer.tx_next_frame;
  end

  assign local_position = {frame_q, slot_q};
  assign tx_position    = {tx_frame_q, tx_slot_q};

  always_ff @(posedge clk) begin
    read_q[INGRESS] <= timer.tx_next_cycle == CYCLE_W'(READ_CYCLE);
    read_q[EGRESS] <= timer.next_cycle == CYCLE_W'(READ_CYCLE);
    read_address_q[INGRESS] <= timer.tx_next_slot[ROW_ADDR_W-1:0] + row_addr_t'(TX_MAP_AHEAD_SLOTS);
    read_address_q[EGRESS] <= timer.next_slot[ROW_ADDR_W-1:0] - row_addr_t'(EG_MAP_BEHIND_SLOTS);
  end

  // Slot bits above the frame length stay zero in the proof build, and a
  // local load always comes with a transmit load
  logic unused_timer;
  assign unused_timer = ^{
    timer.cycle,
    timer.slot,
    timer.frame,
    timer.next_slot,
    timer.local_time,
    timer.load,
    timer.tx_cycle,
    timer.tx_slot,
    timer.tx_frame,
    timer.tx_next_slot,
    timer.locked,
    timer.mismatches,
    timer.lock_loss
  };

  // ==========================================================================
  // Switch marks
  // ==========================================================================
  // With B = (F + 1, 0), the ingress map swaps when the transmit timer
  // reaches B - 5 and the egress map when the local timer reaches B + 10.
  // Each mark is the position one slot before, which is also the last
  // position at which an arm is accepted. The marks are registered, so the
  // arm window is one subtract and the swap lookahead one compare.

  logic      [FRAME_W-1:0] switch_frame_q;
  logic      [FRAME_W-1:0] next_switch_frame;
  position_t               next_boundary;
  position_t               ingress_mark_q;
  position_t               egress_mark_q;
  logic                    frame_accept;

  assign next_switch_frame = frame_accept ? host.ctrl_frame : switch_frame_q;
  assign next_boundary     = {next_switch_frame + 1'b1, row_addr_t'(0)};

  always_ff @(posedge clk) begin
    ingress_mark_q <= next_boundary - position_t'(TX_MAP_AHEAD_SLOTS + 1);
    egress_mark_q  <= next_boundary + position_t'(EG_MAP_BEHIND_SLOTS - 1);
  end

  // ==========================================================================
  // Switchover control
  // ==========================================================================
  // pending_q has one bit per map that has still to swap: both while armed,
  // one while draining.

  logic      [MAPS-1:0] pending_q;
  logic      [MAPS-1:0] pending_d;
  logic      [MAPS-1:0] swap_q;
  logic      [MAPS-1:0] swap_next;
  logic      [MAPS-1:0] flip;
  logic      [MAPS-1:0] remaining;
  logic      [MAPS-1:0] active_bank_q;
  logic      [MAPS-1:0] valid_q;
  logic                 shadow_valid_q;
  logic                 ctrl_ack_q;
  logic                 ctrl_error_q;

  logic                 armed;
  logic                 draining;
  logic                 switch_busy;
  logic                 swap_any;
  logic                 op_arm;
  logic                 op_disarm;
  logic                 op_commit_valid;
  logic                 op_switch_frame;
  position_t            ingress_distance;
  position_t            egress_distance;
  logic                 window_open;
  logic                 arm_ready;
  logic                 arm_accept;
  logic                 arm_missed;
  logic                 disarm_accept;
  logic                 commit_valid_accept;
  logic                 ctrl_refused;
  logic                 timer_load;
  logic                 finishing;
  logic                 load_finish;
  logic                 load_disarm;
  logic                 switch_done;
  logic                 switch_missed;
  logic                 host_write_start;

  assign armed = pending_q == '1;
  assign draining = pending_q != '0 && !armed;
  assign switch_busy = pending_q != '0;
  assign swap_any = swap_q != '0;

  // Requested operation
  assign op_arm = host.ctrl_req && host.ctrl_op == CTRL_ARM;
  assign op_disarm = host.ctrl_req && host.ctrl_op == CTRL_DISARM;
  assign op_commit_valid = host.ctrl_req && host.ctrl_op == CTRL_COMMIT_VALID;
  assign op_switch_frame = host.ctrl_req && host.ctrl_op == CTRL_SWITCH_FRAME;

  // Arm window: both read positions at or before (F, SLOTS - 1)
  assign ingress_distance = ingress_mark_q - tx_position;
  assign egress_distance = egress_mark_q - local_position;
  assign window_open = !ingress_distance[POSITION_W-1] && !egress_distance[POSITION_W-1];

  // Decisions
  assign arm_ready = shadow_valid_q && !switch_busy;
  assign arm_accept = op_arm && arm_ready && window_open;
  assign arm_missed = op_arm && arm_ready && !window_open;
  assign disarm_accept = op_disarm && armed && !swap_any;
  assign commit_valid_accept = op_commit_valid && !switch_busy;
  assign frame_accept = op_switch_frame && !switch_busy;
  assign ctrl_refused = host.ctrl_req &&
      !(arm_accept || disarm_accept || commit_valid_accept || frame_accept);

  // Timer loads
  // A load of either timer moves a read position. It disarms an armed switch
  // and completes a draining one at once, so no swap waits on a position
  // that the load may have skipped.
  assign timer_load = timer.tx_load;
  assign finishing = draining || (armed && swap_any);
  assign load_finish = timer_load && finishing;
  assign load_disarm = timer_load && armed && !swap_any;

  // Swaps
  assign flip = swap_q | (pending_q & {MAPS{load_finish}});
  assign remaining = pending_q & ~flip;
  assign switch_done = switch_busy && remaining == '0;
  assign switch_missed = arm_missed || load_disarm || (arm_accept && timer_load);

  always_comb begin
    if (arm_accept && !timer_load) pending_d = '1;
    else if (disarm_accept || load_disarm) pending_d = '0;
    else pending_d = remaining;
  end

  // Swap lookahead
  // A map swaps in the cycle after its timer sits in the last cycle of the
  // mark. The timers count on unless loaded, and a load clears pending_d.
  assign swap_next[INGRESS] = pending_d[INGRESS] && tx_cycle_q == CYCLE_W'(LAST_CYCLE) &&
      tx_position == ingress_mark_q;
  assign swap_next[EGRESS] = pending_d[EGRESS] && cycle_q == CYCLE_W'(LAST_CYCLE) &&
      local_position == egress_mark_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q      <= '0;
      swap_q         <= '0;
      active_bank_q  <= '1;
      valid_q        <= '0;
      shadow_valid_q <= 1'b0;
      switch_frame_q <= '0;
      ctrl_ack_q     <= 1'b0;
      ctrl_error_q   <= 1'b0;
    end else begin
      pending_q    <= pending_d;
      swap_q       <= swap_next;
      ctrl_ack_q   <= host.ctrl_req;
      ctrl_error_q <= ctrl_refused;

      if (frame_accept) switch_frame_q <= host.ctrl_frame;

      for (int map = 0; map < MAPS; map++) begin
        if (flip[map]) begin
          active_bank_q[map] <= !active_bank_q[map];
          valid_q[map]       <= 1'b1;
        end
      end

      if (switch_done || host_write_start) shadow_valid_q <= 1'b0;
      else if (commit_valid_accept) shadow_valid_q <= 1'b1;
    end
  end

  assign host.ctrl_ack           = ctrl_ack_q;
  assign host.ctrl_error         = ctrl_error_q;
  assign host.switch_frame       = switch_frame_q;
  assign host.active_valid       = valid_q != '0;
  assign host.active_bank        = active_bank_q[INGRESS];
  assign host.egress_active_bank = active_bank_q[EGRESS];
  assign host.shadow_valid       = shadow_valid_q;
  assign host.armed              = armed;
  assign host.draining           = draining;
  assign host.switch_done        = switch_done;
  assign host.switch_missed      = switch_missed;

  // ==========================================================================
  // Row access from the registers
  // ==========================================================================
  // The register block holds the row, the entries and the request until the
  // acknowledge, and sends only accesses that are allowed.

  host_state_e host_state_q;
  logic        host_write_q;
  logic        host_active_q;
  logic        host_map_q;
  logic        host_bank_q;
  map_row_t    host_read_q;
  logic        host_bank;
  logic        host_grant;

  assign host_write_start = host_state_q == HOST_IDLE && host.req && host.write;
  assign host_bank        = host_active_q ? active_bank_q[host_map_q] : !active_bank_q[host_map_q];
  assign host_grant       = host_state_q == HOST_WAIT && !read_q[host_map_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state_q  <= HOST_IDLE;
      host_write_q  <= 1'b0;
      host_active_q <= 1'b0;
      host_map_q    <= 1'b0;
    end else begin
      unique case (host_state_q)
        HOST_IDLE: begin
          if (host.req) begin
            host_write_q  <= host.write;
            host_active_q <= host.active;
            host_map_q    <= host.egress;
            host_state_q  <= HOST_WAIT;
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
  assign host.error      = 1'b0;
  assign host.read_entry = host_read_q;

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic      [MAPS-1:0]                       read_bank;
  logic      [MAPS-1:0][BANKS-1:0]            bank_enable;
  logic      [MAPS-1:0][BANKS-1:0]            bank_write;
  row_addr_t [MAPS-1:0][BANKS-1:0]            bank_address;
  logic      [MAPS-1:0][BANKS-1:0][ROW_W-1:0] bank_read_data;

  for (genvar map = 0; map < MAPS; map++) begin : g_map
    // A map reads its new bank in its swap cycle
    assign read_bank[map] = active_bank_q[map] ^ swap_q[map];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic read_access;
      logic host_access;

      // Requests are exclusive, so the address is a plain AND-OR select
      assign read_access = read_q[map] && read_bank[map] == 1'(bank);
      assign host_access = host_grant && host_map_q == 1'(map) && host_bank == 1'(bank);
      assign bank_enable[map][bank] = read_access || host_access;
      assign bank_write[map][bank] = host_access && host_write_q;
      assign bank_address[map][bank] = ({ROW_ADDR_W{read_access}} & read_address_q[map]) |
          ({ROW_ADDR_W{host_access}} & host.row[ROW_ADDR_W-1:0]);

      eo_ram_sp #(
          .DEPTH        (SLOTS),
          .WIDTH        (ROW_W),
          .FALLING_INPUT(1'b1)
      ) u_ram (
          .clk       (clk),
          .enable    (bank_enable[map][bank]),
          .write     (bank_write[map][bank]),
          .address   (bank_address[map][bank]),
          .write_data(host.write_entry),
          .read_data (bank_read_data[map][bank])
      );
    end
  end

  // Register read data
  always_ff @(posedge clk) begin
    if (host_grant) host_bank_q <= host_bank;
    if (host_state_q == HOST_READ && !host_write_q) begin
      host_read_q <= bank_read_data[host_map_q][host_bank_q];
    end
  end

  // Row bits above the frame length stay zero in the proof build
  logic unused_host_row;
  assign unused_host_row = ^host.row;

  // ==========================================================================
  // Rows to the segmenter and the reassembler
  // ==========================================================================
  // A row is open when its map is active or swaps in the read cycle. Control
  // slots and channels above CHANNELS are never reserved, whatever the RAM
  // holds.

  logic     [MAPS-1:0] stage_q;
  logic     [MAPS-1:0] stage_bank_q;
  logic     [MAPS-1:0] stage_open_q;
  logic     [MAPS-1:0] row_valid_q;
  map_row_t [MAPS-1:0] row_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q     <= '0;
      row_valid_q <= '0;
    end else begin
      stage_q     <= read_q;
      row_valid_q <= stage_q;
    end
  end

  for (genvar map = 0; map < MAPS; map++) begin : g_row
    map_row_t stage_row;

    assign stage_row = bank_read_data[map][stage_bank_q[map]];

    always_ff @(posedge clk) begin
      if (read_q[map]) begin
        stage_bank_q[map] <= read_bank[map];
        stage_open_q[map] <= (valid_q[map] || swap_q[map]) && !is_control_slot(
            SLOT_W'(read_address_q[map]), CONTROL
        );
      end

      if (stage_q[map]) begin
        for (int plane = 0; plane < PLANES; plane++) begin
          if (stage_open_q[map] && stage_row[plane].reserved &&
              int'(stage_row[plane].channel) < CHANNELS) begin
            row_entry_q[map][plane] <= stage_row[plane];
          end else begin
            row_entry_q[map][plane] <= '0;
          end
        end
      end
    end
  end

  assign ingress_row.valid = row_valid_q[INGRESS];
  assign ingress_row.entry = row_entry_q[INGRESS];
  assign egress_row.valid  = row_valid_q[EGRESS];
  assign egress_row.entry  = row_entry_q[EGRESS];

endmodule
