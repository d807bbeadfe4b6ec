// ----------------------------------------------------------------------------
// eo_fa_rx_header_if.sv : good headers of both planes to the timer and registers
// ----------------------------------------------------------------------------
// valid is high in cycle n + 2 for a good header received in SYNC whose
// beat 0 was at the pins in cycle n. offset is n - T(frame, slot) on the
// local timer, in half range, saturated to the signed 16-bit range.

interface eo_fa_rx_header_if;
  import eo_pkg::*;
  import eo_fa_pkg::*;

  logic [PLANES-1:0]               valid;
  logic [PLANES-1:0][ FRAME_W-1:0] frame;
  logic [PLANES-1:0][  SLOT_W-1:0] slot;
  logic [PLANES-1:0][OFFSET_W-1:0] offset;
  logic [PLANES-1:0]               sync;

  modport link(output valid, output frame, output slot, output offset, output sync);
  modport sink(input valid, input frame, input slot, input offset, input sync);
endinterface
