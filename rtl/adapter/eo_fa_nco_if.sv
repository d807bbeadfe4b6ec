// ----------------------------------------------------------------------------
// eo_fa_nco_if.sv : integer phase steps of the NCO bank to the playout
// ----------------------------------------------------------------------------
// tick[c] is high in cycle y when the integer part of P_c rises by one from
// y to y + 1. load is high in the cycle of a loop write (x + 8 of its
// sample) with the new integer part, and the loaded channel has no tick in
// that cycle.

interface eo_fa_nco_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS
);
  import eo_fa_pkg::*;

  logic [   CHANNELS-1:0] tick;
  logic                   load;
  logic [  CHANNEL_W-1:0] load_channel;
  logic [PHASE_INT_W-1:0] load_phase;

  modport dpll(output tick, output load, output load_channel, output load_phase);
  modport playout(input tick, input load, input load_channel, input load_phase);
endinterface
