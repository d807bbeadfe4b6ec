// ----------------------------------------------------------------------------
// eo_fa_maps_formal.sv : slot map bank switchover proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_maps_formal #(
    parameter int CHANNELS = 4,
    parameter int SLOTS    = 16,
    parameter int CONTROL  = 8
) (
    input logic clk,

    // Headers and timer settings
    input logic [     eo_fa_pkg::PLANES-1:0]                          header_valid,
    input logic [     eo_fa_pkg::PLANES-1:0][    eo_pkg::FRAME_W-1:0] header_frame,
    input logic [     eo_fa_pkg::PLANES-1:0][     eo_pkg::SLOT_W-1:0] header_slot,
    input logic [     eo_fa_pkg::PLANES-1:0][eo_fa_pkg::OFFSET_W-1:0] header_offset,
    input logic                                                       lock_enable,
    input logic                                                       ref_plane,
    input logic [    eo_fa_pkg::ALIGN_W-1:0]                          rx_align,
    input logic [eo_fa_pkg::TX_OFFSET_W-1:0]                          tx_offset,
    input logic                                                       tx_offset_load,

    // Register side
    input logic                                          host_req,
    input logic                                          host_write,
    input logic                                          host_active,
    input logic                                          host_egress,
    input logic                  [   eo_pkg::SLOT_W-1:0] host_row,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] host_entry,
    input logic                                          ctrl_req,
    input logic                  [                  1:0] ctrl_op,
    input logic                  [  eo_pkg::FRAME_W-1:0] ctrl_frame
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int MAPS = 2;
  localparam int INGRESS = 0;
  localparam int EGRESS = 1;
  localparam int ROW_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_BITS;
  localparam logic [POSITION_W-1:0] HALF_RANGE = 1 << (POSITION_W - 1);

  typedef logic [POSITION_W-1:0] position_t;
  typedef map_entry_t [PLANES-1:0] map_row_t;

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only.

  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= rst_n;
  end

  eo_fa_timer_if timer ();
  eo_fa_rx_header_if headers ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_map_host_if host ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_map_row_if egress_row ();

  assign headers.valid              = header_valid;
  assign headers.frame              = header_frame;
  assign headers.slot               = header_slot;
  assign headers.offset             = header_offset;
  assign headers.sync               = '0;
  assign config_regs.lock_enable    = lock_enable;
  assign config_regs.ref_plane      = ref_plane;
  assign config_regs.rx_align       = rx_align;
  assign config_regs.tx_offset      = tx_offset;
  assign config_regs.tx_offset_load = tx_offset_load;

  assign host.req                   = host_req;
  assign host.write                 = host_write;
  assign host.active                = host_active;
  assign host.egress                = host_egress;
  assign host.row                   = host_row;
  assign host.write_entry           = host_entry;
  assign host.ctrl_req              = ctrl_req;
  assign host.ctrl_op               = ctrl_op_e'(ctrl_op);
  assign host.ctrl_frame            = ctrl_frame;

  eo_fa_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .config_regs(config_regs),
      .headers    (headers),
      .timer      (timer)
  );

  eo_fa_slot_maps #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_maps (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .host       (host),
      .ingress_row(ingress_row),
      .egress_row (egress_row)
  );

  // ==========================================================================
  // Read positions
  // ==========================================================================

  position_t [MAPS-1:0] read_position;
  logic      [MAPS-1:0] read_cycle;

  assign read_position[INGRESS] = {timer.tx_frame, timer.tx_slot[ROW_BITS-1:0]} +
      position_t'(TX_MAP_AHEAD_SLOTS);
  assign read_position[EGRESS] = {timer.frame, timer.slot[ROW_BITS-1:0]} -
      position_t'(EG_MAP_BEHIND_SLOTS);
  assign read_cycle[INGRESS] = timer.tx_cycle == '0;
  assign read_cycle[EGRESS] = timer.cycle == '0;

  // ==========================================================================
  // Reference switchover
  // ==========================================================================
  // The switch control of the specification, from the register operations,
  // the read positions and the transmit timer loads.

  logic      [   MAPS-1:0] pending_q;
  logic      [   MAPS-1:0] bank_q;
  logic      [   MAPS-1:0] active_q;
  logic                    shadow_valid_q;
  logic      [FRAME_W-1:0] frame_q;

  position_t               boundary;
  position_t               last_row;
  logic                    armed;
  logic                    draining;
  logic                    busy;
  logic      [   MAPS-1:0] swap;
  logic      [   MAPS-1:0] flip;
  logic      [   MAPS-1:0] remaining;
  logic                    window_open;
  logic                    op_arm;
  logic                    op_disarm;
  logic                    op_commit;
  logic                    op_frame;
  logic                    arm_ready;
  logic                    arm_accept;
  logic                    disarm_accept;
  logic                    commit_accept;
  logic                    frame_accept;
  logic                    load;
  logic                    load_finish;
  logic                    load_disarm;
  logic                    done;
  logic                    missed;
  logic                    write_start;
  logic                    row_pending_q;

  assign boundary = {frame_q + 1'b1, ROW_BITS'(0)};
  assign last_row = {frame_q, ROW_BITS'(SLOTS - 1)};
  assign armed    = pending_q == '1;
  assign draining = pending_q != '0 && !armed;
  assign busy     = pending_q != '0;
  assign load     = timer.tx_load;

  always_comb begin
    for (int map = 0; map < MAPS; map++) begin
      swap[map] = pending_q[map] && read_cycle[map] && read_position[map] == boundary;
    end
  end

  // Both read positions at or before (F, SLOTS - 1)
  assign window_open = position_t'(last_row - read_position[INGRESS]) < HALF_RANGE &&
      position_t'(last_row - read_position[EGRESS]) < HALF_RANGE;

  assign op_arm = ctrl_req && ctrl_op_e'(ctrl_op) == CTRL_ARM;
  assign op_disarm = ctrl_req && ctrl_op_e'(ctrl_op) == CTRL_DISARM;
  assign op_commit = ctrl_req && ctrl_op_e'(ctrl_op) == CTRL_COMMIT_VALID;
  assign op_frame = ctrl_req && ctrl_op_e'(ctrl_op) == CTRL_SWITCH_FRAME;

  assign arm_ready = shadow_valid_q && !busy;
  assign arm_accept = op_arm && arm_ready && window_open;
  assign disarm_accept = op_disarm && armed && swap == '0;
  assign commit_accept = op_commit && !busy;
  assign frame_accept = op_frame && !busy;

  // A load disarms an armed switch and completes a draining one, also when
  // the first swap falls in the load cycle
  assign load_finish = load && busy && (draining || swap != '0);
  assign load_disarm = load && armed && swap == '0;
  assign flip = swap | (pending_q & {MAPS{load_finish}});
  assign remaining = pending_q & ~flip;
  assign done = busy && remaining == '0;
  assign missed = (op_arm && arm_ready && !window_open) || load_disarm || (arm_accept && load);

  assign write_start = host_req && host_write && !row_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q      <= '0;
      bank_q         <= '1;
      active_q       <= '0;
      shadow_valid_q <= 1'b0;
      frame_q        <= '0;
    end else begin
      if (arm_accept && !load) pending_q <= '1;
      else if (disarm_accept || load_disarm) pending_q <= '0;
      else pending_q <= remaining;

      bank_q   <= bank_q ^ flip;
      active_q <= active_q | flip;

      if (done || write_start) shadow_valid_q <= 1'b0;
      else if (commit_accept) shadow_valid_q <= 1'b1;

      if (frame_accept) frame_q <= ctrl_frame;
    end
  end

  // ==========================================================================
  // Register protocol assumptions
  // ==========================================================================
  // One APB access at a time: a row access is held with stable fields until
  // its acknowledge, and a switchover operation is a single cycle that no
  // other access meets in the two cycles around it. The register block
  // refuses the row accesses of section 12.4, so none of them reaches the
  // maps.

  logic                       past_ctrl_req = 1'b0;
  logic                       past2_ctrl_req = 1'b0;
  logic                       past_host_req = 1'b0;
  logic                       past_host_write;
  logic                       past_host_active;
  logic                       past_host_egress;
  logic     [     SLOT_W-1:0] past_host_row;
  map_row_t                   past_host_entry;
  logic     [TX_OFFSET_W-1:0] past_tx_offset;
  logic                       past_tx_offset_load = 1'b0;
  logic                       past_lock_enable;
  logic     [     PLANES-1:0] past_header_valid = '0;

  always_ff @(posedge clk) begin
    row_pending_q       <= rst_n && host_req && !host.ack;
    past_ctrl_req       <= ctrl_req;
    past2_ctrl_req      <= past_ctrl_req;
    past_host_req       <= host_req;
    past_host_write     <= host_write;
    past_host_active    <= host_active;
    past_host_egress    <= host_egress;
    past_host_row       <= host_row;
    past_host_entry     <= host_entry;
    past_tx_offset      <= tx_offset;
    past_tx_offset_load <= tx_offset_load;
    past_lock_enable    <= lock_enable;
    past_header_valid   <= header_valid;
  end

  always_comb begin
    if (!rst_n) assume (!host_req && !ctrl_req);

    // Row access
    if (row_pending_q) begin
      assume (host_req);
      assume (host_write == past_host_write);
      assume (host_active == past_host_active);
      assume (host_egress == past_host_egress);
      assume (host_row == past_host_row);
      assume (host_entry == past_host_entry);
    end
    if (host_req && !row_pending_q) assume (!past_ctrl_req && !past2_ctrl_req);
    assume (host_row < SLOT_W'(SLOTS));
    if (host_req && host_write) begin
      assume (!host_active && !busy && !is_control_slot(host_row, CONTROL));
      for (int plane = 0; plane < PLANES; plane++) begin
        if (host_entry[plane].reserved) assume (int'(host_entry[plane].channel) < CHANNELS);
      end
    end
    if (host_req && !host_write && host_active) assume (active_q != '0);

    // Switchover operations
    if (ctrl_req) assume (!host_req && !past_host_req && !past_ctrl_req && !past2_ctrl_req);

    // Timer settings hold their register values, and TX_OFFSET changes only
    // with its transmit timer load. CTRL and TX_OFFSET writes are APB
    // accesses of their own, and a plane reports at most one header per
    // cell.
    assume (rx_align >= ALIGN_W'(RX_ALIGN_MIN) && rx_align <= ALIGN_W'(RX_ALIGN_MAX));
    assume ($signed(tx_offset) >= -TX_OFFSET_LIMIT && $signed(tx_offset) <= TX_OFFSET_LIMIT);
    if (past_valid && !tx_offset_load) assume (tx_offset == past_tx_offset);
    if (tx_offset_load) assume (!host_req && !past_host_req && !ctrl_req && !past_tx_offset_load);
    if (past_valid && lock_enable != past_lock_enable) begin
      assume (!host_req && !past_host_req && !ctrl_req && !tx_offset_load);
    end
    assume ((header_valid & past_header_valid) == '0);
  end

  // ==========================================================================
  // Bank in force
  // ==========================================================================
  // The bank of a map read is the RAM that the read enables. The bank of the
  // previous read of each map is kept, with whether loads between the two
  // reads flipped it by completing switches. Loads can keep a timer away
  // from the read cycle while more than one switch completes, so the flips
  // are counted modulo 2. A load moves the read position, so the position
  // of the cycle before a read is kept instead of the previous read's own.

  logic      [MAPS-1:0] read_bank;
  logic      [MAPS-1:0] expected_bank;
  logic      [MAPS-1:0] seen_q;
  logic      [MAPS-1:0] last_bank_q;
  logic      [MAPS-1:0] finish_between_q;
  position_t [MAPS-1:0] past_position_q;
  logic                 past_load_q;

  always_comb begin
    for (int map = 0; map < MAPS; map++) begin
      read_bank[map]     = u_maps.bank_enable[map][1];
      expected_bank[map] = bank_q[map] ^ swap[map];
    end
  end

  always_ff @(posedge clk) begin
    past_position_q <= read_position;
    past_load_q     <= load;
    for (int map = 0; map < MAPS; map++) begin
      if (!rst_n) begin
        seen_q[map] <= 1'b0;
      end else if (read_cycle[map]) begin
        seen_q[map]           <= 1'b1;
        last_bank_q[map]      <= read_bank[map];
        finish_between_q[map] <= load_finish && pending_q[map] && !swap[map];
      end else begin
        finish_between_q[map] <= finish_between_q[map] ^ (load_finish && pending_q[map]);
      end
    end
  end

  // ==========================================================================
  // Rows presented
  // ==========================================================================
  // Two cycles after a read the row leaves with the entries of the bank in
  // force, cleared for a slot without an active map, a control slot and a
  // channel at or above CHANNELS.

  logic     [MAPS-1:0] read_q;
  logic     [MAPS-1:0] stage_q;
  logic     [MAPS-1:0] read_bank_q;
  logic     [MAPS-1:0] read_open_q;
  logic     [MAPS-1:0] stage_open_q;
  map_row_t [MAPS-1:0] stage_row_q;
  map_row_t [MAPS-1:0] expected_row;
  map_row_t [MAPS-1:0] presented_row;
  logic     [MAPS-1:0] presented_valid;

  always_ff @(posedge clk) begin
    for (int map = 0; map < MAPS; map++) begin
      read_q[map]       <= rst_n && read_cycle[map];
      stage_q[map]      <= rst_n && read_q[map];
      stage_open_q[map] <= read_open_q[map];
      stage_row_q[map]  <= map_row_t'(u_maps.bank_read_data[map][read_bank_q[map]]);
      if (read_cycle[map]) begin
        read_bank_q[map] <= expected_bank[map];
        read_open_q[map] <= (active_q[map] || swap[map]) && !is_control_slot(
            SLOT_W'(read_position[map][ROW_BITS-1:0]), CONTROL
        );
      end
    end
  end

  always_comb begin
    for (int map = 0; map < MAPS; map++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        if (stage_open_q[map] && stage_row_q[map][plane].reserved &&
            int'(stage_row_q[map][plane].channel) < CHANNELS) begin
          expected_row[map][plane] = stage_row_q[map][plane];
        end else begin
          expected_row[map][plane] = '0;
        end
      end
    end
  end

  assign presented_valid = {egress_row.valid, ingress_row.valid};
  assign presented_row   = {egress_row.entry, ingress_row.entry};

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic past_op_error;

  always_ff @(posedge clk) begin
    past_op_error <= ctrl_req && !(arm_accept || disarm_accept || commit_accept || frame_accept);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int map = 0; map < MAPS; map++) begin
        // A read enables exactly the bank in force, which is the new bank in
        // the swap cycle
        if (read_cycle[map]) begin
          assert (u_maps.bank_enable[map] == (2'b01 << expected_bank[map]));
          assert (u_maps.bank_write[map] == '0);
        end

        // The bank changes only where the timer runs from row (F, SLOTS - 1)
        // into row (F + 1, 0), or across a load that completes the switch
        if (read_cycle[map] && seen_q[map] && read_bank[map] != last_bank_q[map]) begin
          assert (finish_between_q[map] || (!past_load_q && past_position_q[map] == last_row &&
                  read_position[map] == boundary));
        end

        // Row of the bank in force
        assert (presented_valid[map] == stage_q[map]);
        if (stage_q[map]) assert (presented_row[map] == expected_row[map]);
      end

      // Switch status and decisions
      assert (host.armed == armed);
      assert (host.draining == draining);
      assert (host.active_bank == bank_q[INGRESS]);
      assert (host.egress_active_bank == bank_q[EGRESS]);
      assert (host.active_valid == (active_q != '0));
      assert (host.shadow_valid == shadow_valid_q);
      assert (host.switch_frame == frame_q);
      assert (host.switch_done == done);
      assert (host.switch_missed == missed);
      assert (host.ctrl_ack == past_ctrl_req);
      if (past_ctrl_req) assert (host.ctrl_error == past_op_error);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int map = 0; map < MAPS; map++) begin
        // Swap at the boundary, completion by a load, a bank change seen by
        // a read after the first swap, and a reserved entry presented
        cover (swap[map] && !load);
        cover (load_finish && pending_q[map] && !swap[map]);
        cover (read_cycle[map] && seen_q[map] && read_bank[map] != last_bank_q[map] &&
               !finish_between_q[map] && active_q[map]);
        cover (stage_q[map] && presented_row[map] != '0 && active_q[map]);
      end
      cover (load_disarm);
      cover (op_arm && arm_ready && !window_open);
      cover (done);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // These tie the registers of the maps to the reference, so that
  // k-induction closes.

  always_ff @(posedge clk) begin
    if (past_valid) begin
      assert (u_maps.pending_q == pending_q);
      assert (u_maps.active_bank_q == bank_q);
      assert (u_maps.valid_q == active_q);
      assert (u_maps.swap_q == swap);
      assert (u_maps.cycle_q == timer.cycle);
      assert (u_maps.tx_cycle_q == timer.tx_cycle);
      assert (u_maps.local_position == {timer.frame, timer.slot[ROW_BITS-1:0]});
      assert (u_maps.tx_position == {timer.tx_frame, timer.tx_slot[ROW_BITS-1:0]});
      assert (u_maps.read_q == read_cycle);
      assert (u_maps.ingress_mark_q == boundary - position_t'(TX_MAP_AHEAD_SLOTS + 1));
      assert (u_maps.egress_mark_q == boundary + position_t'(EG_MAP_BEHIND_SLOTS - 1));
      assert (u_maps.stage_q == read_q);
      assert (u_maps.row_valid_q == stage_q);
      for (int map = 0; map < MAPS; map++) begin
        assert (u_maps.read_address_q[map] == read_position[map][ROW_BITS-1:0]);
        if (seen_q[map]) begin
          assert (u_maps.stage_bank_q[map] == read_bank_q[map]);
          assert (u_maps.stage_open_q[map] == read_open_q[map]);
          assert (last_bank_q[map] == read_bank_q[map]);
          assert (bank_q[map] == (last_bank_q[map] ^ finish_between_q[map]));
        end
        if (!past_load_q) begin
          assert (past_position_q[map] == read_position[map] - position_t'(read_cycle[map]));
        end
      end
      assert ((u_maps.host_state_q == 2'd0) == !row_pending_q);
      assert (u_maps.u_checker.host_wait_q <= 5'd6);
      if (!row_pending_q) assert (u_maps.u_checker.host_wait_q == '0);
      if (row_pending_q) begin
        assert (u_maps.host_write_q == host_write);
        assert (u_maps.host_map_q == host_egress);
        assert (u_maps.host_active_q == host_active);
      end
    end
  end

endmodule

`endif
