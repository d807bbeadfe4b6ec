// ----------------------------------------------------------------------------
// eo_counter_monitor.sv : event counts at the pins against counter reads
// ----------------------------------------------------------------------------

// Counter indices and beats are used in part only
// verilator lint_off UNUSEDSIGNAL
class eo_counter_monitor;

  // ==========================================================================
  // Counters and count cycles
  // ==========================================================================

  typedef enum int {
    RX_GOOD,
    RX_CRC_ERROR,
    RX_DROP,
    DELINEATION_LOSS,
    TX_DATA,
    TX_IDLE,
    MISSING,
    UNUSED_GRANT,
    REQUEST_ERROR,
    COUNTER_KINDS
  } counter_e;

  typedef enum int {
    CLASS_RX,
    CLASS_TX,
    CLASS_MISSING,
    CLASS_GRANT,
    CLASS_REQUEST,
    CLASSES
  } latency_class_e;

  // Count cycle of an event, from its cycle at the pins. Receive events take
  // the cycle of the header beat or of the missing beat of a gap, transmit
  // events and MISSING the first cycle of the departure slot.
  static int COUNT_EARLY[CLASSES] = '{2, 0, -5, -8, 0};
  static int COUNT_LATE[CLASSES]  = '{2, 0, -5, 40, 64};

  // The count cycles of UNUSED_GRANT and REQUEST_ERROR are not specified.
  // An unused grant is placed at the first cycle of its departure slot at
  // the output, between its two refund cycles T(t) + 43 and T(d), and a
  // request error at beat 0 of its header at the receive pins. Each may be
  // counted anywhere in the window above, and a read near one gives a range.

  // A read that completes in cycle c returns the events counted in cycle
  // c - READ_DELAY or earlier
  static int READ_DELAY = 3;

  typedef struct {
    int cycle;
    bit certain;
  } event_t;

  typedef struct {
    int          port;
    int          counter;
    int          complete;
    int unsigned value;
    int          cleared;
    int          line;
  } read_t;

  // Switch of the calendar seen on the bus, boundary as a position
  typedef struct {
    int boundary;
    int entries[];
  } switch_t;

  int      ports;
  int      beats;
  int      slots;
  int      control;
  int      positions;
  bit      diagnose;

  // Register map from the C header
  int unsigned ctrl_address;
  int unsigned frame_load_address;
  int unsigned switch_frame_address;
  int unsigned switch_ctrl_address;
  int unsigned cal_access_address;
  int unsigned engine_ctrl_address;
  int          cal_data_word[int unsigned];
  int          port_ctrl_port[int unsigned];
  int          counter_at[int unsigned];
  int unsigned ctrl_enable;
  int unsigned ctrl_be_enable;
  int unsigned rx_enable;
  int unsigned tx_enable;
  int unsigned port_reset;
  int unsigned frame_mask;
  int unsigned arm_bit;
  int unsigned disarm_bit;
  int unsigned row_mask;
  int unsigned write_bit;
  int unsigned start_bit;
  int unsigned reserved_bit;
  int unsigned select_mask;
  int unsigned be_reset_bit;
  int unsigned grant_lead_address;
  int unsigned grant_lead_mask;

  // Register state as written, applied in the cycle after completion
  int unsigned ctrl;
  int unsigned port_ctrl[];
  int          frame_offset;
  int unsigned switch_frame;
  bit          be_enabled;
  int          pending_cycle;
  int unsigned pending_ctrl;
  int unsigned pending_port_ctrl[];
  int          pending_frame;
  int          grant_lead;
  int          schedulable_until[];
  bit          grants_tracked;
  eo_request_tracker requests;
  tally_t      tallies[$];

  // Calendar mirror, -1 where the content is unknown
  int          cal_data[];
  int          banks[2][];
  int          shadow;
  switch_t     switches[$];

  // Receive side of every port
  int          rx_state[];
  int          since[];
  int          good_run[];
  int          bad_run[];
  bit          entry_valid[][4];
  int          entry_stamp[][4];
  bit          tracking[];
  int          track_next[];
  int          track_last[];
  int          track_entry[];
  bit          rx_lost[];
  int          rx_unknown_from[];
  int          release_cycle[];
  int          last_header[];

  // Events, reads and clears of the running epoch
  event_t      events[][COUNTER_KINDS][$];
  int          last_clear[][COUNTER_KINDS];
  read_t       reads[$];

  // Totals over every epoch
  int          reads_checked;
  int          reads_unchecked;
  int          first_cycle_headers;
  int          delay_low[CLASSES];
  int          delay_high[CLASSES];
  bit          delay_seen[CLASSES];
  int          count_low[CLASSES];
  int          count_high[CLASSES];
  bit          count_seen[CLASSES];
  int          best_effort_reads;
  int          best_effort_exact;
  int          tallies_checked;

  localparam int XBAR_DELAY_SLOTS = 6;
  localparam int HUNT    = 0;
  localparam int PRESYNC = 1;
  localparam int SYNC    = 2;
  localparam int NEVER   = -(1 << 30);

  function new(int port_count, int cell_beats, int frame_slots, int control_period,
               bit diagnostics);
    string names[COUNTER_KINDS];
    ports     = port_count;
    beats     = cell_beats;
    slots     = frame_slots;
    control   = control_period;
    positions = 65536 * frame_slots;
    diagnose  = diagnostics;
    names     = '{"RX_GOOD", "RX_CRC_ERROR", "RX_DROP", "DELINEATION_LOSS", "TX_DATA", "TX_IDLE",
                  "MISSING", "UNUSED_GRANT", "REQUEST_ERROR"};

    ctrl_address         = header_constant("EO_CTRL");
    frame_load_address   = header_constant("EO_FRAME_LOAD");
    switch_frame_address = header_constant("EO_SWITCH_FRAME");
    switch_ctrl_address  = header_constant("EO_SWITCH_CTRL");
    cal_access_address   = header_constant("EO_CAL_ACCESS");
    engine_ctrl_address  = header_constant("EO_ENGINE_CTRL");
    ctrl_enable          = header_constant("EO_CTRL_ENABLE_MASK");
    ctrl_be_enable       = header_constant("EO_CTRL_BE_ENABLE_MASK");
    rx_enable            = header_constant("EO_PORT_CTRL_RX_EN_MASK");
    tx_enable            = header_constant("EO_PORT_CTRL_TX_EN_MASK");
    port_reset           = header_constant("EO_PORT_CTRL_PORT_RESET_MASK");
    frame_mask           = header_constant("EO_FRAME_LOAD_FRAME_MASK");
    arm_bit              = header_constant("EO_SWITCH_CTRL_ARM_MASK");
    disarm_bit           = header_constant("EO_SWITCH_CTRL_DISARM_MASK");
    row_mask             = header_constant("EO_CAL_ACCESS_ROW_MASK");
    write_bit            = header_constant("EO_CAL_ACCESS_WRITE_MASK");
    start_bit            = header_constant("EO_ENGINE_CTRL_START_MASK");
    reserved_bit         = header_constant("EO_CAL_BYTE_RESERVED_MASK");
    select_mask          = header_constant("EO_CAL_BYTE_SELECT_MASK");
    be_reset_bit         = header_constant("EO_PORT_CTRL_BE_RESET_MASK");
    grant_lead_address   = header_constant("EO_GRANT_LEAD");
    grant_lead_mask      = header_constant("EO_GRANT_LEAD_G_MASK");
    if (header_constant("EO_NUM_COUNTERS") != COUNTER_KINDS) begin
      eo_log::fatal("register header counts a different number of counters");
    end

    for (int word = 0; word < (port_count + 3) / 4; word++) begin
      cal_data_word[address_of($sformatf("CAL_DATA.%0d", word))] = word;
    end
    for (int p = 0; p < port_count; p++) begin
      port_ctrl_port[address_of($sformatf("PORT_CTRL.%0d", p))] = p;
      for (int k = 0; k < COUNTER_KINDS; k++) begin
        counter_at[address_of($sformatf("COUNTER.%0d.%s", p, names[k]))] = p * COUNTER_KINDS + k;
      end
    end

    port_ctrl         = new[ports];
    pending_port_ctrl = new[ports];
    cal_data          = new[ports];
    banks[0]          = new[slots * ports];
    banks[1]          = new[slots * ports];
    rx_state          = new[ports];
    since             = new[ports];
    good_run          = new[ports];
    bad_run           = new[ports];
    entry_valid       = new[ports];
    entry_stamp       = new[ports];
    tracking          = new[ports];
    track_next        = new[ports];
    track_last        = new[ports];
    track_entry       = new[ports];
    rx_lost           = new[ports];
    rx_unknown_from   = new[ports];
    release_cycle     = new[ports];
    last_header       = new[ports];
    events            = new[ports];
    last_clear        = new[ports];
    schedulable_until = new[ports];
    requests          = new(ports);

    reads_checked       = 0;
    reads_unchecked     = 0;
    best_effort_reads   = 0;
    best_effort_exact   = 0;
    tallies_checked     = 0;
    first_cycle_headers = 0;
    foreach (delay_seen[k]) delay_seen[k] = 0;
    foreach (count_seen[k]) count_seen[k] = 0;
  endfunction

  function int unsigned address_of(string symbol);
    int unsigned address;
    string       problem;
    if (!header_address(symbol, address, problem)) eo_log::fatal(problem);
    return address;
  endfunction

  static function string counter_name(int counter);
    counter_e kind;
    kind = counter_e'(counter);
    return kind.name();
  endfunction

  static function latency_class_e class_of(int counter);
    case (counter)
      RX_GOOD, RX_CRC_ERROR, RX_DROP, DELINEATION_LOSS: return CLASS_RX;
      TX_DATA, TX_IDLE:                                 return CLASS_TX;
      MISSING:                                          return CLASS_MISSING;
      UNUSED_GRANT:                                     return CLASS_GRANT;
      default:                                          return CLASS_REQUEST;
    endcase
  endfunction

  // ==========================================================================
  // Epochs
  // ==========================================================================

  function void start_epoch(bit closed_loop, tally_t epoch_tallies[$]);
    ctrl           = 0;
    frame_offset   = 0;
    switch_frame   = 0;
    be_enabled     = 0;
    grant_lead     = int'(header_constant("EO_GRANT_LEAD_RESET"));
    grants_tracked = closed_loop;
    tallies        = epoch_tallies;
    requests.start_epoch();
    pending_cycle = NEVER;
    shadow        = 0;
    switches.delete();
    reads.delete();
    foreach (banks[b, i]) banks[b][i] = -1;
    for (int p = 0; p < ports; p++) begin
      port_ctrl[p]      = 0;
      cal_data[p]       = 0;
      rx_state[p]       = HUNT;
      since[p]          = 0;
      good_run[p]       = 0;
      bad_run[p]        = 0;
      tracking[p]       = 0;
      rx_lost[p]        = 0;
      rx_unknown_from[p] = NEVER;
      release_cycle[p]  = NEVER;
      schedulable_until[p] = NEVER;
      for (int e = 0; e < 4; e++) entry_valid[p][e] = 0;
      for (int k = 0; k < COUNTER_KINDS; k++) begin
        events[p][k].delete();
        last_clear[p][k] = NEVER;
      end
    end
  endfunction

  function void add_event(int port, int counter, int cycle, bit certain);
    event_t item;
    item.cycle   = cycle;
    item.certain = certain;
    events[port][counter].push_back(item);
  endfunction

  // ==========================================================================
  // Register writes seen on the bus
  // ==========================================================================

  function bit rx_active(int port);
    return (ctrl & ctrl_enable) != 0 && (port_ctrl[port] & rx_enable) != 0 &&
           (port_ctrl[port] & port_reset) == 0;
  endfunction

  function bit tx_active(int port);
    return (ctrl & ctrl_enable) != 0 && (port_ctrl[port] & tx_enable) != 0 &&
           (port_ctrl[port] & port_reset) == 0;
  endfunction

  function bit schedulable(int port);
    return rx_active(port) && (port_ctrl[port] & tx_enable) != 0;
  endfunction

  function void apply_pending(int cycle);
    update_enables(cycle);
    for (int p = 0; p < ports; p++) begin
      if (schedulable(p)) schedulable_until[p] = cycle;
    end
  endfunction

  function void update_enables(int cycle);
    bit active_before[];
    if (pending_cycle != cycle) return;

    // CTRL.ENABLE gates every port, so take every state before the write
    active_before = new[ports];
    for (int p = 0; p < ports; p++) active_before[p] = rx_active(p);
    pending_cycle = NEVER;
    ctrl          = pending_ctrl;
    if ((ctrl & ctrl_be_enable) != 0) be_enabled = 1;
    if (pending_frame >= 0) begin
      frame_offset  = (pending_frame - cycle / (8 * slots)) & 32'hFFFF;
      pending_frame = -1;
    end
    for (int p = 0; p < ports; p++) begin
      bit was_reset;
      was_reset     = (port_ctrl[p] & port_reset) != 0;
      port_ctrl[p]  = pending_port_ctrl[p];

      // Reset clears delineation and tags. A port disabled after traffic
      // keeps a state that the specification does not give, so its events
      // are unknown once it is active again without a reset in between.
      if ((port_ctrl[p] & port_reset) == 0 && was_reset) release_cycle[p] = cycle;
      if (diagnose && (port_ctrl[p] & port_reset) != 0 && !was_reset) begin
        $display("TRACE cycle %0d: port %0d in reset, last header beat in SYNC %0d", cycle, p,
                 last_header[p]);
      end
      if ((port_ctrl[p] & port_reset) != 0 && !was_reset) begin
        rx_state[p] = HUNT;
        tracking[p] = 0;
        rx_lost[p]  = 0;
        for (int e = 0; e < 4; e++) entry_valid[p][e] = 0;
      end else if (active_before[p] && !rx_active(p) && (port_ctrl[p] & port_reset) == 0) begin
        tracking[p] = 0;
        rx_lost[p]  = 1;
      end else if (!active_before[p] && rx_active(p) && rx_lost[p] &&
                   rx_unknown_from[p] == NEVER) begin
        rx_unknown_from[p] = cycle;
      end
    end
  endfunction

  function void observe_access(int cycle, bit write, int unsigned address, int unsigned wdata,
                               int unsigned rdata, bit error, int line);
    if (error) return;

    // Counter reads and clears
    if (counter_at.exists(address)) begin
      int port;
      int counter;
      port    = counter_at[address] / COUNTER_KINDS;
      counter = counter_at[address] % COUNTER_KINDS;
      if (write) begin
        last_clear[port][counter] = cycle + 1;
      end else begin
        read_t item;
        item.port     = port;
        item.counter  = counter;
        item.complete = cycle;
        item.value    = rdata;
        item.cleared  = last_clear[port][counter];
        item.line     = line;
        reads.push_back(item);
      end
      return;
    end

    // Calendar data words, learnt from reads as well
    if (cal_data_word.exists(address)) begin
      int unsigned value;
      value = write ? wdata : rdata;
      for (int b = 0; b < 4; b++) begin
        int output_port;
        output_port = 4 * cal_data_word[address] + b;
        if (output_port < ports) cal_data[output_port] = (value >> (8 * b)) & (reserved_bit | select_mask);
      end
      return;
    end
    if (!write) return;

    // Enables, applied in the cycle after completion
    if (address == ctrl_address || port_ctrl_port.exists(address) ||
        address == frame_load_address) begin
      if (pending_cycle == NEVER) begin
        pending_ctrl      = ctrl;
        pending_port_ctrl = port_ctrl;
        pending_frame     = -1;
      end
      pending_cycle = cycle + 1;
      if (address == ctrl_address) pending_ctrl = wdata;
      else if (address == frame_load_address) pending_frame = int'(wdata & frame_mask);
      else begin
        pending_port_ctrl[port_ctrl_port[address]] = wdata & ~be_reset_bit;
        if ((wdata & be_reset_bit) != 0) requests.best_effort_reset(cycle + 1, port_ctrl_port[address]);
      end
      return;
    end

    if (address == grant_lead_address) begin
      grant_lead = int'(wdata & grant_lead_mask);
      return;
    end

    if (address == switch_frame_address) begin
      switch_frame = wdata & 32'hFFFF;
    end else if (address == cal_access_address) begin
      int row;
      row = int'(wdata & row_mask);
      if ((wdata & write_bit) != 0) begin
        for (int p = 0; p < ports; p++) banks[shadow][row * ports + p] = cal_data[p];
      end else begin
        foreach (cal_data[p]) cal_data[p] = -1;
      end
    end else if (address == switch_ctrl_address && wdata == arm_bit) begin
      switch_t item;
      item.boundary = ((switch_frame + 1) % 65536) * slots;
      item.entries  = banks[shadow];
      switches.push_back(item);
      shadow = 1 - shadow;
    end else if (address == switch_ctrl_address && wdata == disarm_bit) begin
      void'(switches.pop_back());
      shadow = 1 - shadow;
    end else if (address == engine_ctrl_address && (wdata & start_bit) != 0) begin
      foreach (banks[shadow][i]) banks[shadow][i] = -1;
    end
  endfunction

  // ==========================================================================
  // Receive pins
  // ==========================================================================

  function int position(int cycle);
    return (cycle / 8 + frame_offset * slots) % positions;
  endfunction

  function int half_range(int difference);
    difference = difference % positions;
    if (difference < 0) difference += positions;
    return difference >= positions / 2 ? difference - positions : difference;
  endfunction

  function void observe_rx(int cycle, int port, bit valid, beat_t data);
    bit      good;
    header_t header;

    if (!rx_active(port)) return;
    header = data[BEAT_W-1-:HEADER_W];
    good   = valid && header_crc(header) == header[15:0];
    if (cycle == release_cycle[port] && good) first_cycle_headers++;

    // Gap in a stored cell
    if (tracking[port] && cycle == track_next[port]) begin
      if (!valid) begin
        add_event(port, RX_DROP, cycle, 1);
        entry_valid[port][track_entry[port]] = 0;
        tracking[port] = 0;
      end else if (cycle == track_last[port]) begin
        tracking[port] = 0;
      end else begin
        track_next[port]++;
      end
    end
    if (!valid) return;

    // Delineation over valid beats
    if (rx_state[port] == HUNT) begin
      if (good) begin
        rx_state[port] = PRESYNC;
        good_run[port] = 1;
        since[port]    = 0;
      end
      return;
    end
    since[port]++;
    if (since[port] < beats) return;
    since[port] = 0;

    if (rx_state[port] == PRESYNC) begin
      if (!good) begin
        rx_state[port] = HUNT;
        return;
      end
      good_run[port]++;
      if (good_run[port] < 6) return;
      rx_state[port] = SYNC;
      bad_run[port]  = 0;
    end else if (good) begin
      bad_run[port] = 0;
    end else begin
      add_event(port, RX_CRC_ERROR, cycle, 1);
      bad_run[port]++;
      if (bad_run[port] == 7) begin
        add_event(port, DELINEATION_LOSS, cycle, 1);
        rx_state[port] = HUNT;
      end
      return;
    end

    check_cell(cycle, port, header);
  endfunction

  function void check_cell(int cycle, int port, header_t header);
    int cell_type;
    int stamp;
    int behind;
    int offset;
    int entry;

    add_event(port, RX_GOOD, cycle, 1);
    last_header[port] = cycle;
    requests.header(cycle, port, header);
    cell_type = int'(header[127:124]);
    if (cell_type != 1 && cell_type != 2) begin
      if (cell_type != 0) add_event(port, RX_DROP, cycle, 1);
      return;
    end

    stamp  = (int'(header[95:80]) * slots + (int'(header[79:64]) & (slots - 1))) % positions;
    behind = half_range(position(cycle) - stamp);
    offset = behind * 8 + cycle % 8 - WINDOW_FIRST;
    if (offset < 0 || offset > WINDOW_LAST - WINDOW_FIRST) begin
      add_event(port, RX_DROP, cycle, 1);
      return;
    end
    entry = (cycle / 8 - behind) % 4;
    if (entry < 0) entry += 4;
    if (entry_valid[port][entry] && entry_stamp[port][entry] == stamp) begin
      add_event(port, RX_DROP, cycle, 1);
      return;
    end
    entry_valid[port][entry] = 1;
    entry_stamp[port][entry] = stamp;
    if (beats > 1) begin
      tracking[port]    = 1;
      track_next[port]  = cycle + 1;
      track_last[port]  = cycle + beats - 1;
      track_entry[port] = entry;
    end
  endfunction

  // ==========================================================================
  // Transmit pins
  // ==========================================================================

  function int calendar_entry(int source, int port);
    int found;
    found = -1;
    foreach (switches[s]) begin
      if (half_range(source - switches[s].boundary) >= 0) found = s;
    end
    if (found < 0) return 0;
    return switches[found].entries[(source % slots) * ports + port];
  endfunction

  function void observe_tx(int cycle, int port, bit valid, beat_t data);
    int source;
    int entry;
    bit reserved;
    bit unknown;

    if (cycle % 8 != 0) return;
    if (valid) begin
      add_event(port, data[BEAT_W-1-:4] == 0 ? TX_IDLE : TX_DATA, cycle, 1);
    end

    source = (position(cycle) - XBAR_DELAY_SLOTS + positions) % positions;
    if (cycle / 8 < XBAR_DELAY_SLOTS || source % slots % control == 0) return;
    entry    = calendar_entry(source, port);
    unknown  = entry < 0;
    reserved = !unknown && (entry & reserved_bit) != 0;
    if (!valid && (reserved || unknown)) add_event(port, MISSING, cycle, 0);
    else if (valid && data[BEAT_W-1-:4] == 0 && (reserved || unknown)) begin
      add_event(port, MISSING, cycle, !unknown);
    end
  endfunction

  // ==========================================================================
  // Grants, from the best-effort scoreboard
  // ==========================================================================

  function void grant_seen(int departure, int input_port, int output_port);
    requests.granted(departure, input_port, output_port, 0);
  endfunction

  // A grant decided while the input was schedulable, whose carrying cell did
  // not leave because the port went off, is unknown at the pins
  function bit grant_hidden(int departure, int input_port);
    if (!be_enabled || schedulable_until[input_port] < departure - 18) return 0;
    requests.granted(departure, input_port, 0, 1);
    return 1;
  endfunction

  function void unused_grant(int cycle, int output_port, bit certain);
    add_event(output_port, UNUSED_GRANT, cycle, certain);
  endfunction

  function void close_cycle(int cycle);
    requests.advance(cycle - requests.GRANT_APPLY);
  endfunction

  // ==========================================================================
  // Read checks
  // ==========================================================================
  // Reads are checked at the end of the epoch, because transmit events are
  // counted before their cells reach the pins.

  function void finish_epoch();
    int largest;
    requests.flush();
    foreach (requests.errors[e]) begin
      add_event(requests.errors[e].port, REQUEST_ERROR, requests.errors[e].pin, 1);
    end
    largest = 0;
    foreach (requests.largest_credit_step[p]) begin
      if (requests.largest_credit_step[p] > requests.largest_credit_step[largest]) largest = p;
    end
    $display("requests: %0d request errors, largest credit step %0d at port %0d, %0d hidden grants",
             requests.errors.size(), requests.largest_credit_step[largest], largest,
             requests.hidden_grants);
    foreach (tallies[t]) check_tally(tallies[t]);
    foreach (reads[r]) check_read(reads[r]);
  endfunction

  // Event count that a case states for its own faults
  function void check_tally(tally_t item);
    int certain;
    int possible;
    certain  = 0;
    possible = 0;
    for (int p = 0; p < ports; p++) begin
      if (item.port >= 0 && p != item.port) continue;
      foreach (events[p][item.counter][i]) begin
        possible++;
        if (events[p][item.counter][i].certain) certain++;
      end
    end
    tallies_checked++;
    if (certain != item.count || possible != item.count) begin
      eo_log::error(0, $sformatf("stim line %0d: %s of %s counted %0d%s events at the pins, the case makes %0d",
                                 item.line, counter_name(item.counter),
                                 item.port < 0 ? "every port" : $sformatf("port %0d", item.port),
                                 certain, possible == certain ? "" : $sformatf(" to %0d", possible),
                                 item.count));
    end
  endfunction

  // A receive read is exact while it cannot hold an event counted from a
  // beat after the port came back without a reset
  function bit rx_known(read_t item);
    latency_class_e kind;
    kind = class_of(item.counter);
    return rx_unknown_from[item.port] == NEVER ||
           item.complete - READ_DELAY < rx_unknown_from[item.port] + COUNT_EARLY[kind];
  endfunction

  function bit checkable(read_t item);
    case (class_of(item.counter))
      CLASS_RX:      return rx_known(item);
      CLASS_GRANT:   return grants_tracked || !be_enabled;
      CLASS_REQUEST: return rx_known(item) && !requests.unknown[item.port];
      default:       return 1;
    endcase
  endfunction

  function void check_read(read_t item);
    latency_class_e kind;
    int unsigned    low;
    int unsigned    high;

    if (!checkable(item)) begin
      reads_unchecked++;
      return;
    end
    kind = class_of(item.counter);
    low  = 0;
    high = 0;
    foreach (events[item.port][item.counter][i]) begin
      event_t item_event;
      int     earliest;
      int     latest;
      item_event = events[item.port][item.counter][i];
      earliest   = item_event.cycle + COUNT_EARLY[kind];
      latest     = item_event.cycle + COUNT_LATE[kind];
      if (latest < item.cleared || earliest > item.complete - READ_DELAY) continue;
      high++;
      if (item_event.certain && earliest >= item.cleared &&
          latest <= item.complete - READ_DELAY) begin
        low++;
      end
    end
    reads_checked++;
    if (kind == CLASS_GRANT || kind == CLASS_REQUEST) begin
      best_effort_reads++;
      if (low == high) best_effort_exact++;
    end
    if (diagnose && item.cleared == NEVER) measure(item);
    if (diagnose && item.cleared != NEVER) measure_clear(item);
    if (item.value < low || item.value > high) begin
      eo_log::error(item.complete, $sformatf(
                    "port %0d %s read %0d (stim line %0d), expected %0d%s", item.port,
                    counter_name(item.counter), item.value, item.line, low,
                    high == low ? "" : $sformatf(" to %0d", high)));
    end
  endfunction

  // Range of total delays, pin to read completion, that explain one read
  function void measure(read_t item);
    latency_class_e kind;
    int             cycles[$];
    int             count;
    int             low;
    int             high;

    kind = class_of(item.counter);
    if (COUNT_EARLY[kind] != COUNT_LATE[kind]) return;
    foreach (events[item.port][item.counter][i]) begin
      if (!events[item.port][item.counter][i].certain) return;
      cycles.push_back(events[item.port][item.counter][i].cycle);
    end
    count = int'(item.value);
    if (count > cycles.size()) return;
    low  = count < cycles.size() ? item.complete - cycles[count] + 1 : -1000;
    high = count > 0 ? item.complete - cycles[count-1] : 1000;
    if (!delay_seen[kind]) begin
      delay_low[kind]  = low;
      delay_high[kind] = high;
      delay_seen[kind] = 1;
    end else begin
      if (low > delay_low[kind]) delay_low[kind] = low;
      if (high < delay_high[kind]) delay_high[kind] = high;
    end
  endfunction

  // Range of count delays that explain a read after a clear, with the read
  // delay as set
  function void measure_clear(read_t item);
    latency_class_e kind;
    int             cycles[$];
    int             count;
    int             low;
    int             high;

    kind = class_of(item.counter);
    if (COUNT_EARLY[kind] != COUNT_LATE[kind]) return;
    foreach (events[item.port][item.counter][i]) begin
      event_t item_event;
      item_event = events[item.port][item.counter][i];
      if (!item_event.certain) return;
      if (item_event.cycle + COUNT_EARLY[kind] + READ_DELAY <= item.complete) begin
        cycles.push_front(item_event.cycle);
      end
    end
    count = int'(item.value);
    if (count > cycles.size()) return;
    low  = count > 0 ? item.cleared - cycles[count-1] : -1000;
    high = count < cycles.size() ? item.cleared - cycles[count] - 1 : 1000;
    if (!count_seen[kind]) begin
      count_low[kind]  = low;
      count_high[kind] = high;
      count_seen[kind] = 1;
    end else begin
      if (low > count_low[kind]) count_low[kind] = low;
      if (high < count_high[kind]) count_high[kind] = high;
    end
  endfunction

  function void summary();
    string names[CLASSES];
    names = '{"receive", "transmit", "missing", "unused grant", "request error"};
    $display("counters: %0d reads checked, %0d not checked, %0d header beats in the first cycle after a port reset",
             reads_checked, reads_unchecked, first_cycle_headers);
    $display("counters: %0d UNUSED_GRANT and REQUEST_ERROR reads checked, %0d of them exact, %0d event counts of the case checked",
             best_effort_reads, best_effort_exact, tallies_checked);
    if (!diagnose) return;
    for (int k = 0; k < CLASSES; k++) begin
      if (delay_seen[k]) begin
        $display("counter delays %s: pin to completion %0d to %0d cycles", names[k],
                 delay_low[k], delay_high[k]);
      end
      if (count_seen[k]) begin
        $display("counter delays %s: pin to count %0d to %0d cycles", names[k],
                 count_low[k], count_high[k]);
      end
    end
  endfunction

endclass
// verilator lint_on UNUSEDSIGNAL
