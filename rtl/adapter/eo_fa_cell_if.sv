// ----------------------------------------------------------------------------
// eo_fa_cell_if.sv : deskewed cells of both planes to the reassembler
// ----------------------------------------------------------------------------
// first is high in cycle T + 41 of every local slot, with beat 0 of both
// planes; beat j follows in T + 41 + j. present and kind hold from the first
// beat to the last. data is zero for a plane without a cell.

interface eo_fa_cell_if;
  import eo_pkg::*;
  import eo_fa_pkg::*;

  logic                                first;
  logic       [PLANES-1:0]             present;
  cell_type_e [PLANES-1:0]             kind;
  logic       [PLANES-1:0][DATA_W-1:0] data;

  modport link(output first, output present, output kind, output data);
  modport reassembler(input first, input present, input kind, input data);
endinterface
