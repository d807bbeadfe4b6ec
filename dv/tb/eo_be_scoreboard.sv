// ----------------------------------------------------------------------------
// eo_be_scoreboard.sv : best-effort grants, cells and credits at the pins
// ----------------------------------------------------------------------------

class eo_be_scoreboard;
  localparam int COUNT_MODULUS = 1 << 16;
  localparam int RESYNC_CYCLES = 16 * CYCLES_PER_SLOT;
  localparam int GRANT_TAKEN   = 18;

  // Longest lead, scheduler lead and a register access after a BE_RESET write
  localparam int REBASELINE_CYCLES = (57 + 8) * CYCLES_PER_SLOT + 32;

  int              ports;
  int              beats;
  int              slots;
  bit              active;
  eo_be_line_card    cards[];
  eo_tx_checker      tx_checker;
  eo_counter_monitor counters;

  // Grants seen at the transmit pins, by output and departure cycle
  int              granted[longint];
  be_departure_t   due[longint];

  // Cell being received per output, checked beat by beat
  bit              receiving[];
  bit              receiving_idle[];
  be_departure_t   receiving_cell[];
  header_t         receiving_header[];

  // Per port counts of the epoch
  int              pool[];
  int              sent_on_port[];
  int              grants_to[];
  int              refunds[];
  int              delivered[];
  bit              pool_checked[];
  int              refresh_pointer[];
  bit              pointer_known[];
  be_measure_t     measures[$];
  int              measured[$];
  int              quiet;
  int              end_cycle;
  window_t         held[int];
  int              held_drops;
  int              total_cells;
  int              total_refunds;
  int              hidden_inputs[$];
  int              hidden_total;

  function new(int port_count, int cell_beats, int frame_slots, eo_tx_checker monitor);
    ports      = port_count;
    beats      = cell_beats;
    slots      = frame_slots;
    tx_checker = monitor;
    cards      = new[ports];
    active     = 0;
  endfunction

  static function longint key(int port, int cycle);
    return (longint'(port) << 32) | longint'(unsigned'(cycle));
  endfunction

  // ==========================================================================
  // Epoch setup
  // ==========================================================================

  function void start_epoch(eo_epoch epoch);
    active = epoch.best_effort;
    granted.delete();
    due.delete();
    receiving        = new[ports];
    receiving_idle   = new[ports];
    receiving_cell   = new[ports];
    receiving_header = new[ports];
    pool             = new[ports];
    sent_on_port     = new[ports];
    grants_to        = new[ports];
    refunds          = new[ports];
    delivered        = new[ports];
    pool_checked     = new[ports];
    refresh_pointer  = new[ports];
    pointer_known    = new[ports];
    foreach (pool[p]) begin
      pool[p]         = epoch.pool.exists(p) ? epoch.pool[p] : 0;
      sent_on_port[p] = 0;
      grants_to[p]    = 0;
      refunds[p]      = 0;
      delivered[p]    = 0;
      pool_checked[p] = 1;
      pointer_known[p] = 0;
      receiving[p]    = 0;
    end
    measures = epoch.measures;
    measured.delete();
    foreach (measures[m]) measured.push_back(0);
    quiet         = epoch.quiet;
    end_cycle     = epoch.end_cycle;
    held          = epoch.held;
    held_drops    = 0;
    total_cells   = 0;
    total_refunds = 0;
    hidden_total  = 0;
    hidden_inputs.delete();
  endfunction

  // A best-effort reset gives the pool back whatever is in flight, so the
  // bound below no longer holds for that output
  function void best_effort_reset(int cycle, int port);
    pool_checked[port]           = 0;
    cards[port].rebaseline_until = cycle + REBASELINE_CYCLES;
  endfunction

  // ==========================================================================
  // Cells sent by the line cards
  // ==========================================================================

  function void collect(int cycle);
    if (!active) return;
    foreach (cards[p]) begin
      while (cards[p].sent.size() > 0) begin
        be_departure_t departure;
        longint        slot;
        departure = cards[p].sent.pop_front();
        slot      = key(departure.output_port, departure.cycle);
        if (!granted.exists(slot) || granted[slot] != p) begin
          eo_log::error(cycle, $sformatf("input %0d sent a best-effort cell for output %0d at %0d without a grant seen at the pins",
                                         p, departure.output_port, departure.cycle));
        end else if (due.exists(slot)) begin
          eo_log::error(cycle, $sformatf("two best-effort cells due at output %0d in cycle %0d",
                                         departure.output_port, departure.cycle));
        end else begin
          due[slot] = departure;
        end
      end
    end
  endfunction

  // ==========================================================================
  // One cycle of one transmit port
  // ==========================================================================

  function void step(int cycle, int port, bit valid, beat_t data);
    int beat;
    beat = cycle % CYCLES_PER_SLOT;
    if (!active) return;

    if (beat == 0) begin
      receiving[port] = 0;
      if (valid) take_header(cycle, port, data);
      else begin
        pointer_known[port] = 0;
        if (counters.grant_hidden(cycle, port)) hidden_inputs.push_back(port);
      end
      settle(cycle, port);
    end else if (receiving[port] && beat < beats) begin
      beat_t expected;
      expected = cell_beat(receiving_header[port], receiving_cell[port].seed,
                           receiving_idle[port], beat);
      if (!valid || data != expected) begin
        eo_log::error(cycle, $sformatf("output %0d: best-effort cell from input %0d beat %0d differs",
                                       port, receiving_cell[port].source_port, beat));
        receiving[port] = 0;
      end
    end
  endfunction

  // A grant whose slot has passed is either a delivered cell or a refund
  function void settle(int cycle, int port);
    longint slot;
    slot = key(port, cycle);
    if (!granted.exists(slot)) return;
    if (due.exists(slot)) begin
      expect_kind_e kind;
      void'(tx_checker.kind_at(port, cycle, kind));
      if (dropped_in_reset(due[slot])) begin
        held_drops++;
      end else if (kind != EXPECT_OFF && kind != EXPECT_ANY) begin
        eo_log::error(cycle, $sformatf("output %0d: best-effort cell from input %0d (slot %0d/%0d) lost",
                                       port, due[slot].source_port, due[slot].source_frame,
                                       due[slot].source_slot));
      end
      due.delete(slot);
    end
    granted.delete(slot);
    refunds[port]++;
    total_refunds++;
    counters.unused_grant(cycle, port, 1);
  endfunction

  // A hidden grant may name any output left without a visible grant in its
  // slot, and each of them may count one unused grant
  function void close_cycle(int cycle);
    int departure;
    if (!active || cycle % CYCLES_PER_SLOT != 0) return;
    departure = cycle + (counters.grant_lead + 6) * CYCLES_PER_SLOT;
    while (hidden_inputs.size() > 0) begin
      void'(hidden_inputs.pop_front());
      hidden_total++;
      for (int output_port = 0; output_port < ports; output_port++) begin
        expect_kind_e kind;
        if (granted.exists(key(output_port, departure))) continue;
        if (tx_checker.kind_at(output_port, departure, kind) && kind != EXPECT_BE &&
            kind != EXPECT_OFF && kind != EXPECT_ANY) begin
          continue;
        end
        counters.unused_grant(departure, output_port, 0);
      end
    end
  endfunction

  // A port reset clears the deskew tags of its input, and the input drops
  // every cell until it is back in SYNC
  function bit dropped_in_reset(be_departure_t departure);
    int source_start;
    int reset_cycle;
    int release_cycle;
    if (!held.exists(departure.source_port)) return 0;
    source_start  = departure.cycle - TARGET_LATENCY;
    reset_cycle   = held[departure.source_port].first;
    release_cycle = held[departure.source_port].last;
    return source_start + TAG_READ_CYCLE >= reset_cycle - CYCLES_PER_SLOT &&
           source_start <= release_cycle + RESYNC_CYCLES;
  endfunction

  // Ports in reset take no grant decided while the reset is held. The write
  // takes effect up to an APB access after its cycle, hence the margin.
  function bit held_when(int port, int cycle);
    return held.exists(port) && cycle >= held[port].first + 4 * CYCLES_PER_SLOT &&
           cycle <= held[port].last - 2 * CYCLES_PER_SLOT;
  endfunction

  function void take_header(int cycle, int port, beat_t data);
    header_t        header;
    header_fields_t fields;
    expect_kind_e   kind;
    bit             known;
    int             slot_index;
    longint         slot;

    header = data[BEAT_W-1-:HEADER_W];
    if (header_crc(header) != header[15:0]) begin
      pointer_known[port] = 0;
      return;
    end
    unpack_header(header, fields);
    known      = tx_checker.kind_at(port, cycle, kind);
    slot_index = cycle / CYCLES_PER_SLOT;
    slot       = key(port, cycle);

    // Best-effort cell or idle cell in a free output slot
    if (fields.cell_type == 2) begin
      sent_on_port[port]++;
      if (!due.exists(slot)) begin
        eo_log::error(cycle, $sformatf("output %0d: best-effort cell tag 0x%06h not granted for this slot",
                                       port, fields.tag));
      end else begin
        be_departure_t granted_cell;
        granted_cell = due[slot];
        if (fields.tag != granted_cell.tag || fields.frame != (slot_index / slots) % COUNT_MODULUS ||
            fields.slot != slot_index % slots) begin
          eo_log::error(cycle, $sformatf("output %0d: best-effort header tag 0x%06h frame %0d slot %0d, expected tag 0x%06h from input %0d",
                                         port, fields.tag, fields.frame, fields.slot, granted_cell.tag,
                                         granted_cell.source_port));
        end else if (data != cell_beat(header, granted_cell.seed, 0, 0)) begin
          eo_log::error(cycle, $sformatf("output %0d: best-effort payload of beat 0 differs",
                                         port));
        end else begin
          receiving[port]        = 1;
          receiving_idle[port]   = 0;
          receiving_cell[port]   = granted_cell;
          receiving_header[port] = header;
        end
        due.delete(slot);
        granted.delete(slot);
        delivered[port]++;
        total_cells++;
        cards[port].egress_cells++;
        foreach (measures[m]) begin
          if (cycle >= measures[m].first && cycle <= measures[m].last) measured[m]++;
        end
      end
    end else if (known && kind == EXPECT_BE) begin
      if (fields.cell_type != 0 || fields.tag != 0 ||
          fields.frame != (slot_index / slots) % COUNT_MODULUS ||
          fields.slot != slot_index % slots || data != cell_beat(header, 0, 1, 0)) begin
        eo_log::error(cycle, $sformatf("output %0d: free slot carries type %0d tag 0x%06h frame %0d slot %0d",
                                       port, fields.cell_type, fields.tag, fields.frame,
                                       fields.slot));
      end else begin
        receiving[port]        = 1;
        receiving_idle[port]   = 1;
        receiving_cell[port]   = '{default: 0};
        receiving_header[port] = header;
      end
    end

    // Credit field in every header
    if (!fields.flags[1] || fields.credit != sent_on_port[port] % COUNT_MODULUS) begin
      eo_log::error(cycle, $sformatf("output %0d: CV %0d credit %0d, %0d best-effort cells sent",
                                     port, fields.flags[1], fields.credit, sent_on_port[port]));
    end

    // Grant or refresh for this port as an input
    if (fields.flags[2] && fields.flags[0]) begin
      eo_log::error(cycle, $sformatf("input %0d: RV and GR in one header", port));
    end else if (fields.flags[2]) begin
      take_grant(cycle, port, fields, int'(fields.cell_type));
    end else if (fields.flags[0]) begin
      if ((pointer_known[port] && fields.port != refresh_pointer[port]) || fields.port >= ports ||
          fields.lead != 0) begin
        eo_log::error(cycle, $sformatf("input %0d: refresh for output %0d lead %0d, pointer at %0d",
                                       port, fields.port, fields.lead, refresh_pointer[port]));
      end else begin
        cards[port].refresh(cycle, fields.port, fields.count);
      end
      refresh_pointer[port] = (fields.port + 1) % ports;
      pointer_known[port]   = 1;
    end else begin
      if (fields.port != 0 || fields.count != 0 || fields.lead != 0) begin
        eo_log::error(cycle, $sformatf("input %0d: port %0d count %0d lead %0d without RV or GR",
                                       port, fields.port, fields.count, fields.lead));
      end
      refresh_pointer[port] = (refresh_pointer[port] + 1) % ports;
    end
  endfunction

  function void take_grant(int cycle, int input_port, header_fields_t fields, int cell_type);
    int           output_port;
    int           departure;
    int           in_flight;
    expect_kind_e kind;

    output_port    = int'(fields.port);
    departure = cycle + int'(fields.lead) * CYCLES_PER_SLOT + TARGET_LATENCY;
    if (output_port >= ports) begin
      eo_log::error(cycle, $sformatf("input %0d: grant to output %0d", input_port, output_port));
      return;
    end
    counters.grant_seen(cycle, input_port, output_port);
    if (tx_checker.kind_at(output_port, departure, kind) && kind != EXPECT_BE &&
        kind != EXPECT_ANY && kind != EXPECT_OFF) begin
      eo_log::error(cycle, $sformatf("input %0d: grant to output %0d, which is reserved in slot %0d",
                                     input_port, output_port, departure / CYCLES_PER_SLOT - 6));
    end
    // A slot whose cell cannot reach the pins before the epoch ends has no
    // best-effort slot in the stimulus
    if (departure - TARGET_LATENCY + WINDOW_LAST >= end_cycle) return;

    if (granted.exists(key(output_port, departure))) begin
      eo_log::error(cycle, $sformatf("output %0d granted twice for departure %0d", output_port,
                                     departure));
    end
    if (held_when(input_port, cycle - GRANT_TAKEN) || held_when(output_port, cycle - GRANT_TAKEN)) begin
      eo_log::error(cycle, $sformatf("grant from input %0d to output %0d decided while a port reset was held",
                                     input_port, output_port));
    end
    granted[key(output_port, departure)] = input_port;
    grants_to[output_port]++;

    // Credits in flight never exceed the pool
    in_flight = grants_to[output_port] - refunds[output_port] - cards[output_port].credits_reported;
    if (pool_checked[output_port] && in_flight > pool[output_port]) begin
      eo_log::error(cycle, $sformatf("output %0d: %0d cells granted beyond the credit returned, pool %0d",
                                     output_port, in_flight, pool[output_port]));
    end

    if (!cards[input_port].corrupts(cycle, cell_type)) begin
      cards[input_port].grant(cycle, output_port, int'(fields.count), int'(fields.lead));
    end
  endfunction

  // ==========================================================================
  // Quiet point and epoch end
  // ==========================================================================

  function void check_quiet(int cycle);
    if (!active || cycle != quiet) return;
    if (granted.num() != 0) begin
      eo_log::error(cycle, $sformatf("quiet point with %0d grants still due", granted.num()));
    end
    foreach (cards[p]) begin
      if (cards[p].backlog() != 0 || cards[p].grants.num() != 0) begin
        eo_log::error(cycle, $sformatf("quiet point: input %0d still holds %0d cells and %0d grants",
                                       p, cards[p].backlog(), cards[p].grants.num()));
      end
      if (cards[p].credits_reported != cards[p].egress_cells) begin
        eo_log::error(cycle, $sformatf("quiet point: egress %0d returned %0d of %0d credits",
                                       p, cards[p].credits_reported, cards[p].egress_cells));
      end
    end
  endfunction

  function void finish_epoch(int cycle);
    int lost_found;
    int lost_injected;
    int skipped;
    if (!active) return;
    for (int p = 0; p < ports; p++) settle(cycle - cycle % CYCLES_PER_SLOT, p);
    foreach (granted[slot]) begin
      if (int'(slot & 64'hFFFF_FFFF) < cycle && due.exists(slot)) begin
        eo_log::error(cycle, $sformatf("best-effort cell due in cycle %0d at output %0d never seen",
                                       int'(slot & 64'hFFFF_FFFF), int'(slot >> 32)));
      end
    end
    lost_found    = 0;
    lost_injected = 0;
    foreach (cards[p]) begin
      lost_found    += cards[p].lost_found;
      lost_injected += cards[p].lost_injected;
    end
    skipped = 0;
    foreach (cards[p]) skipped += cards[p].skipped;
    $display("best effort: %0d cells delivered, %0d grants refunded, %0d cells dropped by a port reset, %0d grants corrupted, %0d grants left unused, %0d re-requested, %0d grants hidden by a port going off",
             total_cells, total_refunds, held_drops, lost_injected, skipped, lost_found, hidden_total);
    foreach (measures[m]) begin
      real fill;
      fill = measures[m].capacity > 0 ? 100.0 * measured[m] / measures[m].capacity : 0.0;
      $display("%s: %0d best-effort cells in %0d free pairs, fill %0.2f %%", measures[m].label,
               measured[m], measures[m].capacity, fill);
      if (measures[m].capacity == 0 || fill < 95.0) begin
        eo_log::summary_error($sformatf("%s: fill %0.2f %% is below 95 %%", measures[m].label,
                                        fill));
      end
    end
  endfunction
endclass
