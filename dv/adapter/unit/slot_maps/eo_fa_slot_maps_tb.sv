// ----------------------------------------------------------------------------
// eo_fa_slot_maps_tb.sv : slot map rows, register access and switchover
// ----------------------------------------------------------------------------
// Rows are predicted from the specification (sections 11 and 12.4): the
// ingress row of read position tx + 5 and the egress row of local - 10,
// each two cycles after cycle 0 of its slot, from the bank in force for that
// position.

module eo_fa_slot_maps_tb #(
    parameter int CHANNELS = 64,
    parameter int SLOTS    = 1024,
    parameter int CONTROL  = 64
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam longint POSITIONS = longint'(1) << (FRAME_W + SLOT_BITS);
  localparam longint RANGE = POSITIONS * CYCLES_PER_SLOT;
  localparam int TX_OFFSET_VALUE = 20;
  localparam int MAPS = 2;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic       [CYCLE_W-1:0] next_cycle;
  logic       [ SLOT_W-1:0] next_slot;
  logic       [FRAME_W-1:0] next_frame;
  logic       [CYCLE_W-1:0] tx_next_cycle;
  logic       [ SLOT_W-1:0] tx_next_slot;
  logic       [FRAME_W-1:0] tx_next_frame;
  logic                     load;
  logic                     tx_load;
  logic                     host_req = 1'b0;
  logic                     host_write = 1'b0;
  logic                     host_active = 1'b0;
  logic                     host_egress = 1'b0;
  logic       [ SLOT_W-1:0] host_row = '0;
  map_entry_t [ PLANES-1:0] host_write_entry = '0;
  logic                     host_ack;
  logic                     host_error;
  map_entry_t [ PLANES-1:0] host_read_entry;
  logic                     ctrl_req = 1'b0;
  ctrl_op_e                 ctrl_op = CTRL_ARM;
  logic       [FRAME_W-1:0] ctrl_frame = '0;
  logic                     ctrl_ack;
  logic                     ctrl_error;
  logic       [FRAME_W-1:0] switch_frame;
  logic                     active_valid;
  logic                     active_bank;
  logic                     egress_active_bank;
  logic                     shadow_valid;
  logic                     armed;
  logic                     draining;
  logic                     switch_done;
  logic                     switch_missed;
  logic                     ingress_valid;
  map_entry_t [ PLANES-1:0] ingress_entry;
  logic                     egress_valid;
  map_entry_t [ PLANES-1:0] egress_entry;

  always #1 clk = !clk;

  eo_fa_slot_maps_shell #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_next_cycle   (next_cycle),
      .timer_next_slot    (next_slot),
      .timer_next_frame   (next_frame),
      .timer_tx_next_cycle(tx_next_cycle),
      .timer_tx_next_slot (tx_next_slot),
      .timer_tx_next_frame(tx_next_frame),
      .timer_load         (load),
      .timer_tx_load      (tx_load),
      .host_req           (host_req),
      .host_write         (host_write),
      .host_active        (host_active),
      .host_egress        (host_egress),
      .host_row           (host_row),
      .host_write_entry   (host_write_entry),
      .host_ack           (host_ack),
      .host_error         (host_error),
      .host_read_entry    (host_read_entry),
      .ctrl_req           (ctrl_req),
      .ctrl_op            (ctrl_op),
      .ctrl_frame         (ctrl_frame),
      .ctrl_ack           (ctrl_ack),
      .ctrl_error         (ctrl_error),
      .switch_frame       (switch_frame),
      .active_valid       (active_valid),
      .active_bank        (active_bank),
      .egress_active_bank (egress_active_bank),
      .shadow_valid       (shadow_valid),
      .armed              (armed),
      .draining           (draining),
      .switch_done        (switch_done),
      .switch_missed      (switch_missed),
      .ingress_valid      (ingress_valid),
      .ingress_entry      (ingress_entry),
      .egress_valid       (egress_valid),
      .egress_entry       (egress_entry)
  );

  // ==========================================================================
  // Timers
  // ==========================================================================
  // The local time is a free-running count, the transmit time is the local
  // time less TX_OFFSET, and a jump of the local time is a load of both.

  int     cycle = -1;
  longint local_now = 0;
  longint jump = 0;
  logic   in_reset = 1'b1;

  function automatic longint wrap(longint value, longint modulus);
    longint result;
    result = value % modulus;
    return result < 0 ? result + modulus : result;
  endfunction

  always_comb begin
    longint local_next;
    longint tx_next;
    local_next    = in_reset ? 0 : wrap(local_now + 1 + jump, RANGE);
    tx_next       = in_reset ? 0 : wrap(local_now + 1 + jump - TX_OFFSET_VALUE, RANGE);
    next_cycle    = CYCLE_W'(local_next % CYCLES_PER_SLOT);
    next_slot     = SLOT_W'((local_next / CYCLES_PER_SLOT) % SLOTS);
    next_frame    = FRAME_W'(local_next / CYCLES_PER_SLOT / SLOTS);
    tx_next_cycle = CYCLE_W'(tx_next % CYCLES_PER_SLOT);
    tx_next_slot  = SLOT_W'((tx_next / CYCLES_PER_SLOT) % SLOTS);
    tx_next_frame = FRAME_W'(tx_next / CYCLES_PER_SLOT / SLOTS);
    load          = !in_reset && jump != 0;
    tx_load       = load;
  end

  // ==========================================================================
  // Expected maps
  // ==========================================================================
  // Each map is a list of switch boundaries (unwrapped positions) with the
  // content in force from each. Content 0 is no active map.

  longint boundary[MAPS][$];
  int     content [MAPS][$];

  function automatic map_entry_t table_entry(int map, int content_id, longint position, int plane);
    map_entry_t entry;
    int         slot;
    slot  = int'(wrap(position, SLOTS));
    entry = '0;
    if (content_id == 0 || slot % CONTROL == 0) return entry;
    if ((slot + plane + map + content_id) % 3 == 0) return entry;
    entry.reserved = 1'b1;
    entry.channel  = CHANNEL_W'((slot * 5 + plane + 3 * map + content_id) % CHANNELS);
    return entry;
  endfunction

  function automatic map_entry_t [PLANES-1:0] expected_row(int map, longint position);
    int                      id;
    map_entry_t [PLANES-1:0] row;
    id = 0;
    for (int index = 0; index < boundary[map].size(); index++) begin
      if (position >= boundary[map][index]) id = content[map][index];
    end
    for (int plane = 0; plane < PLANES; plane++) row[plane] = table_entry(map, id, position, plane);
    return row;
  endfunction

  // ==========================================================================
  // Row checks
  // ==========================================================================

  int                      errors = 0;
  int                      checked_rows = 0;
  int                      checked_reserved = 0;
  // The transmit timer takes TX_OFFSET from the first cycle of the test
  // rather than from a load, so the first slot is not checked
  int                      quiet_until = CYCLES_PER_SLOT;
  map_entry_t [PLANES-1:0] row_expect                    [MAPS][int];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Unwrapped positions of the running test, which never wraps
  function automatic longint tx_position();
    return (local_now - TX_OFFSET_VALUE) / CYCLES_PER_SLOT;
  endfunction

  function automatic longint local_position();
    return local_now / CYCLES_PER_SLOT;
  endfunction

  task automatic check_rows();
    logic       [MAPS-1:0]             row_valid;
    map_entry_t [MAPS-1:0][PLANES-1:0] row_entry;
    if (wrap(local_now - TX_OFFSET_VALUE, CYCLES_PER_SLOT) == 0) begin
      row_expect[0][cycle+2] = expected_row(0, tx_position() + TX_MAP_AHEAD_SLOTS);
    end
    if (wrap(local_now, CYCLES_PER_SLOT) == 0) begin
      row_expect[1][cycle+2] = expected_row(1, local_position() - EG_MAP_BEHIND_SLOTS);
    end
    row_valid = {egress_valid, ingress_valid};
    row_entry = {egress_entry, ingress_entry};
    if (cycle < quiet_until) return;
    for (int map = 0; map < MAPS; map++) begin
      if (row_valid[map] != row_expect[map].exists(cycle)) begin
        fail($sformatf("map %0d: row valid %0b", map, row_valid[map]));
      end else if (row_valid[map]) begin
        checked_rows++;
        if (row_entry[map] != row_expect[map][cycle]) begin
          fail($sformatf("map %0d: row %h, expected %h", map, row_entry[map], row_expect[map][cycle]
               ));
        end
        if (row_entry[map][0].reserved) checked_reserved++;
      end
    end
  endtask

  // ==========================================================================
  // Register side
  // ==========================================================================

  task automatic step();
    @(negedge clk);
  endtask

  task automatic row_access(logic write, logic active, logic egress, int row,
                            map_entry_t [PLANES-1:0] entry, output map_entry_t [PLANES-1:0] read);
    int waited;
    host_req         = 1'b1;
    host_write       = write;
    host_active      = active;
    host_egress      = egress;
    host_row         = SLOT_W'(row);
    host_write_entry = entry;
    waited           = 0;
    do begin
      step();
      waited++;
      if (waited > 16) begin
        fail("row access not acknowledged");
        break;
      end
    end while (!host_ack);
    if (host_error) fail("row access refused");
    read = host_read_entry;

    // The request holds through the acknowledge cycle
    step();
    host_req = 1'b0;
  endtask

  // Control access in cycle a, answer in a + 1
  task automatic control(ctrl_op_e op, int frame, logic refused, logic missed);
    ctrl_req   = 1'b1;
    ctrl_op    = op;
    ctrl_frame = FRAME_W'(frame);
    #0.5;
    if (switch_missed != missed) fail($sformatf("switch missed %0b when decided", switch_missed));
    step();
    ctrl_req = 1'b0;
    #0.5;
    if (!ctrl_ack || ctrl_error != refused) begin
      fail($sformatf("control %s: ack %0b error %0b", op.name(), ctrl_ack, ctrl_error));
    end
    step();
    step();
  endtask

  task automatic load_shadows(int id);
    map_entry_t [PLANES-1:0] unused_read;
    for (int map = 0; map < MAPS; map++) begin
      for (int row = 0; row < SLOTS; row++) begin
        map_entry_t [PLANES-1:0] entry;
        if (row % CONTROL == 0) continue;
        for (int plane = 0; plane < PLANES; plane++) begin
          entry[plane] = table_entry(map, id, row, plane);
        end
        row_access(1'b1, 1'b0, map == 1, row, entry, unused_read);
      end
    end
  endtask

  // Earliest frame whose last slot neither read position has passed
  function automatic int next_frame_for_arm(int margin);
    longint ingress;
    longint egress;
    ingress = tx_position() + TX_MAP_AHEAD_SLOTS + margin;
    egress  = local_position() - EG_MAP_BEHIND_SLOTS + margin;
    return int'((ingress > egress ? ingress : egress) / SLOTS);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int                      frame;
    longint                  edge_position;
    map_entry_t [PLANES-1:0] read;
    map_entry_t [PLANES-1:0] none;
    int                      done_cycle;
    int                      first_swap_cycle;

    none = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // Before any switch every row is unreserved
    repeat (8 * 20) step();
    if (active_valid || shadow_valid || armed || draining) fail("state after reset");

    // Load and commit the shadows, then switch at the next frame boundary
    load_shadows(1);
    control(CTRL_ARM, next_frame_for_arm(4), 1'b1, 1'b0);
    control(CTRL_COMMIT_VALID, 0, 1'b0, 1'b0);
    if (!shadow_valid) fail("shadow valid after the commit");
    frame = next_frame_for_arm(4);
    control(CTRL_SWITCH_FRAME, frame, 1'b0, 1'b0);
    if (switch_frame != FRAME_W'(frame)) fail("switch frame");
    edge_position = longint'(frame + 1) * SLOTS;
    boundary[0].push_back(edge_position);
    content[0].push_back(1);
    boundary[1].push_back(edge_position);
    content[1].push_back(1);
    control(CTRL_ARM, frame, 1'b0, 1'b0);
    if (!armed) fail("armed after the arm");
    control(CTRL_ARM, frame, 1'b1, 1'b0);

    // The ingress map swaps first, because the transmit timer is behind
    first_swap_cycle = -1;
    done_cycle       = -1;
    while (done_cycle < 0 && cycle < 40 * SLOTS * 8) begin
      step();
      if (draining && first_swap_cycle < 0) begin
        first_swap_cycle = cycle;
        if (tx_position() + TX_MAP_AHEAD_SLOTS != edge_position) fail("ingress swap position");
        if (active_bank != 1'b0 || egress_active_bank != 1'b1) fail("banks while draining");
      end
      #0.5;
      if (switch_done) begin
        done_cycle = cycle;
        if (local_position() - EG_MAP_BEHIND_SLOTS != edge_position || wrap(
                local_now, CYCLES_PER_SLOT
            ) != 0) begin
          fail("egress swap position");
        end
      end
    end
    step();
    if (first_swap_cycle < 0 || done_cycle < 0) fail("switch never completed");
    if (armed || draining || shadow_valid || !active_valid || active_bank != 1'b0 ||
        egress_active_bank != 1'b0) begin
      fail("state after the switch");
    end

    // Active bank reads return the committed rows
    row_access(1'b0, 1'b1, 1'b0, 3, none, read);
    if (read != expected_row(0, 3 + longint'(frame + 1) * SLOTS)) fail("active ingress row");
    row_access(1'b0, 1'b1, 1'b1, SLOTS - 1, none, read);
    if (read != expected_row(1, SLOTS - 1 + longint'(frame + 1) * SLOTS)) fail("active egress row");
    repeat (8 * 8) step();

    // An arm for a passed boundary is refused and missed
    control(CTRL_COMMIT_VALID, 0, 1'b0, 1'b0);
    frame = next_frame_for_arm(0);
    control(CTRL_SWITCH_FRAME, frame - 1, 1'b0, 1'b0);
    control(CTRL_ARM, frame - 1, 1'b1, 1'b1);
    if (armed) fail("armed after a missed arm");

    // Disarm
    control(CTRL_SWITCH_FRAME, frame + 2, 1'b0, 1'b0);
    control(CTRL_ARM, frame + 2, 1'b0, 1'b0);
    control(CTRL_DISARM, 0, 1'b0, 1'b0);
    if (armed) fail("armed after a disarm");
    control(CTRL_DISARM, 0, 1'b1, 1'b0);

    // A load while armed disarms and misses
    control(CTRL_ARM, frame + 2, 1'b0, 1'b0);
    jump = 3 * CYCLES_PER_SLOT + 2;
    #0.5;
    if (!switch_missed || switch_done) fail("load while armed");
    step();
    jump        = 0;
    quiet_until = cycle + 4;
    if (armed || draining) fail("armed after a load");

    // A load while draining completes the switch in the load cycle, and the
    // egress map then reads the new bank from its next read
    load_shadows(2);
    control(CTRL_COMMIT_VALID, 0, 1'b0, 1'b0);
    frame = next_frame_for_arm(4);
    control(CTRL_SWITCH_FRAME, frame, 1'b0, 1'b0);
    control(CTRL_ARM, frame, 1'b0, 1'b0);
    while (!draining && cycle < 60 * SLOTS * 8) step();
    boundary[0].push_back(longint'(frame + 1) * SLOTS);
    content[0].push_back(2);
    repeat (3) step();
    jump = 5;
    boundary[1].push_back((local_now + 1 + jump) / CYCLES_PER_SLOT - EG_MAP_BEHIND_SLOTS);
    content[1].push_back(2);
    #0.5;
    if (!switch_done || switch_missed) fail("load while draining");
    step();
    jump        = 0;
    quiet_until = cycle + 4;
    if (armed || draining || active_bank != egress_active_bank) fail("state after a load");
    repeat (8 * 40) step();

    if (checked_rows < 200 || checked_reserved < 20) begin
      fail($sformatf("too little checked: %0d rows, %0d reserved", checked_rows, checked_reserved));
    end
    $display("checked %0d rows, %0d reserved", checked_rows, checked_reserved);
    if (errors == 0) $display("PASS slot_maps CHANNELS=%0d SLOTS=%0d", CHANNELS, SLOTS);
    else $display("FAIL slot_maps: %0d errors", errors);
    $finish;
  end

  // Cycle count and row checks, once per cycle after the inputs settle
  always @(negedge clk) begin
    #0.25;
    if (!in_reset) begin
      cycle++;
      if (cycle > 0) local_now = wrap(local_now + 1 + jump_q, RANGE);
      check_rows();
    end
  end

  longint jump_q = 0;
  always @(posedge clk) jump_q <= jump;

endmodule
