// ----------------------------------------------------------------------------
// eo_perm_if.sv : weighted permutations from engine to spreader
// ----------------------------------------------------------------------------
// A permutation is taken in a cycle with valid and ready both high. flush
// empties the path toward the spreader and clears its cumulative index.

interface eo_perm_if #(
    parameter int PORTS = eo_pkg::NUM_PORTS
);
  import eo_pkg::*;

  // Permutation stream
  logic                              valid;
  logic                              ready;
  logic [DEMAND_W-1:0]               weight;
  logic [   PORTS-1:0][  PORT_W-1:0] select;
  logic [   PORTS-1:0][DEMAND_W-1:0] count;

  // Run control
  logic                              flush;
  logic                              idle;
  logic                              finished;

  modport source(
      output valid,
      output weight,
      output select,
      output count,
      output flush,
      input ready,
      input idle,
      input finished
  );
  modport sink(
      input valid,
      input weight,
      input select,
      input count,
      input flush,
      output ready,
      output idle,
      output finished
  );
endinterface
