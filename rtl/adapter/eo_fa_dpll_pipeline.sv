// ----------------------------------------------------------------------------
// eo_fa_dpll_pipeline.sv : phase predictor and loop arithmetic
// ----------------------------------------------------------------------------

module eo_fa_dpll_pipeline #(
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,

    // Sample and channel settings, cycle x
    input logic                             sample_acquire,
    input logic [eo_fa_pkg::WORD_NUM_W-1:0] sample_received,
    input logic [    eo_fa_pkg::TIME_W-1:0] sample_timestamp,
    input logic [   eo_fa_pkg::DELAY_W-1:0] delay,
    input logic [    eo_fa_pkg::FREQ_W-1:0] nominal,
    input logic [    eo_fa_pkg::FREQ_W-1:0] range,
    input logic [   eo_fa_pkg::SHIFT_W-1:0] kp,
    input logic [   eo_fa_pkg::SHIFT_W-1:0] ki,

    // Local time, f_c and lock in x + 1, RAM word in x + 2
    input logic [      eo_fa_pkg::TIME_W-1:0] timer_time,
    input logic [      eo_fa_pkg::FREQ_W-1:0] frequency,
    input logic                               locked,
    input logic [ eo_fa_pkg::PHASE_INT_W-1:0] extension,
    input logic [eo_fa_pkg::LOCK_CELLS_W-1:0] run,

    // P_c(now), x + 4
    input logic [eo_fa_pkg::PHASE_W-1:0] phase,

    // Common settings, thresholds in x + 5 and lock cells in x + 6
    input logic [ eo_fa_pkg::THRESHOLD_W-1:0] lock_threshold,
    input logic [ eo_fa_pkg::THRESHOLD_W-1:0] unlock_threshold,
    input logic [ eo_fa_pkg::THRESHOLD_W-1:0] reacquire_threshold,
    input logic [eo_fa_pkg::LOCK_CELLS_W-1:0] lock_cells,

    // Results, x + 7
    output logic                               result_reacquire,
    output logic                               result_locked,
    output logic [     eo_fa_pkg::PHASE_W-1:0] result_phase,
    output logic [      eo_fa_pkg::FREQ_W-1:0] result_frequency,
    output logic [ eo_fa_pkg::PHASE_INT_W-1:0] result_extension,
    output logic [eo_fa_pkg::LOCK_CELLS_W-1:0] result_run
);
  import eo_fa_pkg::*;

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int TIME_BITS = time_width(SLOTS);
  localparam int SPAN_W = TIME_W;
  localparam int PART_W = SPAN_W / 2;
  localparam int FRACTION_W = PHASE_W - PHASE_INT_W;
  localparam int EXTENSION_W = INTEGRAL_W - FREQ_W;
  localparam int PARTIAL_W = FREQ_W + PART_W;
  localparam int HIGH_PART_KEEP = PHASE_W - PART_W;
  localparam int STEP_W = INTEGRAL_W + 2;
  localparam int PROPORTIONAL_W = PHASE_W + 1;
  localparam int SCALED_W = PHASE_W + EXTENSION_W + 1;
  localparam int THRESHOLD_SHIFT = FRACTION_W - 8;
  localparam int MAGNITUDE_HIGH_W = PHASE_W - THRESHOLD_SHIFT;
  localparam int ACQUIRE_STEPS_SHIFT = 2;
  localparam int NOW_AHEAD = 4;

  localparam logic signed [SCALED_W-1:0] STEP_LIMIT = SCALED_W'(1) <<< INTEGRAL_W;
  localparam logic [LOCK_CELLS_W-1:0] RUN_MAX = '1;

  if (EXTENSION_W != PHASE_INT_W || SPAN_W % 2 != 0) begin : g_bad_format
    $error("eo_fa_dpll_pipeline: unexpected number formats");
  end

  // round(v, k) adds half of the last kept bit before the shift
  function automatic logic [SCALED_W-1:0] round_constant(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : SCALED_W'(1) << (shift - 1'b1);
  endfunction

  // The compares work on the one's complement of a negative error, whose
  // magnitude is one more. A threshold of t is t x 2^24 in error units.
  function automatic logic magnitude_above(input logic [PHASE_W-1:0] error,
                                           input logic [THRESHOLD_W-1:0] threshold);
    logic [         PHASE_W-1:0] ones;
    logic [MAGNITUDE_HIGH_W-1:0] high;
    logic [MAGNITUDE_HIGH_W-1:0] limit;
    ones  = error[PHASE_W-1] ? ~error : error;
    high  = ones[PHASE_W-1:THRESHOLD_SHIFT];
    limit = MAGNITUDE_HIGH_W'(threshold);
    if (error[PHASE_W-1]) return high >= limit;
    return high > limit || (high == limit && ones[THRESHOLD_SHIFT-1:0] != '0);
  endfunction

  function automatic logic magnitude_below(input logic [PHASE_W-1:0] error,
                                           input logic [THRESHOLD_W-1:0] threshold);
    logic [         PHASE_W-1:0] ones;
    logic [MAGNITUDE_HIGH_W-1:0] high;
    logic [MAGNITUDE_HIGH_W-1:0] limit;
    ones  = error[PHASE_W-1] ? ~error : error;
    high  = ones[PHASE_W-1:THRESHOLD_SHIFT];
    limit = MAGNITUDE_HIGH_W'(threshold);
    if (error[PHASE_W-1])
      return high < limit && !(high == limit - 1'b1 && &ones[THRESHOLD_SHIFT-1:0]);
    return high < limit;
  endfunction

  // ==========================================================================
  // Cycle x: arrival time
  // ==========================================================================
  // t(now) is the timer's next value in x plus four, which is the local time
  // of x + 1 plus four. The unit reads it from the timer register in x + 1
  // and takes the four off TS + L_c here, to keep the timer's next-value
  // logic off this path.

  logic [       7:1]                 acquire_q;
  logic [       6:1][   SHIFT_W-1:0] kp_q;
  logic [       6:1][   SHIFT_W-1:0] ki_q;
  logic [       2:1][    FREQ_W-1:0] nominal_q;
  logic [       2:1][    FREQ_W-1:0] range_q;
  logic [       3:1][WORD_NUM_W-1:0] received_q;
  logic [TIME_W-1:0]                 arrival_q;

  always_ff @(posedge clk) begin
    acquire_q  <= {acquire_q[6:1], sample_acquire};
    kp_q       <= {kp_q[5:1], kp};
    ki_q       <= {ki_q[5:1], ki};
    nominal_q  <= {nominal_q[1], nominal};
    range_q    <= {range_q[1], range};
    received_q <= {received_q[2:1], sample_received};
    arrival_q  <= sample_timestamp + TIME_W'(delay) - TIME_W'(NOW_AHEAD);
  end

  // ==========================================================================
  // x + 1: span and rate
  // ==========================================================================
  // The span is taken modulo the timestamp range and sign-extended from its
  // top bit, which is bit 22 at the proof size.

  logic [SPAN_W-1:0]             span;
  logic [SPAN_W-1:0]             span_q;
  logic [       7:2][FREQ_W-1:0] gain_q;
  logic [       6:2]             locked_q;

  assign span = SPAN_W'($signed(TIME_BITS'(arrival_q - timer_time)));

  always_ff @(posedge clk) begin
    span_q   <= span;
    gain_q   <= {gain_q[6:2], acquire_q[1] ? nominal_q[1] : frequency};
    locked_q <= {locked_q[5:2], locked};
  end

  // ==========================================================================
  // x + 2: partial products and clamp limits
  // ==========================================================================
  // g x d is split at bit 12 of the span. Only the low 36 bits of the upper
  // product reach the 48-bit phase.

  logic [     PARTIAL_W-1:0]                   partial_low;
  logic [HIGH_PART_KEEP-1:0]                   partial_high;
  logic [          FREQ_W:0]                   limit_sum;
  logic [          FREQ_W:0]                   limit_difference;
  logic [        FREQ_W-1:0]                   limit_low;
  logic [        FREQ_W-1:0]                   limit_high;
  logic [     PARTIAL_W-1:0]                   partial_low_q;
  logic [HIGH_PART_KEEP-1:0]                   partial_high_q;
  logic [               7:3][      FREQ_W-1:0] low_q;
  logic [               7:3][      FREQ_W-1:0] high_q;
  logic [               7:3][  INTEGRAL_W-1:0] integral_q;
  logic [               6:3][LOCK_CELLS_W-1:0] run_q;

  assign partial_low = gain_q[2] * span_q[PART_W-1:0];
  assign partial_high = HIGH_PART_KEEP'($signed(
      {1'b0, gain_q[2]}
  ) * $signed(
      span_q[SPAN_W-1:PART_W]
  ));
  assign limit_sum = {1'b0, nominal_q[2]} + {1'b0, range_q[2]};
  assign limit_difference = {1'b0, nominal_q[2]} - {1'b0, range_q[2]};
  assign limit_low = limit_difference[FREQ_W] ? '0 : limit_difference[FREQ_W-1:0];
  assign limit_high = limit_sum[FREQ_W] ? '1 : limit_sum[FREQ_W-1:0];

  always_ff @(posedge clk) begin
    partial_low_q  <= partial_low;
    partial_high_q <= partial_high;
    low_q          <= {low_q[6:3], limit_low};
    high_q         <= {high_q[6:3], limit_high};
    integral_q     <= {integral_q[6:3], gain_q[2], extension};
    run_q          <= {run_q[5:3], run};
  end

  // ==========================================================================
  // x + 3: R x 2^32 less the product, clamp margins
  // ==========================================================================
  // A margin is the step i that takes I_c exactly to a limit, so the clamp of
  // x + 7 compares the step instead of the sum.

  logic [PHASE_W-1:0]             difference;
  logic [ STEP_W-1:0]             margin_low;
  logic [ STEP_W-1:0]             margin_high;
  logic [PHASE_W-1:0]             difference_q;
  logic [        7:4][STEP_W-1:0] margin_low_q;
  logic [        7:4][STEP_W-1:0] margin_high_q;

  assign difference = {received_q[3], FRACTION_W'(0)} - {partial_high_q, PART_W'(0)} -
      PHASE_W'(partial_low_q);
  assign margin_low = STEP_W'({low_q[3], EXTENSION_W'(0)}) - STEP_W'(integral_q[3]);
  assign margin_high = STEP_W'({high_q[3], EXTENSION_W'(0)}) - STEP_W'(integral_q[3]);

  always_ff @(posedge clk) begin
    difference_q  <= difference;
    margin_low_q  <= {margin_low_q[6:4], margin_low};
    margin_high_q <= {margin_high_q[6:4], margin_high};
  end

  // ==========================================================================
  // x + 4: error and phase base
  // ==========================================================================
  // An acquiring sample has g = NOMINAL_RATE_c, so the difference plus four
  // steps of g is its new phase. A tracking sample takes P_c(now) plus four
  // steps of f_c.

  logic [PHASE_W-1:0]              error;
  logic [PHASE_W-1:0]              base;
  logic [PHASE_W-1:0]              error_q;
  logic [        7:5][PHASE_W-1:0] base_q;

  assign error = difference_q - phase;
  assign base  = (acquire_q[4] ? difference_q : phase) +
      PHASE_W'({gain_q[4], ACQUIRE_STEPS_SHIFT'(0)});

  always_ff @(posedge clk) begin
    error_q <= error;
    base_q  <= {base_q[6:5], base};
  end

  // ==========================================================================
  // x + 5: threshold compares and rounding constants (now)
  // ==========================================================================

  logic                      below_lock;
  logic                      above_unlock;
  logic                      above_reacquire;
  logic [PROPORTIONAL_W-1:0] proportional_rounded;
  logic [      SCALED_W-1:0] integral_rounded;
  logic                      below_lock_q;
  logic                      above_unlock_q;
  logic                      above_reacquire_q;
  logic [PROPORTIONAL_W-1:0] proportional_rounded_q;
  logic [      SCALED_W-1:0] integral_rounded_q;

  assign below_lock = magnitude_below(error_q, lock_threshold);
  assign above_unlock = magnitude_above(error_q, unlock_threshold);
  assign above_reacquire = magnitude_above(error_q, reacquire_threshold);
  assign proportional_rounded = PROPORTIONAL_W'($signed(
      error_q
  )) + PROPORTIONAL_W'(round_constant(
      kp_q[5]
  ));
  assign integral_rounded = SCALED_W'($signed(
      {error_q, EXTENSION_W'(0)}
  )) + round_constant(
      ki_q[5]
  );

  always_ff @(posedge clk) begin
    below_lock_q           <= below_lock;
    above_unlock_q         <= above_unlock;
    above_reacquire_q      <= above_reacquire;
    proportional_rounded_q <= proportional_rounded;
    integral_rounded_q     <= integral_rounded;
  end

  // ==========================================================================
  // x + 6: shifts, step limit and lock decisions
  // ==========================================================================

  logic [     PHASE_W-1:0] proportional_shifted;
  logic [    SCALED_W-1:0] integral_shifted;
  logic [      STEP_W-1:0] step;
  logic [LOCK_CELLS_W-1:0] run_step;
  logic [LOCK_CELLS_W-1:0] run_next;
  logic                    locked_next;
  logic                    reacquire;
  logic [     PHASE_W-1:0] proportional_q;
  logic [      STEP_W-1:0] step_q;
  logic [LOCK_CELLS_W-1:0] run_next_q;
  logic                    locked_next_q;
  logic                    reacquire_q;

  assign proportional_shifted = PHASE_W'($signed(proportional_rounded_q) >>> kp_q[6]);
  assign integral_shifted     = $signed(integral_rounded_q) >>> ki_q[6];

  always_comb begin
    if ($signed(integral_shifted) > STEP_LIMIT) step = STEP_W'(STEP_LIMIT);
    else if ($signed(integral_shifted) < -STEP_LIMIT) step = STEP_W'(-STEP_LIMIT);
    else step = integral_shifted[STEP_W-1:0];
  end

  assign run_step  = (run_q[6] == RUN_MAX) ? RUN_MAX : run_q[6] + 1'b1;
  assign reacquire = !acquire_q[6] && above_reacquire_q;

  always_comb begin
    if (acquire_q[6] || reacquire) begin
      run_next    = '0;
      locked_next = 1'b0;
    end else begin
      run_next    = below_lock_q ? run_step : '0;
      locked_next = locked_q[6] ? !above_unlock_q : below_lock_q && run_step >= lock_cells;
    end
  end

  always_ff @(posedge clk) begin
    proportional_q <= acquire_q[6] ? '0 : proportional_shifted;
    step_q         <= step;
    run_next_q     <= run_next;
    locked_next_q  <= locked_next;
    reacquire_q    <= reacquire;
  end

  // ==========================================================================
  // x + 7: phase and integral sums, clamp
  // ==========================================================================

  logic [INTEGRAL_W-1:0] integral_sum;
  logic                  clamp_low;
  logic                  clamp_high;
  logic [INTEGRAL_W-1:0] integral_next;

  assign integral_sum = integral_q[7] + step_q[INTEGRAL_W-1:0];
  assign clamp_low    = $signed(step_q) < $signed(margin_low_q[7]);
  assign clamp_high   = $signed(step_q) > $signed(margin_high_q[7]);

  always_comb begin
    if (acquire_q[7]) integral_next = {gain_q[7], EXTENSION_W'(0)};
    else if (reacquire_q) integral_next = integral_q[7];
    else if (clamp_low) integral_next = {low_q[7], EXTENSION_W'(0)};
    else if (clamp_high) integral_next = {high_q[7], EXTENSION_W'(0)};
    else integral_next = integral_sum;
  end

  assign result_reacquire = reacquire_q;
  assign result_locked    = locked_next_q;
  assign result_phase     = base_q[7] + proportional_q;
  assign result_frequency = integral_next[INTEGRAL_W-1:EXTENSION_W];
  assign result_extension = integral_next[EXTENSION_W-1:0];
  assign result_run       = run_next_q;

endmodule
