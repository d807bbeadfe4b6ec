// ----------------------------------------------------------------------------
// eo_fa_map_row_if.sv : one slot map row to its reader
// ----------------------------------------------------------------------------
// valid is high for one cycle: T - 38 of the transmit slot for the ingress
// map, T + 34 of the local slot for the egress map. A slot with no active
// map arrives with valid high and both entries unreserved.

interface eo_fa_map_row_if;
  import eo_fa_pkg::*;

  logic                    valid;
  map_entry_t [PLANES-1:0] entry;

  modport maps(output valid, output entry);
  modport reader(input valid, input entry);
endinterface
