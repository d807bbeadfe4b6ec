// ----------------------------------------------------------------------------
// eo_engine_tb.sv : schedule unit testbench against the reference vectors
// ----------------------------------------------------------------------------

module eo_engine_tb #(
    parameter int PORTS   = 32,
    parameter int SLOTS   = 1024,
    parameter int CONTROL = 64
);

  import eo_pkg::*;
  import eo_engine_tb_pkg::*;

  localparam int     CAPACITY       = SLOTS - SLOTS / CONTROL;
  localparam int     PERM_LIMIT     = 994;
  localparam longint CYCLE_LIMIT    = 4_000_000;
  localparam longint WATCHDOG       = 2 * CYCLE_LIMIT;
  localparam longint ABORT_WATCHDOG = 100_000;
  localparam longint CYCLE_SLACK    = 2;
  localparam int     ACCESS_LIMIT   = 64;
  localparam int     IDLE_CHECK     = 256;
  localparam int     ERROR_PRINTS   = 20;
  localparam int     SWITCH_AHEAD   = 1000;
  localparam int     SWEEP_BEFORE   = 10;
  localparam int     SWEEP_AFTER    = 1;

  // ==========================================================================
  // Clock, reset and buses
  // ==========================================================================

  logic               clk;
  logic               rst_n;
  logic               frame_load;
  logic [FRAME_W-1:0] frame_value;
  longint unsigned    cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  eo_timer_if timer_bus ();
  eo_engine_host_if engine_bus ();
  eo_cal_write_if #(.PORTS(PORTS)) write_bus ();
  eo_cal_host_if #(.PORTS(PORTS)) cal_bus ();
  eo_cal_xbar_if #(.PORTS(PORTS)) xbar_bus ();
  eo_cal_sched_if #(.PORTS(PORTS)) sched_bus ();

  assign cal_bus.engine_busy = engine_bus.busy;
  assign cal_bus.grant_lead  = LEAD_W'(GRANT_LEAD_RESET);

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

  eo_calendar_store #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_calendar (
      .clk   (clk),
      .rst_n (rst_n),
      .timer (timer_bus),
      .host  (cal_bus),
      .spread(write_bus),
      .xbar  (xbar_bus),
      .sched (sched_bus)
  );

  eo_schedule_unit #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .host    (engine_bus),
      .calendar(write_bus)
  );

  // ==========================================================================
  // Verdict
  // ==========================================================================

  string       test_name = "engine";
  int unsigned error_count;
  string       first_error;

  function automatic void fail(string text);
    error_count++;
    if (first_error == "") first_error = text;
    if (error_count <= ERROR_PRINTS) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  task automatic finish_test();
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish(0);
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Runs at the rising edge and sees the values of the cycle that ends there.
  // Tasks drive and look at the falling edge, so the handshake copies below
  // hold the last value each bus presented before that edge.

  logic                      demand_ack_seen;
  logic                      demand_error_seen;
  logic [DEMAND_W-1:0]       demand_read_seen;
  logic                      row_ack_seen;
  logic                      row_error_seen;
  cal_entry_t [PORTS-1:0]    row_read_seen;
  logic                      ctrl_ack_seen;
  logic                      ctrl_error_seen;
  logic                      busy_seen;

  // Run record
  bit                        run_open;
  bit                        run_ended;
  longint unsigned           start_cycle;
  longint unsigned           abort_cycle;
  longint unsigned           busy_fall_cycle;
  int                        start_phase;
  longint unsigned           first_present_cycle;
  int                        first_present_phase;
  longint unsigned           first_write_cycle;
  longint unsigned           last_write_cycle;
  int unsigned               write_total;
  int unsigned               write_count[SLOTS];
  longint unsigned           write_cycle[SLOTS];
  cal_entry_t [PORTS-1:0]    written_row[SLOTS];
  int unsigned               late_busy;
  int unsigned               early_valid;
  int unsigned               busy_returns;
  int unsigned               done_events;
  int unsigned               demand_error_events;
  int unsigned               internal_error_events;
  int unsigned               finish_pulses;
  int unsigned               finishes_after_abort;
  bit                        abort_taken;

  task automatic clear_run_record();
    run_ended             = 0;
    first_present_cycle   = 0;
    first_present_phase   = -1;
    first_write_cycle     = 0;
    last_write_cycle      = 0;
    write_total           = 0;
    late_busy             = 0;
    early_valid           = 0;
    busy_returns          = 0;
    done_events           = 0;
    demand_error_events   = 0;
    internal_error_events = 0;
    finish_pulses         = 0;
    finishes_after_abort  = 0;
    abort_taken           = 0;
    foreach (write_count[row]) begin
      write_count[row] = 0;
      write_cycle[row] = 0;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    demand_ack_seen   = engine_bus.ack;
    demand_error_seen = engine_bus.error;
    demand_read_seen  = engine_bus.read_demand;
    row_ack_seen      = cal_bus.ack;
    row_error_seen    = cal_bus.error;
    row_read_seen     = cal_bus.read_entry;
    ctrl_ack_seen     = cal_bus.ctrl_ack;
    ctrl_error_seen   = cal_bus.ctrl_error;
    busy_seen         = engine_bus.busy;

    if (rst_n) begin
      // Shadow writes
      if (write_bus.valid && run_open && !run_ended && first_present_cycle == 0) begin
        first_present_cycle = cycle;
        first_present_phase = int'(timer_bus.cycle);
      end
      if (write_bus.valid && write_bus.ready) begin
        if (!run_open || run_ended) begin
          fail($sformatf("shadow write to row %0d with no run busy", write_bus.row));
        end else if (int'(write_bus.row) >= SLOTS || int'(write_bus.row) % CONTROL == 0) begin
          fail($sformatf("shadow write to row %0d, not a data row", write_bus.row));
        end else begin
          if (write_total == 0) first_write_cycle = cycle;
          last_write_cycle = cycle;
          write_total++;
          write_count[int'(write_bus.row)]++;
          write_cycle[int'(write_bus.row)] = cycle;
          written_row[int'(write_bus.row)] = write_bus.entry;
        end
      end

      // Busy and status events
      if (run_open && !run_ended && cycle > start_cycle) begin
        if (cycle == start_cycle + 1 && !engine_bus.busy) late_busy++;
        if (engine_bus.busy && cycle > start_cycle + 1 && cal_bus.shadow_valid) early_valid++;
        if (!engine_bus.busy) begin
          run_ended       = 1;
          busy_fall_cycle = cycle;
        end
      end else if (run_ended && engine_bus.busy) begin
        busy_returns++;
      end
      done_events           += int'(engine_bus.done_event);
      demand_error_events   += int'(engine_bus.demand_error_event);
      internal_error_events += int'(engine_bus.internal_error_event);

      // Completion pulse of the spreader as the engine sees it
      if (u_unit.engine_perm.finished) begin
        finish_pulses++;
        if (abort_taken) finishes_after_abort++;
      end

      // Start and abort, taken at this edge
      if (engine_bus.start) begin
        clear_run_record();
        run_open    = 1;
        start_cycle = cycle;
        start_phase = int'(timer_bus.cycle);
      end
      if (engine_bus.abort) begin
        abort_cycle = cycle;
        abort_taken = 1;
      end
    end
  end

  // ==========================================================================
  // Host accesses
  // ==========================================================================
  // Every task is entered and left at a falling edge.

  task automatic reset_units();
    rst_n                   = 1'b0;
    frame_load              = 1'b0;
    frame_value             = '0;
    engine_bus.req          = 1'b0;
    engine_bus.write        = 1'b0;
    engine_bus.index        = '0;
    engine_bus.write_demand = '0;
    engine_bus.start        = 1'b0;
    engine_bus.abort        = 1'b0;
    cal_bus.req             = 1'b0;
    cal_bus.write           = 1'b0;
    cal_bus.active_bank     = 1'b0;
    cal_bus.row             = '0;
    cal_bus.write_entry     = '0;
    cal_bus.ctrl_req        = 1'b0;
    cal_bus.ctrl_op         = CTRL_ARM;
    cal_bus.ctrl_frame      = '0;
    run_open                = 0;
    clear_run_record();
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // The read value of the last access is left in demand_value
  int demand_value;

  task automatic demand_access(input bit write, input logic [2*PORT_W-1:0] index,
                               input logic [DEMAND_W-1:0] value, output bit refused);
    int waited = 0;
    engine_bus.req          = 1'b1;
    engine_bus.write        = write;
    engine_bus.index        = index;
    engine_bus.write_demand = value;
    do begin
      @(negedge clk);
      waited++;
    end while (!demand_ack_seen && waited < ACCESS_LIMIT);
    engine_bus.req = 1'b0;
    if (!demand_ack_seen) fail($sformatf("demand access %0d not acknowledged", index));
    demand_value = int'(demand_read_seen);
    refused      = demand_error_seen;
  endtask

  task automatic read_row(input logic [SLOT_W-1:0] row, output cal_entry_t [PORTS-1:0] entry,
                          output bit refused);
    int waited = 0;
    cal_bus.req         = 1'b1;
    cal_bus.write       = 1'b0;
    cal_bus.active_bank = 1'b0;
    cal_bus.row         = row;
    do begin
      @(negedge clk);
      waited++;
    end while (!row_ack_seen && waited < ACCESS_LIMIT);
    cal_bus.req = 1'b0;
    if (!row_ack_seen) fail($sformatf("shadow read of row %0d not acknowledged", row));
    entry   = row_read_seen;
    refused = row_error_seen;
  endtask

  // ctrl_ack must come exactly one cycle after the request. Busy as seen by
  // the request is left in ctrl_busy.
  bit ctrl_busy;

  task automatic calendar_ctrl(input ctrl_op_e op, input logic [FRAME_W-1:0] frame,
                               output bit refused);
    cal_bus.ctrl_req   = 1'b1;
    cal_bus.ctrl_op    = op;
    cal_bus.ctrl_frame = frame;
    @(negedge clk);
    cal_bus.ctrl_req = 1'b0;
    ctrl_busy        = busy_seen;
    @(negedge clk);
    if (!ctrl_ack_seen) fail($sformatf("no ctrl_ack one cycle after %s", op.name()));
    refused = ctrl_error_seen;
  endtask

  // With +start_cycle=N, START is held back to cycle N of a slot, so every run
  // meets the same bank schedule and its writes fall in the same cycles.
  int start_slot_cycle = -1;

  task automatic pulse_start();
    if (start_slot_cycle >= 0) begin
      while (int'(timer_bus.cycle) != start_slot_cycle) @(negedge clk);
    end
    engine_bus.start = 1'b1;
    @(negedge clk);
    engine_bus.start = 1'b0;
  endtask

  task automatic pulse_abort();
    engine_bus.abort = 1'b1;
    @(negedge clk);
    engine_bus.abort = 1'b0;
  endtask

  // ==========================================================================
  // Spread index of every data row
  // ==========================================================================
  // Computed here from the reversed-bits rule, only to name the permutation
  // behind a mismatching row.

  int spread_index[SLOTS];
  int spread_row[CAPACITY];

  function automatic void build_spread_index();
    int width = $clog2(SLOTS);
    int reversed;
    for (int row = 0; row < SLOTS; row++) spread_index[row] = -1;
    for (int n = 0; n < CAPACITY; n++) begin
      reversed = 0;
      for (int position = 0; position < width; position++) begin
        reversed |= ((n >> position) & 1) << (width - 1 - position);
      end
      spread_index[SLOTS-1-reversed] = n;
      spread_row[n] = SLOTS - 1 - reversed;
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic string row_text(cal_entry_t [PORTS-1:0] entry);
    string text = "";
    for (int port = PORTS - 1; port >= 0; port--) begin
      text = {text, $sformatf("%02X", {entry[port].reserved, 2'b00, entry[port].select})};
    end
    return text.toupper();
  endfunction

  function automatic string expected_text(engine_vectors vectors, int row);
    string text = "";
    for (int port = PORTS - 1; port >= 0; port--) begin
      text = {text, $sformatf("%02X", {vectors.calendar[row][port][5], 2'b00,
                                       vectors.calendar[row][port][4:0]})};
    end
    return text.toupper();
  endfunction

  function automatic bit row_matches(engine_vectors vectors, int row,
                                     cal_entry_t [PORTS-1:0] entry);
    for (int port = 0; port < PORTS; port++) begin
      if (entry[port] !== vectors.calendar[row][port]) return 0;
    end
    return 1;
  endfunction

  function automatic string row_origin(engine_vectors vectors, int row);
    int n = spread_index[row];
    return $sformatf("spread index %0d, permutation %0d", n, vectors.owner(n));
  endfunction

  function automatic logic [2*PORT_W-1:0] demand_index(int i, int j);
    return (2 * PORT_W)'(FILE_PORTS * i + j);
  endfunction

  task automatic write_demand(engine_vectors vectors);
    bit refused;
    for (int i = 0; i < PORTS; i++) begin
      for (int j = 0; j < PORTS; j++) begin
        demand_access(1, demand_index(i, j), DEMAND_W'(vectors.demand[FILE_PORTS*i+j]), refused);
        if (refused) fail($sformatf("demand write R[%0d][%0d] refused while idle", i, j));
      end
    end
  endtask

  task automatic check_demand(engine_vectors vectors, string when);
    bit refused;
    for (int i = 0; i < PORTS; i++) begin
      for (int j = 0; j < PORTS; j++) begin
        demand_access(0, demand_index(i, j), '0, refused);
        if (refused) begin
          fail($sformatf("demand read R[%0d][%0d] refused while idle", i, j));
        end else if (demand_value != int'(vectors.demand[FILE_PORTS*i+j])) begin
          fail($sformatf("demand R[%0d][%0d] reads %0d %s, written %0d", i, j, demand_value, when,
                         vectors.demand[FILE_PORTS*i+j]));
        end
      end
    end
  endtask

  // Every data row must match, and control rows are skipped because nothing
  // ever writes them and RAM contents are not reset.
  task automatic check_shadow(engine_vectors vectors, string when);
    cal_entry_t [PORTS-1:0] entry;
    bit                     refused;
    int                     mismatches = 0;
    for (int row = 0; row < SLOTS; row++) begin
      if (row % CONTROL == 0) continue;
      read_row(SLOT_W'(row), entry, refused);
      if (refused) begin
        fail($sformatf("shadow read of row %0d refused %s", row, when));
      end else if (!row_matches(vectors, row, entry)) begin
        mismatches++;
        fail($sformatf("shadow row %0d %s (%s): expected %s, read %s", row, when,
                       row_origin(vectors, row), expected_text(vectors, row),
                       row_text(entry)));
      end
      read_back[row] = entry;
    end
    $display("shadow %s: %0d data rows read, %0d differ from %s", when, CAPACITY, mismatches,
             vectors.prefix);
  endtask

  task automatic check_writes(engine_vectors vectors);
    int missing = 0;
    int repeated = 0;
    int differ = 0;
    for (int row = 0; row < SLOTS; row++) begin
      if (row % CONTROL == 0) continue;
      if (write_count[row] == 0) begin
        missing++;
        fail($sformatf("data row %0d never written (%s)", row, row_origin(vectors, row)));
      end else begin
        if (write_count[row] > 1) begin
          repeated++;
          fail($sformatf("data row %0d written %0d times", row, write_count[row]));
        end
        if (!row_matches(vectors, row, written_row[row])) begin
          differ++;
          fail($sformatf("write to row %0d (%s): expected %s, wrote %s", row,
                         row_origin(vectors, row), expected_text(vectors, row),
                         row_text(written_row[row])));
        end
      end
    end
    $display("writes: %0d taken, %0d rows missing, %0d repeated, %0d differ", write_total,
             missing, repeated, differ);
  endtask

  // ==========================================================================
  // Step cycles
  // ==========================================================================
  // Spans are counted from the cycle in which START takes effect, which is
  // the cycle of its pulse. The shadow bank serves the crossbar and the
  // credit scheduler in cycles 0 and 4 of a slot, and nothing else asks for
  // it during a run here, so a row presented in one of those cycles is
  // written one cycle later and any other row at once.

  function automatic int slot_phase(longint unsigned at);
    return int'((longint'(start_phase) + at - start_cycle) % longint'(CYCLES_PER_SLOT));
  endfunction

  function automatic longint unsigned bank_wait(longint unsigned at);
    int phase = slot_phase(at);
    return phase == CAL_XBAR_READ_CYC || phase == CAL_SCHED_READ_CYC ? 1 : 0;
  endfunction

  function automatic void print_steps(engine_vectors vectors);
    foreach (vectors.step_names[k]) begin
      $display("  %-12s first %6d  run %6d  x %0d cycles", vectors.step_names[k],
               vectors.first_steps[k], vectors.run_steps[k], vectors.step_cycles[k]);
    end
  endfunction

  function automatic void check_first_row(engine_vectors vectors);
    longint unsigned span;
    longint unsigned waited;
    if (first_present_cycle == 0 || first_write_cycle < first_present_cycle) begin
      fail("no first row presented in a completed run");
      return;
    end
    span   = first_present_cycle - start_cycle + 1;
    waited = first_write_cycle - first_present_cycle;
    $display("steps %s: first row presented in cycle %0d (model %0d), slot cycle %0d, wait %0d",
             vectors.prefix, span, vectors.first_row, first_present_phase, waited);
    if (span != longint'(vectors.first_row)) begin
      fail($sformatf("first row presented in cycle %0d of the run, expected %0d", span,
                     vectors.first_row));
      print_steps(vectors);
    end
    if (waited != bank_wait(first_present_cycle)) begin
      fail($sformatf("first row presented in slot cycle %0d written %0d cycles later",
                     first_present_phase, waited));
    end
  endfunction

  // Rows follow in stream order, one a cycle, and the first row of a
  // permutation comes no earlier than the cycle after its step ends. The
  // engine can also wait for the permutation FIFO, which no step counts, so
  // the write cycles are exact only up to the first permutation whose step
  // overlaps rows still to be written of as many earlier permutations as the
  // FIFO holds. From there on a row may only come later than this schedule.
  function automatic void check_row_timing(engine_vectors vectors);
    int              depth = int'(u_unit.PERM_FIFO_DEPTH);
    int              exact_until = int'(vectors.perm_count);
    int              n = 0;
    int              pending;
    int              row;
    int              off = 0;
    bit              exact;
    longint unsigned ready;
    longint unsigned present;
    longint unsigned expected;
    longint unsigned previous = 0;
    longint unsigned last_row[$];
    for (int k = 0; k < int'(vectors.perm_count); k++) begin
      ready   = start_cycle + longint'(vectors.step_ends[k]);
      pending = 0;
      foreach (last_row[j]) if (last_row[j] + 3 >= ready) pending++;
      if (k < exact_until && pending >= depth) exact_until = k;
      exact = k < exact_until;

      for (int t = 0; t < int'(vectors.weights[k]) && n < CAPACITY; t++) begin
        present  = previous + 1 > ready ? previous + 1 : ready;
        expected = present + bank_wait(present);
        row      = spread_row[n];
        if (write_count[row] == 1 &&
            (exact ? write_cycle[row] != expected : write_cycle[row] < expected)) begin
          off++;
          fail($sformatf("row %0d (permutation %0d) written in cycle %0d, %s %0d", row, k,
                         write_cycle[row] - start_cycle + 1, exact ? "expected" : "earliest",
                         expected - start_cycle + 1));
        end
        previous = expected;
        n++;
      end
      last_row.push_back(previous);
    end
    $display("steps %s: last row in cycle %0d (model %0d), exact for %0d of %0d permutations",
             vectors.prefix, last_write_cycle - start_cycle + 1, previous - start_cycle + 1,
             exact_until, vectors.perm_count);
    if (off != 0) $display("steps %s: %0d rows off the schedule", vectors.prefix, off);
  endfunction

  // ==========================================================================
  // Slot spacing of the read-back calendar
  // ==========================================================================
  // Measured from the rows read through the host port, without the model.

  cal_entry_t [PORTS-1:0] read_back[SLOTS];

  task automatic measure_spacing(engine_vectors vectors);
    int first_slot[PORTS][PORTS];
    int last_slot[PORTS][PORTS];
    int largest_gap[PORTS][PORTS];
    int slot_count[PORTS][PORTS];
    int connections = 0;
    int misses = 0;
    int gap;
    int input_port;
    int demand;
    for (int i = 0; i < PORTS; i++) begin
      for (int j = 0; j < PORTS; j++) begin
        first_slot[i][j]  = -1;
        largest_gap[i][j] = 0;
        slot_count[i][j]  = 0;
      end
    end
    for (int row = 0; row < SLOTS; row++) begin
      if (row % CONTROL == 0) continue;
      for (int j = 0; j < PORTS; j++) begin
        if (!read_back[row][j].reserved) continue;
        input_port = int'(read_back[row][j].select);
        if (input_port >= PORTS) continue;
        if (first_slot[input_port][j] < 0) begin
          first_slot[input_port][j] = row;
        end else begin
          gap = row - last_slot[input_port][j];
          if (gap > largest_gap[input_port][j]) largest_gap[input_port][j] = gap;
        end
        last_slot[input_port][j] = row;
        slot_count[input_port][j]++;
      end
    end
    for (int i = 0; i < PORTS; i++) begin
      for (int j = 0; j < PORTS; j++) begin
        demand = int'(vectors.demand[FILE_PORTS*i+j]);
        if (slot_count[i][j] != demand) begin
          fail($sformatf("calendar reserves %0d slots for (%0d, %0d), demand %0d",
                         slot_count[i][j], i, j, demand));
        end
        if (demand == 0 || slot_count[i][j] == 0) continue;
        connections++;
        gap = SLOTS - last_slot[i][j] + first_slot[i][j];
        if (gap > largest_gap[i][j]) largest_gap[i][j] = gap;
        if (largest_gap[i][j] * demand > 2 * CAPACITY) begin
          misses++;
          $display("miss input %0d output %0d k %0d gap %0d limit %.1f", i, j, demand,
                   largest_gap[i][j], 2.0 * CAPACITY / demand);
        end
      end
    end
    $display("target3: connections %0d, misses %0d", connections, misses);
  endtask

  // ==========================================================================
  // Engine runs
  // ==========================================================================

  int unsigned     last_perm_count;
  int unsigned     last_cycles;
  bit              arm_probe;
  bit              spacing;
  int unsigned     random_state = 1;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Demand accesses a few cycles into the run must be refused. The written
  // value differs from the loaded one, so an accepted write shows up in the
  // read-back after the run.
  int busy_demand_probes;

  task automatic probe_demand(engine_vectors vectors);
    bit refused;
    int i;
    int j;
    busy_demand_probes = 0;
    for (int k = 0; k < 2; k++) begin
      repeat (k == 0 ? 3 : 40) @(negedge clk);
      if (run_ended) return;
      busy_demand_probes += 2;
      i = int'(next_random() % PORTS);
      j = int'(next_random() % PORTS);
      demand_access(1, demand_index(i, j), DEMAND_W'(vectors.demand[FILE_PORTS*i+j] ^ 'h155),
                    refused);
      if (!refused && !run_ended) begin
        fail($sformatf("demand write R[%0d][%0d] accepted while busy", i, j));
      end
      demand_access(0, demand_index(i, j), '0, refused);
      if (!refused && !run_ended) begin
        fail($sformatf("demand read R[%0d][%0d] accepted while busy", i, j));
      end
    end
  endtask

  // An arm every other cycle while busy. The shadow is not valid then, so
  // every one must be refused.
  task automatic probe_arms(output int attempts);
    bit refused;
    attempts = 0;
    while (!run_ended) begin
      calendar_ctrl(CTRL_ARM, '0, refused);
      attempts++;
      if (ctrl_busy && !refused) fail("arm accepted while the engine is busy");
    end
  endtask

  // After completion the shadow must become armable. When the store does not
  // mark it valid by itself, COMMIT_VALID is issued as the registers would.
  task automatic arm_after_run();
    bit refused;
    repeat (4) @(negedge clk);
    if (cal_bus.shadow_valid) begin
      $display("arm: shadow valid at completion");
    end else begin
      $display("arm: shadow not valid at completion, COMMIT_VALID issued");
      calendar_ctrl(CTRL_COMMIT_VALID, '0, refused);
      if (refused) fail("COMMIT_VALID refused after completion");
    end
    calendar_ctrl(CTRL_ARM, '0, refused);
    if (refused) fail("arm refused after completion");
    calendar_ctrl(CTRL_DISARM, '0, refused);
    if (refused) fail("disarm refused");
  endtask

  task automatic wait_run_end(longint unsigned limit, output bit timed_out);
    timed_out = 0;
    while (!run_ended) begin
      @(negedge clk);
      if (cycle - start_cycle > limit) begin
        timed_out = 1;
        return;
      end
    end
  endtask

  task automatic check_status(engine_vectors vectors, bit complete_run);
    bit done_expected     = vectors.status == STATUS_OK;
    bit demand_expected   = vectors.status == STATUS_DEMAND_ERROR;
    bit internal_expected = vectors.status == STATUS_INTERNAL_ERROR;
    if (engine_bus.done !== done_expected || engine_bus.demand_error !== demand_expected ||
        engine_bus.internal_error !== internal_expected) begin
      fail($sformatf("status done %b demand_error %b internal_error %b, expected %s",
                     engine_bus.done, engine_bus.demand_error, engine_bus.internal_error,
                     vectors.status_name()));
    end
    if (int'(engine_bus.error_index) != int'(vectors.error_index)) begin
      fail($sformatf("error_index %0d, expected %0d", engine_bus.error_index,
                     vectors.error_index));
    end
    if (done_events != int'(done_expected) || demand_error_events != int'(demand_expected) ||
        internal_error_events != int'(internal_expected)) begin
      fail($sformatf("events done %0d demand_error %0d internal_error %0d, expected %s",
                     done_events, demand_error_events, internal_error_events,
                     vectors.status_name()));
    end
    if (!complete_run) return;
    if (engine_bus.perm_count !== vectors.perm_count) begin
      fail($sformatf("perm_count %0d, expected %0d", engine_bus.perm_count,
                     vectors.perm_count));
    end
  endtask

  // Full run from start to idle, with every check of a completed run
  task automatic engine_run(engine_vectors vectors, engine_vectors previous, bit probe);
    bit              timed_out;
    int              arm_attempts = 0;
    longint unsigned measured;
    longint unsigned reported;
    bit              refused;
    string           when = {"after ", vectors.prefix};

    // Switch frame far ahead, so only busy and the shadow can refuse an arm
    if (probe) begin
      calendar_ctrl(CTRL_SWITCH_FRAME, timer_bus.frame + FRAME_W'(SWITCH_AHEAD), refused);
      if (refused) fail("SWITCH_FRAME refused while idle");
    end

    pulse_start();
    fork
      probe_demand(vectors);
      if (probe) probe_arms(arm_attempts);
    join
    wait_run_end(WATCHDOG, timed_out);
    if (timed_out) begin
      fail($sformatf("busy still high %0d cycles after start", WATCHDOG));
      finish_test();
    end
    repeat (IDLE_CHECK) @(negedge clk);

    if (late_busy != 0) fail("busy not high in the cycle after start");
    if (early_valid != 0) fail($sformatf("shadow valid in %0d cycles while busy", early_valid));
    if (busy_returns != 0) fail("busy rose again without a start");
    $display("demand: %0d accesses while busy", busy_demand_probes);
    if (probe) $display("arm: %0d attempts while busy", arm_attempts);
    check_status(vectors, vectors.status == STATUS_OK);

    if (vectors.status == STATUS_OK) begin
      measured = last_write_cycle - start_cycle;
      reported = longint'(engine_bus.cycles);
      $display("run %s: perm_count %0d, cycles %0d (engine %0d), first write %0d, busy falls %0d",
               vectors.prefix, engine_bus.perm_count, measured, engine_bus.cycles,
               first_write_cycle - start_cycle, busy_fall_cycle - start_cycle);
      $display("target2: perm_count %0d, cycles %0d", engine_bus.perm_count,
               measured > reported ? measured : reported);
      if (busy_fall_cycle <= last_write_cycle) fail("busy fell before the last shadow write");
      if (reported + CYCLE_SLACK < measured || reported > measured + CYCLE_SLACK) begin
        fail($sformatf("cycles reads %0d, measured %0d from start to last write",
                       engine_bus.cycles, measured));
      end
      if (PORTS == FILE_PORTS && engine_bus.perm_count > PERM_LIMIT) begin
        fail("more than 994 permutations");
      end
      if (measured > CYCLE_LIMIT || reported > CYCLE_LIMIT) fail("run over 4,000,000 cycles");
      if (finish_pulses != 1) fail($sformatf("%0d spreader finish pulses in a run", finish_pulses));
      last_perm_count = engine_bus.perm_count;
      last_cycles     = engine_bus.cycles;
      check_writes(vectors);
      check_first_row(vectors);
      check_row_timing(vectors);
      if (probe) arm_after_run();
      check_shadow(vectors, when);
      if (spacing) measure_spacing(vectors);
    end else begin
      $display("run %s: %s, error_index %0d, busy falls %0d", vectors.prefix,
               vectors.status_name(), engine_bus.error_index, busy_fall_cycle - start_cycle);
      if (write_total != 0) fail($sformatf("%0d shadow writes in a failed run", write_total));
      if (finish_pulses != 0) fail("spreader finish pulse in a failed run");
      if (engine_bus.perm_count !== last_perm_count || engine_bus.cycles !== last_cycles) begin
        fail($sformatf("perm_count %0d and cycles %0d differ from the last run (%0d, %0d)",
                       engine_bus.perm_count, engine_bus.cycles, last_perm_count,
                       last_cycles));
      end
      if (previous == null) $display("shadow not checked, no earlier calendar");
      else check_shadow(previous, when);
    end
    check_demand(vectors, when);
  endtask

  // Start, abort after offset cycles and wait until the unit is quiet
  task automatic start_and_abort(int offset);
    bit timed_out;
    pulse_start();
    repeat (offset - 1) @(negedge clk);
    pulse_abort();
    wait_run_end(longint'(offset) + ABORT_WATCHDOG, timed_out);
    if (timed_out) begin
      fail($sformatf("busy still high %0d cycles after abort", ABORT_WATCHDOG));
      finish_test();
    end
    repeat (IDLE_CHECK) @(negedge clk);
  endtask

  // Start, abort after offset cycles, and check the unit goes quiet
  task automatic aborted_run(engine_vectors vectors, int offset);
    start_and_abort(offset);
    $display("abort at %0d: busy falls %0d cycles later, %0d rows written", offset,
             busy_fall_cycle - abort_cycle, write_total);
    if (abort_cycle != start_cycle + longint'(offset)) fail("abort not taken at the planned cycle");
    if (done_events != 0) fail("done_event after abort");
    if (finishes_after_abort != 0) fail("spreader finish pulse after abort");
    if (cal_bus.shadow_valid) fail("shadow valid after abort");
    if (busy_returns != 0) fail("busy rose again after abort");
    for (int row = 0; row < SLOTS; row++) begin
      if (write_count[row] > 1) fail($sformatf("row %0d written %0d times before abort", row,
                                              write_count[row]));
    end
  endtask

  // Abort offset cycles after the start, where completion is the offset of the
  // last write of the same run without an abort. An abort in that cycle still
  // wins. One cycle later the unit is idle, the abort has no effect and the
  // run must be complete.
  task automatic swept_run(engine_vectors vectors, int offset, int completion);
    bit complete = offset > completion;
    start_and_abort(offset);
    $display("sweep: abort at %0d, last write at %0d: %0d rows written, %0d finish pulses, done %b",
             offset, completion, write_total, finish_pulses, engine_bus.done);
    if (abort_cycle != start_cycle + longint'(offset)) fail("abort not taken at the planned cycle");
    if (finishes_after_abort != 0) fail("spreader finish pulse after abort");
    if (busy_returns != 0) fail("busy rose again after abort");

    if (complete) begin
      check_status(vectors, 1);
      check_writes(vectors);
      check_first_row(vectors);
      check_row_timing(vectors);
      return;
    end

    if (engine_bus.done !== 1'b0 || engine_bus.demand_error !== 1'b0 ||
        engine_bus.internal_error !== 1'b0) begin
      fail($sformatf("status done %b demand_error %b internal_error %b after abort",
                     engine_bus.done, engine_bus.demand_error, engine_bus.internal_error));
    end
    if (done_events != 0 || internal_error_events != 0) fail("status event after abort");
    if (cal_bus.shadow_valid) fail("shadow valid after abort");
    if (engine_bus.perm_count !== last_perm_count || engine_bus.cycles !== last_cycles) begin
      fail($sformatf("perm_count %0d and cycles %0d changed by an aborted run",
                     engine_bus.perm_count, engine_bus.cycles));
    end
    for (int row = 0; row < SLOTS; row++) begin
      if (write_count[row] > 1) fail($sformatf("row %0d written %0d times before abort", row,
                                              write_count[row]));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  engine_vectors vectors;
  engine_vectors preload;

  function automatic engine_vectors load_vectors(string prefix);
    engine_vectors loaded = new(prefix);
    if (!loaded.load(SLOTS)) begin
      fail(loaded.problem);
      return null;
    end
    return loaded;
  endfunction

  initial begin
    string prefix;
    string preload_prefix;
    int    aborts;
    int    abort_offset;
    int    first_write;
    int    last_write;
    int    spread_span;
    int    completion;
    bit    abort_sweep;

    aborts = 0;
    void'($value$plusargs("name=%s", test_name));
    arm_probe   = $test$plusargs("arm_probe");
    spacing     = $test$plusargs("spacing");
    abort_sweep = $test$plusargs("abort_sweep");
    void'($value$plusargs("start_cycle=%d", start_slot_cycle));
    void'($value$plusargs("aborts=%d", aborts));
    void'($value$plusargs("abort_seed=%d", random_state));
    if (random_state == 0) random_state = 1;
    if (!$value$plusargs("vectors=%s", prefix)) begin
      fail("no +vectors=PREFIX given");
      finish_test();
    end
    vectors = load_vectors(prefix);
    if ($value$plusargs("preload=%s", preload_prefix)) preload = load_vectors(preload_prefix);
    if (vectors == null || (preload_prefix != "" && preload == null)) finish_test();
    if (preload != null && !preload.has_calendar) begin
      fail({preload_prefix, " gives no calendar to preload"});
      finish_test();
    end
    build_spread_index();

    reset_units();

    if (preload != null) begin
      write_demand(preload);
      check_demand(preload, "before start");
      engine_run(preload, null, 0);
    end

    write_demand(vectors);
    check_demand(vectors, "before start");
    engine_run(vectors, preload, arm_probe);

    // Aborts at seeded points, half before the first shadow write
    if (aborts > 0 && vectors.status == STATUS_OK) begin
      first_write = int'(first_write_cycle - start_cycle);
      last_write  = int'(last_write_cycle - start_cycle);
      spread_span = last_write - first_write > 4 ? last_write - first_write - 3 : 1;
      for (int k = 0; k < aborts; k++) begin
        if (k % 2 == 0 && first_write > 2) begin
          abort_offset = 1 + int'(next_random() % unsigned'(first_write - 1));
        end else begin
          abort_offset = first_write + int'(next_random() % unsigned'(spread_span));
        end
        aborted_run(vectors, abort_offset);
      end
      engine_run(vectors, null, arm_probe);
    end

    // Aborts in every cycle around the last write, each followed by a full run
    if (abort_sweep && vectors.status == STATUS_OK) begin
      completion = int'(last_write_cycle - start_cycle);
      for (int offset = completion - SWEEP_BEFORE; offset <= completion + SWEEP_AFTER;
           offset++) begin
        swept_run(vectors, offset, completion);
        engine_run(vectors, null, 0);
        if (int'(last_write_cycle - start_cycle) != completion) begin
          fail($sformatf("last write at %0d after a restart, %0d in the first run",
                         last_write_cycle - start_cycle, completion));
        end
      end
    end

    finish_test();
  end

endmodule
