// ----------------------------------------------------------------------------
// eo_sched_tb.sv : credit scheduler unit testbench
// ----------------------------------------------------------------------------

module eo_sched_tb #(
    parameter int PORTS   = 32,
    parameter int SLOTS   = 1024,
    parameter int CONTROL = 64,
    parameter int BEATS   = 8
);

  import eo_pkg::*;
  import eo_sched_tb_pkg::*;

  localparam int     HISTORY      = 128;
  localparam longint POSITIONS    = longint'(SLOTS) << FRAME_W;
  localparam int     ERROR_PRINTS = 30;
  localparam int     ERROR_LIMIT  = 200;
  localparam int     PULSE_WINDOW = 24;
  localparam int     QUIET_CYCLES = 24;
  localparam int     INIT_SETTLE  = 16;
  localparam int     STARVE_LIMIT = 2 * PORTS;
  localparam int     FRAME_LIMIT  = PORTS;
  localparam int     SYNC_SLOTS   = 6;
  localparam int     QUEUE_LIMIT  = 32767;

  // ==========================================================================
  // Clock, reset and buses
  // ==========================================================================

  logic               clk;
  logic               rst_n;
  logic               frame_load;
  logic [FRAME_W-1:0] frame_value;

  initial clk = 1'b1;
  always #5 clk = ~clk;

  eo_timer_if timer_bus ();
  eo_port_ctrl_if #(.PORTS(PORTS)) ctrl_bus ();
  eo_rx_hdr_if #(.PORTS(PORTS)) header_bus ();
  eo_cal_sched_if #(.PORTS(PORTS)) row_bus ();
  eo_ring_if #(.PORTS(PORTS)) ring_bus ();
  eo_grant_tx_if #(.PORTS(PORTS)) tx_bus ();
  eo_event_if #(.PORTS(PORTS)) event_bus ();

  logic                          ring_empty;
  logic [PORTS-1:0][COUNT_W-1:0] credit_pool;
  logic [PORTS-1:0]              credit_init_write;
  logic [COUNT_W-1:0]            credit_init_value;
  logic [PORTS-1:0][COUNT_W-1:0] credit_init;

  // Event sources that belong to other units
  assign event_bus.rx_good          = '0;
  assign event_bus.rx_crc_error     = '0;
  assign event_bus.rx_drop          = '0;
  assign event_bus.delineation_loss = '0;
  assign event_bus.skew_early       = '0;
  assign event_bus.skew_late        = '0;
  assign event_bus.sync             = '0;
  assign event_bus.tx_data          = '0;
  assign event_bus.tx_idle          = '0;
  assign event_bus.tx_unsent        = '0;
  assign event_bus.missing_reserved = '0;
  assign event_bus.unused_grant     = '0;

  // ==========================================================================
  // Units
  // ==========================================================================

  eo_frame_timer #(
      .SLOTS_PER_FRAME(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_load (frame_load),
      .frame_value(frame_value),
      .timer      (timer_bus)
  );

  eo_credit_scheduler #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_scheduler (
      .clk              (clk),
      .rst_n            (rst_n),
      .timer            (timer_bus),
      .port_ctrl        (ctrl_bus),
      .headers          (header_bus),
      .calendar         (row_bus),
      .ring             (ring_bus),
      .grants           (tx_bus),
      .events           (event_bus),
      .ring_empty       (ring_empty),
      .credit_pool      (credit_pool),
      .credit_init_write(credit_init_write),
      .credit_init_value(credit_init_value),
      .credit_init      (credit_init)
  );

  // ==========================================================================
  // Verdict
  // ==========================================================================

  string           test_name = "sched";
  string           test_kind = "random";
  longint unsigned seed      = 1;
  longint          now;
  int unsigned     error_count;
  string           first_error;

  // Updates and unit outputs of one port are printed with +trace_port=N
  int              trace_port = -1;
  int              traced_pool;

  function automatic void fail(string text);
    error_count++;
    if (first_error == "") first_error = text;
    if (error_count <= ERROR_PRINTS)
      $display("ERROR cycle %0d slot %0d: %s", now, now / 8, text);
  endfunction

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  sched_random rng;
  sched_model  reference;
  sched_model  shadow;

  // Traffic knobs, per 1024 unless named otherwise
  int  arrival_rate     = 20;
  int  burst_max        = 4;
  int  header_rate      = 120;
  int  rv_rate          = 1000;
  int  cv_rate          = 1000;
  int  lost_rate        = 0;
  int  absent_rate      = 0;
  int  error_rate       = 0;
  int  excess_rate      = 0;
  int  toggle_rate      = 0;
  int  be_reset_rate    = 0;
  int  credit_delay_max = 200;
  bit  random_timing    = 0;
  bit  traffic_on       = 0;
  bit  headers_on       = 1;
  bit  backlog_all      = 0;
  bit  backlog_pair[PORTS*PORTS];

  // Absent cells and transmit ports turned off in directed rounds
  longint absent_through = -1;
  longint tx_off_slot    = -1;

  // One forced header from the scenario
  bit               forced_valid;
  int               forced_port;
  int               forced_output;
  bit               forced_credit;
  int unsigned      forced_value;

  // Register block as driven
  bit               be_enable;
  bit [PORTS-1:0]   rx_on;
  bit [PORTS-1:0]   tx_on;
  int               lead;
  int               init_level[PORTS];
  longint           init_write_cycle[PORTS];
  longint           set_cycle[PORTS];
  longint           be_off_cycle;
  longint           reset_cycle;

  // Register requests from the scenario, carried out by the cycle step
  int               init_port_queue[$];
  int               init_value_queue[$];
  int               be_reset_queue[$];
  longint           be_reset_hold;
  bit               be_request_valid;
  bit               be_request;
  bit               lead_request_valid;
  int               lead_request;
  bit               port_request_valid;
  bit [PORTS-1:0]   rx_request;
  bit [PORTS-1:0]   tx_request;
  bit               reset_request;
  int               reset_length;
  int               reset_left;
  bit               frame_request_valid;
  int               frame_request;

  // Calendar rows, reserved bit and select per output for every slot number
  bit [63:0]        calendar[SLOTS];
  int               calendar_select[SLOTS][PORTS];

  // Line cards
  int unsigned      card_req[PORTS*PORTS];
  int unsigned      card_known[PORTS*PORTS];
  int               card_backlog[PORTS*PORTS];
  bit               card_dirty[PORTS*PORTS];
  int               card_next[PORTS];
  int unsigned      card_credit[PORTS];
  int               card_offset[PORTS];
  int               card_sync_wait[PORTS];
  longint           card_last_header[PORTS];
  int unsigned      card_last_cv[PORTS];
  int               card_off_slots[PORTS];
  longint           refund_due[PORTS][$];
  longint           pool_activity[PORTS];

  // Cells on their way to each egress
  typedef struct {
    longint depart;
    longint due;
  } egress_cell_t;
  egress_cell_t     departing[PORTS][$];
  egress_cell_t     credit_due[PORTS][$];
  bit               credit_hold[PORTS];
  bit               link_down[PORTS];

  // Cells owed to each egress. A port is not judged while a line-card fault
  // or an early CREDIT_INIT write leaves its count unrelated to the pool.
  int               owed[PORTS];
  bit               owed_taint[PORTS];

  // Expectations, indexed by absolute slot modulo HISTORY with a tag
  longint           departure_tag[HISTORY];
  slot_context_t    departure_context[HISTORY];
  longint           tx_tag[HISTORY];
  tx_fields_t       tx_expect[HISTORY][PORTS];
  slot_context_t    last_take;
  bit               last_take_valid;
  longint           ring_tag[HISTORY];
  int               ring_input[HISTORY][PORTS];
  longint           sent_tag[HISTORY];
  bit               sent_cell[HISTORY][PORTS];

  typedef struct {
    longint slot_index;
    longint first;
    longint last;
  } occupancy_t;
  occupancy_t       occupancy[$];

  // Error pulses, expected windows and observed cycles per port and kind
  longint           expect_request[PORTS][$];
  longint           expect_credit[PORTS][$];
  longint           seen_request[PORTS][$];
  longint           seen_credit[PORTS][$];

  // Fairness
  longint           starve_start[PORTS*PORTS];
  longint           pair_grants[PORTS*PORTS];
  longint           pair_requests[PORTS*PORTS];
  longint           longest_wait;

  // Frames in a row in which a pair was requested in one slot and not granted
  int               frame_wait[PORTS*PORTS*SLOTS];
  int               frame_seen[PORTS*PORTS*SLOTS];
  int               longest_frames;

  // Statistics
  longint           strobe_checks;
  longint           ring_checks;
  longint           pool_checks;
  longint           grant_total;
  longint           refund_total;
  longint           request_errors;
  longint           credit_errors;
  int               request_error_count[PORTS];
  int               credit_error_count[PORTS];
  longint           free_pairs_offered;
  longint           slots_taken;
  longint           resets_done;
  longint           resets_released;
  longint           frame_loads;
  longint           flight_resets;

  function automatic int pair(int input_port, int output_port);
    return input_port * PORTS + output_port;
  endfunction

  function automatic int unsigned wrap(longint value);
    return int'(value & longint'(COUNT_MASK));
  endfunction

  // ==========================================================================
  // Calendar
  // ==========================================================================
  // Kind 0 is a slot with no active calendar, which reserves nothing and
  // leaves whatever selects the bank held. Kinds 1 to 3 reserve a set of
  // ports whose selects permute the set, so the reserved inputs are the
  // reserved outputs. Kind 4 does not.

  function automatic void make_calendar(int kind);
    int order[PORTS];
    int swap_index;
    int swap_value;
    int members[$];
    for (int slot = 0; slot < SLOTS; slot++) begin
      calendar[slot] = '0;
      for (int port = 0; port < PORTS; port++) order[port] = port;
      for (int port = PORTS - 1; port > 0; port--) begin
        swap_index        = int'(rng.below(port + 1));
        swap_value        = order[port];
        order[port]       = order[swap_index];
        order[swap_index] = swap_value;
      end
      case (kind)
        1: for (int port = 0; port < PORTS / 2; port++) calendar[slot][order[port]] = 1'b1;
        2: for (int port = 0; port < PORTS / 2; port++)
             calendar[slot][(slot % 2) * (PORTS / 2) + port] = 1'b1;
        3: for (int port = 0; port < PORTS; port++) calendar[slot][port] = rng.chance(256);
        4: for (int port = 0; port < PORTS; port++) calendar[slot][port] = rng.chance(512);
        default: ;
      endcase

      // Kind 4 reserves outputs from any input, so the reserved inputs are
      // not the reserved outputs, and at reduced size some selects name no
      // port
      if (kind == 4) begin
        for (int port = 0; port < PORTS; port++) begin
          calendar_select[slot][port] = order[port];
          if (PORTS < 32 && rng.chance(128)) calendar_select[slot][port] = int'(rng.range(PORTS, 31));
        end
        continue;
      end

      // Selects permute the reserved set among itself, and the free outputs
      // carry selects of free inputs as a stuffed row does
      members.delete();
      for (int port = 0; port < PORTS; port++) begin
        if (calendar[slot][port]) members.push_back(port);
      end
      members.shuffle();
      for (int port = 0; port < PORTS; port++) begin
        calendar_select[slot][port] = kind == 0 ? int'(rng.below(32)) : port;
        if (calendar[slot][port]) calendar_select[slot][port] = members.pop_front();
      end
    end
  endfunction

  // Every row but row 1 reserves outputs 1, 2 and 3 from inputs 1, 2 and 0,
  // so input 0 and outputs 1 and 2 are free together only in slot 1
  function automatic void make_blocking_calendar();
    for (int slot = 0; slot < SLOTS; slot++) begin
      calendar[slot] = '0;
      for (int port = 0; port < PORTS; port++) calendar_select[slot][port] = port;
      calendar_select[slot][0] = 3;
      if (slot == 1) continue;
      calendar[slot][3:1]      = 3'b111;
      calendar_select[slot][3] = 0;
    end
  endfunction

  function automatic bit [63:0] reserved_inputs(int slot);
    bit [63:0] inputs = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (calendar[slot][port] && calendar_select[slot][port] < PORTS)
        inputs[calendar_select[slot][port]] = 1'b1;
    end
    return inputs;
  endfunction

  // ==========================================================================
  // Line cards
  // ==========================================================================

  function automatic void add_cells(int index, int cells);
    int unsigned queued = (card_req[index] - card_known[index]) & COUNT_MASK;
    int          room;
    room = queued >= HALF_RANGE ? 0 : QUEUE_LIMIT - int'(queued);
    if (cells <= room) begin
      card_req[index] = wrap(longint'(card_req[index]) + cells);
    end else begin
      card_req[index]     = wrap(longint'(card_req[index]) + room);
      card_backlog[index] += cells - room;
    end
    card_dirty[index] = 1;
  endfunction

  // A forced report that moves the count forward is taken over by the line
  // card, with the cells it claims drawn from its backlog
  function automatic void adopt_report(int index, int unsigned value);
    int unsigned step = (value - card_req[index]) & COUNT_MASK;
    if (step == 0 || step >= HALF_RANGE) return;
    card_req[index]     = value;
    card_backlog[index] = card_backlog[index] > int'(step) ? card_backlog[index] - int'(step) : 0;
  endfunction

  function automatic void refill_from_backlog(int index);
    int cells = card_backlog[index];
    if (cells > 0) begin
      card_backlog[index] = 0;
      add_cells(index, cells);
    end
  endfunction

  // A grant or refresh seen by line card i in a transmit header. A gap in the
  // grant count means grants were lost, and their cells are requested again.
  function automatic bit card_grant(int input_port, int output_port, int unsigned count);
    int          index  = pair(input_port, output_port);
    int unsigned step   = (count - card_known[index]) & COUNT_MASK;
    int unsigned queued = (card_req[index] - card_known[index]) & COUNT_MASK;
    bit          sends;
    if (step == 0 || step >= HALF_RANGE) begin
      card_known[index] = count;
      card_req[index]   = count;
      card_dirty[index] = 1;
      return 0;
    end
    card_req[index]   = wrap(longint'(card_req[index]) + step - 1);
    sends             = queued >= 1 && queued < HALF_RANGE;
    card_known[index] = count;
    if (!sends) card_req[index] = count;
    if (step > 1 || !sends) card_dirty[index] = 1;
    refill_from_backlog(index);
    return sends;
  endfunction

  function automatic void card_refresh(int input_port, int output_port, int unsigned count);
    int          index  = pair(input_port, output_port);
    int unsigned step   = (count - card_known[index]) & COUNT_MASK;
    int unsigned queued = (card_req[index] - card_known[index]) & COUNT_MASK;
    if (step == 0) return;
    if (step < HALF_RANGE) begin
      card_req[index] = wrap(longint'(card_req[index]) + step);
    end else begin
      if (queued >= HALF_RANGE) queued = 0;
      card_req[index] = wrap(longint'(count) + queued);
    end
    card_known[index] = count;
    card_dirty[index] = 1;
    refill_from_backlog(index);
  endfunction

  // Outputs with a changed count or queued cells are reported in turn, so a
  // pair that waits for a baseline after a BE_RESET is reported again
  function automatic int card_pick(int input_port);
    int output_port;
    int index;
    for (int step = 0; step < PORTS; step++) begin
      output_port = (card_next[input_port] + step) % PORTS;
      index       = pair(input_port, output_port);
      if (card_dirty[index] || card_req[index] != card_known[index]) begin
        card_next[input_port] = (output_port + 1) % PORTS;
        return output_port;
      end
    end
    output_port            = card_next[input_port];
    card_next[input_port]  = (output_port + 1) % PORTS;
    return output_port;
  endfunction

  function automatic void init_cards();
    int unsigned base;
    for (int port = 0; port < PORTS; port++) begin
      card_next[port]        = int'(rng.below(PORTS));
      card_credit[port]      = rng.below(65536);
      card_offset[port]      = int'(rng.below(25));
      card_sync_wait[port]   = 0;
      card_last_header[port] = -100;
      card_last_cv[port]     = card_credit[port] ^ 1;
      card_off_slots[port]   = 0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        base                                 = rng.below(65536);
        card_known[pair(port, output_port)]   = base;
        card_req[pair(port, output_port)]     = wrap(longint'(base) + rng.below(3));
        card_backlog[pair(port, output_port)] = 0;
        card_dirty[pair(port, output_port)]   = 1;
      end
    end
  endfunction

  // ==========================================================================
  // Events into both models
  // ==========================================================================

  function automatic void post(event_kind_e kind, int port, int target, int unsigned value,
                               int delay);
    sched_event_t update;
    update = '{effective: now + delay, cycle: now, kind: kind, port: port, target: target,
               value: value};
    reference.push(update);
    shadow.push(update);
    if (port == trace_port)
      $display("trace %0d: %s port %0d output %0d value %0d effect %0d, model pool %0d init %0d, %0d in flight",
               now, kind.name(), port, target, value, now + delay, reference.pool[port],
               reference.credit_init[port], reference.in_flight(port, now + delay));
  endfunction

  function automatic void collect_errors();
    error_event_t error;
    while (reference.errors.size() > 0) begin
      error = reference.errors.pop_front();
      if (error.kind == ERR_REQUEST) expect_request[error.port].push_back(error.cycle);
      else expect_credit[error.port].push_back(error.cycle);
    end
  endfunction

  // Matches pulses in order against events whose window is [cycle + 1,
  // cycle + PULSE_WINDOW]. A pulse is called unexpected only once every
  // event that could explain it has been applied to the model.
  function automatic void match_pulses(bit credit_kind, int port, bit flush);
    string name = credit_kind ? "credit_error" : "request_error";
    longint expected;
    longint seen;
    forever begin
      expected = -1;
      seen     = -1;
      if (credit_kind) begin
        if (expect_credit[port].size() > 0) expected = expect_credit[port][0];
        if (seen_credit[port].size() > 0) seen = seen_credit[port][0];
      end else begin
        if (expect_request[port].size() > 0) expected = expect_request[port][0];
        if (seen_request[port].size() > 0) seen = seen_request[port][0];
      end
      if (expected >= 0 && seen >= 0 && seen > expected && seen <= expected + PULSE_WINDOW) begin
        drop_expected(credit_kind, port);
        drop_seen(credit_kind, port);
      end else if (expected >= 0 && (seen < 0 || seen > expected + PULSE_WINDOW) &&
                   (flush || now > expected + PULSE_WINDOW)) begin
        fail($sformatf("%s on port %0d missing for the update of cycle %0d", name, port,
                       expected));
        drop_expected(credit_kind, port);
      end else if (seen >= 0 && (expected < 0 || seen <= expected) &&
                   (flush || now > seen + 16)) begin
        fail($sformatf("%s on port %0d in cycle %0d matches no ignored update", name, port,
                       seen));
        drop_seen(credit_kind, port);
      end else begin
        break;
      end
    end
  endfunction

  function automatic void drop_expected(bit credit_kind, int port);
    if (credit_kind) void'(expect_credit[port].pop_front());
    else void'(expect_request[port].pop_front());
  endfunction

  function automatic void drop_seen(bit credit_kind, int port);
    if (credit_kind) void'(seen_credit[port].pop_front());
    else void'(seen_request[port].pop_front());
  endfunction

  // ==========================================================================
  // Checks on the grants of one slot
  // ==========================================================================

  function automatic string refusal(int input_port, int output_port, slot_context_t info);
    int index = pair(input_port, output_port);
    if (info.control) return "control slot";
    if (!info.be_enable) return "best effort disabled";
    if (info.reserved_input[input_port]) return "input reserved";
    if (info.reserved[output_port]) return "output reserved";
    if (!info.schedulable[input_port]) return "input not schedulable";
    if (!info.schedulable[output_port]) return "output not schedulable";
    if (shadow.waiting[index]) return "pair waits for a baseline";
    if (shadow.outstanding(input_port, output_port) == 0) return "granted beyond its outstanding count";
    if (shadow.pool[output_port] == 0) return "output pool empty";
    return "not requested";
  endfunction

  // The shadow follows the unit's own grants, so these checks hold for any
  // maximal matching and do not depend on the reference arbitration
  function automatic void check_grants(slot_context_t info, int unit_output[]);
    bit output_used[PORTS];
    int output_port;
    int index;
    int start_diagonal = (info.frame + info.slot) % PORTS;

    shadow.take_slot(info);
    foreach (output_used[port]) output_used[port] = 0;

    // Legal grants
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      output_port = unit_output[input_port];
      if (output_port < 0) continue;
      if (output_port >= PORTS) begin
        fail($sformatf("slot %0d: grant to input %0d names output %0d", info.slot_index,
                       input_port, output_port));
        unit_output[input_port] = -1;
        continue;
      end
      if (output_used[output_port]) begin
        fail($sformatf("slot %0d: output %0d granted twice", info.slot_index, output_port));
        unit_output[input_port] = -1;
        continue;
      end
      output_used[output_port] = 1;
      if (!shadow.requested[pair(input_port, output_port)])
        fail($sformatf("slot %0d: pair (%0d, %0d) granted, %s", info.slot_index, input_port,
                       output_port, refusal(input_port, output_port, info)));
    end

    // Maximal matching
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (unit_output[input_port] >= 0) continue;
      for (output_port = 0; output_port < PORTS; output_port++) begin
        if (shadow.requested[pair(input_port, output_port)] && !output_used[output_port])
          fail($sformatf("slot %0d: pair (%0d, %0d) requested with input and output unmatched",
                         info.slot_index, input_port, output_port));
      end
    end

    // Round robin, start diagonal and starvation bound
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      output_port = (input_port + start_diagonal) % PORTS;
      if (shadow.requested[pair(input_port, output_port)] &&
          unit_output[input_port] != output_port)
        fail($sformatf("slot %0d: pair (%0d, %0d) on the start diagonal not granted",
                       info.slot_index, input_port, output_port));
    end
    if (!info.control) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        for (output_port = 0; output_port < PORTS; output_port++) begin
          index = pair(input_port, output_port);
          if (unit_output[input_port] == output_port || !shadow.requested[index]) begin
            starve_start[index] = -1;
          end else begin
            if (starve_start[index] < 0) starve_start[index] = info.slot_index;
            if (info.slot_index - starve_start[index] + 1 > longest_wait)
              longest_wait = info.slot_index - starve_start[index] + 1;
            if (info.slot_index - starve_start[index] + 1 == STARVE_LIMIT)
              fail($sformatf("slot %0d: pair (%0d, %0d) requested for %0d slots without a grant",
                             info.slot_index, input_port, output_port, STARVE_LIMIT));
          end
        end
      end
    end

    // A pair requested in slot t of PORTS frames in a row is granted in one
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (output_port = 0; output_port < PORTS; output_port++) begin
        index = pair(input_port, output_port) * SLOTS + info.slot;
        if (unit_output[input_port] == output_port ||
            !shadow.requested[pair(input_port, output_port)]) begin
          frame_wait[index] = 0;
          continue;
        end
        if (frame_wait[index] > 0 && info.frame == (frame_seen[index] + 1) % (1 << FRAME_W))
          frame_wait[index]++;
        else frame_wait[index] = 1;
        frame_seen[index] = info.frame;
        if (frame_wait[index] > longest_frames) longest_frames = frame_wait[index];
        if (frame_wait[index] == FRAME_LIMIT)
          fail($sformatf("slot %0d: pair (%0d, %0d) requested in slot %0d of %0d frames in a row without a grant",
                         info.slot_index, input_port, output_port, info.slot, FRAME_LIMIT));
      end
    end

    foreach (pair_requests[entry]) begin
      if (shadow.requested[entry]) pair_requests[entry]++;
    end
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (unit_output[input_port] >= 0) begin
        pair_grants[pair(input_port, unit_output[input_port])]++;
        owed[unit_output[input_port]]++;
      end
    end
    shadow.set_match(unit_output);
    shadow.hold_grants(info.slot_index);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // Grant fields for departure slot d, in cycle T(d) - 5
  function automatic void check_strobe();
    longint        departure = now / 8 + 1;
    int            slot_entry = int'(departure % HISTORY);
    slot_context_t info;
    tx_fields_t    expected;
    int            unit_output[] = new[PORTS];
    longint        grant_slot;
    int            entry;
    bit            seen;

    foreach (unit_output[port]) unit_output[port] = -1;
    if (departure_tag[slot_entry] != departure) begin
      if (tx_bus.strobe && (tx_bus.grant != '0 || tx_bus.refresh != '0))
        fail($sformatf("departure %0d has no scheduled slot but carries grant %h refresh %h",
                       departure, tx_bus.grant, tx_bus.refresh));
      return;
    end
    info = departure_context[slot_entry];
    if (tx_tag[slot_entry] != departure) begin
      fail($sformatf("no header fields computed for departure %0d", departure));
    end else if (!tx_bus.strobe) begin
      fail($sformatf("grant strobe missing for departure %0d", departure));
    end else begin
      strobe_checks++;
      for (int port = 0; port < PORTS; port++) begin
        expected = tx_expect[slot_entry][port];
        if (tx_bus.grant[port] != expected.grant || tx_bus.refresh[port] != expected.refresh) begin
          fail($sformatf("departure %0d port %0d: grant %0d refresh %0d, expected %0d %0d (%s %0d)",
                         departure, port, tx_bus.grant[port], tx_bus.refresh[port],
                         expected.grant, expected.refresh,
                         expected.grant || expected.refresh ? "output" : "none", expected.port));
        end else if (expected.grant && (int'(tx_bus.port[port]) != expected.port ||
                     int'(tx_bus.count[port]) != expected.count ||
                     int'(tx_bus.lead[port]) != expected.lead)) begin
          fail($sformatf("departure %0d input %0d: grant port %0d count %0d lead %0d, expected %0d %0d %0d",
                         departure, port, tx_bus.port[port], tx_bus.count[port], tx_bus.lead[port],
                         expected.port, expected.count, expected.lead));
        end else if (expected.refresh && (int'(tx_bus.port[port]) != expected.port ||
                     int'(tx_bus.count[port]) != expected.count)) begin
          fail($sformatf("departure %0d input %0d: refresh port %0d count %0d, expected %0d %0d",
                         departure, port, tx_bus.port[port], tx_bus.count[port], expected.port,
                         expected.count));
        end
        if (tx_bus.grant[port]) unit_output[port] = int'(tx_bus.port[port]);
      end
    end

    check_grants(info, unit_output);
    if (!tx_bus.strobe) return;

    // Line cards read the headers of departure d
    grant_slot = departure + info.lead;
    entry      = int'(grant_slot % HISTORY);
    if (sent_tag[entry] != grant_slot) begin
      sent_tag[entry] = grant_slot;
      for (int port = 0; port < PORTS; port++) sent_cell[entry][port] = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      seen = tx_on[port] && !rng.chance(lost_rate);
      if (!seen) continue;
      if (tx_bus.grant[port] && int'(tx_bus.port[port]) < PORTS)
        sent_cell[entry][port] = card_grant(port, int'(tx_bus.port[port]), tx_bus.count[port]);
      else if (tx_bus.refresh[port] && int'(tx_bus.port[port]) < PORTS)
        card_refresh(port, int'(tx_bus.port[port]), tx_bus.count[port]);
    end
  endfunction

  // Ring entry of slot t, returned in cycle T(t) + 35, and the crossbar's
  // decision on every grant in it
  function automatic void check_ring();
    longint grant_slot = now / 8 - 4;
    int     entry = int'(grant_slot % HISTORY);
    int     expected;
    int     input_port;
    bit     present;

    if (grant_slot < 0) return;
    ring_checks++;
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      expected = ring_tag[entry] == grant_slot ? ring_input[entry][output_port] : -1;
      if (ring_bus.grant_valid[output_port] != (expected >= 0) ||
          (expected >= 0 && int'(ring_bus.grant_select[output_port]) != expected))
        fail($sformatf("ring entry of slot %0d output %0d: valid %0d input %0d, expected %s %0d",
                       grant_slot, output_port, ring_bus.grant_valid[output_port],
                       ring_bus.grant_select[output_port], expected >= 0 ? "input" : "none",
                       expected));
      if (!ring_bus.grant_valid[output_port]) continue;

      input_port = int'(ring_bus.grant_select[output_port]);
      present    = input_port < PORTS && sent_tag[entry] == grant_slot &&
                   sent_cell[entry][input_port] && tx_on[output_port] && rx_on[input_port] &&
                   !rng.chance(absent_rate) && grant_slot > absent_through;
      if (present) begin
        departing[output_port].push_back('{depart: grant_slot * 8 + 48, due: 0});
        reference.set_release(grant_slot, output_port, grant_slot * 8 + 48);
        shadow.set_release(grant_slot, output_port, grant_slot * 8 + 48);
      end else begin
        refund_due[output_port].push_back(grant_slot * 8 + 43);
        reference.set_release(grant_slot, output_port, grant_slot * 8 + 43);
        shadow.set_release(grant_slot, output_port, grant_slot * 8 + 43);
      end
    end
  endfunction

  // RING_EMPTY window of every slot with a grant
  function automatic void check_ring_empty();
    bit held = 0;
    while (occupancy.size() > 0 && occupancy[0].last < now) void'(occupancy.pop_front());
    foreach (occupancy[k]) begin
      if (now >= occupancy[k].first && now <= occupancy[k].last) held = 1;
    end
    if (!held && !ring_empty)
      fail($sformatf("ring_empty low outside every grant window%s", ring_summary()));
    if (held && ring_empty)
      fail($sformatf("ring_empty high inside a grant window%s", ring_summary()));
    if (!be_enable && be_off_cycle > reset_cycle && now >= be_off_cycle + 8 * lead + 66 &&
        !ring_empty)
      fail($sformatf("ring not empty %0d cycles after best effort was disabled", 8 * lead + 66));
  endfunction

  function automatic string ring_summary();
    string text = "";
    foreach (occupancy[k])
      text = {text, $sformatf(" [slot %0d, %0d to %0d]", occupancy[k].slot_index,
                              occupancy[k].first, occupancy[k].last)};
    return text;
  endfunction

  function automatic void check_pools();
    int value;
    for (int port = 0; port < PORTS; port++) begin
      value = int'(credit_pool[port]);
      if (value > init_level[port] && now > init_write_cycle[port] + INIT_SETTLE)
        fail($sformatf("pool %0d is %0d, above CREDIT_INIT %0d", port, value, init_level[port]));
      // A taint ends once no cell is owed and every credit the line card
      // returned has been reported and applied
      if (owed[port] <= 0 && card_last_cv[port] == card_credit[port] &&
          !reference.pool_pending(port))
        owed_taint[port] = 0;
      if (!owed_taint[port] && owed[port] > init_level[port]) begin
        fail($sformatf("output %0d owes credit for %0d cells, above CREDIT_INIT %0d", port,
                       owed[port], init_level[port]));
        owed_taint[port] = 1;
      end
      if (now - pool_activity[port] >= QUIET_CYCLES && !reference.pool_pending(port)) begin
        pool_checks++;
        if (value != reference.pool[port])
          fail($sformatf("pool %0d is %0d, expected %0d", port, value, reference.pool[port]));
      end
    end
  endfunction

  function automatic void check_timer();
    if (int'(timer_bus.cycle) != int'(now % 8))
      fail($sformatf("timer cycle %0d, testbench count %0d", timer_bus.cycle, now % 8));
  endfunction

  function automatic void monitor();
    if (trace_port >= 0 && trace_port < PORTS && (event_bus.request_error[trace_port] ||
        event_bus.credit_error[trace_port] || credit_pool[trace_port] != traced_pool))
      $display("trace %0d: unit pool %0d request_error %0d credit_error %0d, %0d cells owed",
               now, credit_pool[trace_port], event_bus.request_error[trace_port],
               event_bus.credit_error[trace_port], owed[trace_port]);
    if (trace_port >= 0 && trace_port < PORTS) traced_pool = credit_pool[trace_port];
    check_timer();
    if (tx_bus.strobe && timer_bus.cycle != 3)
      fail($sformatf("grant strobe in cycle %0d of a slot", timer_bus.cycle));
    if (timer_bus.cycle == 3) begin
      check_strobe();
      check_ring();
    end
    for (int port = 0; port < PORTS; port++) begin
      if (event_bus.request_error[port]) begin
        seen_request[port].push_back(now);
        request_errors++;
        request_error_count[port]++;
      end
      if (event_bus.credit_error[port]) begin
        seen_credit[port].push_back(now);
        credit_errors++;
        credit_error_count[port]++;
      end
      match_pulses(0, port, 0);
      match_pulses(1, port, 0);
    end
    check_pools();
    check_ring_empty();
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic longint timer_position();
    return longint'(timer_bus.frame) * SLOTS + longint'(timer_bus.slot);
  endfunction

  // Row t = timer slot + G + 3, in cycle 6
  function automatic void take_row();
    slot_context_t info;
    longint        position = (timer_position() + lead + 3) % POSITIONS;
    longint        departure;
    int            entry;
    bit            any_grant = 0;

    info.slot_index     = now / 8 + lead + 3;
    info.take_cycle     = now;
    info.frame          = int'(position / SLOTS);
    info.slot           = int'(position % SLOTS);
    info.position_index = int'(position % GRANT_RING_SLOTS);
    info.control        = info.slot % CONTROL == 0;
    info.be_enable      = be_enable;
    info.lead           = lead;
    info.reserved       = calendar[info.slot];
    info.reserved_input = reserved_inputs(info.slot);
    info.schedulable    = '0;
    for (int port = 0; port < PORTS; port++) info.schedulable[port] = rx_on[port] && tx_on[port];

    row_bus.row_valid = 1'b1;
    row_bus.frame     = FRAME_W'(info.frame);
    row_bus.slot      = SLOT_W'(info.slot);
    row_bus.control   = info.control;
    row_bus.reserved  = info.control ? '0 : PORTS'(info.reserved);
    for (int port = 0; port < PORTS; port++)
      row_bus.select[port] = PORT_W'(calendar_select[info.slot][port]);

    // Window and grants of the slot before, then its header fields
    reference.take_slot(info);
    collect_errors();
    if (last_take_valid) begin
      departure = last_take.slot_index - last_take.lead;
      entry     = int'(departure % HISTORY);
      tx_tag[entry] = departure;
      for (int port = 0; port < PORTS; port++)
        tx_expect[entry][port] = reference.tx_fields(last_take, port);
      reference.advance_refresh();
    end
    last_take       = info;
    last_take_valid = 1;

    reference.match(info);
    reference.hold_grants(info.slot_index);
    slots_taken++;
    for (int port = 0; port < PORTS; port++) begin
      if (reference.free_input[port]) free_pairs_offered++;
    end

    entry = int'(info.slot_index % HISTORY);
    ring_tag[entry] = info.slot_index;
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      ring_input[entry][output_port] = reference.input_of_output[output_port];
      if (reference.input_of_output[output_port] >= 0) begin
        any_grant = 1;
        grant_total++;
        if (pool_activity[output_port] < now + 16) pool_activity[output_port] = now + 16;
      end
    end
    if (any_grant)
      occupancy.push_back('{slot_index: info.slot_index, first: now + 2,
                            last: info.slot_index * 8 + 48});

    departure = info.slot_index - lead;
    entry     = int'(departure % HISTORY);
    departure_tag[entry]     = departure;
    departure_context[entry] = info;
  endfunction

  // Backward request, request lead of 2^15 or more, backward credit, both
  // faults in one header, and an output above PORTS - 1 at reduced size
  function automatic int pick_fault();
    case (rng.below(8))
      0, 1:    return 0;
      2, 3:    return 1;
      4, 5:    return 2;
      6:       return 5;
      default: return PORTS < 32 ? 6 : 5;
    endcase
  endfunction

  function automatic void send_header(int port);
    int          output_port;
    int          index;
    bit          request_on;
    bit          credit_on;
    int unsigned request_value;
    int unsigned credit_value;
    int          fault = -1;
    int          header_port;

    request_on  = rng.chance(rv_rate);
    credit_on   = rng.chance(cv_rate);
    output_port = card_pick(port);
    index       = pair(port, output_port);
    request_value = card_req[index];
    credit_value  = card_credit[port];
    if (request_on) card_dirty[index] = 0;

    // Faults a line card must never send, and a credit excess
    header_port = output_port;
    if (forced_valid && port == forced_port) fault = 4;
    else if (rng.chance(error_rate)) fault = pick_fault();
    else if (rng.chance(excess_rate)) fault = 3;
    case (fault)
      0: if (!reference.waiting[index]) begin
        request_on    = 1;
        request_value = wrap(longint'(reference.req[index]) - rng.range(1, HALF_RANGE));
        card_dirty[index] = 1;
      end
      1: if (!reference.waiting[index]) begin
        request_on    = 1;
        request_value = wrap(longint'(reference.granted[index]) + HALF_RANGE + rng.below(HALF_RANGE));
        card_dirty[index] = 1;
      end
      2: if (!reference.credit_waiting[port]) begin
        owed_taint[port] = 1;
        credit_on    = 1;
        credit_value = wrap(longint'(reference.credit_base[port]) - rng.range(1, HALF_RANGE));
      end
      3: begin
        owed_taint[port]  = 1;
        credit_on         = 1;
        card_credit[port] = wrap(longint'(card_credit[port]) + init_level[port] + 1 + rng.below(64));
        credit_value      = card_credit[port];
      end
      4: begin
        forced_valid = 0;
        request_on   = !forced_credit;
        credit_on    = forced_credit;
        if (forced_credit) begin
          owed_taint[port] = 1;
          credit_value = forced_value;
          if (((forced_value - card_credit[port]) & COUNT_MASK) < HALF_RANGE)
            card_credit[port] = forced_value;
        end else begin
          output_port   = forced_output;
          header_port   = forced_output;
          index         = pair(port, output_port);
          request_value = forced_value;
          adopt_report(index, forced_value);
        end
      end
      5: if (!reference.waiting[index] && !reference.credit_waiting[port]) begin
        owed_taint[port] = 1;
        request_on    = 1;
        credit_on     = 1;
        request_value = wrap(longint'(reference.req[index]) - rng.range(1, HALF_RANGE));
        credit_value  = wrap(longint'(reference.credit_base[port]) - rng.range(1, HALF_RANGE));
        card_dirty[index] = 1;
      end
      6: begin
        request_on    = 1;
        header_port   = int'(rng.range(PORTS, 31));
        request_value = rng.below(65536);
        card_dirty[index] = 1;
      end
      default: ;
    endcase

    header_bus.valid[port]         = 1'b1;
    header_bus.request_valid[port] = request_on;
    header_bus.request_port[port]  = PORT_W'(header_port);
    header_bus.request_count[port] = COUNT_W'(request_value);
    header_bus.credit_valid[port]  = credit_on;
    header_bus.credit_count[port]  = COUNT_W'(credit_value);
    card_last_header[port] = now;

    if (request_on) post(EV_REQUEST, port, header_port, request_value, 2);
    if (credit_on) begin
      post(EV_CREDIT, port, 0, credit_value, 2);
      if (credit_value != card_last_cv[port]) pool_activity[port] = now;
      card_last_cv[port] = credit_value;
    end
  endfunction

  function automatic void drive_headers();
    bit due;
    for (int port = 0; port < PORTS; port++) begin
      if (!headers_on || !rx_on[port] || link_down[port] || card_sync_wait[port] > 0) continue;
      if (random_timing)
        due = now - card_last_header[port] >= BEATS && rng.chance(header_rate);
      else
        due = now >= 9 + card_offset[port] && (now - 9 - card_offset[port]) % 8 == 0;
      if (due) send_header(port);
    end
  endfunction

  // New cells, port changes and random best-effort resets once per slot
  function automatic void slot_start();
    int index;
    int unsigned queued;

    for (int port = 0; port < PORTS; port++) begin
      if (card_sync_wait[port] > 0) card_sync_wait[port]--;
    end
    if (traffic_on) begin
      for (index = 0; index < PORTS * PORTS; index++) begin
        if (backlog_all || backlog_pair[index]) begin
          queued = (card_req[index] - card_known[index]) & COUNT_MASK;
          if (queued < 8 || queued >= HALF_RANGE) add_cells(index, 8);
        end else if (rng.chance(arrival_rate)) begin
          add_cells(index, int'(rng.range(1, burst_max)));
        end
      end
    end

    // Enables change only in cycle 0, so T(d) - 5 and T(d) - 1 agree
    if (now / 8 == tx_off_slot) begin
      tx_off_slot = -1;
      for (int port = 0; port < PORTS; port++) set_port(port, rx_on[port], 0);
    end
    if (port_request_valid) begin
      port_request_valid = 0;
      for (int port = 0; port < PORTS; port++) set_port(port, rx_request[port], tx_request[port]);
    end
    if (toggle_rate > 0) begin
      for (int port = 0; port < PORTS; port++) begin
        if (card_off_slots[port] > 0) begin
          card_off_slots[port]--;
          if (card_off_slots[port] == 0) set_port(port, 1, 1);
        end else if (rng.chance(toggle_rate)) begin
          card_off_slots[port] = int'(rng.range(1, 3 * PORTS));
          case (rng.below(3))
            0: set_port(port, 0, 1);
            1: set_port(port, 1, 0);
            default: set_port(port, 0, 0);
          endcase
        end
      end
    end
    // Half of the random resets are pulsed in cycle 2, so they take effect in
    // cycle 3 together with the refunds of T(t) + 43
    if (be_reset_rate > 0 && rng.chance(be_reset_rate)) begin
      be_reset_queue.push_back(int'(rng.below(PORTS)));
      be_reset_hold = now + (rng.chance(512) ? 2 : longint'(rng.below(8)));
    end
  endfunction

  function automatic void set_port(int port, bit rx, bit tx);
    if (rx && !rx_on[port]) card_sync_wait[port] = SYNC_SLOTS;
    rx_on[port] = rx;
    tx_on[port] = tx;
    ctrl_bus.rx_active[port] = rx;
    ctrl_bus.tx_active[port] = tx;
  endfunction

  // CREDIT_INIT writes and best-effort resets never share their effective
  // cycle with another update of the same port
  function automatic bit set_allowed(int port);
    return card_last_header[port] != now - 1 && set_cycle[port] != now;
  endfunction

  // The CREDIT_INIT register takes the written value at the end of the
  // pulse cycle, so its level changes one cycle after the pulse
  int level_port = -1;
  int level_value;

  // Register accesses complete at least two cycles apart, whatever the port
  longint last_access = -100;

  function automatic bit access_free();
    return now - last_access >= 2;
  endfunction

  function automatic void drive_registers();
    int port;
    if (level_port >= 0) begin
      init_level[level_port] = level_value;
      level_port             = -1;
    end
    if (be_request_valid && access_free()) begin
      be_request_valid = 0;
      last_access      = now;
      if (be_enable && !be_request) be_off_cycle = now;
      be_enable = be_request;
      ctrl_bus.be_enable = be_request;
    end
    if (lead_request_valid && ring_empty && access_free()) begin
      lead_request_valid = 0;
      last_access        = now;
      lead = lead_request;
      ctrl_bus.grant_lead = LEAD_W'(lead_request);
    end
    if (init_port_queue.size() > 0 && set_allowed(init_port_queue[0]) && ring_empty &&
        access_free()) begin
      port        = init_port_queue.pop_front();
      last_access = now;
      if (owed[port] > 0) owed_taint[port] = 1;
      credit_init_write[port] = 1'b1;
      credit_init_value       = COUNT_W'(init_value_queue[0]);
      level_port              = port;
      level_value             = init_value_queue.pop_front();
      init_write_cycle[port] = now;
      set_cycle[port]        = now;
      pool_activity[port]    = now;
      post(EV_INIT, port, 0, level_value, 1);
    end
    if (be_reset_queue.size() > 0 && set_allowed(be_reset_queue[0]) && access_free() &&
        now >= be_reset_hold) begin
      port        = be_reset_queue.pop_front();
      last_access = now;
      ctrl_bus.be_reset[port] = 1'b1;
      egress_reset(port);
      set_cycle[port]     = now;
      pool_activity[port] = now;
      post(EV_BE_RESET, port, 0, 0, 1);
    end
    if (frame_request_valid && ring_empty && rx_on == '0 && tx_on == '0 && access_free()) begin
      frame_request_valid = 0;
      last_access         = now;
      frame_loads++;
      frame_load  = 1'b1;
      frame_value = FRAME_W'(frame_request);
    end
  endfunction

  // Cells that left port p before the BE_RESET takes effect in the next
  // cycle are dropped by its line card, or their credits are returned at
  // once, ahead of the first credit count after the reset
  function automatic void egress_reset(int port);
    int early = 0;
    bit give_back = rng.chance(512);
    foreach (credit_due[port][k]) begin
      if (credit_due[port][k].depart <= now) early++;
    end
    for (int k = credit_due[port].size() - 1; k >= 0; k--) begin
      if (credit_due[port][k].depart <= now) credit_due[port].delete(k);
    end
    owed[port] -= early;
    if (give_back) card_credit[port] = wrap(longint'(card_credit[port]) + early);
    flight_resets++;
  endfunction

  // Refunds come in T(t) + 43 for an unused grant and in T(t) + 48 for a
  // cell whose output is off in the cycle before its departure slot
  function automatic void drive_refunds();
    egress_cell_t item;
    for (int port = 0; port < PORTS; port++) begin
      while (departing[port].size() > 0 && departing[port][0].depart <= now + 1) begin
        item = departing[port].pop_front();
        if (tx_on[port]) begin
          item.due = item.depart + 1 + longint'(rng.below(credit_delay_max + 1));
          credit_due[port].push_back(item);
        end else begin
          refund_due[port].push_back(item.depart);
        end
      end

      foreach (refund_due[port][k]) begin
        if (refund_due[port][k] <= now) begin
          refund_due[port].delete(k);
          ring_bus.refund[port] = 1'b1;
          pool_activity[port] = now;
          refund_total++;
          owed[port]--;
          post(EV_REFUND, port, 0, 0, 0);
          break;
        end
      end

      while (!credit_hold[port] && credit_due[port].size() > 0 && credit_due[port][0].due <= now) begin
        void'(credit_due[port].pop_front());
        card_credit[port] = wrap(longint'(card_credit[port]) + 1);
        owed[port]--;
      end
    end
  endfunction

  function automatic void clear_pulses();
    header_bus.valid         = '0;
    header_bus.request_valid = '0;
    header_bus.credit_valid  = '0;
    row_bus.row_valid        = 1'b0;
    ring_bus.read            = 1'b0;
    ring_bus.refund          = '0;
    ctrl_bus.be_reset        = '0;
    credit_init_write        = '0;
    frame_load               = 1'b0;
  endfunction

  function automatic void drive_levels();
    for (int port = 0; port < PORTS; port++) credit_init[port] <= COUNT_W'(init_level[port]);
  endfunction

  function automatic void stimulus();
    clear_pulses();
    drive_inputs();
  endfunction

  function automatic void drive_inputs();
    if (now % 8 == 0) slot_start();
    drive_registers();
    drive_refunds();
    drive_headers();
    if (timer_bus.cycle == 2 && now >= 32) begin
      ring_bus.read  = 1'b1;
      ring_bus.index = RING_W'((timer_position() - 4 + POSITIONS) % GRANT_RING_SLOTS);
    end
    if (timer_bus.cycle == 6) take_row();
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The register block and the crossbar are reset with the unit. Line cards
  // keep their counts, so every pair is baselined again afterwards.

  function automatic void register_reset();
    be_enable = 0;
    lead      = GRANT_LEAD_RESET;
    rx_on     = '0;
    tx_on     = '0;
    ctrl_bus.be_enable  = 1'b0;
    ctrl_bus.grant_lead = LEAD_W'(GRANT_LEAD_RESET);
    ctrl_bus.rx_active  = '0;
    ctrl_bus.tx_active  = '0;
    for (int port = 0; port < PORTS; port++) begin
      init_level[port]       = 0;
      init_write_cycle[port] = -100;
      set_cycle[port]        = -100;
      pool_activity[port]    = 0;
      card_off_slots[port]   = 0;
      card_last_header[port] = -100;
      refund_due[port].delete();
      departing[port].delete();
      owed[port]       = credit_due[port].size();
      owed_taint[port] = 1;
      credit_hold[port] = 0;
      expect_request[port].delete();
      expect_credit[port].delete();
      seen_request[port].delete();
      seen_credit[port].delete();
    end
    init_port_queue.delete();
    init_value_queue.delete();
    be_reset_queue.delete();
    be_request_valid   = 0;
    lead_request_valid = 0;
    level_port         = -1;
    last_access        = -100;
    be_reset_hold      = -100;
    port_request_valid = 0;
    occupancy.delete();
    for (int entry = 0; entry < HISTORY; entry++) begin
      departure_tag[entry] = -1;
      tx_tag[entry]        = -1;
      ring_tag[entry]      = -1;
      sent_tag[entry]      = -1;
    end
    foreach (starve_start[index]) starve_start[index] = -1;
    foreach (frame_wait[index]) frame_wait[index] = 0;
    reference.reset();
    shadow.reset();
    last_take_valid = 0;
    be_off_cycle = -1;
    reset_cycle  = 0;
  endfunction

  // At rst_n the pulses of updates still on their way are lost with the
  // unit's pipeline, so only the windows that have closed are judged
  function automatic void settle_pulses();
    for (int port = 0; port < PORTS; port++) begin
      match_pulses(0, port, 0);
      match_pulses(1, port, 0);
    end
  endfunction

  function automatic void flush_pulses();
    for (int port = 0; port < PORTS; port++) begin
      match_pulses(0, port, 1);
      match_pulses(1, port, 1);
    end
  endfunction

  // ==========================================================================
  // Cycle step
  // ==========================================================================
  // Runs at the falling edge: outputs of the cycle are read first, then the
  // inputs for the same cycle are driven.

  bit running;

  bit started;

  always @(negedge clk) begin
    if (running && !started) begin
      started = 1;
      rst_n = 1'b0;
      frame_load  = 1'b0;
      frame_value = '0;
      header_bus.request_port  = '0;
      header_bus.request_count = '0;
      header_bus.credit_count  = '0;
      row_bus.frame            = '0;
      row_bus.slot             = '0;
      row_bus.control          = 1'b0;
      row_bus.reserved         = '0;
    row_bus.select           = '0;
      ring_bus.index           = '0;
      credit_init_value        = '0;
      register_reset();
      clear_pulses();
      drive_levels();
      reset_left = 4;
    end else if (running) begin
      if (reset_request && rst_n) begin
        reset_request = 0;
        reset_left    = reset_length;
        settle_pulses();
        rst_n = 1'b0;
        clear_pulses();
        resets_done++;
      end else if (!rst_n) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          resets_released++;
          now = 0;
          register_reset();
          clear_pulses();
          first_cycle_accesses();
          drive_inputs();
          drive_levels();
        end
      end else begin
        now++;
        monitor();
        stimulus();
        drive_levels();
      end
    end
  end

  // Accesses in the first cycle after rst_n: a CREDIT_INIT write, a
  // best-effort reset and header updates on two ports
  function automatic void first_cycle_accesses();
    if (resets_done == 0) return;
    init_port_queue.push_back(0);
    init_value_queue.push_back(int'(rng.range(1, 40)));
    be_reset_queue.push_back(1 % PORTS);
    for (int port = 2 % PORTS; port < 4 && port < PORTS; port++) begin
      rx_on[port] = 1;
      send_header(port);
      rx_on[port] = 0;
    end
  endfunction

  // ==========================================================================
  // Scenario steps
  // ==========================================================================

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_slots(int slots);
    wait_cycles(8 * slots);
  endtask

  task automatic set_best_effort(bit value);
    be_request       = value;
    be_request_valid = 1;
    while (be_request_valid) wait_cycles(1);
    wait_cycles(1);
  endtask

  task automatic ports_on(bit [PORTS-1:0] rx, bit [PORTS-1:0] tx);
    rx_request         = rx;
    tx_request         = tx;
    port_request_valid = 1;
    wait_slots(1);
  endtask

  function automatic bit refunds_idle();
    for (int port = 0; port < PORTS; port++) begin
      if (refund_due[port].size() > 0 || departing[port].size() > 0) return 0;
    end
    return 1;
  endfunction

  // Best effort off, then wait for the ring to drain and the last refunds
  task automatic drain_ring();
    int slots = 0;
    set_best_effort(0);
    while (!(occupancy.size() == 0 && ring_empty && refunds_idle()) || slots < 2) begin
      wait_slots(1);
      slots++;
      if (slots > 200) begin
        fail($sformatf("ring_empty still low 200 slots after best effort was disabled in cycle %0d",
                       be_off_cycle));
        break;
      end
    end
    wait_slots(2);
  endtask

  task automatic write_credit_init(int port, int value);
    init_port_queue.push_back(port);
    init_value_queue.push_back(value);
    while (init_port_queue.size() > 0) wait_cycles(1);
    wait_cycles(4);
  endtask

  task automatic be_reset(int port);
    be_reset_queue.push_back(port);
    while (be_reset_queue.size() > 0) wait_cycles(1);
  endtask

  task automatic set_lead(int value);
    lead_request       = value;
    lead_request_valid = 1;
    while (lead_request_valid) wait_cycles(1);
    wait_cycles(1);
  endtask

  task automatic configure(int init_low, int init_high, int lead_value);
    for (int port = 0; port < PORTS; port++)
      write_credit_init(port, int'(rng.range(init_low, init_high)));
    if (lead_value != lead) set_lead(lead_value);
    ports_on('1, '1);

    // Every pair needs one GR refresh, which comes once in PORTS slots, before
    // its line card requests again after a baseline. An input granted in every
    // slot sends no refresh, so best effort starts only after two rounds.
    wait_slots(SYNC_SLOTS + 2 * PORTS);
    set_best_effort(1);
  endtask

  task automatic pulse_reset();
    longint released = resets_released;
    reset_length  = int'(rng.range(1, 5));
    reset_request = 1;
    wait (resets_released > released);
    wait_cycles(2);
  endtask

  // Reconfiguration in mid-run: drain, new pools and a new lead
  task automatic reconfigure(int init_low, int init_high, int lead_value);
    drain_ring();
    for (int port = 0; port < PORTS; port++) begin
      if (rng.chance(512)) write_credit_init(port, int'(rng.range(init_low, init_high)));
    end
    set_lead(lead_value);
    wait_slots(2);
    set_best_effort(1);
  endtask

  task automatic finish_run(int drain_slots);
    traffic_on    = 0;
    error_rate    = 0;
    excess_rate   = 0;
    toggle_rate   = 0;
    be_reset_rate = 0;
    wait_slots(drain_slots);
    drain_ring();
    headers_on = 0;
    wait_slots(8);
    flush_pulses();
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic run_random(int slots);
    random_timing = 1;
    header_rate   = 1024 / (BEATS + 4);
    rv_rate       = 900;
    cv_rate       = 700;
    arrival_rate  = 8;
    burst_max     = 12;
    lost_rate     = 30;
    absent_rate   = 60;
    error_rate    = 15;
    excess_rate   = 4;
    toggle_rate   = 2;
    be_reset_rate = 8;
    make_calendar(1);
    configure(1, 40, int'(rng.range(GRANT_LEAD_MIN, GRANT_LEAD_MAX)));
    traffic_on = 1;
    for (int phase = 0; phase < 4; phase++) begin
      arrival_rate = phase % 2 == 0 ? 6 : 40;
      wait_slots(slots / 4);
      if (phase == 1) reconfigure(1, 60, int'(rng.range(GRANT_LEAD_MIN, GRANT_LEAD_MAX)));
      if (phase == 2) make_calendar(3);
      if (phase == 3) make_calendar(4);
    end
    finish_run(60);
  endtask

  task automatic run_line_card(int slots, int lead_value, int other_lead);
    random_timing = 0;
    arrival_rate  = 16;
    burst_max     = 3;
    lost_rate     = 10;
    absent_rate   = 20;
    make_calendar(2);
    configure(4, 48, lead_value);
    traffic_on = 1;
    wait_slots(slots / 2);
    if (other_lead != lead_value) reconfigure(4, 48, other_lead);
    make_calendar(4);
    wait_slots(slots / 2);
    finish_run(60);
  endtask

  task automatic run_contention(int slots);
    random_timing = 0;
    backlog_all   = 1;
    make_calendar(0);
    configure(4000, 4000, GRANT_LEAD_RESET);
    credit_delay_max = 20;
    traffic_on = 1;
    wait_slots(slots / 2);
    report_share("free calendar");
    make_calendar(2);
    wait_slots(slots / 2);
    finish_run(40);
  endtask

  // Best effort off in mid-run, pools rewritten, and best-effort resets of a
  // line card with a short and a long queue
  task automatic run_best_effort(int slots);
    int     long_pair  = pair(0, 5 % PORTS);
    int     short_pair = pair(0, 3 % PORTS);
    longint short_grants;
    longint long_grants;
    random_timing = 0;
    arrival_rate  = 20;
    burst_max     = 3;
    absent_rate   = 30;
    make_calendar(1);
    configure(8, 32, GRANT_LEAD_RESET);
    traffic_on = 1;
    wait_slots(slots / 4);

    drain_ring();

    // A clamped credit step right before a lower CREDIT_INIT
    force_credit(1 % PORTS, wrap(longint'(reference.credit_base[1 % PORTS]) + init_level[1 % PORTS] + 5), 0);
    write_credit_init(1 % PORTS, (init_level[1 % PORTS] + 1) / 2);
    for (int port = 0; port < PORTS; port++) write_credit_init(port, int'(rng.range(2, 20)));
    set_best_effort(1);
    wait_slots(slots / 8);

    // A free calendar from here on, because at the proof size a random one
    // can leave pair (0, 3) free in no slot at all
    make_calendar(0);
    add_cells(short_pair, 100);
    add_cells(long_pair, 40000);
    wait_slots(slots / 8);
    be_reset(0);
    short_grants = pair_grants[short_pair];
    long_grants  = pair_grants[long_pair];
    wait_slots(slots / 4);

    // Both queues of line card 0 are served again after its baseline
    if (pair_grants[short_pair] == short_grants || pair_grants[long_pair] == long_grants)
      fail($sformatf("after BE_RESET of port 0, pairs (0, %0d) and (0, %0d) got %0d and %0d grants",
                     3 % PORTS, 5 % PORTS, pair_grants[short_pair] - short_grants,
                     pair_grants[long_pair] - long_grants));
    for (int port = 1; port < PORTS; port += 3) be_reset(port);
    wait_slots(slots / 4);
    $display("long queue: %0d cells waiting beyond the request window",
             card_backlog[long_pair]);
    finish_run(60);
  endtask

  task automatic run_ports(int slots);
    random_timing = 0;
    arrival_rate  = 30;
    burst_max     = 4;
    toggle_rate   = 12;
    make_calendar(1);
    configure(16, 40, GRANT_LEAD_RESET);
    traffic_on = 1;
    wait_slots(slots / 2);
    toggle_rate = 0;
    wait_slots(4 * PORTS);
    // Port reset of one output with grants in the ring
    ports_on(~(PORTS'(1) << (PORTS - 1)), ~(PORTS'(1) << (PORTS - 1)));
    wait_slots(slots / 4);
    ports_on('1, '1);
    wait_slots(slots / 4);
    finish_run(60);
  endtask

  task automatic run_reset(int slots);
    random_timing = 1;
    header_rate   = 1024 / (BEATS + 2);
    arrival_rate  = 20;
    burst_max     = 6;
    lost_rate     = 20;
    absent_rate   = 40;
    make_calendar(1);
    configure(4, 40, GRANT_LEAD_RESET);
    traffic_on = 1;
    for (int round = 0; round < 3; round++) begin
      wait_slots(slots / 4);
      pulse_reset();
      configure(4, 40, int'(rng.range(GRANT_LEAD_MIN, GRANT_LEAD_MAX)));
    end
    wait_slots(slots / 4);
    finish_run(60);
  endtask

  // Boundary reports on a few pairs, then random faults
  task automatic run_errors(int slots);
    int     index = pair(0, 1 % PORTS);
    longint queue_grants;
    random_timing = 0;
    arrival_rate  = 12;
    burst_max     = 3;
    make_calendar(1);
    configure(4, 24, GRANT_LEAD_RESET);
    traffic_on = 1;
    wait_slots(slots / 4);

    // A queue of exactly 32,767 beyond the known count is legal, 32,768 is not
    add_cells(index, 40000);
    wait_slots(4 * PORTS);
    force_report(0, 1 % PORTS, wrap(longint'(reference.granted[index]) + HALF_RANGE));
    force_report(0, 1 % PORTS, wrap(longint'(reference.req[index]) - HALF_RANGE));
    force_report(0, 1 % PORTS, wrap(longint'(reference.granted[index]) + HALF_RANGE - 1));
    force_credit(2 % PORTS, wrap(longint'(reference.credit_base[2 % PORTS]) + HALF_RANGE));
    force_credit(2 % PORTS, wrap(longint'(reference.credit_base[2 % PORTS]) + HALF_RANGE - 1));
    queue_grants = pair_grants[index];
    wait_slots(slots / 4);
    if (pair_grants[index] == queue_grants)
      fail($sformatf("pair (0, %0d) with a long queue got no grant after the boundary reports",
                     1 % PORTS));

    error_rate  = 60;
    excess_rate = 20;
    wait_slots(slots / 2);
    finish_run(60);
  endtask

  // Waits until every cell toward the output has its credit back and the
  // pool is full, as software must before a CREDIT_INIT write
  task automatic wait_credit_home(int port);
    int slots = 0;
    while (owed[port] != 0 || departing[port].size() > 0 || credit_due[port].size() > 0 ||
           reference.pool[port] != init_level[port] || int'(credit_pool[port]) != init_level[port]) begin
      wait_slots(1);
      slots++;
      if (slots > 400) begin
        fail($sformatf("pool %0d is %0d with %0d cells owed, CREDIT_INIT %0d, after 400 slots",
                       port, credit_pool[port], owed[port], init_level[port]));
        break;
      end
    end
  endtask

  task automatic wait_pool_empty(int port, int limit);
    int slots = 0;
    while (reference.pool[port] != 0 && slots < limit) begin
      wait_slots(1);
      slots++;
    end
    if (reference.pool[port] != 0)
      fail($sformatf("pool %0d still %0d after %0d slots of traffic", port, reference.pool[port],
                     limit));
  endtask

  task automatic wait_baseline(int port);
    int slots = 0;
    while (reference.credit_waiting[port] && slots < 20) begin
      wait_slots(1);
      slots++;
    end
    if (reference.credit_waiting[port])
      fail($sformatf("credit counter of port %0d has no baseline 20 slots after its BE_RESET", port));
  endtask

  // Random BE_RESETs under traffic, then one output reset with its egress
  // credits held, then one with more grants in flight than its CREDIT_INIT
  task automatic run_flight(int slots);
    int port = 2 % PORTS;
    int errors_before;
    random_timing = 0;
    arrival_rate  = 24;
    burst_max     = 4;
    lost_rate     = 10;
    absent_rate   = 512;
    toggle_rate   = 2;
    be_reset_rate = 80;
    make_calendar(1);
    configure(4, 40, int'(rng.range(GRANT_LEAD_MIN, GRANT_LEAD_MAX)));
    traffic_on = 1;
    wait_slots(slots / 2);

    be_reset_rate = 0;
    toggle_rate   = 0;
    lost_rate     = 0;
    absent_rate   = 0;
    drain_ring();
    $display("random phase: %0d BE_RESETs, %0d with grants in flight, %0d with a refund, %0d credit errors",
             flight_resets, reference.busy_resets, reference.refund_resets, credit_errors);
    if (reference.busy_resets == 0) fail("no BE_RESET met a grant in flight");
    if (reference.refund_resets == 0) fail("no BE_RESET took effect with a refund of its port");
    if (credit_errors != 0)
      fail($sformatf("%0d credit_error pulses with no credit fault sent", credit_errors));

    // Reset with egress credits held
    backlog_all = 1;
    wait_credit_home(port);
    set_lead(int'(rng.range(16, GRANT_LEAD_MAX)));
    write_credit_init(port, 40);
    credit_hold[port] = 1;
    set_best_effort(1);
    wait_slots(8);
    set_best_effort(0);
    wait_cycles(int'(rng.range(0, 4 * lead)));
    be_reset(port);
    drain_ring();
    wait_slots(4);
    $display("held reset of output %0d: %0d grants in flight, pool %0d, %0d cells owed",
             port, reference.reset_flight[port], credit_pool[port], owed[port]);
    if (reference.reset_flight[port] <= 0)
      fail($sformatf("no grant to output %0d in flight at its BE_RESET", port));
    if (int'(credit_pool[port]) + owed[port] != init_level[port])
      fail($sformatf("after BE_RESET pool %0d and %0d owed cells of output %0d exceed CREDIT_INIT %0d",
                     credit_pool[port], owed[port], port, init_level[port]));
    wait_baseline(port);
    errors_before     = credit_error_count[port];
    credit_hold[port] = 0;
    wait_credit_home(port);
    if (credit_error_count[port] != errors_before)
      fail($sformatf("credit_error on output %0d when the credits of its grants in flight came back",
                     port));

    // Reset with more grants in flight than CREDIT_INIT
    write_credit_init(port, 3);
    credit_hold[port] = 1;
    set_best_effort(1);
    wait_pool_empty(port, 40);
    force_credit(port, wrap(longint'(card_credit[port]) + 8), 0);
    wait_slots(1);
    wait_pool_empty(port, 40);
    set_best_effort(0);
    wait_slots(3);
    be_reset(port);
    drain_ring();
    wait_slots(4);
    $display("saturated reset of output %0d: %0d grants in flight, CREDIT_INIT %0d, pool %0d",
             port, reference.reset_flight[port], init_level[port], credit_pool[port]);
    if (reference.reset_flight[port] <= init_level[port])
      fail($sformatf("output %0d had %0d grants in flight at its BE_RESET, not above CREDIT_INIT %0d",
                     port, reference.reset_flight[port], init_level[port]));
    if (credit_pool[port] != 0)
      fail($sformatf("pool %0d is %0d after a BE_RESET with more grants in flight than CREDIT_INIT",
                     port, credit_pool[port]));
    wait_baseline(port);
    credit_hold[port] = 0;
    backlog_all       = 0;
    set_best_effort(1);
    wait_slots(slots / 4);
    finish_run(60);
  endtask

  // Output 1 is granted until its pool of 32,767 is empty while its link
  // carries no header, then the line card returns every credit in one step
  task automatic run_outage(int slots);
    int          port = 1 % PORTS;
    int unsigned step;
    int          request_before;
    int          credit_before;
    longint      grants_before;
    random_timing    = 0;
    lost_rate        = 0;
    absent_rate      = 0;
    credit_delay_max = 40;
    backlog_all      = 1;
    make_calendar(0);
    configure(4, 20, GRANT_LEAD_RESET);
    traffic_on = 1;
    wait_slots(40);

    drain_ring();
    wait_credit_home(port);
    write_credit_init(port, HALF_RANGE - 1);
    link_down[port] = 1;
    set_best_effort(1);
    wait_pool_empty(port, slots);
    set_best_effort(0);
    drain_ring();
    while (departing[port].size() > 0 || credit_due[port].size() > 0) wait_slots(1);

    step = (card_credit[port] - card_last_cv[port]) & COUNT_MASK;
    $display("outage of port %0d: credit step %0d", port, step);
    if (step != HALF_RANGE - 1)
      fail($sformatf("outage ended with a credit step of %0d, not 32,767", step));
    request_before  = request_error_count[port];
    credit_before   = credit_error_count[port];
    link_down[port] = 0;
    wait_slots(4);
    if (request_error_count[port] != request_before)
      fail("credit step of 32,767 after the outage counted as a request error");
    if (credit_error_count[port] != credit_before)
      fail("credit step of 32,767 after the outage raised credit_error");
    if (int'(credit_pool[port]) != HALF_RANGE - 1)
      fail($sformatf("pool %0d is %0d after the credit step, expected 32,767", port, credit_pool[port]));

    grants_before = 0;
    for (int input_port = 0; input_port < PORTS; input_port++)
      grants_before += pair_grants[pair(input_port, port)];
    set_best_effort(1);
    wait_slots(16);
    for (int input_port = 0; input_port < PORTS; input_port++)
      grants_before -= pair_grants[pair(input_port, port)];
    if (grants_before == 0) fail($sformatf("output %0d not granted after the outage", port));
    backlog_all = 0;
    finish_run(60);
  endtask

  // A CREDIT_INIT write in the first cycle of RING_EMPTY after the last
  // grant. Even rounds refund that grant in T + 43, odd rounds forward it to
  // an output turned off and refund it in T + 48. Cells of earlier slots
  // still in the ring are absent, so their refunds come first.
  task automatic run_ring_edge(int slots);
    int     rounds = 8;
    longint last_slot;
    int     entry;
    int     errors_before;
    bit     queued[PORTS];
    random_timing    = 0;
    backlog_all      = 1;
    credit_delay_max = 16;
    make_calendar(1);
    configure(8, 40, GRANT_LEAD_RESET);
    traffic_on = 1;
    for (int round = 0; round < rounds; round++) begin
      wait_slots(slots / (2 * rounds));
      set_best_effort(0);
      wait_slots(2);
      if (occupancy.size() == 0) begin
        fail($sformatf("round %0d: no grant before best effort was disabled", round));
        continue;
      end
      last_slot      = occupancy[occupancy.size()-1].slot_index;
      absent_through = round % 2 == 0 ? last_slot : last_slot - 1;
      if (round % 2 == 1) tx_off_slot = last_slot + 5;

      // Outputs of the last grant are written first
      entry = int'(last_slot % HISTORY);
      foreach (queued[port]) queued[port] = 0;
      for (int port = 0; port < PORTS; port++) begin
        if (ring_input[entry][port] >= 0) begin
          init_port_queue.push_back(port);
          init_value_queue.push_back(int'(rng.range(4, 40)));
          queued[port] = 1;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (!queued[port]) begin
          init_port_queue.push_back(port);
          init_value_queue.push_back(int'(rng.range(4, 40)));
        end
      end
      errors_before = int'(credit_errors);
      while (init_port_queue.size() > 0) wait_cycles(1);
      wait_slots(4);
      if (int'(credit_errors) != errors_before)
        fail($sformatf("round %0d: %0d credit_error pulses after CREDIT_INIT writes at the rise of ring_empty",
                       round, int'(credit_errors) - errors_before));
      for (int port = 0; port < PORTS; port++) begin
        if (int'(credit_pool[port]) != init_level[port])
          fail($sformatf("round %0d: pool %0d is %0d after the write of %0d", round, port,
                         credit_pool[port], init_level[port]));
      end

      absent_through = -1;
      if (round % 2 == 1) ports_on(rx_on, '1);
      set_lead(int'(rng.range(GRANT_LEAD_MIN, GRANT_LEAD_MAX)));
      set_best_effort(1);
    end
    backlog_all = 0;
    finish_run(60);
  endtask

  // FRAME_LOAD with every port disabled, once the ring is empty. At the proof
  // size the load moves the ring index of every later slot.
  task automatic run_frame_load(int slots);
    int rounds = 6;
    longint loads_before = frame_loads;
    random_timing = 0;
    arrival_rate  = 30;
    burst_max     = 4;
    lost_rate     = 10;
    absent_rate   = 20;
    make_calendar(1);
    configure(4, 40, GRANT_LEAD_RESET);
    traffic_on = 1;
    for (int round = 0; round < rounds; round++) begin
      wait_slots(slots / (rounds + 1));
      ports_on('0, '0);
      frame_request       = int'(rng.below(65536));
      frame_request_valid = 1;
      while (frame_request_valid) wait_cycles(1);
      wait_cycles(2);
      ports_on('1, '1);
    end
    wait_slots(slots / (rounds + 1));
    if (frame_loads - loads_before != rounds)
      fail($sformatf("%0d frame loads made, %0d requested", frame_loads - loads_before, rounds));
    finish_run(60);
  endtask

  // Slots before the first switchover reserve nothing and carry the selects
  // the bank held. Every pair must be granted before a calendar is loaded.
  task automatic run_no_calendar(int slots);
    int missing = 0;
    random_timing = 0;
    backlog_all   = 1;
    make_calendar(0);
    configure(8, 40, GRANT_LEAD_RESET);
    traffic_on = 1;
    wait_slots(slots / 2);
    foreach (pair_grants[index]) begin
      if (pair_grants[index] == 0) missing++;
    end
    report_share("no calendar");
    if (missing > 0)
      fail($sformatf("%0d pairs without a grant before the first switchover", missing));
    make_calendar(1);
    backlog_all = 0;
    arrival_rate = 20;
    wait_slots(slots / 2);
    finish_run(60);
  endtask

  // Line card 0 keeps cells for outputs 1 and 2, which are free together
  // only in slot 1, and every other queue is empty. Both pairs must share
  // slot 1 over the frames.
  task automatic run_blocked_pair(int slots);
    int     first_pair  = pair(0, 1);
    int     second_pair = pair(0, 2);
    int     frames;
    longint first_grants;
    longint second_grants;
    random_timing = 0;
    arrival_rate  = 0;
    foreach (card_req[index]) card_req[index] = card_known[index];
    backlog_pair[first_pair]  = 1;
    backlog_pair[second_pair] = 1;
    make_blocking_calendar();
    configure(100, 100, GRANT_LEAD_RESET);
    traffic_on    = 1;
    wait_slots(SLOTS);
    first_grants  = pair_grants[first_pair];
    second_grants = pair_grants[second_pair];
    frames        = slots / SLOTS;
    wait_slots(frames * SLOTS);
    first_grants  = pair_grants[first_pair] - first_grants;
    second_grants = pair_grants[second_pair] - second_grants;
    $display("blocked pair: pairs (0, 1) and (0, 2) got %0d and %0d grants in %0d frames",
             first_grants, second_grants, frames);
    if (second_grants < frames / FRAME_LIMIT || first_grants < frames / FRAME_LIMIT)
      fail($sformatf("pairs (0, 1) and (0, 2) got %0d and %0d grants in %0d frames, %0d each expected at least",
                     first_grants, second_grants, frames, frames / FRAME_LIMIT));
    backlog_pair[first_pair]  = 0;
    backlog_pair[second_pair] = 0;
    finish_run(60);
  endtask

  // One header with the given field, in the line card's own header cycle
  task automatic force_report(int port, int output_port, int unsigned value);
    forced_port   = port;
    forced_output = output_port;
    forced_credit = 0;
    forced_value  = value;
    forced_valid  = 1;
    while (forced_valid) wait_cycles(1);
    wait_slots(2);
  endtask

  task automatic force_credit(int port, int unsigned value, int settle_slots = 2);
    forced_port   = port;
    forced_credit = 1;
    forced_value  = value;
    forced_valid  = 1;
    while (forced_valid) wait_cycles(1);
    wait_slots(settle_slots);
  endtask

  function automatic void report_share(string label);
    longint low  = -1;
    longint high = 0;
    foreach (pair_grants[index]) begin
      if (low < 0 || pair_grants[index] < low) low = pair_grants[index];
      if (pair_grants[index] > high) high = pair_grants[index];
    end
    $display("share %s: grants per pair %0d to %0d, longest wait %0d slots, bound %0d, %0d frames in one slot, bound %0d",
             label, low, high, longest_wait, STARVE_LIMIT, longest_frames, FRAME_LIMIT);
    if ($test$plusargs("pairs")) begin
      foreach (pair_grants[index])
        $display("pair %0d %0d: %0d grants in %0d requested slots", index / PORTS, index % PORTS,
                 pair_grants[index], pair_requests[index]);
    end
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  int run_slots;

  initial begin
    int unsigned seed_arg;
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("test=%s", test_kind));
    if ($value$plusargs("seed=%d", seed_arg)) seed = longint'(seed_arg);
    run_slots = 4000;
    void'($value$plusargs("slots=%d", run_slots));
    void'($value$plusargs("trace_port=%d", trace_port));

    rng       = new(seed);
    reference = new(PORTS);
    shadow    = new(PORTS);
    init_cards();
    foreach (pair_grants[index]) pair_grants[index] = 0;
    foreach (backlog_pair[index]) backlog_pair[index] = 0;

    running    = 1;

    // rst_n starts at a random value, so the release is taken from the step
    wait (resets_released > 0);
    wait_cycles(2);

    // Frame numbers near the wrap, loaded while disabled
    frame_request       = 65536 - int'(rng.range(1, 3));
    frame_request_valid = 1;
    wait_cycles(2);

    case (test_kind)
      "random":     run_random(run_slots);
      "line_card":  run_line_card(run_slots, GRANT_LEAD_RESET, GRANT_LEAD_RESET);
      "lead_min":   run_line_card(run_slots, GRANT_LEAD_MIN, GRANT_LEAD_MAX);
      "lead_max":   run_line_card(run_slots, GRANT_LEAD_MAX, GRANT_LEAD_MIN);
      "contention": run_contention(run_slots);
      "best_effort": run_best_effort(run_slots);
      "ports":      run_ports(run_slots);
      "reset":      run_reset(run_slots);
      "errors":     run_errors(run_slots);
      "flight":     run_flight(run_slots);
      "outage":     run_outage(run_slots);
      "ring_edge":  run_ring_edge(run_slots);
      "frame_load": run_frame_load(run_slots);
      "no_calendar": run_no_calendar(run_slots);
      "blocked_pair": run_blocked_pair(run_slots);
      default:      fail($sformatf("unknown test %s", test_kind));
    endcase

    report_share("run");
    $display("stats: %0d slots, %0d grants, %0d refunds, %0d strobes, %0d ring entries, %0d pool checks, %0d request errors, %0d credit errors, %0d resets",
             slots_taken, grant_total, refund_total, strobe_checks, ring_checks, pool_checks,
             request_errors, credit_errors, resets_done);
    if (strobe_checks == 0 || ring_checks == 0 || pool_checks == 0)
      fail("a check never ran");
    if (grant_total == 0) fail("no grant in the whole run");
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish(0);
  end

  // Stop early once the run has clearly failed
  always @(negedge clk) begin
    if (error_count >= ERROR_LIMIT) begin
      $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
      $finish(0);
    end
  end

endmodule
