// ----------------------------------------------------------------------------
// eo_tx_checker.sv : transmit monitor, scoreboard and latency measurement
// ----------------------------------------------------------------------------

class eo_tx_checker;
  int        beats;
  int        slots;

  // Expectations of the running epoch
  expect_t   records[$];
  int        record_at[longint];
  window_t   windows[$];
  int        header_cycle[$];
  bit        checked[$];
  bit        failed[$];

  // Good cells sent in the running epoch, as arrival cycles of beat 0
  int        arrivals[source_key_t][$];

  // Per-port slot in progress
  int        current[];
  bit        current_in_window[];
  bit        zero_data_reported[];
  bit        reset_valid_reported;

  // Target 1 across epochs
  int        reserved_cells;
  int        latency_min;
  int        latency_max;

  function new(int port_count, int cell_beats, int frame_slots);
    beats               = cell_beats;
    slots               = frame_slots;
    current             = new[port_count];
    current_in_window   = new[port_count];
    zero_data_reported  = new[port_count];
    reset_valid_reported = 0;
    reserved_cells      = 0;
    latency_min         = 0;
    latency_max         = 0;
  endfunction

  // ==========================================================================
  // Epoch setup
  // ==========================================================================

  static function longint slot_key(int port, int cycle);
    return (longint'(port) << 32) | longint'(unsigned'(cycle));
  endfunction

  function void start_epoch(expect_t epoch_records[$], window_t epoch_windows[$]);
    records = epoch_records;
    windows = epoch_windows;
    record_at.delete();
    header_cycle.delete();
    checked.delete();
    failed.delete();
    arrivals.delete();
    reset_valid_reported = 0;
    foreach (current[p]) begin
      current[p]            = -1;
      current_in_window[p]  = 0;
      zero_data_reported[p] = 0;
    end

    foreach (records[i]) begin
      longint key;
      key = slot_key(records[i].port, records[i].cycle);
      if (record_at.exists(key)) begin
        eo_log::fatal($sformatf("exp lines %0d and %0d: two records for port %0d cycle %0d",
                                records[record_at[key]].line, records[i].line,
                                records[i].port, records[i].cycle));
      end
      record_at[key] = i;
      header_cycle.push_back(-1);
      checked.push_back(0);
      failed.push_back(0);
    end
  endfunction

  function bit kind_at(int port, int cycle, output expect_kind_e kind);
    longint key;
    key  = slot_key(port, cycle);
    kind = EXPECT_ANY;
    if (!record_at.exists(key)) return 0;
    kind = records[record_at[key]].kind;
    return 1;
  endfunction

  function void add_arrival(source_key_t key, int arrival);
    arrivals[key].push_back(arrival);
  endfunction

  function bit in_window(int cycle);
    foreach (windows[w]) begin
      if (cycle >= windows[w].first && cycle <= windows[w].last) return 1;
    end
    return 0;
  endfunction

  function void record_error(int index, int cycle, string text);
    expect_t record;
    record = records[index];
    if (failed[index]) return;
    failed[index] = 1;
    eo_log::error(cycle, $sformatf("port %0d slot at %0d (exp line %0d): %s", record.port,
                                   record.cycle, record.line, text));
  endfunction

  // ==========================================================================
  // Reset checks
  // ==========================================================================
  // The first reset cycle is skipped by the caller because the registered
  // outputs have not yet seen rst_n low.

  function void check_reset(int cycle, int port, bit valid);
    if (valid && !reset_valid_reported) begin
      reset_valid_reported = 1;
      eo_log::error(cycle, $sformatf("port %0d tx_valid high while rst_n is low", port));
    end
  endfunction

  function void check_zero_data(int cycle, int port, bit valid, beat_t data);
    if (!valid && data != '0 && !zero_data_reported[port]) begin
      zero_data_reported[port] = 1;
      eo_log::error(cycle, $sformatf("port %0d tx_data not zero with tx_valid low", port));
    end
  endfunction

  // ==========================================================================
  // One cycle of one port
  // ==========================================================================

  function void step(int cycle, int port, bit valid, beat_t data);
    int      start;
    int      beat;
    int      index;
    expect_t record;
    beat_t   expected;

    start = cycle - cycle % CYCLES_PER_SLOT;
    beat  = cycle - start;
    if (valid) measure(cycle, port, data[BEAT_W-1-:HEADER_W]);

    // Slot start
    if (beat == 0) begin
      longint key;
      key                     = slot_key(port, start);
      current[port]           = record_at.exists(key) ? record_at[key] : -1;
      current_in_window[port] = in_window(start);
      if (current[port] < 0 && current_in_window[port]) begin
        eo_log::error(cycle, $sformatf("port %0d slot at %0d: no record inside window", port,
                                       start));
      end
    end

    index = current[port];
    if (index < 0) return;
    record = records[index];
    checked[index] = 1;
    if (failed[index] || record.kind == EXPECT_ANY) return;

    // Valid pattern
    if (record.kind == EXPECT_OFF || beat >= beats) begin
      if (valid) begin
        record_error(index, cycle, $sformatf("tx_valid high in cycle %0d of the slot", beat));
      end else if (data != '0) record_error(index, cycle, "tx_data not zero with tx_valid low");
      return;
    end
    if (!valid) begin
      record_error(index, cycle, $sformatf("tx_valid low in beat %0d", beat));
      return;
    end

    // Header and payload
    if (beat == 0) begin
      bit [15:0] crc;
      string     difference;
      crc = header_crc(data[BEAT_W-1-:HEADER_W]);
      if (crc != data[BEAT_W-HEADER_W+15-:16]) begin
        record_error(index, cycle, $sformatf("header CRC 0x%04h, computed 0x%04h",
                                             data[BEAT_W-HEADER_W+15-:16], crc));
        return;
      end
      if (record.kind == EXPECT_BE) return;
      difference = header_difference(data[BEAT_W-1-:HEADER_W] & record.header_mask,
                                     record.header & record.header_mask);
      if (difference != "") begin
        record_error(index, cycle, difference);
        return;
      end
    end
    if (record.kind == EXPECT_BE) return;
    expected = cell_beat(record.header, record.seed, record.kind == EXPECT_IDLE, beat);
    if (beat == 0) begin
      expected[BEAT_W-1-:HEADER_W] = data[BEAT_W-1-:HEADER_W];
    end
    if (data != expected) begin
      for (int b = 0; b < BEAT_W / 8; b++) begin
        if (data[BEAT_W-1-8*b-:8] != expected[BEAT_W-1-8*b-:8]) begin
          record_error(index, cycle, $sformatf("%s payload byte %0d is 0x%02h, expected 0x%02h",
                                               record.kind == EXPECT_IDLE ? "idle" : "data",
                                               32 * beat + b, data[BEAT_W-1-8*b-:8],
                                               expected[BEAT_W-1-8*b-:8]));
          break;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Latency measurement
  // ==========================================================================
  // The header of a reserved cell is searched for in its own slot and the two
  // beside it, so a cell that leaves early or late is still timed.

  function void measure(int cycle, int port, header_t header);
    int start;
    start = cycle - cycle % CYCLES_PER_SLOT;
    for (int offset = -CYCLES_PER_SLOT; offset <= CYCLES_PER_SLOT; offset += CYCLES_PER_SLOT) begin
      longint key;
      int     index;
      key = slot_key(port, start + offset);
      if (!record_at.exists(key)) continue;
      index = record_at[key];
      if (records[index].reserved && header_cycle[index] < 0 &&
          (records[index].header & records[index].header_mask) ==
          (header & records[index].header_mask)) begin
        header_cycle[index] = cycle;
      end
    end
  endfunction

  // ==========================================================================
  // Epoch end
  // ==========================================================================

  function void finish_epoch(int cycle);
    foreach (records[i]) begin
      if (!checked[i] && records[i].kind != EXPECT_ANY) begin
        record_error(i, cycle, "slot never reached in the epoch");
      end
      if (records[i].reserved && header_cycle[i] >= 0) add_latency(i, cycle);
    end
  endfunction

  // Source slot start comes from the stimulus, not from the record cycle
  function void add_latency(int index, int cycle);
    expect_t   record;
    source_key_t key;
    int        source_start;
    bit        found;
    int        latency;

    record = records[index];
    key    = source_key(record.source_port, record.source_frame, record.source_slot,
                        record.source_tag);
    found  = 0;
    if (arrivals.exists(key)) begin
      foreach (arrivals[key][a]) begin
        int arrival;
        int start;
        arrival = arrivals[key][a];
        start   = source_slot_start(arrival, record.source_slot, slots);
        if (arrival - start <= WINDOW_LAST && arrival < header_cycle[index] &&
            (!found || start > source_start)) begin
          source_start = start;
          found        = 1;
        end
      end
    end
    if (!found) begin
      record_error(index, cycle, "no cell in the stimulus that the data record can come from");
      return;
    end

    latency = header_cycle[index] - source_start;
    if (reserved_cells == 0 || latency < latency_min) latency_min = latency;
    if (reserved_cells == 0 || latency > latency_max) latency_max = latency;
    reserved_cells++;
  endfunction

  function bit target_met();
    return reserved_cells > 0 && latency_min == TARGET_LATENCY && latency_max == TARGET_LATENCY;
  endfunction
endclass
