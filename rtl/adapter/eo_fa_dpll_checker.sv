// ----------------------------------------------------------------------------
// eo_fa_dpll_checker.sv : clock recovery assertions
// ----------------------------------------------------------------------------

module eo_fa_dpll_checker #(
    parameter  int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter  int WRITE_STAGE  = 7,
    localparam int CHANNEL_BITS = $clog2(CHANNELS)
) (
    input logic clk,
    input logic rst_n,

    // Inputs of the unit
    input logic                            sample_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] sample_channel,
    input logic                            timer_load,
    input logic [            CHANNELS-1:0] out_en,

    // Control pipeline
    input logic [             WRITE_STAGE:1]                   valid_q,
    input logic [             WRITE_STAGE:1][CHANNEL_BITS-1:0] channel_q,
    input logic [             WRITE_STAGE:1]                   acquire_q,
    input logic [             WRITE_STAGE:2]                   writer_q,
    input logic                                                state_write,
    input logic                                                bank_write,
    input logic                                                sample_request,
    input logic                                                result_locked,
    input logic [    eo_fa_pkg::PHASE_W-1:0]                   result_phase,
    input logic [     eo_fa_pkg::FREQ_W-1:0]                   result_frequency,
    input logic [eo_fa_pkg::PHASE_INT_W-1:0]                   result_extension,
    input logic [     eo_fa_pkg::FREQ_W-1:0]                   clamp_low,
    input logic [     eo_fa_pkg::FREQ_W-1:0]                   clamp_high,
    input logic                                                holdover_entry,
    input logic [          CHANNEL_BITS-1:0]                   holdover_channel,

    // Channel state and NCO bank
    input logic [CHANNELS-1:0]                         tracking,
    input logic [CHANNELS-1:0]                         locked,
    input logic [CHANNELS-1:0]                         holdover,
    input logic [CHANNELS-1:0]                         unlock,
    input logic [CHANNELS-1:0][eo_fa_pkg::PHASE_W-1:0] phase,
    input logic [CHANNELS-1:0][ eo_fa_pkg::FREQ_W-1:0] frequency,
    input logic [CHANNELS-1:0]                         tick,

    // Outputs of the unit
    input logic                              load,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] load_channel,
    input logic [eo_fa_pkg::PHASE_INT_W-1:0] load_phase,
    input logic                              reacquire,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] reacquire_channel
);
  import eo_fa_pkg::*;

  localparam int FRACTION_W = PHASE_W - PHASE_INT_W;

  // Every property is one expression, so the proofs take them as they stand

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                                 past_valid_q;
  logic                                 past_bank_write_q;
  logic                                 past_state_write_q;
  logic [CHANNEL_BITS-1:0]              past_write_channel_q;
  logic                                 past_write_acquire_q;
  logic                                 past_result_locked_q;
  logic [     PHASE_W-1:0]              past_result_phase_q;
  logic [      FREQ_W-1:0]              past_result_frequency_q;
  logic                                 past_request_q;
  logic                                 past_entry_q;
  logic [CHANNEL_BITS-1:0]              past_entry_channel_q;
  logic                                 past_timer_load_q;
  logic [    CHANNELS-1:0]              past_out_en_q;
  logic [    CHANNELS-1:0]              past_tracking_q;
  logic [    CHANNELS-1:0]              past_locked_q;
  logic [    CHANNELS-1:0]              past_holdover_q;
  logic [    CHANNELS-1:0][PHASE_W-1:0] past_phase_q;
  logic [    CHANNELS-1:0][ FREQ_W-1:0] past_frequency_q;

  always_ff @(posedge clk) begin
    past_valid_q            <= rst_n;
    past_bank_write_q       <= bank_write;
    past_state_write_q      <= state_write;
    past_write_channel_q    <= channel_q[WRITE_STAGE];
    past_write_acquire_q    <= acquire_q[WRITE_STAGE];
    past_result_locked_q    <= result_locked;
    past_result_phase_q     <= result_phase;
    past_result_frequency_q <= result_frequency;
    past_request_q          <= sample_request;
    past_entry_q            <= holdover_entry;
    past_entry_channel_q    <= holdover_channel;
    past_timer_load_q       <= timer_load;
    past_out_en_q           <= out_en;
    past_tracking_q         <= tracking;
    past_locked_q           <= locked;
    past_holdover_q         <= holdover;
    past_phase_q            <= phase;
    past_frequency_q        <= frequency;
  end

  logic checking;

  assign checking = rst_n && past_valid_q;

  // ==========================================================================
  // Interface
  // ==========================================================================

  a_sample_channel :
  assert property (@(posedge clk) !rst_n || !sample_valid || 32'(sample_channel) < CHANNELS);

  a_load_idle :
  assert property (@(posedge clk) !rst_n || load || (load_channel == '0 && load_phase == '0));

  a_load_source :
  assert property (@(posedge clk)
      !checking || (load == past_bank_write_q && (!load ||
      (load_channel == CHANNEL_W'(past_write_channel_q) &&
      load_phase == past_result_phase_q[PHASE_W-1-:PHASE_INT_W]))));

  a_load_without_tick :
  assert property (@(posedge clk) !rst_n || !load || !tick[CHANNEL_BITS'(load_channel)]);

  a_reacquire_idle :
  assert property (@(posedge clk) !rst_n || reacquire || reacquire_channel == '0);

  a_reacquire_source :
  assert property (@(posedge clk)
      !checking || (reacquire == (past_request_q || past_entry_q) && (!reacquire ||
      reacquire_channel == CHANNEL_W'(past_request_q ? past_write_channel_q :
      past_entry_channel_q))));

  // A sample's request goes first, and the holdover check waits
  a_request_first :
  assert property (@(posedge clk) !rst_n || !(sample_request && holdover_entry));

  a_entry_apart_from_write :
  assert property (@(posedge clk)
      !rst_n || !(holdover_entry && state_write && holdover_channel == channel_q[WRITE_STAGE]));

  // ==========================================================================
  // Shadowing
  // ==========================================================================
  // A writing sample of a channel has no later writing sample of the same
  // channel within six cycles, unless the later one acquires.

  for (genvar ahead = 3; ahead <= WRITE_STAGE; ahead++) begin : g_ahead
    for (genvar behind = 2; behind < ahead; behind++) begin : g_behind
      a_one_writer :
      assert property (@(posedge clk)
          !rst_n || !(writer_q[ahead] && writer_q[behind] && !acquire_q[behind] &&
          channel_q[ahead] == channel_q[behind]));
    end
  end

  a_writer_valid :
  assert property (@(posedge clk) !rst_n || (writer_q & ~valid_q[WRITE_STAGE:2]) == '0);

  a_write_by_writer :
  assert property (@(posedge clk)
      !rst_n || !state_write || (valid_q[WRITE_STAGE] && writer_q[WRITE_STAGE]));

  a_bank_write_by_state_write :
  assert property (@(posedge clk) !rst_n || !bank_write || state_write);

  a_discard :
  assert property (@(posedge clk)
      !rst_n || !state_write || (!timer_load && out_en[channel_q[WRITE_STAGE]]));

  // ==========================================================================
  // Clamp
  // ==========================================================================

  a_clamp :
  assert property (@(posedge clk)
      !rst_n || !bank_write || acquire_q[WRITE_STAGE] ||
      (result_frequency >= clamp_low && result_frequency <= clamp_high &&
      (result_frequency != clamp_high || result_extension == '0)));

  // ==========================================================================
  // Channel state and NCO bank
  // ==========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic               written;
    logic               stopped;
    logic [PHASE_W-1:0] stepped;
    logic               carry;

    assign written = past_bank_write_q && past_write_channel_q == CHANNEL_BITS'(channel);
    assign stopped = past_timer_load_q || !past_out_en_q[channel];
    assign stepped = past_phase_q[channel] + PHASE_W'(past_frequency_q[channel]);
    assign carry   = stepped[PHASE_W-1:FRACTION_W] != past_phase_q[channel][PHASE_W-1:FRACTION_W];

    a_locked_tracking :
    assert property (@(posedge clk) !rst_n || !locked[channel] || tracking[channel]);

    a_holdover_not_tracking :
    assert property (@(posedge clk) !rst_n || !holdover[channel] || !tracking[channel]);

    a_unlock_is_fall :
    assert property (@(posedge clk)
        !checking || !unlock[channel] || (past_locked_q[channel] && !locked[channel]));

    // Only a cleared OUT_EN drops the lock without the pulse
    a_lock_fall_pulses :
    assert property (@(posedge clk)
        !checking || !(past_locked_q[channel] && !locked[channel]) || unlock[channel] ||
        !past_out_en_q[channel]);

    a_stop :
    assert property (@(posedge clk)
        !checking || !stopped || (!tracking[channel] && !locked[channel]));

    a_lock_rise :
    assert property (@(posedge clk)
        !checking || !(!past_locked_q[channel] && locked[channel]) ||
        (past_state_write_q && past_write_channel_q == CHANNEL_BITS'(channel) &&
        past_result_locked_q));

    a_tracking_rise :
    assert property (@(posedge clk)
        !checking || !(!past_tracking_q[channel] && tracking[channel]) ||
        (past_state_write_q && past_write_channel_q == CHANNEL_BITS'(channel) &&
        past_write_acquire_q));

    a_holdover_rise :
    assert property (@(posedge clk)
        !checking || !(!past_holdover_q[channel] && holdover[channel]) ||
        (past_entry_q && past_entry_channel_q == CHANNEL_BITS'(channel)));

    a_nco_step :
    assert property (@(posedge clk)
        !checking || written || (phase[channel] == stepped &&
        frequency[channel] == past_frequency_q[channel] && tick[channel] == carry));

    a_nco_write :
    assert property (@(posedge clk)
        !checking || !written || (phase[channel] == past_result_phase_q &&
        frequency[channel] == past_result_frequency_q && !tick[channel]));
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================

  logic [WRITE_STAGE:2] shadow_hits;

  for (genvar stage = 2; stage <= WRITE_STAGE; stage++) begin : g_shadow
    assign shadow_hits[stage] = valid_q[1] && writer_q[stage] && channel_q[stage] == channel_q[1];
  end

  c_acquire :
  cover property (@(posedge clk) rst_n && bank_write && acquire_q[WRITE_STAGE]);
  c_track :
  cover property (@(posedge clk) rst_n && bank_write && !acquire_q[WRITE_STAGE]);
  c_clamp_high :
  cover property (@(posedge clk)
      rst_n && bank_write && !acquire_q[WRITE_STAGE] && result_frequency == clamp_high);
  c_sample_request :
  cover property (@(posedge clk) rst_n && sample_request);
  c_holdover :
  cover property (@(posedge clk) rst_n && holdover_entry);
  c_shadow_nearest :
  cover property (@(posedge clk) rst_n && shadow_hits[2]);
  c_shadow_farthest :
  cover property (@(posedge clk) rst_n && shadow_hits[WRITE_STAGE]);
  c_lock :
  cover property (@(posedge clk) rst_n && state_write && result_locked);
  c_unlock :
  cover property (@(posedge clk) rst_n && unlock != '0);

endmodule

`ifndef SYNTHESIS
bind eo_fa_dpll eo_fa_dpll_checker #(
    .CHANNELS   (CHANNELS),
    .WRITE_STAGE(WRITE_STAGE)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sample_valid     (samples.valid),
    .sample_channel   (samples.channel),
    .timer_load       (timer.load),
    .out_en           (config_regs.out_en),
    .valid_q          (valid_q),
    .channel_q        (channel_q),
    .acquire_q        (acquire_q),
    .writer_q         (writer_q),
    .state_write      (state_write),
    .bank_write       (bank_write),
    .sample_request   (sample_request),
    .result_locked    (result_locked),
    .result_phase     (result_phase),
    .result_frequency (result_frequency),
    .result_extension (result_extension),
    .clamp_low        (u_pipeline.low_q[7]),
    .clamp_high       (u_pipeline.high_q[7]),
    .holdover_entry   (holdover_entry),
    .holdover_channel (holdover_channel),
    .tracking         (tracking_q),
    .locked           (locked_q),
    .holdover         (holdover_q),
    .unlock           (unlock_q),
    .phase            (u_nco.phase_q),
    .frequency        (frequency),
    .tick             (tick),
    .load             (nco.load),
    .load_channel     (nco.load_channel),
    .load_phase       (nco.load_phase),
    .reacquire        (samples.reacquire),
    .reacquire_channel(samples.reacquire_channel)
);
`endif
