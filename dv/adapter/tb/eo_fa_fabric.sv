// ----------------------------------------------------------------------------
// eo_fa_fabric.sv : two adapters joined through one element per plane
// ----------------------------------------------------------------------------

// Adapter a is element port a on both planes, and each adapter's ingress
// map sends to the other adapter, as the case generator builds its
// calendar. The element timer is placed from the stamp of the first cell a
// record delivers, and the element is set up before the adapters leave
// reset. The rx records then serve as the expected link traffic.

class eo_fa_switch;
  int          adapter;
  int          frame;
  int unsigned rows[$];
endclass

class eo_fa_fabric;
  int               beats;
  int               slots;
  int               control;
  int               adapters;
  eo_fa_epoch       epoch;
  int               release_cycle[PLANES];
  int               load_frame[PLANES];
  eo_fa_apb_master  setup[PLANES];
  eo_fa_switch      switches[$];

  // Link delay lines, indexed by cycle modulo LINE_DEPTH
  bit               up_valid[ADAPTERS_MAX][PLANES][LINE_DEPTH];
  beat_t            up_data[ADAPTERS_MAX][PLANES][LINE_DEPTH];
  bit               down_valid[ADAPTERS_MAX][PLANES][LINE_DEPTH];
  beat_t            down_data[ADAPTERS_MAX][PLANES][LINE_DEPTH];

  // Beats of cells that left the element before cycle 0
  bit               carried[ADAPTERS_MAX][PLANES];
  longint           checked_beats;

  function new(int build_beats, int build_slots, int build_control);
    beats         = build_beats;
    slots         = build_slots;
    control       = build_control;
    checked_beats = 0;
    for (int p = 0; p < PLANES; p++) setup[p] = new($sformatf("element %0d", p), 0);
  endfunction

  function int modulo(int value, int base);
    return ((value % base) + base) % base;
  endfunction

  // ==========================================================================
  // Plan
  // ==========================================================================
  // Returns the first cycle of the epoch, before any element leaves reset.

  function int plan(eo_fa_epoch next, int adapter_count);
    int first;
    epoch    = next;
    adapters = adapter_count;
    if (adapters != 2) eo_fa_log::fatal("the joined fabric takes two adapters");
    if (epoch.fabric_records != 0) begin
      eo_fa_log::fatal("fault and renumber records are not played by the joined fabric");
    end
    collect_switches();
    first = -epoch.reset_cycles;
    for (int p = 0; p < PLANES; p++) begin
      place_timer(p);
      program_element(p);
      if (release_cycle[p] - 4 < first) first = release_cycle[p] - 4;
    end
    for (int a = 0; a < ADAPTERS_MAX; a++) begin
      for (int p = 0; p < PLANES; p++) begin
        up_valid[a][p]   = '{default: 0};
        down_valid[a][p] = '{default: 0};
        carried[a][p]    = 0;
      end
    end
    return first;
  endfunction

  // Element cycle 0 falls on a slot start of the first delivered cell, far
  // enough ahead for the setup, and FRAME_LOAD gives the frame its stamp
  function void place_timer(int plane);
    eo_fa_cell item;
    int        stamp_frame;
    int        stamp_slot;
    int        departure;
    int        frames;
    if (epoch.received[0][plane].size() == 0) eo_fa_log::fatal("no rx record to place the element");
    item = epoch.received[0][plane].cells[0];
    if (item.idle_run) begin
      stamp_frame = item.frame;
      stamp_slot  = item.slot;
    end else begin
      stamp_frame = int'(item.beat0[223:208]);
      stamp_slot  = int'(item.beat0[207:192]);
    end
    departure = item.cycle - epoch.down[0][plane] - CYCLES_PER_SLOT * stamp_slot;
    frames    = 1;
    while (departure - frames * CYCLES_PER_SLOT * slots > -1024) frames++;
    release_cycle[plane] = departure - frames * CYCLES_PER_SLOT * slots;
    load_frame[plane]    = modulo(stamp_frame - frames, FRAME_MODULUS);
  endfunction

  // Accepted arms of each adapter with the ingress shadow they put in force
  function void collect_switches();
    int unsigned data_register;
    int unsigned map_access;
    int unsigned switch_frame;
    int unsigned switch_ctrl;
    int unsigned write_mask;
    int unsigned egress_mask;
    int unsigned active_mask;
    int unsigned row_mask;
    int unsigned arm_mask;
    int unsigned disarm_mask;
    int unsigned frame_mask;
    data_register = header_constant("EO_FA_MAP_DATA");
    map_access    = header_constant("EO_FA_MAP_ACCESS");
    switch_frame  = header_constant("EO_FA_SWITCH_FRAME");
    switch_ctrl   = header_constant("EO_FA_SWITCH_CTRL");
    write_mask    = header_constant("EO_FA_MAP_ACCESS_WRITE_MASK");
    egress_mask   = header_constant("EO_FA_MAP_ACCESS_EGRESS_MASK");
    active_mask   = header_constant("EO_FA_MAP_ACCESS_ACTIVE_MASK");
    row_mask      = header_constant("EO_FA_MAP_ACCESS_ROW_MASK");
    arm_mask      = header_constant("EO_FA_SWITCH_CTRL_ARM_MASK");
    disarm_mask   = header_constant("EO_FA_SWITCH_CTRL_DISARM_MASK");
    frame_mask    = header_constant("EO_FA_SWITCH_FRAME_F_MASK");
    switches      = '{};
    for (int a = 0; a < adapters; a++) begin
      int unsigned data;
      int unsigned shadow[$];
      int          frame;
      data  = 0;
      frame = 0;
      for (int s = 0; s < slots; s++) shadow.push_back(0);
      foreach (epoch.accesses[a][i]) begin
        apb_record_t access;
        access = epoch.accesses[a][i];
        if (!access.write || access.error) continue;
        if (access.address == data_register) begin
          data = access.data;
        end else if (access.address == map_access && (access.data & write_mask) != 0 &&
                     (access.data & (egress_mask | active_mask)) == 0) begin
          shadow[(access.data & row_mask) % slots] = data;
        end else if (access.address == switch_frame) begin
          frame = int'(access.data & frame_mask);
        end else if (access.address == switch_ctrl && (access.data & arm_mask) != 0) begin
          eo_fa_switch change;
          change         = new();
          change.adapter = a;
          change.frame   = frame;
          change.rows    = shadow;
          switches.push_back(change);
        end else if (access.address == switch_ctrl && (access.data & disarm_mask) != 0) begin
          eo_fa_log::fatal("the joined fabric plays no disarm of a map switch");
        end
      end
    end
  endfunction

  // ==========================================================================
  // Element setup
  // ==========================================================================

  function void program_element(int plane);
    apb_record_t operations[$];
    int          frames[$];
    int          start;
    start = release_cycle[plane];
    if (load_frame[plane] != 0) begin
      add_write(operations, start, header_constant("EO_FRAME_LOAD"), load_frame[plane],
                "FRAME_LOAD");
    end
    add_write(operations, start, header_constant("EO_GRANT_LEAD"),
              header_constant("EO_GRANT_LEAD_MIN"), "GRANT_LEAD");
    add_write(operations, start, header_constant("EO_CTRL"), header_constant("EO_CTRL_ENABLE_MASK"),
              "CTRL");
    for (int a = 0; a < adapters; a++) begin
      add_write(operations, start, header_address("ELEMENT_PORT_CTRL", a),
                header_constant("EO_PORT_CTRL_RX_EN_MASK") |
                header_constant("EO_PORT_CTRL_TX_EN_MASK"), "PORT_CTRL");
    end

    // One element switch for each frame that any adapter switches at
    foreach (switches[i]) begin
      bit known;
      known = 0;
      foreach (frames[k]) if (frames[k] == switches[i].frame) known = 1;
      if (!known) frames.push_back(switches[i].frame);
    end
    foreach (frames[k]) begin
      int relative;
      int previous;
      relative = modulo(frames[k] - load_frame[plane], FRAME_MODULUS);
      if (k > 0) begin
        previous = modulo(frames[k-1] - load_frame[plane], FRAME_MODULUS);
        if (relative <= previous) eo_fa_log::fatal("adapter switches out of frame order");
        start = release_cycle[plane] + CYCLES_PER_SLOT * ((previous + 1) * slots + 5);
      end
      add_calendar(operations, start, plane, frames[k]);
    end
    setup[plane].load_accesses(operations, 1 << 30);
  endfunction

  // Rows in force from frame + 1: each adapter's last switch at or before it
  function void add_calendar(ref apb_record_t operations[$], input int start, input int plane,
                             input int frame);
    int unsigned rows[$];
    int unsigned last;
    int unsigned reserved_mask;
    int unsigned select_mask;
    int unsigned data_reserved;
    int unsigned plane_shift;
    int unsigned per_word;
    reserved_mask = header_constant("EO_CAL_BYTE_RESERVED_MASK");
    select_mask   = header_constant("EO_CAL_BYTE_SELECT_MASK");
    data_reserved = header_constant("EO_FA_MAP_RESERVED_MASK");
    plane_shift   = header_constant($sformatf("EO_FA_MAP_PLANE_SHIFT%0d", plane));
    per_word      = header_constant("EO_CAL_DATA_OUTPUTS_PER_WORD");
    for (int s = 0; s < slots; s++) rows.push_back(0);
    for (int a = 0; a < adapters; a++) begin
      eo_fa_switch chosen;
      chosen = null;
      foreach (switches[i]) begin
        if (switches[i].adapter == a && modulo(switches[i].frame - frame, FRAME_MODULUS) == 0) begin
          chosen = switches[i];
        end
      end
      if (chosen == null) begin
        foreach (switches[i]) begin
          if (switches[i].adapter == a &&
              modulo(frame - switches[i].frame, FRAME_MODULUS) < FRAME_MODULUS / 2) begin
            chosen = switches[i];
          end
        end
      end
      if (chosen == null) continue;
      for (int s = 0; s < slots; s++) begin
        int unsigned entry;
        int          output_port;
        entry = (chosen.rows[s] >> plane_shift) & 32'hFF;
        if ((entry & data_reserved) == 0) continue;
        output_port = 1 - a;
        if (output_port >= int'(per_word)) eo_fa_log::fatal("calendar output beyond CAL_DATA0");
        rows[s] |= (reserved_mask | (int'(a) & select_mask)) << (8 * output_port);
      end
    end

    last = 32'hFFFF_FFFF;
    for (int s = 0; s < slots; s++) begin
      if (s % control == 0) continue;
      if (rows[s] != last) begin
        add_write(operations, start, header_address("ELEMENT_CAL_DATA", 0), rows[s], "CAL_DATA0");
        last = rows[s];
      end
      add_write(operations, start, header_constant("EO_CAL_ACCESS"),
                32'(s) | header_constant("EO_CAL_ACCESS_WRITE_MASK"), "CAL_ACCESS");
    end
    add_write(operations, start, header_constant("EO_SWITCH_CTRL"),
              header_constant("EO_SWITCH_CTRL_COMMIT_VALID_MASK"), "SWITCH_CTRL");
    add_write(operations, start, header_constant("EO_SWITCH_FRAME"), 32'(frame), "SWITCH_FRAME");
    add_write(operations, start, header_constant("EO_SWITCH_CTRL"),
              header_constant("EO_SWITCH_CTRL_ARM_MASK"), "SWITCH_CTRL");
  endfunction

  function void add_write(ref apb_record_t operations[$], input int start,
                          input int unsigned address, input int unsigned data, input string name);
    apb_record_t access;
    access.cycle   = start;
    access.write   = 1;
    access.address = address;
    access.data    = data;
    access.values  = '{default: 0};
    access.single  = 1;
    access.mask    = 0;
    access.error   = 0;
    access.timing  = TIMING_FREE;
    access.name    = name;
    access.line    = 0;
    operations.push_back(access);
  endfunction

  // ==========================================================================
  // Links
  // ==========================================================================

  function bit element_reset(int cycle, int plane);
    return cycle < release_cycle[plane];
  endfunction

  function void uplink(int cycle, int adapter, int plane, bit valid, beat_t data);
    int slot;
    slot                           = modulo(cycle + epoch.up[adapter][plane], LINE_DEPTH);
    up_valid[adapter][plane][slot] = valid;
    up_data[adapter][plane][slot]  = valid ? data : '0;
  endfunction

  function void downlink(int cycle, int adapter, int plane, bit valid, beat_t data);
    int slot;
    slot                             = modulo(cycle + epoch.down[adapter][plane], LINE_DEPTH);
    down_valid[adapter][plane][slot] = valid;
    down_data[adapter][plane][slot]  = valid ? data : '0;
  endfunction

  function void element_input(int cycle, int adapter, int plane, output bit valid,
                              output beat_t data);
    int slot;
    slot                           = modulo(cycle, LINE_DEPTH);
    valid                          = up_valid[adapter][plane][slot];
    data                           = up_data[adapter][plane][slot];
    up_valid[adapter][plane][slot] = 0;
  endfunction

  // The beats at an adapter's receive pins, checked against its rx records
  function void adapter_input(int cycle, int adapter, int plane, output bit valid,
                              output beat_t data);
    int        slot;
    bit        expect_valid;
    beat_t     expected;
    eo_fa_cell item;
    int        beat;
    slot                             = modulo(cycle, LINE_DEPTH);
    valid                            = down_valid[adapter][plane][slot];
    data                             = down_data[adapter][plane][slot];
    down_valid[adapter][plane][slot] = 0;
    if (cycle == -1) carried[adapter][plane] = valid;
    if (cycle < 0) return;
    if (!valid) carried[adapter][plane] = 0;
    expect_valid = epoch.received[adapter][plane].beat_at(cycle, expected, item, beat);
    if (valid && !expect_valid && carried[adapter][plane]) return;
    if (valid != expect_valid || (valid && data != expected)) begin
      string record;
      record = "";
      if (expect_valid) begin
        record = $sformatf(" for %s of stim line %0d", item.describe_beat(beat), item.line);
      end
      if (valid && expect_valid && beat == 0) begin
        record = {record, ": ", beat0_difference(data, expected)};
      end
      eo_fa_log::error(cycle, $sformatf({"joined fabric: adapter %0d fab_rx[%0d] valid %0d, ",
                                         "the rx records give valid %0d%s (element %0d or its ",
                                         "setup)"}, adapter, plane, valid, expect_valid, record,
                                        plane));
    end
    if (valid) checked_beats++;
  endfunction
endclass
