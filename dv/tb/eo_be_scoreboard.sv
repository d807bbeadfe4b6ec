// ----------------------------------------------------------------------------
// eo_be_scoreboard.sv : best-effort grants, cells and credits at the pins
// ----------------------------------------------------------------------------

class eo_be_scoreboard;
  localparam int COUNT_MODULUS = 1 << 16;
  localparam int RESYNC_CYCLES = 16 * CYCLES_PER_SLOT;
  localparam int GRANT_TAKEN   = 18;

  // The crossbar reads the ring entry of slot t in cycle T(t) + 34, where
  // RING_EMPTY rose before the last refund was covered
  localparam int RING_READ_CYCLE = 34;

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

  // Best-effort resets under traffic: effect cycle, cells sent on the port
  // before it, and the credit baseline the element takes after it
  int              reset_effect[];
  int              sent_before_reset[];
  bit              baseline_pending[];
  int              pool_short[];
  bit              credit_overflow[];
  int              overflow_slack[];

  // Cycles in which RING_EMPTY is clear, one span per slot granted, and the
  // register reads that depend on it
  window_t         ring_busy[$];
  window_t         status_reads[$];
  int unsigned     status_values[$];
  window_t         busy_claims[$];
  int              claim_lines[$];
  int              pool_reads;
  int              ring_reads_busy;
  int              ring_reads_empty;
  int              ring_reads_open;
  int              ring_reads_late;

  // Register map from the C header
  int unsigned     status_address;
  int unsigned     ring_empty_bit;
  int unsigned     credit_error_bit;
  int              pool_port[int unsigned];
  int              status_port[int unsigned];

  // Round-robin bound, per pair and slot of the frame: the last frame in
  // which the pair was requested there, and the frames in a row requested
  // and requested without a grant
  int              last_requested[];
  int              requested_run[];
  int              waiting_run[];
  int              pending[int][$];
  int              grant_slot[longint];
  int              unseen[];
  int              issued_to[];
  int              pair_grants[];
  bit              reset_seen[];
  bit              enables_on;
  int              enables_since;
  bit              schedulable[];
  int              schedulable_since[];
  int              pair_slots;
  int              bound_reached;
  int              longest_wait;
  int              longest_pair;
  int              longest_slot;

  function new(int port_count, int cell_beats, int frame_slots, eo_tx_checker monitor);
    ports      = port_count;
    beats      = cell_beats;
    slots      = frame_slots;
    tx_checker = monitor;
    cards      = new[ports];
    active     = 0;

    status_address   = header_constant("EO_STATUS");
    ring_empty_bit   = header_constant("EO_STATUS_RING_EMPTY_MASK");
    credit_error_bit = header_constant("EO_PORT_STATUS_CREDIT_ERROR_MASK");
    for (int p = 0; p < ports; p++) begin
      pool_port[register_address($sformatf("CREDIT_POOL.%0d", p))]   = p;
      status_port[register_address($sformatf("PORT_STATUS.%0d", p))] = p;
    end
  endfunction

  static function int unsigned register_address(string symbol);
    int unsigned address;
    string       problem;
    if (!header_address(symbol, address, problem)) eo_log::fatal(problem);
    return address;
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
    reset_effect      = new[ports];
    sent_before_reset = new[ports];
    baseline_pending  = new[ports];
    pool_short        = new[ports];
    credit_overflow   = new[ports];
    overflow_slack    = new[ports];
    ring_busy.delete();
    status_reads.delete();
    status_values.delete();
    busy_claims.delete();
    claim_lines.delete();
    pool_reads       = 0;
    ring_reads_busy  = 0;
    ring_reads_empty = 0;
    ring_reads_open  = 0;
    ring_reads_late  = 0;
    foreach (pool[p]) begin
      baseline_pending[p] = 0;
      pool_short[p]       = 0;
      credit_overflow[p]  = 0;
      overflow_slack[p]   = 0;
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
    start_bound();
  endfunction

  function void start_bound();
    last_requested    = new[ports * ports * slots];
    requested_run     = new[ports * ports * slots];
    waiting_run       = new[ports * ports * slots];
    unseen            = new[ports];
    issued_to         = new[ports];
    pair_grants       = new[ports * ports];
    reset_seen        = new[ports];
    schedulable       = new[ports];
    schedulable_since = new[ports];
    foreach (last_requested[k]) last_requested[k] = -2;
    foreach (unseen[p]) begin
      unseen[p]            = -1;
      issued_to[p]         = 0;
      reset_seen[p]        = 0;
      schedulable[p]       = 0;
      schedulable_since[p] = 0;
    end
    pending.delete();
    grant_slot.delete();
    enables_on    = 0;
    enables_since = 0;
    pair_slots    = 0;
    bound_reached = 0;
    longest_wait  = 0;
    longest_pair  = -1;
    longest_slot  = 0;
  endfunction

  function void best_effort_reset(int cycle, int port);
    cards[port].rebaseline_until = cycle + REBASELINE_CYCLES;
    reset_seen[port]             = 1;
  endfunction

  // A best-effort reset loads the pool less the grants in flight and forgives
  // the credit of every cell sent before it. The pool therefore ends short by
  // the cells sent between the reset and the credit baseline, or overflows by
  // the cells sent before the reset that the baseline misses.
  function void reset_taken(int effect, int port);
    if (!active) return;
    reset_seen[port]             = 1;
    reset_effect[port]           = effect;
    sent_before_reset[port]      = cards[port].egress_cells;
    baseline_pending[port]       = 1;
    cards[port].release_credits(effect - 1);
  endfunction

  function void find_baseline(int port);
    int step;
    foreach (cards[port].credit_log[h]) begin
      if (cards[port].credit_log[h].first + 4 < reset_effect[port]) continue;
      step = (cards[port].credit_log[h].last - sent_before_reset[port] % COUNT_MODULUS +
              COUNT_MODULUS) % COUNT_MODULUS;
      if (step >= COUNT_MODULUS / 2) begin
        pool_short[port]      = 0;
        credit_overflow[port] = 1;
        overflow_slack[port] += COUNT_MODULUS - step;
      end else begin
        pool_short[port] = step;
      end
      baseline_pending[port] = 0;
      return;
    end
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
        unseen[port]        = cycle;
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
    if (!active) return;
    foreach (baseline_pending[p]) begin
      if (baseline_pending[p]) find_baseline(p);
    end
    if (cycle % CYCLES_PER_SLOT != 0) return;
    departure = cycle + (counters.grant_lead + 6) * CYCLES_PER_SLOT;
    while (hidden_inputs.size() > 0) begin
      void'(hidden_inputs.pop_front());
      hidden_total++;
      hold_ring(departure, counters.grant_lead);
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
      unseen[port]        = cycle;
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
    issued_to[output_port]++;
    pair_grants[input_port * ports + output_port]++;
    grant_slot[key(input_port, cycle / CYCLES_PER_SLOT + int'(fields.lead))] = output_port;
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
    hold_ring(departure, int'(fields.lead));

    // Credits in flight never exceed the pool
    in_flight = grants_to[output_port] - refunds[output_port] - cards[output_port].credits_reported;
    if (pool_checked[output_port] && in_flight > pool[output_port] + overflow_slack[output_port]) begin
      eo_log::error(cycle, $sformatf("output %0d: %0d cells granted beyond the credit returned, pool %0d",
                                     output_port, in_flight, pool[output_port]));
    end

    if (!cards[input_port].corrupts(cycle, cell_type)) begin
      cards[input_port].grant(cycle, output_port, int'(fields.count), int'(fields.lead));
    end
  endfunction

  // RING_EMPTY is clear from c(t) + 2 to T(t) + 48 of a slot t with a
  // requested pair, and such a slot always grants. T(t) + 48 is the departure
  // at the output, and c(t) + 2 lies 8 x G + 64 cycles before it.
  function void hold_ring(int departure, int lead);
    window_t span;
    span.first = departure - CYCLES_PER_SLOT * lead - 64;
    span.last  = departure;
    if (ring_busy.size() > 0 && ring_busy[$].last == departure) return;
    ring_busy.push_back(span);
  endfunction

  // ==========================================================================
  // Round-robin bound
  // ==========================================================================
  // A pair counts as requested only where the pins and the bus show it, so a
  // starved pair can be missed but never one that the element does not see
  // as requested. The scoreboard may count up to two refunds of an output
  // before the element takes them.

  localparam int REFUND_SLACK  = 2;
  localparam int ENABLE_MARGIN = 2;

  // After the tracker has taken every update used for slot t, which is at
  // close of the slot start X = T(t - G - 1), the scheduler takes row t in
  // c(t) = X - 10 and its credit headers at the pins by X - 16
  localparam int ROW_TAKEN     = 10;
  localparam int CREDIT_TAKEN  = 16;

  function void track_enables(int cycle);
    bit on;
    on = (counters.ctrl & counters.ctrl_enable) != 0 && (counters.ctrl & counters.ctrl_be_enable) != 0;
    if (on != enables_on) enables_since = cycle;
    enables_on = on;
    for (int p = 0; p < ports; p++) begin
      bit ready;
      ready = counters.schedulable(p);
      if (ready != schedulable[p]) schedulable_since[p] = cycle;
      schedulable[p] = ready;
    end
  endfunction

  // A port that comes out of reset or is enabled again may take several
  // slots to regain SYNC, and the element ignores its credit counts until then
  function bit steady(int port, int row_cycle);
    return schedulable[port] && schedulable_since[port] <= row_cycle - RESYNC_CYCLES &&
           !reset_seen[port];
  endfunction

  // Credits of the last good header that the element has taken by then,
  // unwrapped against the cells received. A faulty count reads low.
  function int credits_taken(int port, int last_pin);
    int value;
    value = -1;
    foreach (cards[port].credit_log[h]) begin
      if (cards[port].credit_log[h].first <= last_pin) value = cards[port].credit_log[h].last;
    end
    if (value < 0) return 0;
    return cards[port].egress_cells -
           (cards[port].egress_cells - value % COUNT_MODULUS + COUNT_MODULUS) % COUNT_MODULUS;
  endfunction

  function int pool_left(int port, int cycle);
    return pool[port] - issued_to[port] - hidden_total - hidden_inputs.size() + refunds[port] -
           REFUND_SLACK + credits_taken(port, cycle - CREDIT_TAKEN);
  endfunction

  function void step_bound(int cycle);
    int slot;
    if (!active) return;
    track_enables(cycle);
    if (cycle % CYCLES_PER_SLOT != 0) return;
    slot = cycle / CYCLES_PER_SLOT + counters.grant_lead;
    resolve(slot, cycle);
    for (int p = 0; p < ports; p++) grant_slot.delete(key(p, slot));
    requested_in(slot + 1, cycle - ROW_TAKEN, cycle);
  endfunction

  function void requested_in(int slot, int row_cycle, int cycle);
    bit           free_output[];
    int           departure;
    expect_kind_e kind;

    if (!enables_on || enables_since > row_cycle - ENABLE_MARGIN) return;
    departure   = slot * CYCLES_PER_SLOT + TARGET_LATENCY;
    free_output = new[ports];
    foreach (free_output[j]) begin
      free_output[j] = tx_checker.kind_at(j, departure, kind) && kind == EXPECT_BE &&
                       steady(j, row_cycle) && !credit_overflow[j] && pool_left(j, cycle) > 0;
    end

    for (int i = 0; i < ports; i++) begin
      if (!cards[i].free_slot.exists(slot) || !steady(i, row_cycle) ||
          counters.requests.unknown[i]) begin
        continue;
      end
      for (int j = 0; j < ports; j++) begin
        int          index;
        int unsigned outstanding;
        if (!free_output[j]) continue;
        index = i * ports + j;
        if (counters.requests.waiting[index]) continue;
        outstanding = (counters.requests.req[index] - counters.requests.grant[index]) & 32'hFFFF;
        if (outstanding == 0 || outstanding >= 32'h8000 ||
            int'(outstanding) <= counters.requests.spread[index]) begin
          continue;
        end
        pending[slot].push_back(index);
      end
    end
  endfunction

  // A grant whose carrying header was not seen may have gone to the pair, so
  // its series starts again
  function void resolve(int slot, int cycle);
    int first;
    while (pending.first(first) != 0 && first <= slot) begin
      int frame;
      frame = first / slots;
      foreach (pending[first][k]) begin
        int index;
        int input_port;
        int output_port;
        int series;
        bit granted_here;
        bit continuing;
        index       = pending[first][k];
        input_port  = index / ports;
        output_port = index % ports;
        series      = index * slots + first % slots;
        if (first != slot || unseen[input_port] == cycle) begin
          last_requested[series] = -2;
          continue;
        end
        granted_here = grant_slot.exists(key(input_port, first)) &&
                       grant_slot[key(input_port, first)] == output_port;
        continuing   = last_requested[series] == frame - 1;
        requested_run[series]  = continuing ? requested_run[series] + 1 : 1;
        waiting_run[series]    = granted_here ? 0 : continuing ? waiting_run[series] + 1 : 1;
        last_requested[series] = frame;
        pair_slots++;
        if (requested_run[series] == ports) bound_reached++;
        if (waiting_run[series] > longest_wait) begin
          longest_wait = waiting_run[series];
          longest_pair = index;
          longest_slot = first % slots;
        end
        if (waiting_run[series] == ports) begin
          eo_log::error(cycle, $sformatf("pair (%0d,%0d) requested in slot %0d of %0d consecutive frames, %0d to %0d, without a grant (%0d grants to the pair in the epoch)",
                                         input_port, output_port, first % slots, ports,
                                         frame - ports + 1, frame,
                                         pair_grants[index]));
        end
      end
      pending.delete(first);
    end
  endfunction

  function void report_bound();
    int fewest;
    int most;
    int fewest_pair;
    int most_pair;
    bit requested_pair[];
    fewest      = -1;
    most        = -1;
    fewest_pair = 0;
    most_pair   = 0;
    requested_pair = new[ports * ports];
    foreach (last_requested[series]) begin
      if (last_requested[series] >= 0) requested_pair[series / slots] = 1;
    end
    foreach (requested_pair[index]) begin
      if (!requested_pair[index]) continue;
      if (fewest < 0 || pair_grants[index] < fewest) begin
        fewest      = pair_grants[index];
        fewest_pair = index;
      end
      if (pair_grants[index] > most) begin
        most      = pair_grants[index];
        most_pair = index;
      end
    end
    $display("round robin: %0d pair slots requested, %0d series of %0d frames requested in one slot, longest wait %0d frames",
             pair_slots, bound_reached, ports, longest_wait);
    if (longest_pair >= 0) begin
      $display("round robin: longest wait by pair (%0d,%0d) in slot %0d", longest_pair / ports,
               longest_pair % ports, longest_slot);
    end
    if (fewest >= 0) begin
      $display("round robin: grants per requested pair from %0d (pair (%0d,%0d)) to %0d (pair (%0d,%0d))",
               fewest, fewest_pair / ports, fewest_pair % ports, most, most_pair / ports,
               most_pair % ports);
    end
  endfunction

  // ==========================================================================
  // Register reads that depend on the grants
  // ==========================================================================

  function void access_done(int setup, int complete, bit write, int unsigned address,
                            int unsigned rdata, bit error, int line, bit claim);
    if (!active) return;
    if (claim) begin
      busy_claims.push_back('{first: setup, last: complete});
      claim_lines.push_back(line);
    end
    if (write || error) return;
    if (address == status_address) begin
      status_reads.push_back('{first: setup, last: complete});
      status_values.push_back(rdata);
    end else if (quiet >= 0 && setup >= quiet && pool_port.exists(address)) begin
      int port;
      port = pool_port[address];
      pool_reads++;
      if (baseline_pending[port]) begin
        eo_log::error(complete, $sformatf("port %0d: no credit baseline after the best-effort reset",
                                          port));
      end else if (rdata != pool[port] - pool_short[port]) begin
        eo_log::error(complete, $sformatf("port %0d: CREDIT_POOL %0d after the quiet point, expected %0d (CREDIT_INIT %0d less %0d cells sent between the best-effort reset and the credit baseline)",
                                          port, rdata, pool[port] - pool_short[port], pool[port],
                                          pool_short[port]));
      end
    end else if (quiet >= 0 && setup >= quiet && status_port.exists(address)) begin
      int port;
      port = status_port[address];
      if (((rdata & credit_error_bit) != 0) != credit_overflow[port]) begin
        eo_log::error(complete, $sformatf("port %0d: CREDIT_ERROR %0d after the quiet point, expected %0d",
                                          port, (rdata & credit_error_bit) != 0,
                                          credit_overflow[port]));
      end
    end
  endfunction

  // 1 when RING_EMPTY is clear in every cycle of the span, 0 when it is set in
  // every cycle, -1 otherwise
  function int ring_state(window_t span);
    bit covered;
    int cycle;
    covered = 0;
    cycle   = span.first;
    foreach (ring_busy[b]) begin
      if (ring_busy[b].last < span.first || ring_busy[b].first > span.last) continue;
      covered = 1;
      if (ring_busy[b].first <= cycle && ring_busy[b].last >= cycle) cycle = ring_busy[b].last + 1;
    end
    if (!covered) return 0;
    return cycle > span.last ? 1 : -1;
  endfunction

  function void check_ring();
    foreach (status_reads[r]) begin
      int  state;
      bit  empty;
      state = ring_state(status_reads[r]);
      empty = (status_values[r] & ring_empty_bit) != 0;
      if (state < 0) begin
        ring_reads_open++;
        continue;
      end
      if (state == 1) begin
        window_t after;
        ring_reads_busy++;
        after.first = status_reads[r].first + TARGET_LATENCY - RING_READ_CYCLE;
        after.last  = after.first;
        if (ring_state(after) != 1) ring_reads_late++;
      end else begin
        ring_reads_empty++;
      end
      if (empty != (state == 0)) begin
        eo_log::error(status_reads[r].last, $sformatf("STATUS read in cycles %0d to %0d: RING_EMPTY %0d, expected %0d",
                                                      status_reads[r].first, status_reads[r].last,
                                                      empty, state == 0));
      end
    end
    foreach (busy_claims[c]) begin
      if (ring_state(busy_claims[c]) != 1) begin
        eo_log::error(busy_claims[c].last, $sformatf("stim line %0d: the case needs a grant in the ring during cycles %0d to %0d, and no slot granted holds it",
                                                     claim_lines[c], busy_claims[c].first,
                                                     busy_claims[c].last));
      end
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
    check_ring();
    report_bound();
    $display("ring: %0d STATUS reads with the ring busy (%0d of them after the crossbar read of the last slot granted), %0d with it empty, %0d across an edge, %0d claims of a busy ring, %0d pool reads after the quiet point",
             ring_reads_busy, ring_reads_late, ring_reads_empty, ring_reads_open, busy_claims.size(),
             pool_reads);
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
