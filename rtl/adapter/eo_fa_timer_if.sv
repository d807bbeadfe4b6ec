// ----------------------------------------------------------------------------
// eo_fa_timer_if.sv : local and transmit timers to every unit
// ----------------------------------------------------------------------------
// next_* and tx_next_* are the values taken at the coming edge, loads and
// reset included. load and tx_load are high in the cycle whose edge loads
// the timer (cycle n + 2 of a lock load, a + 2 of a TX_OFFSET write).

interface eo_fa_timer_if;
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // Local timer
  logic [   CYCLE_W-1:0] cycle;
  logic [    SLOT_W-1:0] slot;
  logic [   FRAME_W-1:0] frame;
  logic [   CYCLE_W-1:0] next_cycle;
  logic [    SLOT_W-1:0] next_slot;
  logic [   FRAME_W-1:0] next_frame;
  logic [    TIME_W-1:0] local_time;
  logic                  load;

  // Transmit timer
  logic [   CYCLE_W-1:0] tx_cycle;
  logic [    SLOT_W-1:0] tx_slot;
  logic [   FRAME_W-1:0] tx_frame;
  logic [   CYCLE_W-1:0] tx_next_cycle;
  logic [    SLOT_W-1:0] tx_next_slot;
  logic [   FRAME_W-1:0] tx_next_frame;
  logic                  tx_load;

  // Lock
  logic                  locked;
  logic [MISMATCH_W-1:0] mismatches;
  logic                  lock_loss;

  modport source(
      output cycle,
      output slot,
      output frame,
      output next_cycle,
      output next_slot,
      output next_frame,
      output local_time,
      output load,
      output tx_cycle,
      output tx_slot,
      output tx_frame,
      output tx_next_cycle,
      output tx_next_slot,
      output tx_next_frame,
      output tx_load,
      output locked,
      output mismatches,
      output lock_loss
  );
  modport sink(
      input cycle,
      input slot,
      input frame,
      input next_cycle,
      input next_slot,
      input next_frame,
      input local_time,
      input load,
      input tx_cycle,
      input tx_slot,
      input tx_frame,
      input tx_next_cycle,
      input tx_next_slot,
      input tx_next_frame,
      input tx_load,
      input locked,
      input mismatches,
      input lock_loss
  );
endinterface
