// ----------------------------------------------------------------------------
// eo_sched_tb_pkg.sv : credit scheduler model and testbench random source
// ----------------------------------------------------------------------------

package eo_sched_tb_pkg;

  localparam int unsigned COUNT_MASK = 32'hFFFF;
  localparam int unsigned HALF_RANGE = 32'h8000;

  // ==========================================================================
  // Random source
  // ==========================================================================
  // xorshift64*, so a run depends on its seed alone and not on how often
  // the simulator's own generator is called.

  class sched_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'((next() >> 16) % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    // True with probability num / 1024
    function bit chance(int unsigned num);
      return below(1024) < num;
    endfunction
  endclass

  // ==========================================================================
  // Update events
  // ==========================================================================
  // effective is the cycle that section 9.4 compares with c(t) - 2: a header
  // update counts from its valid cycle + 2, a refund from its own cycle and a
  // register write from the cycle after its pulse.

  typedef enum int {
    EV_REQUEST,
    EV_CREDIT,
    EV_REFUND,
    EV_INIT,
    EV_BE_RESET
  } event_kind_e;

  typedef struct {
    longint      effective;
    longint      cycle;
    event_kind_e kind;
    int          port;
    int          target;
    int unsigned value;
  } sched_event_t;

  // A grant to one output, in flight from its application up to cycle done,
  // which is T(t) + 43 for a refunded grant and T(t) + 48 for a cell that
  // departs or is refunded by its transmit port. done is -1 until the
  // crossbar has read the ring entry.
  typedef struct {
    int     output_port;
    longint slot_index;
    longint done;
  } flight_t;

  typedef enum int {
    ERR_REQUEST,
    ERR_CREDIT
  } error_kind_e;

  typedef struct {
    error_kind_e kind;
    int          port;
    longint      cycle;
  } error_event_t;

  // Row and register state taken in cycle c(t)
  typedef struct {
    longint      slot_index;
    longint      take_cycle;
    int          frame;
    int          slot;
    int          position_index;
    bit          control;
    bit          be_enable;
    int          lead;
    bit [63:0]   reserved;
    bit [63:0]   reserved_input;
    bit [63:0]   schedulable;
  } slot_context_t;

  // Fields sent to one transmit port acting as input
  typedef struct {
    bit          grant;
    bit          refresh;
    int          port;
    int unsigned count;
    int          lead;
  } tx_fields_t;

  // ==========================================================================
  // Credit scheduler model
  // ==========================================================================

  class sched_model;
    int          ports;

    // Pair and port state
    int unsigned req[];
    int unsigned granted[];
    bit          waiting[];
    int unsigned credit_base[];
    bit          credit_waiting[];
    int          pool[];
    int          credit_init[];

    // Updates not yet used for a slot, in order of effective cycle
    sched_event_t pending[$];

    // Results of the last slot
    bit          free_input[];
    bit          free_output[];
    bit          requested[];
    int          input_of_output[];
    int          output_of_input[];
    int          held_output[];
    longint      held_slot;
    int          last_output[];
    bit          reset_in_window[];
    int          refresh_pointer[];
    error_event_t errors[$];

    // Grants in flight and the count taken by the last BE_RESET of a port
    flight_t     flights[$];
    int          reset_flight[];
    int          reset_pool[];
    int          busy_resets;
    int          refund_resets;

    function new(int ports_value);
      ports           = ports_value;
      req             = new[ports * ports];
      granted         = new[ports * ports];
      waiting         = new[ports * ports];
      requested       = new[ports * ports];
      credit_base     = new[ports];
      credit_waiting  = new[ports];
      pool            = new[ports];
      credit_init     = new[ports];
      free_input      = new[ports];
      free_output     = new[ports];
      input_of_output = new[ports];
      output_of_input = new[ports];
      held_output     = new[ports];
      last_output     = new[ports];
      reset_in_window = new[ports];
      refresh_pointer = new[ports];
      reset_flight    = new[ports];
      reset_pool      = new[ports];
      reset();
    endfunction

    function void reset();
      foreach (req[k]) begin
        req[k]     = 0;
        granted[k] = 0;
        waiting[k] = 1;
      end
      for (int p = 0; p < ports; p++) begin
        credit_base[p]    = 0;
        credit_waiting[p] = 1;
        pool[p]           = 0;
        credit_init[p]    = 0;
        held_output[p]    = -1;
        last_output[p]    = -1;
        reset_in_window[p] = 0;
        refresh_pointer[p] = 0;
        reset_flight[p]    = -1;
        reset_pool[p]      = -1;
      end
      held_slot = -1;
      pending.delete();
      errors.delete();
      flights.delete();
    endfunction

    function int pair(int input_port, int output_port);
      return input_port * ports + output_port;
    endfunction

    function int unsigned outstanding(int input_port, int output_port);
      return (req[pair(input_port, output_port)] - granted[pair(input_port, output_port)])
          & COUNT_MASK;
    endfunction

    // True while an update that can move pool[port] waits for its slot
    function bit pool_pending(int port);
      foreach (pending[k]) begin
        if (pending[k].kind != EV_REQUEST && pending[k].port == port) return 1;
      end
      return 0;
    endfunction

    // Within one effective cycle a register write comes first, then header
    // updates, then refunds, each group in arrival order
    function int rank(sched_event_t update);
      case (update.kind)
        EV_INIT, EV_BE_RESET: return 0;
        EV_REFUND:            return 2;
        default:              return 1;
      endcase
    endfunction

    function void push(sched_event_t update);
      int position = pending.size();
      while (position > 0 && (pending[position-1].effective > update.effective ||
             (pending[position-1].effective == update.effective &&
              rank(pending[position-1]) > rank(update))))
        position--;
      pending.insert(position, update);
    endfunction

    function void add_to_pool(int port, int unsigned amount, longint cycle);
      pool[port] += int'(amount);
      if (pool[port] > credit_init[port]) begin
        pool[port] = credit_init[port];
        errors.push_back('{kind: ERR_CREDIT, port: port, cycle: cycle});
      end
    endfunction

    // A grant whose ring entry is not read yet is still in flight, because it
    // is done at T(t) + 43 at the earliest
    function int in_flight(int port, longint cycle);
      int count = 0;
      foreach (flights[k]) begin
        if (flights[k].output_port == port && (flights[k].done < 0 || flights[k].done >= cycle))
          count++;
      end
      return count;
    endfunction

    function void set_release(longint slot_index, int output_port, longint cycle);
      foreach (flights[k]) begin
        if (flights[k].slot_index == slot_index && flights[k].output_port == output_port)
          flights[k].done = cycle;
      end
    endfunction

    function void prune_flights(longint cycle);
      while (flights.size() > 0 && flights[0].done >= 0 && flights[0].done < cycle - 64)
        void'(flights.pop_front());
    endfunction

    // ------------------------------------------------------------------------
    // Update rules
    // ------------------------------------------------------------------------

    function void apply(sched_event_t update);
      int          index;
      int unsigned step;
      case (update.kind)
        EV_REQUEST: begin
          index = pair(update.port, update.target);
          if (update.target >= ports) begin
            // Outputs above PORTS - 1 are ignored without an error
          end else if (waiting[index]) begin
            req[index]     = update.value;
            granted[index] = update.value;
            waiting[index] = 0;
          end else if (((update.value - req[index]) & COUNT_MASK) >= HALF_RANGE ||
                       ((update.value - granted[index]) & COUNT_MASK) >= HALF_RANGE) begin
            errors.push_back('{kind: ERR_REQUEST, port: update.port, cycle: update.cycle});
          end else begin
            req[index] = update.value;
          end
        end
        EV_CREDIT: begin
          if (credit_waiting[update.port]) begin
            credit_base[update.port]    = update.value;
            credit_waiting[update.port] = 0;
          end else begin
            step = (update.value - credit_base[update.port]) & COUNT_MASK;
            if (step >= HALF_RANGE) begin
              errors.push_back('{kind: ERR_REQUEST, port: update.port, cycle: update.cycle});
            end else begin
              credit_base[update.port] = update.value;
              add_to_pool(update.port, step, update.cycle);
            end
          end
        end
        EV_REFUND: add_to_pool(update.port, 1, update.cycle);
        EV_INIT: begin
          credit_init[update.port] = int'(update.value);
          pool[update.port]        = int'(update.value);
        end
        EV_BE_RESET: begin
          reset_flight[update.port]    = in_flight(update.port, update.effective);
          pool[update.port]            = credit_init[update.port] > reset_flight[update.port] ?
                                         credit_init[update.port] - reset_flight[update.port] : 0;
          reset_pool[update.port]      = pool[update.port];
          if (reset_flight[update.port] > 0) busy_resets++;
          foreach (pending[k]) begin
            if (pending[k].kind == EV_REFUND && pending[k].port == update.port &&
                pending[k].effective == update.effective)
              refund_resets++;
          end
          credit_waiting[update.port]  = 1;
          reset_in_window[update.port] = 1;
          for (int output_port = 0; output_port < ports; output_port++)
            waiting[pair(update.port, output_port)] = 1;
        end
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Slot processing
    // ------------------------------------------------------------------------

    // Applies every update with an effective cycle up to c(t) - 2, then the
    // grants of the slot before, and marks the free ports and requested pairs
    function void take_slot(slot_context_t info);
      foreach (reset_in_window[port]) reset_in_window[port] = 0;
      prune_flights(info.take_cycle);
      while (pending.size() > 0 && pending[0].effective <= info.take_cycle - 2)
        apply(pending.pop_front());
      commit_grants();

      for (int port = 0; port < ports; port++) begin
        free_input[port]      = !info.control && !info.reserved_input[port] &&
                                info.schedulable[port];
        free_output[port]     = !info.control && !info.reserved[port] && info.schedulable[port];
        input_of_output[port] = -1;
        output_of_input[port] = -1;
      end

      for (int input_port = 0; input_port < ports; input_port++) begin
        for (int output_port = 0; output_port < ports; output_port++) begin
          requested[pair(input_port, output_port)] =
              info.be_enable && free_input[input_port] && free_output[output_port] &&
              !waiting[pair(input_port, output_port)] &&
              outstanding(input_port, output_port) != 0 && pool[output_port] != 0;
        end
      end
    endfunction

    // Wrapped wavefront from diagonal (f + t) mod PORTS
    function void match(slot_context_t info);
      int diagonal;
      int output_port;
      for (int step = 0; step < ports; step++) begin
        diagonal = (info.frame + info.slot + step) % ports;
        for (int input_port = 0; input_port < ports; input_port++) begin
          output_port = (input_port + diagonal) % ports;
          if (requested[pair(input_port, output_port)] && output_of_input[input_port] < 0 &&
              input_of_output[output_port] < 0) begin
            output_of_input[input_port]  = output_port;
            input_of_output[output_port] = input_port;
          end
        end
      end
    endfunction

    // Takes a matching from outside, as the shadow of the unit does
    function void set_match(int output_for_input[]);
      for (int port = 0; port < ports; port++) begin
        output_of_input[port] = -1;
        input_of_output[port] = -1;
      end
      for (int input_port = 0; input_port < ports; input_port++) begin
        if (output_for_input[input_port] >= 0 && output_for_input[input_port] < ports) begin
          output_of_input[input_port] = output_for_input[input_port];
          input_of_output[output_for_input[input_port]] = input_port;
        end
      end
    endfunction

    // Grants wait for the next slot and are applied after its window. A
    // grant to an input reset in that window still takes its credit but
    // leaves the pair's grant count alone. A grant taken from a pool that a
    // reset in that window emptied leaves it at zero.
    function void hold_grants(longint slot_index);
      for (int port = 0; port < ports; port++) held_output[port] = output_of_input[port];
      held_slot = slot_index;
    endfunction

    function void commit_grants();
      int index;
      for (int input_port = 0; input_port < ports; input_port++) begin
        last_output[input_port] = held_output[input_port];
        if (held_output[input_port] >= 0) begin
          index = pair(input_port, held_output[input_port]);
          if (!reset_in_window[input_port]) granted[index] = (granted[index] + 1) & COUNT_MASK;
          if (pool[held_output[input_port]] > 0) pool[held_output[input_port]]--;
          flights.push_back('{output_port: held_output[input_port], slot_index: held_slot,
                              done: -1});
        end
        held_output[input_port] = -1;
      end
    endfunction

    // Header fields for departure slot t - G, taken in the state of the
    // next slot: after its window and after the grants of slot t. Without a
    // grant the refresh names the pair of the input's refresh pointer.
    function tx_fields_t tx_fields(slot_context_t info, int input_port);
      tx_fields_t fields;
      int         refresh_port;
      fields       = '{grant: 0, refresh: 0, port: 0, count: 0, lead: 0};
      refresh_port = refresh_pointer[input_port];
      if (last_output[input_port] >= 0) begin
        fields.grant = 1;
        fields.port  = last_output[input_port];
        fields.count = granted[pair(input_port, fields.port)];
        fields.lead  = info.lead;
      end else if (!waiting[pair(input_port, refresh_port)]) begin
        fields.refresh = 1;
        fields.port    = refresh_port;
        fields.count   = granted[pair(input_port, refresh_port)];
      end
      return fields;
    endfunction

    // The pointer of an input moves on after every slot without a grant to it
    function void advance_refresh();
      for (int input_port = 0; input_port < ports; input_port++) begin
        if (last_output[input_port] < 0)
          refresh_pointer[input_port] = (refresh_pointer[input_port] + 1) % ports;
      end
    endfunction
  endclass

endpackage
