// ----------------------------------------------------------------------------
// eo_schedule_engine.sv : demand check, stuffing and level decomposition
// ----------------------------------------------------------------------------

module eo_schedule_engine #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    eo_engine_host_if.engine host,
    eo_perm_if.source        perm
);
  import eo_pkg::*;

  localparam int CAPACITY = SLOTS - SLOTS / CONTROL;
  localparam int TOP_LEVEL = $clog2(CAPACITY + 1) - 1;
  localparam int LEVEL_W = $clog2(TOP_LEVEL + 1);
  localparam int ROW_W = $clog2(PORTS);
  localparam int ADDR_W = 2 * ROW_W;
  localparam int PERM_W = 16;

  if (PORTS != 1 << ROW_W || PORTS < 2 || PORTS > NUM_PORTS) begin : g_ports_check
    $error("eo_schedule_engine: PORTS must be a power of two from 2 to NUM_PORTS");
  end
  if (CAPACITY >= 1 << DEMAND_W) begin : g_capacity_check
    $error("eo_schedule_engine: data slots per frame do not fit a demand entry");
  end

  typedef logic [DEMAND_W-1:0] value_t;
  typedef logic [ROW_W-1:0] index_t;
  typedef logic [PORTS-1:0] line_t;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_CHECK,
    STATE_LEVEL,
    STATE_LEVEL_LAST,
    STATE_PICK,
    STATE_SEARCH,
    STATE_COUNT,
    STATE_EMIT,
    STATE_DRAIN,
    STATE_STOP
  } state_e;

  state_e state_q;
  state_e state_d;
  logic   busy;
  logic   run_start;
  logic   run_abort;

  // Busy is a flop of its own, loaded from the next state, so that it leaves
  // the unit straight from a register: the register unit decodes it into the
  // calendar store's control request in the same cycle.
  logic   busy_q;

  assign busy      = busy_q;
  assign run_start = host.start && !busy;
  assign run_abort = host.abort && busy;

  // ==========================================================================
  // Demand window
  // ==========================================================================

  logic                host_ack_q;
  logic                host_error_q;
  logic                host_take;
  logic                host_in_range;
  logic                host_access;
  logic   [ADDR_W-1:0] host_address;
  logic                check_read;
  logic   [ADDR_W-1:0] check_address;
  logic   [ADDR_W-1:0] single_address;
  value_t              single_read_demand;

  assign host_take = host.req && !host_ack_q;
  assign host_in_range = (PORT_W + 1)'(host.index[PORT_W+:PORT_W]) < (PORT_W + 1)'(PORTS) &&
      (PORT_W + 1)'(host.index[0+:PORT_W]) < (PORT_W + 1)'(PORTS);
  assign host_access = host_take && host_in_range && !busy && !host.start;
  assign host_address = {host.index[PORT_W+:ROW_W], host.index[0+:ROW_W]};
  assign single_address = check_read ? check_address : host_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_ack_q   <= 1'b0;
      host_error_q <= 1'b0;
    end else begin
      host_ack_q <= host_take;
      if (host_take) host_error_q <= !host_access;
    end
  end

  assign host.ack         = host_ack_q;
  assign host.error       = host_error_q;
  assign host.read_demand = single_read_demand;

  // ==========================================================================
  // Check and stuffing
  // ==========================================================================

  logic                stuff_valid;
  logic   [ADDR_W-1:0] stuff_address;
  value_t              stuff_demand;
  value_t              stuff_value;
  logic                stuffed;
  logic                check_error;
  logic   [  PORT_W:0] check_error_index;

  eo_engine_check #(
      .PORTS   (PORTS),
      .CAPACITY(CAPACITY)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (run_start),
      .abort         (run_abort),
      .demand_read   (check_read),
      .demand_address(check_address),
      .demand_data   (single_read_demand),
      .stuff_valid   (stuff_valid),
      .stuff_address (stuff_address),
      .stuff_demand  (stuff_demand),
      .stuff_value   (stuff_value),
      .stuffed       (stuffed),
      .error         (check_error),
      .error_index   (check_error_index)
  );

  // ==========================================================================
  // Level
  // ==========================================================================

  logic   [LEVEL_W-1:0] level_q;
  value_t               weight;
  index_t               level_row_q;
  logic                 level_read;

  assign weight     = value_t'(1) << level_q;
  assign level_read = state_q == STATE_LEVEL;

  always_ff @(posedge clk) begin
    if (state_q == STATE_LEVEL) level_row_q <= level_row_q + 1'b1;
    else level_row_q <= '0;
  end

  // ==========================================================================
  // Pairs and bitsets
  // ==========================================================================

  logic               level_valid;
  index_t             level_row;
  value_t [PORTS-1:0] level_residual;
  value_t [PORTS-1:0] level_demand;
  logic               step_valid;
  index_t             step_row;
  index_t             step_column;
  logic               step_last;
  logic               take;
  value_t [PORTS-1:0] count;
  line_t              leave;
  line_t              settle;
  line_t  [PORTS-1:0] support;
  line_t  [PORTS-1:0] wanted;
  index_t [PORTS-1:0] match_row_q;

  assign take = state_q == STATE_EMIT && perm.ready;

  eo_engine_pairs #(
      .PORTS(PORTS)
  ) u_pairs (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (run_start),
      .single_read       ((host_access && !host.write) || check_read),
      .single_write      (host_access && host.write),
      .single_row        (single_address[ADDR_W-1:ROW_W]),
      .single_column     (single_address[ROW_W-1:0]),
      .single_demand     (host.write_demand),
      .single_read_demand(single_read_demand),
      .stuff_valid       (stuff_valid),
      .stuff_row         (stuff_address[ADDR_W-1:ROW_W]),
      .stuff_column      (stuff_address[ROW_W-1:0]),
      .stuff_demand      (stuff_demand),
      .stuff_value       (stuff_value),
      .level_read        (level_read),
      .level_row         (level_row_q),
      .level_valid       (level_valid),
      .level_row_out     (level_row),
      .level_residual    (level_residual),
      .level_demand      (level_demand),
      .step_valid        (step_valid),
      .step_row          (step_row),
      .step_column       (step_column),
      .count_enable      (state_q == STATE_COUNT),
      .take              (take),
      .weight            (weight),
      .count             (count),
      .leave             (leave),
      .settle            (settle)
  );

  eo_engine_bitsets #(
      .PORTS(PORTS)
  ) u_bitsets (
      .clk           (clk),
      .clear         (run_start),
      .weight        (weight),
      .level_valid   (level_valid),
      .level_row     (level_row),
      .level_residual(level_residual),
      .level_demand  (level_demand),
      .take          (take),
      .match_row     (match_row_q),
      .settle        (settle),
      .leave         (leave),
      .support       (support),
      .wanted        (wanted)
  );

  // ==========================================================================
  // Matching
  // ==========================================================================

  index_t [PORTS-1:0] match_column_q;
  line_t              row_matched_q;
  line_t              column_matched_q;
  index_t             free_row;

  always_comb begin
    free_row = '0;
    for (int row = PORTS - 1; row >= 0; row--) begin
      if (!row_matched_q[row]) free_row = index_t'(row);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      row_matched_q    <= '0;
      column_matched_q <= '0;
    end else if (step_valid) begin
      row_matched_q[step_row]       <= 1'b1;
      column_matched_q[step_column] <= 1'b1;
    end else if (take) begin
      for (int row = 0; row < PORTS; row++) begin
        if (leave[match_column_q[row]]) row_matched_q[row] <= 1'b0;
      end
      column_matched_q <= column_matched_q & ~leave;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      match_column_q[step_row] <= step_column;
      match_row_q[step_column] <= step_row;
    end
  end

  // ==========================================================================
  // Search
  // ==========================================================================

  index_t free_row_q;
  logic   search_start;
  logic   search_fail;

  assign search_start = state_q == STATE_PICK && row_matched_q != '1;

  always_ff @(posedge clk) begin
    if (search_start) free_row_q <= free_row;
  end

  eo_engine_search #(
      .PORTS(PORTS)
  ) u_search (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (run_abort),
      .start         (search_start),
      .free_row      (free_row),
      .support       (support),
      .wanted        (wanted),
      .match_column  (match_column_q),
      .row_matched   (row_matched_q),
      .column_matched(column_matched_q),
      .failed        (search_fail),
      .step_valid    (step_valid),
      .step_row      (step_row),
      .step_column   (step_column),
      .step_last     (step_last)
  );

  // ==========================================================================
  // Permutation stream
  // ==========================================================================

  value_t              total_q;
  logic   [PERM_W-1:0] perm_count_q;
  logic                last_perm;

  assign last_perm = total_q + weight == value_t'(CAPACITY);

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      total_q      <= '0;
      perm_count_q <= '0;
    end else if (take) begin
      total_q      <= total_q + weight;
      perm_count_q <= perm_count_q + 1'b1;
    end
  end

  always_comb begin
    for (int column = 0; column < PORTS; column++) begin
      perm.select[column] = PORT_W'(match_row_q[column]);
    end
  end

  assign perm.valid  = state_q == STATE_EMIT;
  assign perm.weight = weight;
  assign perm.count  = count;
  assign perm.flush  = run_start || state_q == STATE_STOP;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic stop_internal_q;

  // Abort stops every state but the stop itself, so an internal error that is
  // already draining the spreader is still reported.
  always_comb begin
    state_d = state_q;
    if (run_abort && state_q != STATE_STOP) begin
      state_d = STATE_STOP;
    end else begin
      unique case (state_q)
        STATE_IDLE:       if (host.start) state_d = STATE_CHECK;
        STATE_CHECK: begin
          if (check_error) state_d = STATE_IDLE;
          else if (stuffed) state_d = STATE_LEVEL;
        end
        STATE_LEVEL:      if (level_row_q == index_t'(PORTS - 1)) state_d = STATE_LEVEL_LAST;
        STATE_LEVEL_LAST: state_d = STATE_PICK;
        STATE_PICK:       state_d = search_start ? STATE_SEARCH : STATE_COUNT;
        STATE_SEARCH: begin
          if (search_fail) state_d = level_q == '0 ? STATE_STOP : STATE_LEVEL;
          else if (step_valid && step_last) state_d = STATE_PICK;
        end
        STATE_COUNT:      state_d = STATE_EMIT;
        STATE_EMIT:       if (perm.ready) state_d = last_perm ? STATE_DRAIN : STATE_PICK;
        STATE_DRAIN:      if (perm.finished) state_d = STATE_IDLE;
        STATE_STOP:       if (perm.idle) state_d = STATE_IDLE;
        default:          state_d = STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      busy_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      busy_q  <= state_d != STATE_IDLE;
    end
  end

  // The level falls on every failed search above level 0, and a failed search
  // at level 0 is an internal error. An abort holds both.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q         <= '0;
      stop_internal_q <= 1'b0;
    end else if (!(run_abort && state_q != STATE_STOP)) begin
      if (state_q == STATE_IDLE) stop_internal_q <= 1'b0;
      if (state_q == STATE_CHECK) level_q <= LEVEL_W'(TOP_LEVEL);
      if (state_q == STATE_SEARCH && search_fail) begin
        if (level_q == '0) stop_internal_q <= 1'b1;
        else level_q <= level_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  logic            done_q;
  logic            demand_error_q;
  logic            internal_error_q;
  logic [PORT_W:0] error_index_q;
  logic [    31:0] run_cycles_q;
  logic [    31:0] cycles_q;
  logic [    31:0] perm_latched_q;
  logic            done_event_q;
  logic            demand_error_event_q;
  logic            internal_error_event_q;
  logic            run_done;
  logic            demand_fail;
  logic            internal_fail;
  logic            level_fail;

  assign run_done      = state_q == STATE_DRAIN && perm.finished && !host.abort;
  assign demand_fail   = state_q == STATE_CHECK && check_error && !host.abort;
  assign internal_fail = state_q == STATE_STOP && perm.idle && stop_internal_q;
  assign level_fail    = state_q == STATE_SEARCH && search_fail && level_q == '0 && !host.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q                 <= 1'b0;
      demand_error_q         <= 1'b0;
      internal_error_q       <= 1'b0;
      error_index_q          <= '0;
      run_cycles_q           <= '0;
      cycles_q               <= '0;
      perm_latched_q         <= '0;
      done_event_q           <= 1'b0;
      demand_error_event_q   <= 1'b0;
      internal_error_event_q <= 1'b0;
    end else begin
      done_event_q           <= run_done;
      demand_error_event_q   <= demand_fail;
      internal_error_event_q <= internal_fail;

      if (run_start) begin
        done_q           <= 1'b0;
        demand_error_q   <= 1'b0;
        internal_error_q <= 1'b0;
        error_index_q    <= '0;
        run_cycles_q     <= '0;
      end else if (busy) begin
        run_cycles_q <= run_cycles_q + 1'b1;
      end

      if (run_done) begin
        done_q         <= 1'b1;
        cycles_q       <= run_cycles_q + 1'b1;
        perm_latched_q <= 32'(perm_count_q);
      end
      if (demand_fail) begin
        demand_error_q <= 1'b1;
        error_index_q  <= check_error_index;
      end
      if (level_fail) error_index_q <= (PORT_W + 1)'(free_row_q);
      if (internal_fail) internal_error_q <= 1'b1;
    end
  end

  assign host.busy                 = busy;
  assign host.done                 = done_q;
  assign host.demand_error         = demand_error_q;
  assign host.internal_error       = internal_error_q;
  assign host.error_index          = error_index_q;
  assign host.cycles               = cycles_q;
  assign host.perm_count           = perm_latched_q;
  assign host.done_event           = done_event_q;
  assign host.demand_error_event   = demand_error_event_q;
  assign host.internal_error_event = internal_error_event_q;

endmodule
