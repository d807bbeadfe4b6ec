// ----------------------------------------------------------------------------
// eo_be_line_card.sv : line card with output queues and egress credits
// ----------------------------------------------------------------------------

class eo_be_line_card extends eo_line_card;
  localparam int COUNT_MODULUS = 1 << 16;
  localparam int REQUEST_LIMIT = 32767;
  localparam int LEAD_MIN      = 2;
  localparam int LEAD_MAX      = 57;

  // Faulty counts sent on purpose: a step back of the request or credit
  // count, and a request count that leads the grant count by 2^15 or more
  localparam int FAULT_STEP    = 1000;
  localparam int FAULT_LEAD    = 40000;
  localparam int CREDIT_LOG_DEPTH = 16;

  int          ports;
  int          slots;
  bit          enabled;

  // Output queues and request counts, per output
  int          queued[];
  int          requested[];
  int          grants_seen[];
  bit          synchronised[];
  int          next_report;
  be_queue_t   arrivals[$];

  // Grants held for stamped slots, and the slots this input may send in
  int          grants[int];
  bit          free_slot[int];
  int unsigned next_tag;

  // Egress side: best-effort cells taken from the element's transmit port
  int          egress_cells;
  // verilator lint_off UNUSEDSIGNAL
  int          credits_reported;
  // verilator lint_on UNUSEDSIGNAL

  // Fault injection
  window_t     tx_error;
  bit          tx_error_armed;
  window_t     overrun;
  int          rebaseline_until;
  window_t     credit_holds[$];
  window_t     skip;
  int          skip_left;
  be_fault_t   faults[$];

  // Statistics
  int          cells_sent;
  int          lost_found;
  int          lost_injected;
  int          skipped;
  int          faults_sent;

  // Completed sends, taken by the scoreboard
  be_departure_t sent[$];

  // Recent good headers, pin cycle and credit count, for the credit baseline
  // that the element takes after a best-effort reset
  window_t     credit_log[$];

  function new(int port_index, int cell_beats, int port_count, int frame_slots);
    super.new(port_index, cell_beats);
    ports   = port_count;
    slots   = frame_slots;
    enabled = 0;
    reset_state();
  endfunction

  function void reset_state();
    queued       = new[ports];
    requested    = new[ports];
    grants_seen  = new[ports];
    synchronised = new[ports];
    foreach (queued[j]) begin
      queued[j]       = 0;
      requested[j]    = 0;
      grants_seen[j]  = 0;
      synchronised[j] = 0;
    end
    next_report    = 0;
    arrivals.delete();
    grants.delete();
    free_slot.delete();
    sent.delete();
    credit_log.delete();
    next_tag       = 1;
    egress_cells     = 0;
    credits_reported = 0;
    tx_error       = '{first: -1, last: -1};
    tx_error_armed = 0;
    overrun        = '{first: -1, last: -1};
    rebaseline_until = -1;
    credit_holds.delete();
    skip           = '{first: -1, last: -1};
    skip_left      = 0;
    faults.delete();
    cells_sent     = 0;
    lost_found     = 0;
    lost_injected  = 0;
    skipped        = 0;
    faults_sent    = 0;
  endfunction

  // ==========================================================================
  // Epoch setup
  // ==========================================================================

  function void add_slot(int cycle, int frame, int slot, string error_kind, int line);
    burst_t         burst;
    header_fields_t fields;
    fields             = '{default: 0};
    fields.frame       = frame;
    fields.slot        = slot;
    burst.start        = cycle + delay;
    burst.beats        = beats;
    burst.length       = beats;
    burst.gap_beat     = -1;
    burst.junk         = 0;
    burst.best_effort  = 1;
    burst.bad_crc      = error_kind == "crc";
    burst.slot_index   = frame * slots + slot % slots;
    burst.seed         = payload_seed(port, frame, slot, 0);
    burst.header       = pack_header(fields);
    burst.line         = line;
    if (error_kind != "none" && error_kind != "crc") begin
      eo_log::fatal($sformatf("stim line %0d: best-effort slot takes none or crc", line));
    end
    free_slot[burst.slot_index] = 1;
    insert(burst);
  endfunction

  function void add_queue(be_queue_t entry);
    arrivals.push_back(entry);
  endfunction

  // ==========================================================================
  // Transmit headers seen by this card
  // ==========================================================================

  // Grant counts are kept unwrapped, so the request limit compares like with
  // like after the 16-bit count wraps. A step of 2^15 or more is a step back.
  function int count_step(int count, int output_port);
    return (count - grants_seen[output_port] % COUNT_MODULUS + COUNT_MODULUS) % COUNT_MODULUS;
  endfunction

  function void grant(int cycle, int output_port, int count, int lead);
    int slot_index;
    int step;

    step = count_step(count, output_port);
    if (!synchronised[output_port]) begin
      requested[output_port] += step - 1;
      grants_seen[output_port] += step;
      synchronised[output_port] = 1;
      step = 0;
    end else if (step == 0 && cycle <= rebaseline_until) begin
      // A grant in the window of a best-effort reset leaves the count as it is
    end else if (step == 0 || step > REQUEST_LIMIT) begin
      eo_log::error(cycle, $sformatf("input %0d: grant count %0d for output %0d after %0d",
                                     port, count, output_port, grants_seen[output_port]));
    end else if (step > 1) begin
      requested[output_port] += step - 1;
      lost_found += step - 1;
    end
    if (step <= REQUEST_LIMIT) grants_seen[output_port] += step;

    if (lead < LEAD_MIN || lead > LEAD_MAX) begin
      eo_log::error(cycle, $sformatf("input %0d: grant with lead %0d", port, lead));
      return;
    end
    slot_index = cycle / CYCLES_PER_SLOT + lead;
    if (!free_slot.exists(slot_index)) begin
      eo_log::error(cycle, $sformatf("input %0d: grant to output %0d for slot %0d, in which the input is reserved or the slot is a control slot",
                                     port, output_port, slot_index));
    end else if (grants.exists(slot_index)) begin
      eo_log::error(cycle, $sformatf("input %0d: second grant for slot %0d", port, slot_index));
    end else if (skip_left > 0 && cycle >= skip.first) begin
      // The slot goes out idle and the cell is requested again
      skip_left--;
      skipped++;
      requested[output_port]++;
    end else begin
      grants[slot_index] = output_port;
    end
  endfunction

  function void hold_credits(int first);
    credit_holds.push_back('{first: first, last: -1});
  endfunction

  function void release_credits(int last);
    foreach (credit_holds[h]) begin
      if (credit_holds[h].last < 0) begin
        credit_holds[h].last = last;
        return;
      end
    end
  endfunction

  function void arm_skip(window_t window);
    skip      = window;
    skip_left = window.last;
  endfunction

  function void add_fault(be_fault_t fault);
    faults.push_back(fault);
  endfunction

  function void refresh(int cycle, int output_port, int count);
    int step;
    step = count_step(count, output_port);
    if (!synchronised[output_port]) begin
      requested[output_port] += step;
      synchronised[output_port] = 1;
    end else if (step > REQUEST_LIMIT) begin
      eo_log::error(cycle, $sformatf("input %0d: refresh %0d for output %0d steps back from %0d",
                                     port, count, output_port, grants_seen[output_port]));
      return;
    end else if (step > 0) begin
      requested[output_port] += step;
      lost_found += step;
    end
    grants_seen[output_port] += step;
  endfunction

  function void arm_tx_error(window_t window);
    tx_error       = window;
    tx_error_armed = 1;
  endfunction

  // The first grant-carrying cell from the cycle on, other than a best-effort
  // cell, is taken as corrupted. A best-effort cell is spared because its
  // credit would never come back.
  function bit corrupts(int cycle, int cell_type);
    if (!tx_error_armed || cycle < tx_error.first || cell_type == 2) return 0;
    tx_error_armed = 0;
    lost_injected++;
    return 1;
  endfunction

  // ==========================================================================
  // Header of each cell sent
  // ==========================================================================

  function int report_count(int output_port, int cycle);
    int limit;
    limit = grants_seen[output_port] + REQUEST_LIMIT;
    if (!synchronised[output_port]) limit = REQUEST_LIMIT;
    if (cycle >= overrun.first && cycle <= overrun.last) limit = requested[output_port];
    return (requested[output_port] < limit ? requested[output_port] : limit) % COUNT_MODULUS;
  endfunction

  virtual function void prepare(int cycle);
    header_fields_t fields;
    int             output_port;

    if (!enabled) return;
    while (arrivals.size() > 0 && arrivals[0].cycle <= cycle) begin
      queued[arrivals[0].output_port]    += arrivals[0].count;
      requested[arrivals[0].output_port] += arrivals[0].count;
      void'(arrivals.pop_front());
    end

    unpack_header(current.header, fields);

    // A slot sent with a bad CRC would lose its cell, so its grant is skipped
    // and requested again like a lost one
    if (current.best_effort && current.bad_crc && grants.exists(current.slot_index)) begin
      requested[grants[current.slot_index]]++;
      lost_found++;
      grants.delete(current.slot_index);
    end

    // Granted slot carries a best-effort cell
    if (current.best_effort && grants.exists(current.slot_index)) begin
      be_departure_t departure;
      output_port = grants[current.slot_index];
      grants.delete(current.slot_index);
      if (queued[output_port] == 0) begin
        eo_log::error(cycle, $sformatf("input %0d: grant for output %0d with no cell queued",
                                       port, output_port));
      end else begin
        queued[output_port]--;
      end
      fields.cell_type       = 2;
      fields.tag             = (output_port << 19) | (next_tag & 32'h7FFFF);
      next_tag++;
      current.seed           = payload_seed(port, fields.frame, fields.slot, fields.tag);
      departure.output_port       = output_port;
      departure.cycle        = current.slot_index * CYCLES_PER_SLOT + TARGET_LATENCY;
      departure.source_port  = port;
      departure.source_frame = fields.frame;
      departure.source_slot  = fields.slot;
      departure.tag          = fields.tag;
      departure.seed         = current.seed;
      sent.push_back(departure);
      cells_sent++;
    end

    // Requests go round the outputs, credits in every header
    output_port         = next_report;
    next_report    = (next_report + 1) % ports;
    fields.flags   = 32'b0110;
    fields.port    = output_port;
    fields.count   = report_count(output_port, cycle);
    fields.credit  = egress_cells % COUNT_MODULUS;
    fields.lead    = 0;
    if (!current.bad_crc && faults.size() > 0 && faults[0].cycle <= cycle) begin
      be_fault_t fault;
      fault = faults.pop_front();
      faults_sent++;
      if (fault.kind == FAULT_KIND_BACK || fault.kind == FAULT_KIND_BOTH) begin
        fields.count = (fields.count + COUNT_MODULUS - FAULT_STEP) % COUNT_MODULUS;
      end
      if (fault.kind == FAULT_KIND_LEAD) begin
        fields.count = (grants_seen[output_port] + FAULT_LEAD) % COUNT_MODULUS;
      end
      if (fault.kind == FAULT_KIND_CREDIT || fault.kind == FAULT_KIND_BOTH) begin
        fields.credit = (egress_cells + COUNT_MODULUS - FAULT_STEP) % COUNT_MODULUS;
      end
    end
    // Credits are held back from just before a best-effort reset until it has
    // taken effect, so the first count after it covers every cell sent before
    foreach (credit_holds[h]) begin
      if (cycle >= credit_holds[h].first &&
          (credit_holds[h].last < 0 || cycle <= credit_holds[h].last)) begin
        fields.flags[1] = 0;
      end
    end
    current.header = pack_header(fields);
    if (current.bad_crc) current.header[15:0] = ~current.header[15:0];
    else if (fields.flags[1]) begin
      if (fields.credit == egress_cells % COUNT_MODULUS) credits_reported = egress_cells;
      credit_log.push_back('{first: cycle, last: int'(fields.credit)});
      if (credit_log.size() > CREDIT_LOG_DEPTH) void'(credit_log.pop_front());
    end
  endfunction

  // ==========================================================================
  // Epoch end
  // ==========================================================================

  function int backlog();
    int total;
    total = 0;
    foreach (queued[j]) total += queued[j];
    foreach (arrivals[a]) total += arrivals[a].count;
    return total;
  endfunction
endclass
