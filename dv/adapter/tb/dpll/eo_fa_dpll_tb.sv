// ----------------------------------------------------------------------------
// eo_fa_dpll_tb.sv : clock recovery unit testbench
// ----------------------------------------------------------------------------

module eo_fa_dpll_tb #(
    parameter int CHANNELS = 64,
    parameter int SLOTS    = 1024
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int MASK_W = 64;
  localparam int ERROR_PRINTS = 24;
  localparam int WATCHDOG_MARGIN = 64;
  localparam int FIRST_CHECKED = 1;

  // ==========================================================================
  // Clock, interfaces and unit
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_sample_if samples ();
  eo_fa_nco_if #(.CHANNELS(CHANNELS)) nco ();
  eo_fa_dpll_host_if #(.CHANNELS(CHANNELS)) host ();

  eo_fa_dpll #(
      .CHANNELS(CHANNELS),
      .SLOTS   (SLOTS)
  ) u_dpll (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .config_regs(config_regs),
      .samples    (samples),
      .nco        (nco),
      .host       (host)
  );

  // ==========================================================================
  // Run state
  // ==========================================================================

  string                            case_name;
  int                               stim_file;
  int                               expect_file;
  int                               run_cycles;
  int                               max_cycles;
  int                               cycle;
  int                               errors;
  int                               first_error_cycle;
  string                            first_error;
  int                               signal_errors      [string];
  int                               edges;
  bit                               finished;

  // Pending stimulus record, its fields after the kind and cycle
  string                            stim_line;
  string                            stim_kind;
  string                            stim_fields;
  int                               stim_cycle;
  bit                               stim_done;

  // Expected values
  logic  [CHANNELS-1:0][FREQ_W-1:0] expected_frequency;
  int                               checked_cycles;

  // Local timer
  logic  [ CYCLE_W-1:0]             timer_phase;
  logic  [  SLOT_W-1:0]             timer_slot;
  logic  [ FRAME_W-1:0]             timer_frame;
  logic  [ CYCLE_W-1:0]             next_phase;
  logic  [  SLOT_W-1:0]             next_slot;
  logic  [ FRAME_W-1:0]             next_frame;
  logic                             load_pulse;
  logic  [ CYCLE_W-1:0]             load_phase;
  logic  [  SLOT_W-1:0]             load_slot;
  logic  [ FRAME_W-1:0]             load_frame;

  // ==========================================================================
  // Reports
  // ==========================================================================

  task automatic finish_run(input string verdict);
    if (finished) return;
    finished = 1'b1;
    foreach (signal_errors[name]) begin
      $display("%0d mismatches of %s", signal_errors[name], name);
    end
    $display("%0d cycles checked, %0d mismatches", checked_cycles, errors);
    $display("%s", verdict);
    $finish;
  endtask

  // A mismatch is counted by signal, frequencies of all channels together
  task automatic compare(input string signal, input logic [MASK_W-1:0] expected,
                         input logic [MASK_W-1:0] seen);
    string name;
    if (finished || seen === expected) return;
    if (errors == 0) begin
      first_error_cycle = cycle;
      first_error       = signal;
    end
    errors++;
    name = signal.substr(0, 8) == "frequency" ? "frequency" : signal;
    if (signal_errors.exists(name)) signal_errors[name]++;
    else signal_errors[name] = 1;
    if (errors <= ERROR_PRINTS) begin
      $display("cycle %0d %s: expected %0h, seen %0h", cycle, signal, expected, seen);
    end
  endtask

  task automatic fail(input string reason);
    finish_run($sformatf("FAIL %s: %s", case_name, reason));
  endtask

  // ==========================================================================
  // Files
  // ==========================================================================

  // Next record line, comments and blank lines skipped
  function automatic bit read_line(input int file, output string line);
    string text;
    forever begin
      text = "";
      if ($fgets(text, file) == 0) return 1'b0;
      if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
      if (text.len() == 0 || text[0] == "#") continue;
      line = text;
      return 1'b1;
    end
  endfunction

  task automatic next_stimulus();
    int spaces;
    int start;
    if (!read_line(stim_file, stim_line)) begin
      stim_done = 1'b1;
      return;
    end
    if ($sscanf(stim_line, "%s %d", stim_kind, stim_cycle) != 2) fail({"bad record ", stim_line});
    spaces = 0;
    start  = stim_line.len();
    for (int index = 0; index < stim_line.len(); index++) begin
      if (stim_line[index] == " " && ++spaces == 2) begin
        start = index + 1;
        break;
      end
    end
    stim_fields = stim_line.substr(start, stim_line.len() - 1);
  endtask

  task automatic open_files();
    string stim_path;
    string expect_path;
    string line;
    int    channels;
    int    slots;
    int    cycles;
    if (!$value$plusargs("name=%s", case_name)) case_name = "dpll";
    if (!$value$plusargs("stim=%s", stim_path)) fail("no +stim=FILE");
    if (!$value$plusargs("exp=%s", expect_path)) fail("no +exp=FILE");
    stim_file   = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if (stim_file == 0 || expect_file == 0) begin
      fail({"cannot open ", stim_path, " or ", expect_path});
      return;
    end
    foreach (expected_frequency[channel]) expected_frequency[channel] = '0;

    // Both files open with the size of the run
    if (!read_line(stim_file, line)) line = "";
    if ($sscanf(line, "size %d %d %d", channels, slots, cycles) != 3) begin
      fail("no size record in the stimulus");
      return;
    end
    if (channels != CHANNELS || slots != SLOTS) begin
      fail($sformatf("case built for %0d channels and %0d slots", channels, slots));
    end
    run_cycles = cycles;
    if (!read_line(expect_file, line)) line = "";
    if (line != $sformatf("size %0d %0d %0d", channels, slots, cycles)) begin
      fail("expectation and stimulus sizes differ");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = run_cycles + WATCHDOG_MARGIN;
    next_stimulus();
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic apply_setting(input string field, input int channel, input logic [31:0] value);
    if (channel < 0 || channel >= CHANNELS) fail({"bad channel in ", stim_line});
    case (field)
      "delay":               host.delay[channel] = value[DELAY_W-1:0];
      "nominal":             host.nominal[channel] = value[FREQ_W-1:0];
      "range":               host.range[channel] = value[FREQ_W-1:0];
      "kp":                  host.kp[channel] = value[SHIFT_W-1:0];
      "ki":                  host.ki[channel] = value[SHIFT_W-1:0];
      "lock_threshold":      host.lock_threshold = value[THRESHOLD_W-1:0];
      "unlock_threshold":    host.unlock_threshold = value[THRESHOLD_W-1:0];
      "reacquire_threshold": host.reacquire_threshold = value[THRESHOLD_W-1:0];
      "lock_cells":          host.lock_cells = value[LOCK_CELLS_W-1:0];
      "holdover_slots":      host.holdover_slots = value[HOLDOVER_W-1:0];
      default:               fail({"unknown setting in ", stim_line});
    endcase
  endtask

  // Every record of the current cycle
  task automatic apply_stimulus();
    int           value;
    int           channel;
    int           acquire;
    int           frame;
    int           slot;
    int           phase;
    string        field;
    logic  [63:0] wide;
    logic  [63:0] stamp;

    // Idle sample bus with its data fields scrambled
    samples.valid     = 1'b0;
    samples.channel   = CHANNEL_W'($urandom_range(CHANNELS - 1));
    samples.acquire   = 1'($urandom);
    samples.received  = WORD_NUM_W'($urandom);
    samples.timestamp = TIME_W'($urandom);
    load_pulse        = 1'b0;

    while (!stim_done && stim_cycle <= cycle) begin
      if (stim_cycle < cycle) fail({"stimulus out of order at ", stim_line});
      case (stim_kind)
        "reset": begin
          if ($sscanf(stim_fields, "%d", value) != 1) fail({"bad ", stim_line});
          rst_n = value[0];
        end
        "load": begin
          if ($sscanf(stim_fields, "%d %d %d", frame, slot, phase) != 3) begin
            fail({"bad ", stim_line});
          end
          load_pulse = 1'b1;
          load_frame = FRAME_W'(frame);
          load_slot  = SLOT_W'(slot);
          load_phase = CYCLE_W'(phase);
        end
        "out_en": begin
          if ($sscanf(stim_fields, "%h", wide) != 1) fail({"bad ", stim_line});
          config_regs.out_en = wide[CHANNELS-1:0];
          config_regs.in_en  = wide[CHANNELS-1:0];
        end
        "set": begin
          if ($sscanf(stim_fields, "%s %d %h", field, channel, wide) != 3) begin
            fail({"bad ", stim_line});
          end
          apply_setting(field, channel, wide[31:0]);
        end
        "sample": begin
          if ($sscanf(stim_fields, "%d %d %h %h", channel, acquire, wide, stamp) != 4) begin
            fail({"bad ", stim_line});
          end
          samples.valid     = 1'b1;
          samples.channel   = CHANNEL_W'(channel);
          samples.acquire   = acquire[0];
          samples.received  = wide[WORD_NUM_W-1:0];
          samples.timestamp = stamp[TIME_W-1:0];
        end
        default: fail({"unknown record ", stim_line});
      endcase
      next_stimulus();
    end
  endtask

  // ==========================================================================
  // Local timer
  // ==========================================================================
  // The timer of cycle n is the next value of cycle n - 1. Reset holds it at
  // zero, and a load pulse gives the loaded value as the next value.

  task automatic step_timer();
    timer_phase = next_phase;
    timer_slot  = next_slot;
    timer_frame = next_frame;
  endtask

  task automatic drive_timer();
    if (!rst_n) begin
      next_phase = '0;
      next_slot  = '0;
      next_frame = '0;
    end else if (load_pulse) begin
      next_phase = load_phase;
      next_slot  = load_slot;
      next_frame = load_frame;
    end else begin
      next_phase = timer_phase + 1'b1;
      next_slot  = timer_slot;
      next_frame = timer_frame;
      if (timer_phase == CYCLE_W'(CYCLES_PER_SLOT - 1)) begin
        next_slot = (int'(timer_slot) == SLOTS - 1) ? '0 : timer_slot + 1'b1;
        if (int'(timer_slot) == SLOTS - 1) next_frame = timer_frame + 1'b1;
      end
    end

    timer.cycle         = timer_phase;
    timer.slot          = timer_slot;
    timer.frame         = timer_frame;
    timer.next_cycle    = next_phase;
    timer.next_slot     = next_slot;
    timer.next_frame    = next_frame;
    timer.local_time    = eo_fa_pkg::local_time(timer_frame, timer_slot, timer_phase, SLOTS);
    timer.load          = load_pulse && rst_n;

    // Transmit timer at offset zero, lock after the first load
    timer.tx_cycle      = timer_phase;
    timer.tx_slot       = timer_slot;
    timer.tx_frame      = timer_frame;
    timer.tx_next_cycle = next_phase;
    timer.tx_next_slot  = next_slot;
    timer.tx_next_frame = next_frame;
    timer.tx_load       = timer.load;
    if (!rst_n) timer.locked = 1'b0;
    else if (timer.load) timer.locked = 1'b1;
    timer.mismatches = '0;
    timer.lock_loss  = 1'b0;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_outputs();
    string              line;
    int                 channel;
    int                 fields;
    int                 at;
    int                 load;
    int                 load_channel;
    int                 reacquire;
    int                 reacquire_channel;
    logic  [      63:0] value;
    logic  [MASK_W-1:0] tick;
    logic  [MASK_W-1:0] load_value;
    logic  [MASK_W-1:0] unlock;
    logic  [MASK_W-1:0] locked;
    logic  [MASK_W-1:0] holdover;

    // Frequency changes, then the cycle record
    forever begin
      if (!read_line(expect_file, line)) begin
        fail($sformatf("expectation ends before cycle %0d", cycle));
        return;
      end
      if ($sscanf(line, "freq %d %h", channel, value) == 2) begin
        if (channel < 0 || channel >= CHANNELS) fail({"bad record ", line});
        expected_frequency[channel] = value[FREQ_W-1:0];
        continue;
      end
      break;
    end
    fields = $sscanf(
        line,
        "cycle %d %h %d %d %h %d %d %h %h %h",
        at,
        tick,
        load,
        load_channel,
        load_value,
        reacquire,
        reacquire_channel,
        unlock,
        locked,
        holdover
    );
    if (fields != 10) begin
      fail({"bad record ", line});
      return;
    end
    if (at != cycle) begin
      fail($sformatf("expectation at cycle %0d in cycle %0d", at, cycle));
      return;
    end
    checked_cycles++;

    // NCO
    compare("tick", MASK_W'(tick[CHANNELS-1:0]), MASK_W'(nco.tick));
    compare("load", MASK_W'(load), MASK_W'(nco.load));
    if (load[0] && nco.load === 1'b1) begin
      compare("load_channel", MASK_W'(load_channel), MASK_W'(nco.load_channel));
      compare("load_phase", MASK_W'(load_value[PHASE_INT_W-1:0]), MASK_W'(nco.load_phase));
    end

    // Reacquire requests
    compare("reacquire", MASK_W'(reacquire), MASK_W'(samples.reacquire));
    if (reacquire[0] && samples.reacquire === 1'b1) begin
      compare("reacquire_channel", MASK_W'(reacquire_channel), MASK_W'(samples.reacquire_channel));
    end

    // Status
    compare("unlock", MASK_W'(unlock[CHANNELS-1:0]), MASK_W'(host.unlock));
    compare("locked", MASK_W'(locked[CHANNELS-1:0]), MASK_W'(host.locked));
    compare("holdover", MASK_W'(holdover[CHANNELS-1:0]), MASK_W'(host.holdover));
    for (int index = 0; index < CHANNELS; index++) begin
      compare($sformatf("frequency[%0d]", index), MASK_W'(expected_frequency[index]),
              MASK_W'(host.frequency[index]));
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Outputs of cycle n are checked and inputs of cycle n driven at the
  // falling edge inside it, clear of the unit's rising edges.

  initial begin
    rst_n                      = 1'b0;
    cycle                      = -1;
    edges                      = 0;
    errors                     = 0;
    checked_cycles             = 0;
    finished                   = 1'b0;
    stim_done                  = 1'b0;
    load_pulse                 = 1'b0;
    next_phase                 = '0;
    next_slot                  = '0;
    next_frame                 = '0;
    config_regs.lock_enable    = 1'b1;
    config_regs.ref_plane      = 1'b0;
    config_regs.rx_align       = ALIGN_W'(RX_ALIGN_RESET);
    config_regs.tx_offset      = '0;
    config_regs.tx_offset_load = 1'b0;
    config_regs.rx_en          = '1;
    config_regs.tx_en          = '1;
    config_regs.in_en          = '0;
    config_regs.out_en         = '0;
    config_regs.in_base        = '0;
    config_regs.in_size        = '0;
    config_regs.out_base       = '0;
    config_regs.out_size       = '0;
    config_regs.conn_tag       = '0;
    config_regs.expect_tag     = '0;
    config_regs.fill           = '0;
    samples.valid              = 1'b0;
    timer.locked               = 1'b0;
    open_files();
    step_timer();
    drive_timer();
  end

  // Watchdog on the rising edges, apart from the cycle loop
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > max_cycles && !finished) fail($sformatf("watchdog after %0d cycles", edges));
  end

  task automatic step_cycle();
    cycle++;
    if (cycle >= run_cycles) begin
      if (!stim_done) fail("stimulus left after the last cycle");
      else if (read_line(expect_file, stim_line)) fail("expectation left after the last cycle");
      else if (errors != 0) begin
        fail($sformatf(
             "%0d mismatches, first in cycle %0d (%s)", errors, first_error_cycle, first_error));
      end else if (checked_cycles == 0) fail("no cycle checked");
      else finish_run($sformatf("PASS %s", case_name));
      return;
    end
    step_timer();
    if (cycle >= FIRST_CHECKED) check_outputs();
    apply_stimulus();
    drive_timer();
  endtask

  always @(negedge clk) if (!finished) step_cycle();

endmodule
