// ----------------------------------------------------------------------------
// eo_timer_if.sv : frame timer broadcast
// ----------------------------------------------------------------------------

interface eo_timer_if;
  import eo_pkg::*;

  logic [CYCLE_W-1:0] cycle;
  logic [SLOT_W-1:0]  slot;
  logic [FRAME_W-1:0] frame;

  modport source(output cycle, output slot, output frame);
  modport sink(input cycle, input slot, input frame);
endinterface
