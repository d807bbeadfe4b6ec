// ----------------------------------------------------------------------------
// eo_fa_dpll_host_if.sv : clock recovery settings and status
// ----------------------------------------------------------------------------
// unlock[c] pulses in the first cycle in which locked[c] reads clear after a
// loss of lock (not for a cleared OUT_EN). frequency[c] is the bank's
// frequency register, which holds f_c of the following cycle.

interface eo_fa_dpll_host_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS
);
  import eo_fa_pkg::*;

  // Channel settings
  logic [    CHANNELS-1:0][DELAY_W-1:0] delay;
  logic [    CHANNELS-1:0][ FREQ_W-1:0] nominal;
  logic [    CHANNELS-1:0][ FREQ_W-1:0] range;
  logic [    CHANNELS-1:0][SHIFT_W-1:0] kp;
  logic [    CHANNELS-1:0][SHIFT_W-1:0] ki;

  // Common settings
  logic [ THRESHOLD_W-1:0]              lock_threshold;
  logic [ THRESHOLD_W-1:0]              unlock_threshold;
  logic [ THRESHOLD_W-1:0]              reacquire_threshold;
  logic [LOCK_CELLS_W-1:0]              lock_cells;
  logic [  HOLDOVER_W-1:0]              holdover_slots;

  // Status
  logic [    CHANNELS-1:0][ FREQ_W-1:0] frequency;
  logic [    CHANNELS-1:0]              locked;
  logic [    CHANNELS-1:0]              holdover;
  logic [    CHANNELS-1:0]              unlock;

  modport csr(
      output delay,
      output nominal,
      output range,
      output kp,
      output ki,
      output lock_threshold,
      output unlock_threshold,
      output reacquire_threshold,
      output lock_cells,
      output holdover_slots,
      input frequency,
      input locked,
      input holdover,
      input unlock
  );
  modport dpll(
      input delay,
      input nominal,
      input range,
      input kp,
      input ki,
      input lock_threshold,
      input unlock_threshold,
      input reacquire_threshold,
      input lock_cells,
      input holdover_slots,
      output frequency,
      output locked,
      output holdover,
      output unlock
  );
endinterface
