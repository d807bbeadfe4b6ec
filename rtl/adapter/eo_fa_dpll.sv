// ----------------------------------------------------------------------------
// eo_fa_dpll.sv : clock recovery, one PI loop and NCO per channel
// ----------------------------------------------------------------------------

module eo_fa_dpll #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int SLOTS    = eo_pkg::SLOTS_PER_FRAME
) (
    input logic                   clk,
    input logic                   rst_n,
          eo_fa_timer_if.sink     timer,
          eo_fa_config_if.unit    config_regs,
          eo_fa_sample_if.dpll    samples,
          eo_fa_nco_if.dpll       nco,
          eo_fa_dpll_host_if.dpll host
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam int CHANNEL_BITS = $clog2(CHANNELS);
  localparam int EXTENSION_W = INTEGRAL_W - FREQ_W;
  localparam int LOOP_WORD_W = LOCK_CELLS_W + EXTENSION_W;
  localparam int READ_STAGE = 1;
  localparam int PHASE_STAGE = 4;
  localparam int WRITE_STAGE = 7;

  typedef logic [CHANNEL_BITS-1:0] channel_t;

  if (CHANNELS < 2 || CHANNELS != 2 ** CHANNEL_BITS || CHANNEL_BITS > CHANNEL_W) begin : g_bad_size
    $error("eo_fa_dpll: CHANNELS must be a power of two up to 64");
  end

  // ==========================================================================
  // Sample intake, cycle x
  // ==========================================================================

  channel_t sample_channel;

  assign sample_channel = samples.channel[CHANNEL_BITS-1:0];

  if (CHANNEL_BITS < CHANNEL_W) begin : g_channel_high
    // Channels at or above CHANNELS are never mapped
    logic unused_channel_high;
    assign unused_channel_high = ^samples.channel[CHANNEL_W-1:CHANNEL_BITS];
  end

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  // A sample is discarded by a timer load or a clear OUT_EN of its channel in
  // any of the cycles x + 1 to x + 7. A sample will write when it acquires,
  // or when its channel is tracking in x + 1 and no writing sample of the
  // channel is ahead of it within six cycles.

  logic     [ CHANNELS-1:0] tracking_q;
  logic     [ CHANNELS-1:0] locked_q;
  logic     [ CHANNELS-1:0] holdover_q;
  logic     [ CHANNELS-1:0] unlock_q;
  logic     [WRITE_STAGE:1] valid_q;
  channel_t [WRITE_STAGE:1] channel_q;
  logic     [WRITE_STAGE:1] acquire_q;
  logic     [WRITE_STAGE:1] discard_q;
  logic     [WRITE_STAGE:2] writer_q;
  logic     [WRITE_STAGE:1] stop;
  logic                     read_tracking;
  logic                     read_locked;
  logic                     shadowed;
  logic                     writer;

  for (genvar stage = 1; stage <= WRITE_STAGE; stage++) begin : g_stop
    assign stop[stage] = timer.load || !config_regs.out_en[channel_q[stage]];
  end

  assign read_tracking = tracking_q[channel_q[READ_STAGE]];
  assign read_locked   = locked_q[channel_q[READ_STAGE]];

  always_comb begin
    shadowed = 1'b0;
    for (int stage = READ_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
      if (writer_q[stage] && channel_q[stage] == channel_q[READ_STAGE]) shadowed = 1'b1;
    end
  end

  assign writer = valid_q[READ_STAGE] && (acquire_q[READ_STAGE] || (read_tracking && !shadowed));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      discard_q <= '0;
      writer_q  <= '0;
    end else begin
      valid_q   <= {valid_q[WRITE_STAGE-1:1], samples.valid};
      discard_q <= {discard_q[WRITE_STAGE-1:1] | stop[WRITE_STAGE-1:1], 1'b0};
      writer_q  <= {writer_q[WRITE_STAGE-1:2], writer};
    end
  end

  always_ff @(posedge clk) begin
    channel_q <= {channel_q[WRITE_STAGE-1:1], sample_channel};
    acquire_q <= {acquire_q[WRITE_STAGE-1:1], samples.acquire};
  end

  // ==========================================================================
  // Lock runs and integral extensions
  // ==========================================================================

  logic [ LOOP_WORD_W-1:0] loop_word;
  logic [LOCK_CELLS_W-1:0] result_run;
  logic [ EXTENSION_W-1:0] result_extension;
  logic                    state_write;

  eo_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(LOOP_WORD_W)
  ) u_loop_words (
      .clk          (clk),
      .write_enable (state_write),
      .write_address(channel_q[WRITE_STAGE]),
      .write_data   ({result_run, result_extension}),
      .read_enable  (valid_q[READ_STAGE]),
      .read_address (channel_q[READ_STAGE]),
      .read_data    (loop_word)
  );

  // ==========================================================================
  // NCO bank
  // ==========================================================================

  logic                            bank_write;
  logic [ PHASE_W-1:0]             result_phase;
  logic [  FREQ_W-1:0]             result_frequency;
  logic [  FREQ_W-1:0]             read_frequency;
  logic [ PHASE_W-1:0]             read_phase;
  logic [CHANNELS-1:0]             tick;
  logic [CHANNELS-1:0][FREQ_W-1:0] frequency;

  eo_fa_dpll_nco #(
      .CHANNELS(CHANNELS)
  ) u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (bank_write),
      .write_channel    (channel_q[WRITE_STAGE]),
      .write_phase      (result_phase),
      .write_frequency  (result_frequency),
      .frequency_channel(channel_q[READ_STAGE]),
      .frequency_read   (read_frequency),
      .phase_channel    (channel_q[PHASE_STAGE]),
      .phase_read       (read_phase),
      .tick             (tick),
      .frequency        (frequency)
  );

  // ==========================================================================
  // Predictor and loop
  // ==========================================================================

  logic result_reacquire;
  logic result_locked;

  eo_fa_dpll_pipeline #(
      .SLOTS(SLOTS)
  ) u_pipeline (
      .clk                (clk),
      .sample_acquire     (samples.acquire),
      .sample_received    (samples.received),
      .sample_timestamp   (samples.timestamp),
      .delay              (host.delay[sample_channel]),
      .nominal            (host.nominal[sample_channel]),
      .range              (host.range[sample_channel]),
      .kp                 (host.kp[sample_channel]),
      .ki                 (host.ki[sample_channel]),
      .timer_time         (timer.local_time),
      .frequency          (read_frequency),
      .locked             (read_locked),
      .extension          (loop_word[EXTENSION_W-1:0]),
      .run                (loop_word[LOOP_WORD_W-1:EXTENSION_W]),
      .phase              (read_phase),
      .lock_threshold     (host.lock_threshold),
      .unlock_threshold   (host.unlock_threshold),
      .reacquire_threshold(host.reacquire_threshold),
      .lock_cells         (host.lock_cells),
      .result_reacquire   (result_reacquire),
      .result_locked      (result_locked),
      .result_phase       (result_phase),
      .result_frequency   (result_frequency),
      .result_extension   (result_extension),
      .result_run         (result_run)
  );

  // ==========================================================================
  // Holdover check
  // ==========================================================================

  logic     sample_request;
  logic     holdover_entry;
  channel_t holdover_channel;

  eo_fa_dpll_holdover #(
      .CHANNELS(CHANNELS),
      .WINDOW  (WRITE_STAGE + 1)
  ) u_holdover (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_channel  (timer.local_time[CHANNEL_BITS-1:0]),
      .slot_count    (timer.local_time[CYCLE_W+:HOLDOVER_W]),
      .timer_load    (timer.load),
      .holdover_slots(host.holdover_slots),
      .slot_write    (valid_q[READ_STAGE]),
      .slot_channel  (channel_q[READ_STAGE]),
      .sample_valid  ({valid_q, samples.valid}),
      .sample_channel({channel_q, sample_channel}),
      .tracking      (tracking_q),
      .out_en        (config_regs.out_en),
      .sample_request(sample_request),
      .entry         (holdover_entry),
      .entry_channel (holdover_channel)
  );

  // ==========================================================================
  // Channel state
  // ==========================================================================
  // Events of one cycle, in order: timer load and OUT_EN clear, the write of
  // the sample presented seven cycles before, then the holdover entry. The
  // checks keep the last two apart on any one channel.

  assign state_write = valid_q[WRITE_STAGE] && writer_q[WRITE_STAGE] &&
      !discard_q[WRITE_STAGE] && !stop[WRITE_STAGE];
  assign bank_write = state_write && !result_reacquire;
  assign sample_request = state_write && result_reacquire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= '0;
      locked_q   <= '0;
      holdover_q <= '0;
      unlock_q   <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (timer.load || !config_regs.out_en[channel]) begin
          tracking_q[channel] <= 1'b0;
          locked_q[channel]   <= 1'b0;
          holdover_q[channel] <= 1'b0;
          unlock_q[channel]   <= timer.load && locked_q[channel];
        end else if (state_write && channel_q[WRITE_STAGE] == channel_t'(channel)) begin
          tracking_q[channel] <= !result_reacquire;
          locked_q[channel]   <= result_locked;
          holdover_q[channel] <= holdover_q[channel] && !acquire_q[WRITE_STAGE];
          unlock_q[channel]   <= locked_q[channel] && !result_locked;
        end else if (holdover_entry && holdover_channel == channel_t'(channel)) begin
          tracking_q[channel] <= 1'b0;
          locked_q[channel]   <= 1'b0;
          holdover_q[channel] <= 1'b1;
          unlock_q[channel]   <= locked_q[channel];
        end else begin
          unlock_q[channel] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs, x + 8
  // ==========================================================================

  logic                       load_q;
  channel_t                   load_channel_q;
  logic     [PHASE_INT_W-1:0] load_phase_q;
  logic                       reacquire_q;
  channel_t                   reacquire_channel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q              <= 1'b0;
      load_channel_q      <= '0;
      load_phase_q        <= '0;
      reacquire_q         <= 1'b0;
      reacquire_channel_q <= '0;
    end else begin
      load_q <= bank_write;
      load_channel_q <= bank_write ? channel_q[WRITE_STAGE] : '0;
      load_phase_q <= bank_write ? result_phase[PHASE_W-1-:PHASE_INT_W] : '0;
      reacquire_q <= sample_request || holdover_entry;
      reacquire_channel_q <= sample_request ? channel_q[WRITE_STAGE] :
          holdover_entry ? holdover_channel : '0;
    end
  end

  assign nco.tick                  = tick;
  assign nco.load                  = load_q;
  assign nco.load_channel          = CHANNEL_W'(load_channel_q);
  assign nco.load_phase            = load_phase_q;
  assign samples.reacquire         = reacquire_q;
  assign samples.reacquire_channel = CHANNEL_W'(reacquire_channel_q);
  assign host.frequency            = frequency;
  assign host.locked               = locked_q;
  assign host.holdover             = holdover_q;
  assign host.unlock               = unlock_q;

endmodule
