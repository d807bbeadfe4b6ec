// ----------------------------------------------------------------------------
// eo_schedule_engine_checker.sv : schedule engine handshake and matching checks
// ----------------------------------------------------------------------------

module eo_schedule_engine_checker #(
    parameter  int PORTS    = eo_pkg::NUM_PORTS,
    parameter  int CAPACITY = eo_pkg::DATA_SLOTS,
    localparam int ROW_W    = $clog2(PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Host
    input logic req,
    input logic ack,
    input logic error,
    input logic start,
    input logic abort,
    input logic busy,
    input logic done,
    input logic done_event,
    input logic demand_error_event,
    input logic internal_error_event,

    // Permutation stream
    input logic                                              perm_valid,
    input logic                                              perm_ready,
    input logic [eo_pkg::DEMAND_W-1:0]                       perm_weight,
    input logic [           PORTS-1:0][  eo_pkg::PORT_W-1:0] perm_select,
    input logic [           PORTS-1:0][eo_pkg::DEMAND_W-1:0] perm_count,

    // Decomposition state
    input logic                                   picking,
    input logic [           PORTS-1:0][PORTS-1:0] support,
    input logic [           PORTS-1:0][ROW_W-1:0] match_row,
    input logic [           PORTS-1:0][ROW_W-1:0] match_column,
    input logic [           PORTS-1:0]            row_matched,
    input logic [           PORTS-1:0]            column_matched,
    input logic                                   step_valid,
    input logic [           ROW_W-1:0]            step_row,
    input logic [           ROW_W-1:0]            step_column,
    input logic [eo_pkg::DEMAND_W-1:0]            total,
    input logic [                31:0]            perm_total
);
  import eo_pkg::*;

  // Levels end only when their support has no perfect matching, which by
  // Hall's condition leaves at most H (2^b - 1) per line after level b
  function automatic int perm_bound();
    int hall;
    int top;
    int left_above;
    int left;
    int scaled;
    hall = 0;
    for (int k = 1; k <= PORTS; k++) begin
      if (k * (PORTS + 1 - k) > hall) hall = k * (PORTS + 1 - k);
    end
    top        = $clog2(CAPACITY + 1) - 1;
    scaled     = 0;
    left_above = CAPACITY;
    for (int level = top; level >= 0; level--) begin
      left = hall * ((1 << level) - 1);
      if (left > CAPACITY) left = CAPACITY;
      scaled += (left_above - left) << (top - level);
      left_above = left;
    end
    return scaled >> top;
  endfunction

  localparam int PERM_BOUND = perm_bound();

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Matching shape
  // ==========================================================================

  logic perm_is_permutation;
  logic perm_in_support;
  logic matching_consistent;
  logic matching_in_support;
  logic counts_in_weight;
  logic weight_power_of_two;

  always_comb begin
    perm_is_permutation = 1'b1;
    perm_in_support     = 1'b1;
    matching_consistent = 1'b1;
    matching_in_support = 1'b1;
    counts_in_weight    = 1'b1;
    for (int row = 0; row < PORTS; row++) begin
      logic [PORTS-1:0] selected;
      for (int column = 0; column < PORTS; column++) begin
        selected[column] = perm_select[column] == PORT_W'(row);
      end
      // Written out because the formal front end takes no $onehot
      if (selected == '0 || (selected & (selected - 1'b1)) != '0) perm_is_permutation = 1'b0;
      if (row_matched[row] && (!column_matched[match_column[row]] ||
                               match_row[match_column[row]] != ROW_W'(row))) begin
        matching_consistent = 1'b0;
      end
    end
    for (int column = 0; column < PORTS; column++) begin
      if ((PORT_W + 1)'(perm_select[column]) >= (PORT_W + 1)'(PORTS) ||
          !support[ROW_W'(perm_select[column])][column]) begin
        perm_in_support = 1'b0;
      end
      if (column_matched[column] && (!row_matched[match_row[column]] ||
                                     match_column[match_row[column]] != ROW_W'(column))) begin
        matching_consistent = 1'b0;
      end
      if (column_matched[column] && !support[match_row[column]][column]) begin
        matching_in_support = 1'b0;
      end
      if (perm_count[column] > perm_weight) counts_in_weight = 1'b0;
    end
    weight_power_of_two = perm_weight != '0 && (perm_weight & (perm_weight - 1'b1)) == '0;
  end

  // Weight of the last permutation taken since the start
  logic                        emitted_q;
  logic [eo_pkg::DEMAND_W-1:0] last_weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) emitted_q <= 1'b0;
    else if (perm_valid && perm_ready) emitted_q <= 1'b1;
    if (perm_valid && perm_ready) last_weight_q <= perm_weight;
  end

`ifndef FORMAL

  // ==========================================================================
  // Host handshake
  // ==========================================================================

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(ack) |-> !ack);

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(req && !ack) |-> ack);

  a_refused_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      req && !ack && busy
  ) |-> error);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(start) |-> busy);

  a_done_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |-> done && !busy);

  a_no_internal_error :
  assert property (@(posedge clk) disable iff (!rst_n) !internal_error_event);

  a_demand_error_silent :
  assert property (@(posedge clk) disable iff (!rst_n) demand_error_event |-> !emitted_q);

  // ==========================================================================
  // Permutation stream
  // ==========================================================================

  a_perm_is_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) perm_valid |-> perm_is_permutation);

  a_perm_in_support :
  assert property (@(posedge clk) disable iff (!rst_n) perm_valid |-> perm_in_support);

  a_weight_power_of_two :
  assert property (@(posedge clk) disable iff (!rst_n) perm_valid |-> weight_power_of_two);

  a_weight_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_valid && emitted_q |-> perm_weight <= last_weight_q);

  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_valid |-> perm_weight <= DEMAND_W'(CAPACITY) - total);

  a_counts_in_weight :
  assert property (@(posedge clk) disable iff (!rst_n) perm_valid |-> counts_in_weight);

  a_perm_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      perm_valid && !perm_ready && !abort
  ) |-> perm_valid && $stable(
      perm_weight
  ) && $stable(
      perm_select
  ) && $stable(
      perm_count
  ));

  a_perm_bound :
  assert property (@(posedge clk) disable iff (!rst_n) perm_valid |-> perm_total < 32'(PERM_BOUND));

  a_step_in_support :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> support[step_row][step_column]);

  a_matching_between_searches :
  assert property (@(posedge clk) disable iff (!rst_n)
      picking |-> matching_consistent && matching_in_support);

`else

  // ==========================================================================
  // Formal properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && perm_valid) begin
      assert (perm_is_permutation && perm_in_support);
      assert (weight_power_of_two && counts_in_weight);
      assert (!emitted_q || perm_weight <= last_weight_q);
      assert (perm_total < 32'(PERM_BOUND));
    end
    if (rst_n && picking) assert (matching_consistent && matching_in_support);
    if (rst_n) assert (perm_total <= 32'(PERM_BOUND));
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_schedule_engine eo_schedule_engine_checker #(
    .PORTS   (PORTS),
    .CAPACITY(CAPACITY)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .req                 (host.req),
    .ack                 (host.ack),
    .error               (host.error),
    .start               (host.start),
    .abort               (host.abort),
    .busy                (host.busy),
    .done                (host.done),
    .done_event          (host.done_event),
    .demand_error_event  (host.demand_error_event),
    .internal_error_event(host.internal_error_event),
    .perm_valid          (perm.valid),
    .perm_ready          (perm.ready),
    .perm_weight         (perm.weight),
    .perm_select         (perm.select),
    .perm_count          (perm.count),
    .picking             (state_q == STATE_PICK),
    .support             (support),
    .match_row           (match_row_q),
    .match_column        (match_column_q),
    .row_matched         (row_matched_q),
    .column_matched      (column_matched_q),
    .step_valid          (step_valid),
    .step_row            (step_row),
    .step_column         (step_column),
    .total               (total_q),
    .perm_total          (32'(perm_count_q))
);
`endif
