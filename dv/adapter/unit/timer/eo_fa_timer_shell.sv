// ----------------------------------------------------------------------------
// eo_fa_timer_shell.sv : timer with flat ports, for lint and tests
// ----------------------------------------------------------------------------

module eo_fa_timer_shell #(
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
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
    input logic [eo_fa_pkg::PLANES-1:0]                          header_sync,

    // Timers
    output logic [      eo_pkg::CYCLE_W-1:0] cycle,
    output logic [       eo_pkg::SLOT_W-1:0] slot,
    output logic [      eo_pkg::FRAME_W-1:0] frame,
    output logic [      eo_pkg::CYCLE_W-1:0] next_cycle,
    output logic [       eo_pkg::SLOT_W-1:0] next_slot,
    output logic [      eo_pkg::FRAME_W-1:0] next_frame,
    output logic [    eo_fa_pkg::TIME_W-1:0] local_time,
    output logic                             load,
    output logic [      eo_pkg::CYCLE_W-1:0] tx_cycle,
    output logic [       eo_pkg::SLOT_W-1:0] tx_slot,
    output logic [      eo_pkg::FRAME_W-1:0] tx_frame,
    output logic [      eo_pkg::CYCLE_W-1:0] tx_next_cycle,
    output logic [       eo_pkg::SLOT_W-1:0] tx_next_slot,
    output logic [      eo_pkg::FRAME_W-1:0] tx_next_frame,
    output logic                             tx_load,
    output logic                             locked,
    output logic [eo_fa_pkg::MISMATCH_W-1:0] mismatches,
    output logic                             lock_loss
);

  eo_fa_config_if config_regs ();
  eo_fa_rx_header_if headers ();
  eo_fa_timer_if timer ();

  // Settings the timer does not read
  assign config_regs.rx_en      = '0;
  assign config_regs.tx_en      = '0;
  assign config_regs.in_en      = '0;
  assign config_regs.out_en     = '0;
  assign config_regs.in_base    = '0;
  assign config_regs.in_size    = '0;
  assign config_regs.out_base   = '0;
  assign config_regs.out_size   = '0;
  assign config_regs.conn_tag   = '0;
  assign config_regs.expect_tag = '0;
  assign config_regs.fill       = '0;

  logic unused_config;
  assign unused_config = ^{
    config_regs.rx_en,
    config_regs.tx_en,
    config_regs.in_en,
    config_regs.out_en,
    config_regs.in_base,
    config_regs.in_size,
    config_regs.out_base,
    config_regs.out_size,
    config_regs.conn_tag,
    config_regs.expect_tag,
    config_regs.fill
  };

  assign config_regs.lock_enable = lock_enable;
  assign config_regs.ref_plane = ref_plane;
  assign config_regs.rx_align = rx_align;
  assign config_regs.tx_offset = tx_offset;
  assign config_regs.tx_offset_load = tx_offset_load;

  assign headers.valid = header_valid;
  assign headers.frame = header_frame;
  assign headers.slot = header_slot;
  assign headers.offset = header_offset;
  assign headers.sync = header_sync;

  eo_fa_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .config_regs(config_regs),
      .headers    (headers),
      .timer      (timer)
  );

  assign cycle         = timer.cycle;
  assign slot          = timer.slot;
  assign frame         = timer.frame;
  assign next_cycle    = timer.next_cycle;
  assign next_slot     = timer.next_slot;
  assign next_frame    = timer.next_frame;
  assign local_time    = timer.local_time;
  assign load          = timer.load;
  assign tx_cycle      = timer.tx_cycle;
  assign tx_slot       = timer.tx_slot;
  assign tx_frame      = timer.tx_frame;
  assign tx_next_cycle = timer.tx_next_cycle;
  assign tx_next_slot  = timer.tx_next_slot;
  assign tx_next_frame = timer.tx_next_frame;
  assign tx_load       = timer.tx_load;
  assign locked        = timer.locked;
  assign mismatches    = timer.mismatches;
  assign lock_loss     = timer.lock_loss;

endmodule
