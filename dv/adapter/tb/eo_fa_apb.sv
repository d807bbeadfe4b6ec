// ----------------------------------------------------------------------------
// eo_fa_apb.sv : APB4 master with response checks and frequency probes
// ----------------------------------------------------------------------------

// Case accesses start exactly in their setup cycle and are checked against
// the completion rules, the response and the read value of their completion
// cycle. Setup accesses of the joined fabric start when the bus is free and
// must be accepted. Between case accesses the master reads CH_FREQ to see
// each clock recovery update of the expectations.

class eo_fa_apb_master;
  typedef enum {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  string        label;
  bit           strict;
  apb_record_t  accesses[$];
  int           head;
  int           end_cycle;
  bus_state_e   state;
  apb_record_t  current;
  bit           probing;
  int           setup_cycle;
  int           access_cycle;
  apb_bus_t     bus;
  int           completed;
  bit           trace;
  bit           slip;
  int           slipped;
  string        previous;

  // Frequency probes
  dpll_record_t probes[$];
  int           probe_ends[$];
  int           probe_head;
  dpll_record_t probe;
  change_t      frequencies[int][$];
  int           frequency_heads[int];
  int unsigned  frequency_address[int];
  int           probed;
  int           missed;
  int           superseded;

  function new(string name, bit case_accesses);
    label  = name;
    strict = case_accesses;
    trace  = $test$plusargs("apb_trace");
    slip   = $test$plusargs("let_accesses_slip");
    load_accesses('{}, 0);
  endfunction

  function void load_accesses(apb_record_t records[$], int last_cycle);
    accesses   = records;
    end_cycle  = last_cycle;
    head       = 0;
    state      = BUS_IDLE;
    probing    = 0;
    completed  = 0;
    slipped    = 0;
    previous   = "";
    bus        = '0;
    probes     = '{};
    probe_ends = '{};
    probe_head = 0;
    probed     = 0;
    missed     = 0;
    superseded = 0;
    frequencies.delete();
    frequency_heads.delete();
  endfunction

  // Each record is probed by a read that completes from its cycle + 1 up to
  // the next record of its channel, and the read returns f_c of the last
  // record before the completion cycle, as the case generator reads CH_FREQ
  function void load_probes(dpll_record_t records[$], int channels);
    int next[int];
    probes     = records;
    probe_ends = '{};
    for (int c = 0; c < channels; c++) begin
      frequency_address[c] = header_address("CH_FREQ", c);
      frequency_heads[c]   = 0;
      frequencies[c]       = '{};
    end
    foreach (probes[i]) probe_ends.push_back(end_cycle - 1);
    for (int i = probes.size() - 1; i >= 0; i--) begin
      if (next.exists(probes[i].channel)) probe_ends[i] = next[probes[i].channel];
      next[probes[i].channel] = probes[i].cycle;
      frequencies[probes[i].channel].push_front('{cycle: probes[i].cycle,
                                                  value: int'(probes[i].freq)});
    end
  endfunction

  function string describe(apb_record_t access);
    string direction;
    direction = access.write ? "write" : "read";
    return $sformatf("%s %s %s (stim line %0d)", label, direction, access.name, access.line);
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================
  // Called at the falling edge with the outputs of the cycle. done reports
  // a case or setup access that completed in this cycle.

  function void step(int cycle, bit pready, bit [31:0] prdata, bit pslverr, output bit done,
                     output apb_record_t record, output bit refused);
    done    = 0;
    refused = 0;
    record  = current;

    if (state == BUS_SETUP) begin
      state        = BUS_ACCESS;
      access_cycle = cycle;
      bus.penable  = 1;
    end

    if (state == BUS_ACCESS) begin
      if (pready) begin
        if (trace) begin
          $display("TRACE epoch %0d cycle %0d: %s, setup %0d, prdata 0x%08h pslverr %0d",
                   eo_fa_log::epoch, cycle, probing ? $sformatf("%s CH_FREQ probe", label) :
                   describe(current), setup_cycle, prdata, pslverr);
        end
        if (probing) finish_probe(cycle, prdata, pslverr);
        else finish_access(cycle, prdata, pslverr);
        done    = !probing;
        record  = current;
        previous = $sformatf("%s, set up in cycle %0d and complete in cycle %0d",
                             probing ? $sformatf("%s CH_FREQ probe", label) : describe(current),
                             setup_cycle, cycle);
        refused = pslverr;
        state   = BUS_IDLE;
        completed++;
      end else if (cycle - access_cycle >= ACCESS_LIMIT) begin
        eo_fa_log::error(cycle, $sformatf("%s not complete after %0d access cycles (%s)",
                                          probing ? $sformatf("%s CH_FREQ probe", label) :
                                          describe(current), ACCESS_LIMIT,
                                          "control and status, section 12.1"));
        state = BUS_IDLE;
        bus   = '0;
      end
      return;
    end

    bus = '0;
    if (head < accesses.size() && accesses[head].cycle <= cycle) begin
      if (strict && accesses[head].cycle < cycle && slip) begin
        slipped++;
      end else if (strict && accesses[head].cycle < cycle) begin
        eo_fa_log::error(cycle, $sformatf({"%s could not start in cycle %0d, the bus was busy ",
                                           "with %s"}, describe(accesses[head]),
                                          accesses[head].cycle, previous));
      end
      current = accesses[head];
      head++;
      probing = 0;
      start(cycle, current.write, current.address, current.data);
    end else if (strict) begin
      try_probe(cycle);
    end
  endfunction

  function void start(int cycle, bit write, int unsigned address, int unsigned data);
    setup_cycle = cycle;
    bus.psel    = 1;
    bus.penable = 0;
    bus.pwrite  = write;
    bus.paddr   = address[15:0];
    bus.pwdata  = write ? data : '0;
    state       = BUS_SETUP;
  endfunction

  // ==========================================================================
  // Completion
  // ==========================================================================

  function void finish_access(int cycle, bit [31:0] prdata, bit pslverr);
    int choice;
    if (!strict) begin
      if (pslverr != current.error) begin
        eo_fa_log::fatal($sformatf("epoch %0d cycle %0d: %s answered pslverr %0d", eo_fa_log::epoch,
                                   cycle, describe(current), pslverr));
      end
      return;
    end

    check_timing(cycle, describe(current), current.timing);
    if (pslverr != current.error) begin
      eo_fa_log::error(cycle, $sformatf("%s pslverr %0d, expected %0d (%s)", describe(current),
                                        pslverr, current.error, rules_of(current)));
      return;
    end
    if (current.write) return;
    choice = cycle - current.cycle - 1;
    if (choice < 0 || choice >= READ_CHOICES) return;
    if ((prdata & current.mask) != (current.values[current.single ? 0 : choice] & current.mask))
    begin
      eo_fa_log::error(cycle, $sformatf(
                       {"%s completing in cycle %0d read 0x%08h, expected 0x%08h under mask ",
                        "0x%08h (%s)"},
                       describe(current), cycle, prdata,
                       current.values[current.single ? 0 : choice], current.mask,
                       rules_of(current)));
    end
  endfunction

  // Completion cycles of section 12.1, a being the first access cycle
  function void check_timing(int cycle, string what, access_timing_e timing);
    int after;
    after = cycle - access_cycle;
    case (timing)
      TIMING_REGISTER: begin
        if (after != 1) begin
          eo_fa_log::error(cycle, $sformatf(
                           {"%s completed %0d cycles after its access phase began, the rule ",
                            "is 1 (control and status, section 12.1)"},
                           what, after));
        end
      end
      TIMING_SWITCH: begin
        if (after != 1 && after != 2) begin
          eo_fa_log::error(cycle, $sformatf(
                           {"%s completed %0d cycles after its access phase began, the rule ",
                            "is 1 or 2 (slot maps, section 12.1)"},
                           what, after));
        end
      end
      default: ;
    endcase
  endfunction

  function string rules_of(apb_record_t access);
    if (access.timing == TIMING_SLOW && !access.write && access.name.len() > 5 &&
        access.name.substr(access.name.len() - 1, access.name.len() - 1) == "]") begin
      return "counters, sections 13.1 and 13.2";
    end
    if (access.name.len() > 3 && access.name.substr(0, 2) == "MAP") begin
      return "slot maps, section 11";
    end
    if (access.name.len() > 6 && access.name.substr(0, 5) == "SWITCH") begin
      return "slot maps, section 11.3";
    end
    return "control and status, sections 12 and 13";
  endfunction

  // ==========================================================================
  // Frequency probes
  // ==========================================================================

  function void try_probe(int cycle);
    int next_access;
    next_access = head < accesses.size() ? accesses[head].cycle : end_cycle;
    if (next_access - cycle < PROBE_GUARD || end_cycle - cycle < PROBE_GUARD) return;
    while (probe_head < probes.size() && probe_ends[probe_head] < cycle + 2) begin
      if (probe_ends[probe_head] == probes[probe_head].cycle) superseded++;
      else missed++;
      probe_head++;
    end
    if (probe_head >= probes.size() || probes[probe_head].cycle + 1 > cycle + 2) return;
    probe   = probes[probe_head];
    probe_head++;
    probing = 1;
    start(cycle, 0, frequency_address[probe.channel], 0);
  endfunction

  function void finish_probe(int cycle, bit [31:0] prdata, bit pslverr);
    int unsigned expected;
    int          channel;
    channel = probe.channel;
    check_timing(cycle, $sformatf("%s CH_FREQ[%0d] probe", label, channel), TIMING_REGISTER);
    while (frequency_heads[channel] < frequencies[channel].size() &&
           frequencies[channel][frequency_heads[channel]].cycle < cycle) begin
      frequency_heads[channel]++;
    end
    expected = frequency_heads[channel] == 0 ? 0 :
        int'(frequencies[channel][frequency_heads[channel]-1].value);
    probed++;
    if (pslverr || prdata != expected) begin
      eo_fa_log::error(cycle, $sformatf(
                       {"%s CH_FREQ[%0d] read completing in cycle %0d gave 0x%08h pslverr %0d, ",
                        "f_c 0x%08h expected from the dpll record of exp line %0d (clock ",
                        "recovery, sections 4 and 5)"},
                       label, channel, cycle, prdata, pslverr, expected, probe.line));
    end
  endfunction

  // ==========================================================================
  // Epoch end
  // ==========================================================================

  function void finish(int cycle);
    if (state != BUS_IDLE && !probing) begin
      eo_fa_log::error(cycle, $sformatf("%s cut short by the end of the epoch", describe(current)));
    end
    for (int i = head; i < accesses.size(); i++) begin
      eo_fa_log::error(cycle, $sformatf("%s never issued", describe(accesses[i])));
    end
    missed += probes.size() - probe_head;
    state = BUS_IDLE;
    bus   = '0;
  endfunction
endclass
