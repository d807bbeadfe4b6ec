// ----------------------------------------------------------------------------
// eo_cell_if.sv : deskewed cells from receive ports to crossbar
// ----------------------------------------------------------------------------
// Beat j of the cell stamped for slot t is driven in cycle T(t) + 41 + j on
// every port at once. first, present and cell_type are valid with beat 0.

interface eo_cell_if #(
    parameter int PORTS = eo_pkg::NUM_PORTS
);
  import eo_pkg::*;

  logic [PORTS-1:0]             first;
  logic [PORTS-1:0]             present;
  logic [PORTS-1:0][TYPE_W-1:0] cell_type;
  logic [PORTS-1:0][DATA_W-1:0] data;

  modport rx(output first, output present, output cell_type, output data);
  modport xbar(input first, input present, input cell_type, input data);
endinterface
