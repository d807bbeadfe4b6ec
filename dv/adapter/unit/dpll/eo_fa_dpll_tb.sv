// ----------------------------------------------------------------------------
// eo_fa_dpll_tb.sv : clock recovery smoke testbench
// ----------------------------------------------------------------------------

module eo_fa_dpll_tb #(
    parameter int CHANNELS = 4,
    parameter int SLOTS    = 16
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + SLOT_BITS + CYCLE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Unit
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_sample_if samples ();
  eo_fa_nco_if #(.CHANNELS(CHANNELS)) nco ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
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
  // Local timer
  // ==========================================================================

  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position_next;
  logic [POSITION_W-1:0] load_value;

  assign position_next = !rst_n ? '0 : timer.load ? load_value : position_q + 1'b1;

  always_ff @(posedge clk) position_q <= position_next;

  assign timer.cycle      = position_q[CYCLE_W-1:0];
  assign timer.slot       = SLOT_W'(position_q[CYCLE_W+:SLOT_BITS]);
  assign timer.frame      = position_q[POSITION_W-1-:FRAME_W];
  assign timer.next_cycle = position_next[CYCLE_W-1:0];
  assign timer.next_slot  = SLOT_W'(position_next[CYCLE_W+:SLOT_BITS]);
  assign timer.next_frame = position_next[POSITION_W-1-:FRAME_W];
  assign timer.local_time = local_time(timer.frame, timer.slot, timer.cycle, SLOTS);

  // ==========================================================================
  // Stimulus and record
  // ==========================================================================

  int                         stimulus_file;
  int                         record_file;
  int                         fields;
  int                         cycle;
  int                         lines;
  logic        [CHANNELS-1:0] locked_before;
  logic        [CHANNELS-1:0] holdover_before;
  int unsigned                integer_phase   [CHANNELS];
  string                      directory;

  task automatic read_config();
    int          config_file;
    logic [31:0] values      [5];
    config_file = $fopen({directory, "/config.txt"}, "r");
    if (config_file == 0) $fatal(1, "no config.txt in %s", directory);
    fields = $fscanf(config_file, "%h %h %h %h %h", values[0], values[1], values[2], values[3],
                     values[4]);
    host.lock_threshold = THRESHOLD_W'(values[0]);
    host.unlock_threshold = THRESHOLD_W'(values[1]);
    host.reacquire_threshold = THRESHOLD_W'(values[2]);
    host.lock_cells = LOCK_CELLS_W'(values[3]);
    host.holdover_slots = HOLDOVER_W'(values[4]);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      fields = $fscanf(config_file, "%h %h %h %h %h", values[0], values[1], values[2], values[3],
                       values[4]);
      if (fields != 5) $fatal(1, "config.txt: channel %0d missing", channel);
      host.delay[channel]   = DELAY_W'(values[0]);
      host.nominal[channel] = values[1];
      host.range[channel]   = values[2];
      host.kp[channel]      = SHIFT_W'(values[3]);
      host.ki[channel]      = SHIFT_W'(values[4]);
    end
    $fclose(config_file);
  endtask

  task automatic drive_idle();
    samples.valid      = 1'b0;
    samples.channel    = '0;
    samples.acquire    = 1'b0;
    samples.received   = '0;
    samples.timestamp  = '0;
    timer.load         = 1'b0;
    load_value         = '0;
    config_regs.out_en = '1;
  endtask

  // Outputs of the cycle that ends at the coming edge
  task automatic record_outputs();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (host.unlock[channel]) $fwrite(record_file, "%0d unlock %0d 0\n", cycle, channel);
      if (host.locked[channel] && !locked_before[channel])
        $fwrite(record_file, "%0d locked %0d 0\n", cycle, channel);
      if (host.holdover[channel] && !holdover_before[channel])
        $fwrite(record_file, "%0d holdover %0d 0\n", cycle, channel);
      if (nco.load && nco.load_channel == CHANNEL_W'(channel))
        integer_phase[channel] = nco.load_phase;
      else if (nco.tick[channel]) integer_phase[channel] = (integer_phase[channel] + 1) % 65536;
    end
    if (nco.load)
      $fwrite(record_file, "%0d load %0d %0h\n", cycle, nco.load_channel, nco.load_phase);
    if (samples.reacquire)
      $fwrite(record_file, "%0d reacquire %0d 0\n", cycle, samples.reacquire_channel);
    locked_before   = host.locked;
    holdover_before = host.holdover;
  endtask

  initial begin
    logic [31:0] valid;
    logic [31:0] channel;
    logic [31:0] acquire;
    logic [31:0] received;
    logic [31:0] timestamp;
    logic [31:0] load;
    logic [31:0] value;
    logic [63:0] out_en;

    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    read_config();
    stimulus_file = $fopen({directory, "/stimulus.txt"}, "r");
    record_file   = $fopen({directory, "/observed.txt"}, "w");
    if (stimulus_file == 0 || record_file == 0) $fatal(1, "cannot open the files in %s", directory);
    drive_idle();
    locked_before   = '0;
    holdover_before = '0;
    for (int channel = 0; channel < CHANNELS; channel++) integer_phase[channel] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    lines = 0;
    while (!$feof(
        stimulus_file
    )) begin
      fields = $fscanf(
          stimulus_file,
          "%h %h %h %h %h %h %h %h\n",
          valid,
          channel,
          acquire,
          received,
          timestamp,
          load,
          value,
          out_en
      );
      if (fields != 8) break;
      samples.valid      = valid[0];
      samples.channel    = CHANNEL_W'(channel);
      samples.acquire    = acquire[0];
      samples.received   = WORD_NUM_W'(received);
      samples.timestamp  = TIME_W'(timestamp);
      timer.load         = load[0];
      load_value         = POSITION_W'(value);
      config_regs.out_en = CHANNELS'(out_en);
      record_outputs();
      @(negedge clk);
      cycle++;
      lines++;
    end
    drive_idle();
    $fclose(record_file);

    record_file = $fopen({directory, "/final_observed.txt"}, "w");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      $fwrite(record_file, "%0d frequency %0d %0h\n", cycle, channel, host.frequency[channel]);
      $fwrite(record_file, "%0d phase %0d %0h\n", cycle, channel, integer_phase[channel]);
      $fwrite(record_file, "%0d locked %0d %0h\n", cycle, channel, host.locked[channel]);
      $fwrite(record_file, "%0d holdover %0d %0h\n", cycle, channel, host.holdover[channel]);
    end
    $fclose(record_file);
    $display("eo_fa_dpll_tb: %0d cycles", lines);
    $finish;
  end

endmodule
