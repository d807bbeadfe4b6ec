// ----------------------------------------------------------------------------
// eo_fa_timer_checker.sv : timer, lock and transmit timer checks
// ----------------------------------------------------------------------------

module eo_fa_timer_checker #(
    parameter  int SLOTS     = eo_pkg::SLOTS_PER_FRAME,
    localparam int SLOT_BITS = $clog2(SLOTS),
    localparam int TIMER_W   = eo_pkg::FRAME_W + SLOT_BITS + eo_pkg::CYCLE_W
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                              lock_enable,
    input logic                              ref_plane,
    input logic [    eo_fa_pkg::ALIGN_W-1:0] rx_align,
    input logic [eo_fa_pkg::TX_OFFSET_W-1:0] tx_offset,
    input logic                              tx_offset_load,

    // Headers
    input logic [eo_fa_pkg::PLANES-1:0]                          header_valid,
    input logic [eo_fa_pkg::PLANES-1:0][    eo_pkg::FRAME_W-1:0] header_frame,
    input logic [eo_fa_pkg::PLANES-1:0][     eo_pkg::SLOT_W-1:0] header_slot,
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::OFFSET_W-1:0] header_offset,

    // Timers and lock
    input logic [              TIMER_W-1:0] local_q,
    input logic [              TIMER_W-1:0] tx_q,
    input logic [      eo_pkg::CYCLE_W-1:0] cycle,
    input logic [       eo_pkg::SLOT_W-1:0] slot,
    input logic [      eo_pkg::FRAME_W-1:0] frame,
    input logic [      eo_pkg::CYCLE_W-1:0] next_cycle,
    input logic [       eo_pkg::SLOT_W-1:0] next_slot,
    input logic [      eo_pkg::FRAME_W-1:0] next_frame,
    input logic [    eo_fa_pkg::TIME_W-1:0] local_time,
    input logic                             load,
    input logic [      eo_pkg::CYCLE_W-1:0] tx_cycle,
    input logic [       eo_pkg::SLOT_W-1:0] tx_slot,
    input logic [      eo_pkg::FRAME_W-1:0] tx_frame,
    input logic [      eo_pkg::CYCLE_W-1:0] tx_next_cycle,
    input logic [       eo_pkg::SLOT_W-1:0] tx_next_slot,
    input logic [      eo_pkg::FRAME_W-1:0] tx_next_frame,
    input logic                             tx_load,
    input logic                             locked,
    input logic [eo_fa_pkg::MISMATCH_W-1:0] mismatches,
    input logic                             lock_loss
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int TIME_BITS = time_width(SLOTS);

  typedef logic [TIMER_W-1:0] timer_t;

  // ==========================================================================
  // Reference values
  // ==========================================================================
  // The timers are rebuilt from their fields here, so a field placement
  // error in the unit shows up as a mismatch.

  logic                           ref_valid;
  logic                           ref_match;
  timer_t                         local_value;
  timer_t                         tx_value;
  timer_t                         next_value;
  timer_t                         tx_next_value;
  timer_t                         load_expected;
  logic   [eo_fa_pkg::TIME_W-1:0] time_expected;
  logic                           slot_bits_clear;

  assign ref_valid = header_valid[ref_plane];
  assign ref_match = int'($signed(header_offset[ref_plane])) == int'(rx_align);
  assign local_value = {frame, slot[SLOT_BITS-1:0], cycle};
  assign tx_value = {tx_frame, tx_slot[SLOT_BITS-1:0], tx_cycle};
  assign next_value = {next_frame, next_slot[SLOT_BITS-1:0], next_cycle};
  assign tx_next_value = {tx_next_frame, tx_next_slot[SLOT_BITS-1:0], tx_next_cycle};
  assign load_expected = timer_t'({header_frame[ref_plane], header_slot[ref_plane][SLOT_BITS-1:0]}
      * CYCLES_PER_SLOT + int'(rx_align) + RX_LOAD_LEAD);
  assign time_expected = eo_fa_pkg::TIME_W'(local_value % (64'(1) << TIME_BITS));
  assign slot_bits_clear = int'(slot) < SLOTS && int'(tx_slot) < SLOTS &&
      int'(next_slot) < SLOTS && int'(tx_next_slot) < SLOTS;

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                               past_valid_q;
  logic                               past_load_q;
  logic                               past_tx_load_q;
  logic                               past_locked_q;
  logic                               past_lock_loss_q;
  logic                               past_enable_q;
  logic                               past_ref_valid_q;
  logic                               past_match_q;
  logic   [eo_fa_pkg::MISMATCH_W-1:0] past_mismatches_q;
  timer_t                             past_local_q;
  timer_t                             past_tx_q;
  timer_t                             past_next_q;
  timer_t                             past_tx_next_q;
  timer_t                             past_load_value_q;
  timer_t                             applied_offset_q;

  always_ff @(posedge clk) begin
    past_valid_q      <= rst_n;
    past_load_q       <= load;
    past_tx_load_q    <= tx_load;
    past_locked_q     <= locked;
    past_lock_loss_q  <= lock_loss;
    past_enable_q     <= lock_enable;
    past_ref_valid_q  <= ref_valid;
    past_match_q      <= ref_match;
    past_mismatches_q <= mismatches;
    past_local_q      <= local_value;
    past_tx_q         <= tx_value;
    past_next_q       <= next_value;
    past_tx_next_q    <= tx_next_value;
    past_load_value_q <= load_expected;
  end

  // TX_OFFSET of the last transmit timer load, zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) applied_offset_q <= '0;
    else if (tx_load) applied_offset_q <= timer_t'($signed(tx_offset));
  end

  // ==========================================================================
  // Local timer
  // ==========================================================================

  a_fields_match :
  assert property (@(posedge clk) !rst_n || (local_q == local_value && tx_q == tx_value));

  a_fields_legal :
  assert property (@(posedge clk) !rst_n || slot_bits_clear);

  a_local_time :
  assert property (@(posedge clk) !rst_n || local_time == time_expected);

  a_local_counts :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || past_load_q || local_value == past_local_q + 1'b1);

  a_local_loaded :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !past_load_q || local_value == past_load_value_q);

  a_next_local :
  assert property (@(posedge clk) !rst_n || !past_valid_q || local_value == past_next_q);

  a_after_reset :
  assert property (@(posedge clk) !rst_n || past_valid_q || (local_value == '0 && tx_value == '0));

  // ==========================================================================
  // Transmit timer
  // ==========================================================================

  a_tx_follows_local :
  assert property (@(posedge clk) !rst_n || tx_value == local_value - applied_offset_q);

  a_tx_counts :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || past_tx_load_q || tx_value == past_tx_q + 1'b1);

  a_next_tx :
  assert property (@(posedge clk) !rst_n || !past_valid_q || tx_value == past_tx_next_q);

  a_tx_load_source :
  assert property (@(posedge clk) !rst_n || tx_load == (load || tx_offset_load));

  // ==========================================================================
  // Lock
  // ==========================================================================

  a_load_rule :
  assert property (@(posedge clk) !rst_n || load == (lock_enable && !locked && ref_valid));

  a_load_locks :
  assert property (@(posedge clk) !rst_n || !past_valid_q || !past_load_q || locked);

  a_lock_needs_load :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || past_locked_q || !locked || past_load_q);

  a_lock_leaves :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !past_locked_q || locked || past_lock_loss_q || !past_enable_q);

  a_lock_disabled :
  assert property (@(posedge clk) !rst_n || !past_valid_q || past_enable_q || !locked);

  a_mismatches_range :
  assert property (@(posedge clk)
      !rst_n || (int'(mismatches) < LOCK_MISMATCH_LIMIT && (locked || mismatches == '0)));

  a_mismatch_counts :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !past_locked_q || !past_enable_q || !past_ref_valid_q ||
      past_lock_loss_q ||
      mismatches == (past_match_q ? '0 : past_mismatches_q + 1'b1));

  a_mismatch_kept :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !past_locked_q || !past_enable_q || past_ref_valid_q ||
      mismatches == past_mismatches_q);

  a_lock_loss_rule :
  assert property (@(posedge clk)
      !rst_n || lock_loss == (locked && lock_enable && ref_valid && !ref_match &&
      int'(mismatches) == LOCK_MISMATCH_LIMIT - 1));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_load :
  cover property (@(posedge clk) rst_n && load);
  c_lock_loss :
  cover property (@(posedge clk) rst_n && lock_loss);
  c_tx_offset_load :
  cover property (@(posedge clk) rst_n && tx_offset_load && tx_offset != '0);

endmodule

`ifndef SYNTHESIS
bind eo_fa_timer eo_fa_timer_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lock_enable   (config_regs.lock_enable),
    .ref_plane     (config_regs.ref_plane),
    .rx_align      (config_regs.rx_align),
    .tx_offset     (config_regs.tx_offset),
    .tx_offset_load(config_regs.tx_offset_load),
    .header_valid  (headers.valid),
    .header_frame  (headers.frame),
    .header_slot   (headers.slot),
    .header_offset (headers.offset),
    .local_q       (local_q),
    .tx_q          (tx_q),
    .cycle         (timer.cycle),
    .slot          (timer.slot),
    .frame         (timer.frame),
    .next_cycle    (timer.next_cycle),
    .next_slot     (timer.next_slot),
    .next_frame    (timer.next_frame),
    .local_time    (timer.local_time),
    .load          (timer.load),
    .tx_cycle      (timer.tx_cycle),
    .tx_slot       (timer.tx_slot),
    .tx_frame      (timer.tx_frame),
    .tx_next_cycle (timer.tx_next_cycle),
    .tx_next_slot  (timer.tx_next_slot),
    .tx_next_frame (timer.tx_next_frame),
    .tx_load       (timer.tx_load),
    .locked        (timer.locked),
    .mismatches    (timer.mismatches),
    .lock_loss     (timer.lock_loss)
);
`endif
