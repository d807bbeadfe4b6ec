// ----------------------------------------------------------------------------
// eo_fa_timer.sv : local timer, timer lock and transmit timer
// ----------------------------------------------------------------------------

module eo_fa_timer #(
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic                   clk,
    input logic                   rst_n,
          eo_fa_config_if.unit    config_regs,
          eo_fa_rx_header_if.sink headers,
          eo_fa_timer_if.source   timer
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int TIMER_W = FRAME_W + SLOT_BITS + CYCLE_W;
  localparam int TIME_BITS = time_width(SLOTS);
  localparam int ALIGN_LEAD_W = ALIGN_W + 1;
  localparam int DELTA_W = TX_OFFSET_W + 2;

  typedef logic [TIMER_W-1:0] timer_t;

  if (SLOTS < 8 || SLOTS != 2 ** SLOT_BITS) begin : g_bad_size
    $error("eo_fa_timer: SLOTS must be a power of two of at least 8");
  end

  // ==========================================================================
  // Reference plane header
  // ==========================================================================

  logic                 ref_valid;
  logic [  FRAME_W-1:0] ref_frame;
  logic [SLOT_BITS-1:0] ref_slot;
  logic [ OFFSET_W-1:0] ref_offset;
  logic                 ref_match;

  assign ref_valid  = headers.valid[config_regs.ref_plane];
  assign ref_frame  = headers.frame[config_regs.ref_plane];
  assign ref_slot   = headers.slot[config_regs.ref_plane][SLOT_BITS-1:0];
  assign ref_offset = headers.offset[config_regs.ref_plane];
  assign ref_match  = ref_offset == OFFSET_W'(config_regs.rx_align);

  // Slot bits above the frame length and the SYNC levels are not used here
  logic unused_headers;
  assign unused_headers = ^{headers.sync, headers.slot};

  // ==========================================================================
  // Lock
  // ==========================================================================

  logic                  locked_q;
  logic [MISMATCH_W-1:0] mismatches_q;
  logic                  load;
  logic                  lock_loss;

  assign load = rst_n && config_regs.lock_enable && !locked_q && ref_valid;
  assign lock_loss = locked_q && config_regs.lock_enable && ref_valid && !ref_match &&
      mismatches_q == MISMATCH_W'(LOCK_MISMATCH_LIMIT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || !config_regs.lock_enable || lock_loss) begin
      locked_q     <= 1'b0;
      mismatches_q <= '0;
    end else if (load) begin
      locked_q     <= 1'b1;
      mismatches_q <= '0;
    end else if (locked_q && ref_valid) begin
      mismatches_q <= ref_match ? '0 : mismatches_q + 1'b1;
    end
  end

  // ==========================================================================
  // Load values
  // ==========================================================================
  // The local timer is loaded with the stamp's slot start plus RX_ALIGN + 3
  // cycles, and the transmit timer with the same value less TX_OFFSET. The
  // two small constants are summed first, so each load value is one add.

  logic   [ALIGN_LEAD_W-1:0] load_lead;
  logic   [     DELTA_W-1:0] tx_load_lead;
  logic   [     DELTA_W-1:0] tx_step;
  timer_t                    stamp_start;
  timer_t                    load_value;
  timer_t                    tx_load_value;

  assign load_lead     = ALIGN_LEAD_W'(config_regs.rx_align) + ALIGN_LEAD_W'(RX_LOAD_LEAD);
  assign tx_load_lead  = DELTA_W'(load_lead) - DELTA_W'($signed(config_regs.tx_offset));
  assign tx_step       = DELTA_W'(1) - DELTA_W'($signed(config_regs.tx_offset));
  assign stamp_start   = {ref_frame, ref_slot, CYCLE_W'(0)};
  assign load_value    = stamp_start + TIMER_W'(load_lead);
  assign tx_load_value = stamp_start + TIMER_W'($signed(tx_load_lead));

  // ==========================================================================
  // Timers
  // ==========================================================================
  // Each timer is one counter of frame, slot and cycle, so the slot and frame
  // carries are the binary carries of the counter.

  timer_t local_q;
  timer_t local_d;
  timer_t tx_q;
  timer_t tx_d;
  logic   tx_load;

  assign tx_load = load || (rst_n && config_regs.tx_offset_load);

  always_comb begin
    if (!rst_n) local_d = '0;
    else if (load) local_d = load_value;
    else local_d = local_q + 1'b1;
  end

  always_comb begin
    if (!rst_n) tx_d = '0;
    else if (load) tx_d = tx_load_value;
    else if (tx_load) tx_d = local_q + TIMER_W'($signed(tx_step));
    else tx_d = tx_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    local_q <= local_d;
    tx_q    <= tx_d;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign timer.cycle = local_q[CYCLE_W-1:0];
  assign timer.slot = SLOT_W'(local_q[CYCLE_W+:SLOT_BITS]);
  assign timer.frame = local_q[TIMER_W-1-:FRAME_W];
  assign timer.next_cycle = local_d[CYCLE_W-1:0];
  assign timer.next_slot = SLOT_W'(local_d[CYCLE_W+:SLOT_BITS]);
  assign timer.next_frame = local_d[TIMER_W-1-:FRAME_W];
  assign timer.local_time = local_time(
      timer.frame, timer.slot, timer.cycle, SLOTS
  ) & TIME_W'((64'(1) << TIME_BITS) - 1);
  assign timer.load = load;

  assign timer.tx_cycle = tx_q[CYCLE_W-1:0];
  assign timer.tx_slot = SLOT_W'(tx_q[CYCLE_W+:SLOT_BITS]);
  assign timer.tx_frame = tx_q[TIMER_W-1-:FRAME_W];
  assign timer.tx_next_cycle = tx_d[CYCLE_W-1:0];
  assign timer.tx_next_slot = SLOT_W'(tx_d[CYCLE_W+:SLOT_BITS]);
  assign timer.tx_next_frame = tx_d[TIMER_W-1-:FRAME_W];
  assign timer.tx_load = tx_load;

  assign timer.locked = locked_q;
  assign timer.mismatches = mismatches_q;
  assign timer.lock_loss = lock_loss;

endmodule
