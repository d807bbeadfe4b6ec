// ----------------------------------------------------------------------------
// eo_fa_sample_if.sv : clock recovery samples and reacquire requests
// ----------------------------------------------------------------------------
// A sample is presented in the cycle after its cell's check (T + 49 for
// plane 0, T + 50 for plane 1) for every accepted cell with TS_VALID set.
// acquire flags the cell that acquired the channel. The clock recovery
// raises at most one reacquire request per cycle.

interface eo_fa_sample_if;
  import eo_fa_pkg::*;

  logic                  valid;
  logic [ CHANNEL_W-1:0] channel;
  logic                  acquire;
  logic [WORD_NUM_W-1:0] received;
  logic [    TIME_W-1:0] timestamp;

  logic                  reacquire;
  logic [ CHANNEL_W-1:0] reacquire_channel;

  modport reassembler(
      output valid,
      output channel,
      output acquire,
      output received,
      output timestamp,
      input reacquire,
      input reacquire_channel
  );
  modport dpll(
      input valid,
      input channel,
      input acquire,
      input received,
      input timestamp,
      output reacquire,
      output reacquire_channel
  );
endinterface
