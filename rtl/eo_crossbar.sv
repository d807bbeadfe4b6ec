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

  // Outputs served by one timer copy and one set of strobes
  localparam int OUTPUT_GROUPS = PORTS / TIMER_GROUP_PORTS;

  if (PORTS < 4 || GROUPS > 8 || (1 << INDEX_W) != PORTS) begin : g_bad_ports
    $error("eo_crossbar: PORTS must be a power of two from 4 to 64");
  end

  // ==========================================================================
  // Step strobes
  // ==========================================================================
  // Each output group keeps its own timer copy and decodes every strobe one
  // cycle ahead into a flop, so no strobe net spans the 32 x 256-bit stages.
  // The copies load the timer's next state and carry keep, because synthesis
  // would otherwise merge them.

  logic [OUTPUT_GROUPS-1:0][CYCLE_W-1:0] group_cycle_q;
  logic [OUTPUT_GROUPS-1:0]              take_q;
  logic [OUTPUT_GROUPS-1:0]              arrive_q;
  logic [OUTPUT_GROUPS-1:0]              decide_q;
  logic [OUTPUT_GROUPS-1:0]              beat_window_q;
  logic [OUTPUT_GROUPS-1:0]              output_first_q;
  logic [OUTPUT_GROUPS-1:0]              grant_return_q;

  for (genvar group = 0; group < OUTPUT_GROUPS; group++) begin : g_strobe
    logic [CYCLE_W-1:0] ahead_cycle;

    (* keep *)
    always_ff @(posedge clk) begin
      group_cycle_q[group] <= timer.next_cycle;
    end

    // The ring entry of a read returns one cycle later
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) grant_return_q[group] <= 1'b0;
      else grant_return_q[group] <= ring.read;
    end

    // The timer leaves reset at zero
    assign ahead_cycle = rst_n ? group_cycle_q[group] + 1'b1 : '0;

    // Beats only, so the cycles after a short cell carry zero
    always_ff @(posedge clk) begin
      take_q[group]         <= ahead_cycle == TAKE_CYCLE;
      arrive_q[group]       <= ahead_cycle == ARRIVE_CYCLE;
      decide_q[group]       <= ahead_cycle == DECIDE_CYCLE;
      beat_window_q[group]  <= int'(CYCLE_W'(ahead_cycle - OUTPUT_CYCLE + 1'b1)) < BEATS;
      output_first_q[group] <= ahead_cycle == OUTPUT_CYCLE;
    end
  end

  // Strobes come from the copies only
  logic unused_timer;
  assign unused_timer = ^{timer.cycle, timer.slot, timer.frame, timer.next_slot, timer.next_frame};

  // ==========================================================================
  // Output modes
  // ==========================================================================
  // The ring entry returns one cycle after the row and fills the outputs that
  // the row leaves free. A grant that cannot be used (output inactive at the
  // take, or reserved by the row) is kept as a refund for the decision step.
  // One set of mode registers is enough. The decision for slot t reads them in
  // the cycle whose end loads the row of slot t + 1, and the selects then
  // travel with the cell through the multiplexer levels.

  logic [PORTS-1:0]             active_q;
  logic [PORTS-1:0]             mode_reserved_q;
  logic [PORTS-1:0]             mode_best_effort_q;
  logic [PORTS-1:0]             refund_due_q;
  logic [PORTS-1:0][PORT_W-1:0] mode_select_q;

  assign ring.read  = calendar.row_valid;
  assign ring.index = RING_W'({calendar.frame, calendar.slot[$clog2(SLOTS)-1:0]});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q           <= '0;
      mode_reserved_q    <= '0;
      mode_best_effort_q <= '0;
      refund_due_q       <= '0;
      mode_select_q      <= '0;
    end else begin
      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (take_q[output_index/TIMER_GROUP_PORTS]) begin
          active_q[output_index]           <= port_ctrl.tx_active[output_index];
          mode_reserved_q[output_index]    <= calendar.row_valid && calendar.reserved[output_index];
          mode_best_effort_q[output_index] <= 1'b0;
          refund_due_q[output_index]       <= 1'b0;
          mode_select_q[output_index]      <= calendar.select[output_index];
        end
      end

      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (grant_return_q[output_index/TIMER_GROUP_PORTS]) begin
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

      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (arrive_q[output_index/TIMER_GROUP_PORTS]) begin
          first_select_q[output_index] <= mode_select_q[output_index][FIRST_SELECT_W-1:0];
        end
      end

      for (int output_index = 0; output_index < PORTS; output_index++) begin
        if (decide_q[output_index/TIMER_GROUP_PORTS]) begin
          forward_q[output_index] <= forward_tdm[output_index] || forward_best_effort[output_index];
          if (forward_tdm[output_index]) kind_q[output_index] <= KIND_TDM;
          else if (forward_best_effort[output_index]) kind_q[output_index] <= KIND_BE;
          else kind_q[output_index] <= KIND_IDLE;
          missing_q[output_index] <= mode_reserved_q[output_index] && !forward_tdm[output_index];
          unused_q[output_index] <= (mode_best_effort_q[output_index] &&
              !forward_best_effort[output_index]) || refund_due_q[output_index];
        end
      end
    end
  end

  assign events.missing_reserved = missing_q;
  // Transmit ports report best-effort cells they could not send in cycle 0
  // of the departure slot, and the decision step reports in cycle 3, so the
  // two never refund the same output in one cycle
  assign events.unused_grant     = unused_q | events.tx_unsent;
  assign ring.refund             = unused_q | events.tx_unsent;

  // ==========================================================================
  // Multiplexer levels
  // ==========================================================================

  logic  [PORTS-1:0][GROUPS-1:0][DATA_W-1:0] level1_q;
  logic  [PORTS-1:0][DATA_W-1:0]             level2_q;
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
      end else begin
        for (int output_index = 0; output_index < PORTS; output_index++) begin
          if (decide_q[output_index/TIMER_GROUP_PORTS]) begin
            group_select_q[output_index] <= GROUP_SELECT_W'(
                mode_select_q[output_index][INDEX_W-1:FIRST_SELECT_W]);
          end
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

  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      level2_q[output_index] <= (forward_q[output_index] &&
          beat_window_q[output_index/TIMER_GROUP_PORTS]) ? group_pick[output_index] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) output_kind_q <= {PORTS{KIND_IDLE}};
    else output_kind_q <= kind_q;
  end

  for (genvar output_index = 0; output_index < PORTS; output_index++) begin : g_first
    assign switched.first[output_index] = output_first_q[output_index/TIMER_GROUP_PORTS];
  end

  assign switched.kind = output_kind_q;
  assign switched.data = level2_q;

  // Row position beyond the ring index is not needed here
  logic unused_row_position;
  assign unused_row_position = ^{calendar.frame, calendar.slot};

endmodule
