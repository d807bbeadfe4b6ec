// ----------------------------------------------------------------------------
// eo_crossbar.sv : output modes and pipelined cell switch
// ----------------------------------------------------------------------------

module eo_crossbar #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    eo_timer_if.sink     timer,
    eo_port_ctrl_if.unit port_ctrl,
    eo_cal_xbar_if.xbar  calendar,
    eo_ring_if.xbar      ring,
    eo_cell_if.xbar      cells,
    eo_xbar_tx_if.xbar   switched,
    eo_event_if.xbar     events
);
  import eo_pkg::*;

  // ==========================================================================
  // Multiplexer tree shape
  // ==========================================================================

  localparam int INDEX_W = $clog2(PORTS);
  localparam int FIRST_WAYS = (PORTS < 8) ? PORTS : 8;
  localparam int GROUPS = PORTS / FIRST_WAYS;
  localparam int FIRST_SELECT_W = $clog2(FIRST_WAYS);
  localparam int GROUP_SELECT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Slot cycles of each step
  localparam logic [CYCLE_W-1:0] TAKE_CYCLE = CYCLE_W'(CAL_XBAR_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] ARRIVE_CYCLE = CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] DECIDE_CYCLE = ARRIVE_CYCLE + 1'b1;
  localparam logic [CYCLE_W-1:0] OUTPUT_CYCLE = CYCLE_W'(XBAR_TX_CYCLE % CYCLES_PER_SLOT);

  if (PORTS < 4 || GROUPS > 8 || (1 << INDEX_W) != PORTS) begin : g_bad_ports
    $error("eo_crossbar: PORTS must be a power of two from 4 to 64");
  end

  logic take;
  logic arrive;
  logic decide;

  assign take   = timer.cycle == TAKE_CYCLE;
  assign arrive = timer.cycle == ARRIVE_CYCLE;
  assign decide = timer.cycle == DECIDE_CYCLE;

  // ==========================================================================
  // Output modes
  // ==========================================================================
  // The ring entry returns one cycle after the row and fills the outputs that
  // the row leaves free. A grant that cannot be used (output inactive at the
  // take, or reserved by the row) is kept as a refund for the decision step.
  // One set of mode registers is enough. The decision for slot t reads them in
  // the cycle whose end loads the row of slot t + 1, and the selects then
  // travel with the cell through the multiplexer levels.

  logic                         grant_return_q;
  logic [PORTS-1:0]             active_q;
  logic [PORTS-1:0]             mode_reserved_q;
  logic [PORTS-1:0]             mode_best_effort_q;
  logic [PORTS-1:0]             refund_due_q;
  logic [PORTS-1:0][PORT_W-1:0] mode_select_q;

  assign ring.read  = calendar.row_valid;
  assign ring.index = RING_W'({calendar.frame, calendar.slot[$clog2(SLOTS)-1:0]});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_return_q     <= 1'b0;
      active_q           <= '0;
      mode_reserved_q    <= '0;
      mode_best_effort_q <= '0;
      refund_due_q       <= '0;
      mode_select_q      <= '0;
    end else begin
      grant_return_q <= ring.read;

      if (take) begin
        active_q           <= port_ctrl.tx_active;
        mode_reserved_q    <= calendar.row_valid ? calendar.reserved : '0;
        mode_best_effort_q <= '0;
        refund_due_q       <= '0;
        mode_select_q      <= calendar.select;
      end

      if (grant_return_q) begin
        for (int output_index = 0; output_index < PORTS; output_index++) begin
          if (ring.grant_valid[output_index]) begin
            if (!mode_reserved_q[output_index] && active_q[output_index]) begin
              mode_best_effort_q[output_index] <= 1'b1;
              mode_select_q[output_index]      <= ring.grant_select[output_index];
            end else begin
              refund_due_q[output_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Fan-out register
  // ==========================================================================

  logic [GROUPS-1:0][FIRST_WAYS-1:0][DATA_W-1:0] fanout_q;
  logic [ PORTS-1:0]                             cell_tdm_q;
  logic [ PORTS-1:0]                             cell_best_effort_q;

  always_ff @(posedge clk) begin
    fanout_q <= cells.data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_tdm_q         <= '0;
      cell_best_effort_q <= '0;
    end else begin
      for (int input_index = 0; input_index < PORTS; input_index++) begin
        cell_tdm_q[input_index] <= cells.first[input_index] && cells.present[input_index] &&
            cells.cell_type[input_index] == CELL_TDM;
        cell_best_effort_q[input_index] <= cells.first[input_index] &&
            cells.present[input_index] && cells.cell_type[input_index] == CELL_BE;
      end
    end
  end

  // ==========================================================================
  // Forward decision
  // ==========================================================================
  // Made while beat 0 sits in the fan-out register. A select outside the
  // built port range never forwards, so a reduced build cannot alias it.

  logic [PORTS-1:0] forward_tdm;
  logic [PORTS-1:0] forward_best_effort;

  always_comb begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      logic [INDEX_W-1:0] source;
      logic               in_range;
      source = mode_select_q[output_index][INDEX_W-1:0];
      in_range = int'(mode_select_q[output_index]) < PORTS;
      forward_tdm[output_index] = in_range && mode_reserved_q[output_index] && cell_tdm_q[source];
      forward_best_effort[output_index] = in_range && mode_best_effort_q[output_index] &&
          cell_best_effort_q[source];
    end
  end

  logic  [PORTS-1:0]                     forward_q;
  kind_e [PORTS-1:0]                     kind_q;
  logic  [PORTS-1:0][FIRST_SELECT_W-1:0] first_select_q;
  logic  [PORTS-1:0]                     missing_q;
  logic  [PORTS-1:0]                     unused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q      <= '0;
      kind_q         <= {PORTS{KIND_IDLE}};
      first_select_q <= '0;
      missing_q      <= '0;
      unused_q       <= '0;
    end else begin
      missing_q <= '0;
      unused_q  <= '0;

      if (arrive) begin
        for (int output_index = 0; output_index < PORTS; output_index++) begin
          first_select_q[output_index] <= mode_select_q[output_index][FIRST_SELECT_W-1:0];
        end
      end

      if (decide) begin
        for (int output_index = 0; output_index < PORTS; output_index++) begin
          forward_q[output_index] <= forward_tdm[output_index] || forward_best_effort[output_index];
          if (forward_tdm[output_index]) kind_q[output_index] <= KIND_TDM;
          else if (forward_best_effort[output_index]) kind_q[output_index] <= KIND_BE;
          else kind_q[output_index] <= KIND_IDLE;
        end
        missing_q <= mode_reserved_q & ~forward_tdm;
        unused_q  <= (mode_best_effort_q & ~forward_best_effort) | refund_due_q;
      end
    end
  end

  assign events.missing_reserved = missing_q;
  assign events.unused_grant     = unused_q;
  assign ring.refund             = unused_q;

  // ==========================================================================
  // Multiplexer levels
  // ==========================================================================

  logic  [PORTS-1:0][GROUPS-1:0][DATA_W-1:0] level1_q;
  logic  [PORTS-1:0][DATA_W-1:0]             level2_q;
  logic                                      output_first_q;
  kind_e [PORTS-1:0]                         output_kind_q;

  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      for (int group = 0; group < GROUPS; group++) begin
        level1_q[output_index][group] <= fanout_q[group][first_select_q[output_index]];
      end
    end
  end

  logic [PORTS-1:0][DATA_W-1:0] group_pick;

  if (GROUPS > 1) begin : g_group_select
    logic [PORTS-1:0][GROUP_SELECT_W-1:0] group_select_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_select_q <= '0;
      end else if (decide) begin
        for (int output_index = 0; output_index < PORTS; output_index++) begin
          group_select_q[output_index] <= GROUP_SELECT_W'(
              mode_select_q[output_index][INDEX_W-1:FIRST_SELECT_W]);
        end
      end
    end

    always_comb begin
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        group_pick[output_index] = level1_q[output_index][group_select_q[output_index]];
      end
    end
  end else begin : g_single_group
    always_comb begin
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        group_pick[output_index] = level1_q[output_index][0];
      end
    end
  end

  // Beats only, so the cycles after a short cell carry zero
  logic beat_window;
  assign beat_window = int'(CYCLE_W'(timer.cycle - OUTPUT_CYCLE + 1'b1)) < BEATS;

  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      level2_q[output_index] <= (forward_q[output_index] && beat_window) ?
          group_pick[output_index] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_first_q <= 1'b0;
      output_kind_q  <= {PORTS{KIND_IDLE}};
    end else begin
      output_first_q <= timer.cycle == OUTPUT_CYCLE - 1'b1;
      output_kind_q  <= kind_q;
    end
  end

  assign switched.first = {PORTS{output_first_q}};
  assign switched.kind  = output_kind_q;
  assign switched.data  = level2_q;

  // Row position beyond the ring index is not needed here
  logic unused_row_position;
  assign unused_row_position = ^{calendar.frame, calendar.slot};

endmodule
