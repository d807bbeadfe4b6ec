// ----------------------------------------------------------------------------
// eo_schedule_engine.sv : demand check, stuffing and permutation decomposition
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
  localparam int ROW_W = $clog2(PORTS);
  localparam int ADDR_W = 2 * ROW_W;
  localparam int LEVEL_W = $clog2(PORTS + 1);
  localparam int PERM_BOUND = PORTS * PORTS - PORTS + 1;
  localparam int PERM_W = $clog2(PERM_BOUND + 1);
  localparam int KEY_W = 1 + 2 * DEMAND_W + ROW_W;
  localparam int TREE_STAGE_LEVELS = 2;
  localparam int TREE_LATENCY = (ROW_W + TREE_STAGE_LEVELS - 1) / TREE_STAGE_LEVELS;
  localparam int WAIT_W = $clog2(TREE_LATENCY + 1);

  if (PORTS != 1 << ROW_W || PORTS < 2 || PORTS > NUM_PORTS) begin : g_ports_check
    $error("eo_schedule_engine: PORTS must be a power of two from 2 to NUM_PORTS");
  end
  if (CAPACITY >= 1 << DEMAND_W) begin : g_capacity_check
    $error("eo_schedule_engine: data slots per frame do not fit a demand entry");
  end

  typedef logic [DEMAND_W-1:0] value_t;
  typedef logic [ROW_W-1:0] index_t;
  typedef logic [PORTS-1:0] line_t;

  // Working values of one pair
  typedef struct packed {
    value_t demand;
    value_t residual;
    value_t unreserved;
  } pair_t;

  typedef struct packed {
    logic   absent;
    value_t piece;
    value_t residual;
    index_t row;
  } key_t;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_CHECK,
    STATE_PICK,
    STATE_SEARCH,
    STATE_CANDIDATE,
    STATE_PARENT,
    STATE_APPLY,
    STATE_GATHER,
    STATE_WEIGHT,
    STATE_COUNT,
    STATE_EMIT,
    STATE_DRAIN,
    STATE_STOP
  } state_e;

  state_e state_q;
  logic   busy;
  logic   run_start;

  assign busy      = state_q != STATE_IDLE;
  assign run_start = host.start && !busy;

  // ==========================================================================
  // Demand window
  // ==========================================================================

  logic               host_ack_q;
  logic               host_error_q;
  logic               host_take;
  logic               host_in_range;
  logic               host_access;
  logic  [ADDR_W-1:0] host_address;
  logic               check_read;
  logic  [ADDR_W-1:0] check_address;
  pair_t              pair_read_data;

  assign host_take = host.req && !host_ack_q;
  assign host_in_range = (PORT_W + 1)'(host.index[PORT_W+:PORT_W]) < (PORT_W + 1)'(PORTS) &&
      (PORT_W + 1)'(host.index[0+:PORT_W]) < (PORT_W + 1)'(PORTS);
  assign host_access = host_take && host_in_range && !busy && !host.start;
  assign host_address = {host.index[PORT_W+:ROW_W], host.index[0+:ROW_W]};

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
  assign host.read_demand = pair_read_data.demand;

  // ==========================================================================
  // Check and stuffing
  // ==========================================================================

  logic                stuff_valid;
  logic [  ADDR_W-1:0] stuff_address;
  logic [DEMAND_W-1:0] stuff_demand;
  logic [DEMAND_W-1:0] stuff_value;
  logic                stuffed;
  logic                check_error;
  logic [    PORT_W:0] check_error_index;

  eo_engine_check #(
      .PORTS   (PORTS),
      .CAPACITY(CAPACITY)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (run_start),
      .abort         (host.abort && busy),
      .demand_read   (check_read),
      .demand_address(check_address),
      .demand_data   (pair_read_data.demand),
      .stuff_valid   (stuff_valid),
      .stuff_address (stuff_address),
      .stuff_demand  (stuff_demand),
      .stuff_value   (stuff_value),
      .stuffed       (stuffed),
      .error         (check_error),
      .error_index   (check_error_index)
  );

  // ==========================================================================
  // Matching state
  // ==========================================================================
  // Pair values, keys and the matching are held per column. Column c is
  // matched to row match_row_q[c] while match_valid_q[c] is set.

  line_t  [PORTS-1:0] support_q;
  index_t [PORTS-1:0] match_row_q;
  line_t              match_valid_q;
  pair_t  [PORTS-1:0] pair_q;
  line_t  [PORTS-1:0] matched;
  line_t              row_matched;
  index_t             free_row;

  always_comb begin
    free_row = '0;
    for (int row = PORTS - 1; row >= 0; row--) begin
      for (int column = 0; column < PORTS; column++) begin
        matched[row][column] = match_valid_q[column] && match_row_q[column] == index_t'(row);
      end
      row_matched[row] = matched[row] != '0;
      if (!row_matched[row]) free_row = index_t'(row);
    end
  end

  // ==========================================================================
  // Breadth-first search
  // ==========================================================================
  // One level per cycle. level_columns_q[k - 1] keeps the new columns of
  // level k for the walk-back.

  index_t               free_row_q;
  line_t                frontier_q;
  line_t                visited_q;
  logic   [LEVEL_W-1:0] level_q;
  line_t  [  PORTS-1:0] level_columns_q;
  line_t                reached;
  line_t                new_columns;
  line_t                free_new;
  line_t                next_frontier;
  index_t               end_column;

  always_comb begin
    reached = '0;
    for (int row = 0; row < PORTS; row++) begin
      if (frontier_q[row]) reached = reached | support_q[row];
    end
    new_columns = reached & ~visited_q;
    free_new = new_columns & ~match_valid_q;

    end_column = '0;
    for (int column = PORTS - 1; column >= 0; column--) begin
      if (free_new[column]) end_column = index_t'(column);
    end

    for (int row = 0; row < PORTS; row++) begin
      next_frontier[row] = (matched[row] & new_columns) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == STATE_PICK) begin
      free_row_q <= free_row;
      frontier_q <= line_t'(1) << free_row;
      visited_q <= '0;
      level_q <= LEVEL_W'(1);
    end else if (state_q == STATE_SEARCH) begin
      frontier_q <= next_frontier;
      visited_q <= visited_q | new_columns;
      level_q <= level_q + 1'b1;
      level_columns_q[index_t'(level_q-1'b1)] <= new_columns;
    end
  end

  // ==========================================================================
  // Walk-back
  // ==========================================================================
  // The candidates for column c at level m are the columns of level m - 1
  // whose matched row reaches c. Every change made by the walk-back touches
  // only columns of higher levels than the ones still to be examined, so each
  // step is applied as soon as its parent is known.

  index_t               walk_column_q;
  logic   [LEVEL_W-1:0] walk_level_q;
  line_t                walk_set_q;
  line_t                candidate;
  line_t                support_column;
  index_t               apply_row_q;
  index_t               apply_column_q;
  logic                 apply_last_q;
  logic   [ WAIT_W-1:0] wait_q;

  always_comb begin
    for (int row = 0; row < PORTS; row++) begin
      support_column[row] = support_q[row][walk_column_q];
    end
    for (int column = 0; column < PORTS; column++) begin
      candidate[column] = walk_set_q[column] && support_column[match_row_q[column]];
    end
  end

  // ==========================================================================
  // Keys and minimum tree
  // ==========================================================================
  // Keys are taken from the pair registers, which hold a newly read pair two
  // cycles after its apply step. The pick cycle ahead of the gather and the
  // search cycles ahead of a candidate cycle cover that.

  value_t [PORTS-1:0] placed;
  key_t   [PORTS-1:0] key;
  key_t   [PORTS-1:0] tree_keys_q;
  // Only the residual field of the minimum is needed, as the weight
  /* verilator lint_off UNUSEDSIGNAL */
  key_t               tree_key;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t             tree_index;

  always_comb begin
    for (int column = 0; column < PORTS; column++) begin
      placed[column] = pair_q[column].demand - pair_q[column].unreserved;
      key[column].absent = !candidate[column];
      key[column].piece = placed[column] < pair_q[column].unreserved ? placed[column] :
          pair_q[column].unreserved;
      key[column].residual = pair_q[column].residual;
      key[column].row = match_row_q[column];
    end
  end

  always_ff @(posedge clk) begin
    for (int column = 0; column < PORTS; column++) begin
      if (state_q == STATE_CANDIDATE) begin
        tree_keys_q[column] <= key[column];
      end else if (state_q == STATE_GATHER) begin
        tree_keys_q[column] <= '{
            absent: 1'b0,
            piece: '0,
            residual: pair_q[column].residual,
            row: match_row_q[column]
        };
      end
    end
  end

  eo_engine_min_tree #(
      .COUNT       (PORTS),
      .KEY_W       (KEY_W),
      .STAGE_LEVELS(TREE_STAGE_LEVELS)
  ) u_tree (
      .clk      (clk),
      .keys     (tree_keys_q),
      .min_key  (tree_key),
      .min_index(tree_index)
  );

  // ==========================================================================
  // Pair RAM
  // ==========================================================================
  // One word per pair holds R, D' and R'. Only R is meaningful between runs,
  // and it is never reset, because software writes every entry before a
  // start. A pair that changes row in the walk-back is written back from its
  // column register in the same cycle as the new pair of that column is read.

  logic                apply;
  logic                write_back;
  logic                load_q;
  index_t              load_column_q;
  logic                pair_read;
  logic   [ADDR_W-1:0] pair_read_address;
  logic                pair_write;
  logic   [ADDR_W-1:0] pair_write_address;
  pair_t               pair_write_data;

  assign apply      = state_q == STATE_APPLY;
  assign write_back = apply && match_valid_q[apply_column_q];
  assign pair_read  = (host_access && !host.write) || check_read || apply;
  assign pair_write = (host_access && host.write) || stuff_valid || write_back;

  always_comb begin
    if (apply) pair_read_address = {apply_row_q, apply_column_q};
    else if (check_read) pair_read_address = check_address;
    else pair_read_address = host_address;

    if (stuff_valid) begin
      pair_write_address = stuff_address;
      pair_write_data    = '{demand: stuff_demand, residual: stuff_value, unreserved: stuff_demand};
    end else if (apply) begin
      pair_write_address = {match_row_q[apply_column_q], apply_column_q};
      pair_write_data    = pair_q[apply_column_q];
    end else begin
      pair_write_address = host_address;
      pair_write_data    = '{demand: host.write_demand, residual: '0, unreserved: '0};
    end
  end

  eo_ram_1r1w #(
      .DEPTH(PORTS * PORTS),
      .WIDTH($bits(pair_t))
  ) u_pair_ram (
      .clk          (clk),
      .write_enable (pair_write),
      .write_address(pair_write_address),
      .write_data   (pair_write_data),
      .read_enable  (pair_read),
      .read_address (pair_read_address),
      .read_data    (pair_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) load_q <= 1'b0;
    else load_q <= apply;
    load_column_q <= apply_column_q;
  end

  // ==========================================================================
  // Weight and update
  // ==========================================================================

  value_t              weight_q;
  value_t [ PORTS-1:0] count_q;
  value_t              total_q;
  logic   [PERM_W-1:0] perm_count_q;
  logic                emit_take;
  logic                last_perm;

  assign emit_take = state_q == STATE_EMIT && perm.ready;
  assign last_perm = total_q + weight_q == value_t'(CAPACITY);

  always_ff @(posedge clk) begin
    if (state_q == STATE_WEIGHT && wait_q == '0) weight_q <= tree_key.residual;
    if (state_q == STATE_COUNT) begin
      for (int column = 0; column < PORTS; column++) begin
        count_q[column] <= weight_q < pair_q[column].unreserved ? weight_q :
            pair_q[column].unreserved;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stuff_valid)
      support_q[stuff_address[ADDR_W-1:ROW_W]][stuff_address[ROW_W-1:0]] <= stuff_value != '0;

    if (load_q) pair_q[load_column_q] <= pair_read_data;

    if (emit_take) begin
      for (int column = 0; column < PORTS; column++) begin
        pair_q[column].residual   <= pair_q[column].residual - weight_q;
        pair_q[column].unreserved <= pair_q[column].unreserved - count_q[column];
        if (pair_q[column].residual == weight_q) support_q[match_row_q[column]][column] <= 1'b0;
      end
    end
  end

  // Matching
  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      match_valid_q <= '0;
    end else if (apply) begin
      match_valid_q[apply_column_q] <= 1'b1;
    end else if (emit_take) begin
      for (int column = 0; column < PORTS; column++) begin
        if (pair_q[column].residual == weight_q) match_valid_q[column] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply) match_row_q[apply_column_q] <= apply_row_q;
  end

  always_comb begin
    for (int column = 0; column < PORTS; column++) begin
      perm.select[column] = PORT_W'(match_row_q[column]);
    end
  end

  assign perm.valid  = state_q == STATE_EMIT;
  assign perm.weight = weight_q;
  assign perm.count  = count_q;
  assign perm.flush  = run_start || state_q == STATE_STOP;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic stop_internal_q;
  logic search_fail;
  logic search_found;
  logic parent_found;

  assign search_fail  = state_q == STATE_SEARCH && new_columns == '0;
  assign search_found = state_q == STATE_SEARCH && new_columns != '0 && free_new != '0;
  assign parent_found = state_q == STATE_PARENT && wait_q == '0;

  // Abort stops every state but the stop itself, so an internal error that is
  // already draining the spreader is still reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      stop_internal_q <= 1'b0;
    end else if (host.abort && busy && state_q != STATE_STOP) begin
      state_q <= STATE_STOP;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          stop_internal_q <= 1'b0;
          if (host.start) state_q <= STATE_CHECK;
        end

        STATE_CHECK: begin
          if (check_error) state_q <= STATE_IDLE;
          else if (stuffed) state_q <= STATE_PICK;
        end

        STATE_PICK: begin
          state_q <= row_matched == '1 ? STATE_GATHER : STATE_SEARCH;
        end

        STATE_SEARCH: begin
          if (search_fail) begin
            stop_internal_q <= 1'b1;
            state_q         <= STATE_STOP;
          end else if (search_found) begin
            state_q <= level_q == LEVEL_W'(1) ? STATE_APPLY : STATE_CANDIDATE;
          end
        end

        STATE_CANDIDATE: state_q <= STATE_PARENT;

        STATE_PARENT: begin
          if (parent_found) state_q <= STATE_APPLY;
        end

        STATE_APPLY: begin
          if (apply_last_q) state_q <= STATE_PICK;
          else if (walk_level_q != LEVEL_W'(1)) state_q <= STATE_CANDIDATE;
        end

        STATE_GATHER: state_q <= STATE_WEIGHT;

        STATE_WEIGHT: begin
          if (wait_q == '0) state_q <= STATE_COUNT;
        end

        STATE_COUNT: state_q <= STATE_EMIT;

        STATE_EMIT: begin
          if (perm.ready) state_q <= last_perm ? STATE_DRAIN : STATE_PICK;
        end

        STATE_DRAIN: begin
          if (perm.finished) state_q <= STATE_IDLE;
        end

        STATE_STOP: begin
          if (perm.idle) state_q <= STATE_IDLE;
        end

        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  // Walk-back steps
  always_ff @(posedge clk) begin
    if (search_found) begin
      walk_column_q  <= end_column;
      walk_level_q   <= level_q;
      walk_set_q     <= level_columns_q[index_t'(level_q-LEVEL_W'(2))];
      apply_row_q    <= free_row_q;
      apply_column_q <= end_column;
      apply_last_q   <= level_q == LEVEL_W'(1);
    end else if (parent_found) begin
      apply_row_q    <= match_row_q[tree_index];
      apply_column_q <= walk_column_q;
      apply_last_q   <= 1'b0;
      walk_column_q  <= tree_index;
      walk_level_q   <= walk_level_q - 1'b1;
      walk_set_q     <= level_columns_q[index_t'(walk_level_q-LEVEL_W'(3))];
    end else if (apply && !apply_last_q && walk_level_q == LEVEL_W'(1)) begin
      apply_row_q    <= free_row_q;
      apply_column_q <= walk_column_q;
      apply_last_q   <= 1'b1;
    end

    if (state_q == STATE_CANDIDATE || state_q == STATE_GATHER) wait_q <= WAIT_W'(TREE_LATENCY);
    else if (wait_q != '0) wait_q <= wait_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      total_q      <= '0;
      perm_count_q <= '0;
    end else if (emit_take) begin
      total_q      <= total_q + weight_q;
      perm_count_q <= perm_count_q + 1'b1;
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

  assign run_done = state_q == STATE_DRAIN && perm.finished && !host.abort;
  assign demand_fail = state_q == STATE_CHECK && check_error && !host.abort;
  assign internal_fail = state_q == STATE_STOP && perm.idle && stop_internal_q;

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
      if (search_fail) error_index_q <= (PORT_W + 1)'(free_row_q);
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
