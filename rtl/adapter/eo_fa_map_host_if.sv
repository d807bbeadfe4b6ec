// ----------------------------------------------------------------------------
// eo_fa_map_host_if.sv : register access to the slot maps
// ----------------------------------------------------------------------------
// Row access: req is held until ack pulses. The register block sends only
// accesses that section 12.4 allows, so error is never set on a row access.
// Control: ctrl_req is high in cycle a of the access phase, and ctrl_ack
// with ctrl_error follows in a + 1. The maps refuse only an arm for a passed
// boundary (which also pulses switch_missed) and a disarm in a swap cycle.

interface eo_fa_map_host_if;
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // Row access
  logic                     req;
  logic                     write;
  logic                     active;
  logic                     egress;
  logic       [ SLOT_W-1:0] row;
  map_entry_t [ PLANES-1:0] write_entry;
  logic                     ack;
  logic                     error;
  map_entry_t [ PLANES-1:0] read_entry;

  // Switchover control
  logic                     ctrl_req;
  ctrl_op_e                 ctrl_op;
  logic       [FRAME_W-1:0] ctrl_frame;
  logic                     ctrl_ack;
  logic                     ctrl_error;

  // Status
  logic       [FRAME_W-1:0] switch_frame;
  logic                     active_valid;
  logic                     active_bank;
  logic                     egress_active_bank;
  logic                     shadow_valid;
  logic                     armed;
  logic                     draining;
  logic                     switch_done;
  logic                     switch_missed;

  modport host(
      output req,
      output write,
      output active,
      output egress,
      output row,
      output write_entry,
      input ack,
      input error,
      input read_entry,
      output ctrl_req,
      output ctrl_op,
      output ctrl_frame,
      input ctrl_ack,
      input ctrl_error,
      input switch_frame,
      input active_valid,
      input active_bank,
      input egress_active_bank,
      input shadow_valid,
      input armed,
      input draining,
      input switch_done,
      input switch_missed
  );
  modport maps(
      input req,
      input write,
      input active,
      input egress,
      input row,
      input write_entry,
      output ack,
      output error,
      output read_entry,
      input ctrl_req,
      input ctrl_op,
      input ctrl_frame,
      output ctrl_ack,
      output ctrl_error,
      output switch_frame,
      output active_valid,
      output active_bank,
      output egress_active_bank,
      output shadow_valid,
      output armed,
      output draining,
      output switch_done,
      output switch_missed
  );
endinterface
