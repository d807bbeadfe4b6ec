// ----------------------------------------------------------------------------
// eo_sched_wavefront.sv : wrapped wavefront arbiter over four cycles
// ----------------------------------------------------------------------------

module eo_sched_wavefront #(
    parameter int PORTS = eo_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Requests, loaded in the cycle before the first step
    input logic                                load,
    input logic [        PORTS-1:0][PORTS-1:0] request,
    input logic [$clog2(PORTS)-1:0]            first_diagonal,

    // Matching, valid from the cycle after the last step until the next load
    output logic [PORTS-1:0]                     grant,
    output logic [PORTS-1:0][eo_pkg::PORT_W-1:0] grant_port
);
  import eo_pkg::*;

  localparam int INDEX_W = $clog2(PORTS);
  localparam int STEPS = 4;
  localparam int STEP_W = $clog2(STEPS);
  localparam int DIAGONALS_PER_STEP = PORTS / STEPS;

  if (PORTS < STEPS || (1 << INDEX_W) != PORTS) begin : g_bad_ports
    $error("eo_sched_wavefront: PORTS must be a power of two of at least four");
  end

  // ==========================================================================
  // Diagonal frame
  // ==========================================================================
  // Outputs are renumbered from the first diagonal, so diagonal m of the walk
  // holds the pairs (i, i + m) and the wiring does not depend on the slot.
  // The output state is kept rotated by the diagonals already walked, so
  // every step uses the same wiring as well.

  // Each row is rotated in log2(PORTS) levels, so diagonal m of input i is
  // then bit i + m of its row.
  logic [PORTS-1:0][PORTS-1:0] rotation;
  logic [PORTS-1:0][PORTS-1:0] diagonal_request;

  always_comb begin
    rotation = request;
    for (int level = 0; level < INDEX_W; level++) begin
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        if (first_diagonal[level]) begin
          rotation[input_index] = (rotation[input_index] >> (1 << level)) |
              (rotation[input_index] << (PORTS - (1 << level)));
        end
      end
    end
  end

  always_comb begin
    for (int diagonal = 0; diagonal < PORTS; diagonal++) begin
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        diagonal_request[diagonal][input_index] =
            rotation[input_index][(input_index+diagonal)%PORTS];
      end
    end
  end

  logic [  PORTS-1:0][  PORTS-1:0] diagonal_q;
  logic [  PORTS-1:0]              input_free_q;
  logic [  PORTS-1:0]              output_free_q;
  logic [  PORTS-1:0]              grant_q;
  logic [  PORTS-1:0][INDEX_W-1:0] grant_diagonal_q;
  logic [INDEX_W-1:0]              first_diagonal_q;
  logic                            running_q;
  logic [ STEP_W-1:0]              step_q;

  // ==========================================================================
  // One step of DIAGONALS_PER_STEP diagonals
  // ==========================================================================

  logic [  PORTS-1:0]              input_free_next;
  logic [  PORTS-1:0]              output_free_next;
  logic [  PORTS-1:0]              grant_next;
  logic [  PORTS-1:0][INDEX_W-1:0] grant_diagonal_next;

  always_comb begin
    input_free_next     = input_free_q;
    output_free_next    = output_free_q;
    grant_next          = grant_q;
    grant_diagonal_next = grant_diagonal_q;
    for (int local_diagonal = 0; local_diagonal < DIAGONALS_PER_STEP; local_diagonal++) begin
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        logic [INDEX_W-1:0] output_index;
        logic               match;
        output_index = INDEX_W'(input_index + local_diagonal);
        match = diagonal_q[local_diagonal][input_index] && input_free_next[input_index] &&
            output_free_next[output_index];
        if (match) begin
          input_free_next[input_index] = 1'b0;
          output_free_next[output_index] = 1'b0;
          grant_next[input_index] = 1'b1;
          grant_diagonal_next[input_index]  = INDEX_W'(
              int'(step_q) * DIAGONALS_PER_STEP + local_diagonal);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      step_q           <= '0;
      grant_q          <= '0;
      input_free_q     <= '0;
      output_free_q    <= '0;
      first_diagonal_q <= '0;
    end else if (load) begin
      running_q        <= 1'b1;
      step_q           <= '0;
      grant_q          <= '0;
      input_free_q     <= '1;
      output_free_q    <= '1;
      first_diagonal_q <= first_diagonal;
    end else if (running_q) begin
      running_q <= step_q != STEP_W'(STEPS - 1);
      step_q <= step_q + 1'b1;
      grant_q <= grant_next;
      input_free_q <= input_free_next;
      output_free_q <= {
        output_free_next[DIAGONALS_PER_STEP-1:0], output_free_next[PORTS-1:DIAGONALS_PER_STEP]
      };
    end
  end

  // Request and diagonal data need no reset
  always_ff @(posedge clk) begin
    if (load) begin
      diagonal_q <= diagonal_request;
    end else if (running_q) begin
      for (int diagonal = 0; diagonal < PORTS; diagonal++) begin
        diagonal_q[diagonal] <= diagonal_q[(diagonal+DIAGONALS_PER_STEP)%PORTS];
      end
    end
    if (running_q) grant_diagonal_q <= grant_diagonal_next;
  end

  // ==========================================================================
  // Grants in port numbers
  // ==========================================================================

  always_comb begin
    for (int input_index = 0; input_index < PORTS; input_index++) begin
      logic [INDEX_W-1:0] output_index;
      output_index = INDEX_W'(input_index) + grant_diagonal_q[input_index] + first_diagonal_q;
      grant[input_index] = grant_q[input_index];
      grant_port[input_index] = PORT_W'(output_index);
    end
  end

endmodule
