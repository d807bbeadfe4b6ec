// ----------------------------------------------------------------------------
// eo_engine_search.sv : layered cheapest-path search and walk-back
// ----------------------------------------------------------------------------

module eo_engine_search #(
    parameter  int PORTS  = eo_pkg::NUM_PORTS,
    localparam int ROW_W  = $clog2(PORTS),
    localparam int COST_W = $clog2(2 * PORTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Search request
    input logic             start,
    input logic [ROW_W-1:0] free_row,

    // Bitsets, row-major
    input logic [PORTS-1:0][PORTS-1:0] support,
    input logic [PORTS-1:0][PORTS-1:0] wanted,

    // Matching
    input logic [PORTS-1:0][ROW_W-1:0] match_column,
    input logic [PORTS-1:0]            row_matched,
    input logic [PORTS-1:0]            column_matched,

    // Result
    output logic             failed,
    output logic             step_valid,
    output logic [ROW_W-1:0] step_row,
    output logic [ROW_W-1:0] step_column,
    output logic             step_last
);
  import eo_pkg::*;

  localparam int KEY_W = 1 + COST_W;
  localparam int TREE_STAGE_LEVELS = 2;
  localparam int TREE_LATENCY = (ROW_W + TREE_STAGE_LEVELS - 1) / TREE_STAGE_LEVELS;
  localparam int WAIT_W = $clog2(TREE_LATENCY + 1);

  typedef logic [ROW_W-1:0] index_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [PORTS-1:0] line_t;

  // Every cost is held biased by PORTS, so the range -PORTS to PORTS is
  // unsigned and compares directly in the trees
  localparam cost_t BASE_START = cost_t'(PORTS);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_LAYER,
    STATE_TREE,
    STATE_END,
    STATE_WALK
  } state_e;

  state_e             state_q;

  // ==========================================================================
  // Layer issue
  // ==========================================================================

  index_t             free_row_q;
  line_t              frontier_q;
  line_t              visited_q;
  line_t              new_q;
  cost_t  [PORTS-1:0] base_q;
  cost_t  [PORTS-1:0] base_less_q;
  line_t              reached;
  line_t              new_columns;
  logic               layer_fail;

  always_comb begin
    reached = '0;
    for (int row = 0; row < PORTS; row++) begin
      if (frontier_q[row]) reached = reached | support[row];
    end
    new_columns = reached & ~visited_q;
  end

  assign layer_fail = state_q == STATE_LAYER && new_columns == '0;

  // ==========================================================================
  // Column trees
  // ==========================================================================
  // Leaf r of column c offers base(r) - W[r][c]. The leaves are formed in the
  // issue cycle and taken by the first tree register, so they need to be
  // right in that cycle only.

  logic   [PORTS-1:0][PORTS-1:0][KEY_W-1:0] leaf;
  logic   [PORTS-1:0][KEY_W-1:0]            column_key;
  index_t [PORTS-1:0]                       column_parent;
  cost_t  [PORTS-1:0]                       column_cost;

  always_comb begin
    for (int column = 0; column < PORTS; column++) begin
      for (int row = 0; row < PORTS; row++) begin
        leaf[column][row] = {
          !(frontier_q[row] && support[row][column]),
          wanted[row][column] ? base_less_q[row] : base_q[row]
        };
      end
    end
  end

  for (genvar column = 0; column < PORTS; column++) begin : g_column
    eo_engine_min_tree #(
        .COUNT       (PORTS),
        .KEY_W       (KEY_W),
        .STAGE_LEVELS(TREE_STAGE_LEVELS)
    ) u_tree (
        .clk      (clk),
        .keys     (leaf[column]),
        .min_key  (column_key[column]),
        .min_index(column_parent[column])
    );

    assign column_cost[column] = column_key[column][COST_W-1:0];
  end

  // ==========================================================================
  // Layer result
  // ==========================================================================

  logic   [WAIT_W-1:0] wait_q;
  logic                tree_ready;
  line_t               free_new;
  line_t               next_frontier;
  cost_t  [ PORTS-1:0] next_base;
  cost_t  [ PORTS-1:0] next_base_less;
  index_t [ PORTS-1:0] parent_q;

  assign tree_ready = state_q == STATE_TREE && wait_q == '0;
  assign free_new   = new_q & ~column_matched;

  always_comb begin
    for (int row = 0; row < PORTS; row++) begin
      logic  held_wanted;
      cost_t held_cost;
      held_wanted         = wanted[row][match_column[row]];
      held_cost           = column_cost[match_column[row]];
      next_frontier[row]  = row_matched[row] && new_q[match_column[row]];
      next_base[row]      = held_cost + cost_t'(held_wanted);
      next_base_less[row] = held_wanted ? held_cost : held_cost - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      free_row_q            <= free_row;
      frontier_q            <= line_t'(1) << free_row;
      visited_q             <= '0;
      base_q[free_row]      <= BASE_START;
      base_less_q[free_row] <= BASE_START - 1'b1;
    end else if (state_q == STATE_LAYER) begin
      new_q     <= new_columns;
      visited_q <= visited_q | new_columns;
    end else if (tree_ready) begin
      for (int column = 0; column < PORTS; column++) begin
        if (new_q[column]) parent_q[column] <= column_parent[column];
      end
      frontier_q <= next_frontier;
      for (int row = 0; row < PORTS; row++) begin
        if (next_frontier[row]) begin
          base_q[row]      <= next_base[row];
          base_less_q[row] <= next_base_less[row];
        end
      end
    end
  end

  // ==========================================================================
  // End column tree
  // ==========================================================================
  // Fed straight from the column tree outputs in the result cycle.

  logic   [PORTS-1:0][KEY_W-1:0] end_leaf;
  index_t                        end_column;

  // Only the column of the smallest cost is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [KEY_W-1:0]            end_key;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int column = 0; column < PORTS; column++) begin
      end_leaf[column] = {!free_new[column], column_cost[column]};
    end
  end

  eo_engine_min_tree #(
      .COUNT       (PORTS),
      .KEY_W       (KEY_W),
      .STAGE_LEVELS(TREE_STAGE_LEVELS)
  ) u_end_tree (
      .clk      (clk),
      .keys     (end_leaf),
      .min_key  (end_key),
      .min_index(end_column)
  );

  // ==========================================================================
  // Walk-back
  // ==========================================================================
  // The matching changes behind the walk, one row a cycle, and every row is
  // read before it is rewritten, so m(p) below is the column p held when
  // the search ended.

  index_t walk_column_q;
  index_t walk_row;

  assign walk_row    = parent_q[walk_column_q];
  assign step_valid  = state_q == STATE_WALK;
  assign step_row    = walk_row;
  assign step_column = walk_column_q;
  assign step_last   = walk_row == free_row_q;
  assign failed      = layer_fail;

  always_ff @(posedge clk) begin
    if (state_q == STATE_END && wait_q == '0) begin
      walk_column_q <= end_column;
    end else if (step_valid) begin
      walk_column_q <= match_column[walk_row];
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state_q <= STATE_IDLE;
      wait_q  <= '0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          if (start) state_q <= STATE_LAYER;
        end

        STATE_LAYER: begin
          if (layer_fail) state_q <= STATE_IDLE;
          else state_q <= STATE_TREE;
          wait_q <= WAIT_W'(TREE_LATENCY - 1);
        end

        STATE_TREE: begin
          if (wait_q != '0) wait_q <= wait_q - 1'b1;
          else if (free_new != '0) begin
            state_q <= STATE_END;
            wait_q  <= WAIT_W'(TREE_LATENCY - 1);
          end else state_q <= STATE_LAYER;
        end

        STATE_END: begin
          if (wait_q != '0) wait_q <= wait_q - 1'b1;
          else state_q <= STATE_WALK;
        end

        STATE_WALK: begin
          if (step_last) state_q <= STATE_IDLE;
        end

        default: state_q <= STATE_IDLE;
      endcase
    end
  end

endmodule
