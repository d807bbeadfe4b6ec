// ----------------------------------------------------------------------------
// eo_credit_grant_checker.sv : best-effort grants against rows and credit
// ----------------------------------------------------------------------------

module eo_credit_grant_checker #(
    parameter  int PORTS = eo_pkg::NUM_PORTS,
    parameter  int SLOTS = eo_pkg::SLOTS_PER_FRAME,
    localparam int ROW_W = $clog2(PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Enables
    input logic [PORTS-1:0] rx_active,
    input logic [PORTS-1:0] tx_active,
    input logic [PORTS-1:0] be_reset,
    input logic             be_enable,

    // Credit returns
    input logic [PORTS-1:0] header_valid,
    input logic [PORTS-1:0] credit_valid,
    input logic [PORTS-1:0] refund,

    // Calendar row
    input logic                                          row_valid,
    // Only the bits of a ring index are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ eo_pkg::FRAME_W-1:0]                   row_frame,
    input logic [  eo_pkg::SLOT_W-1:0]                   row_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          row_control,
    input logic [           PORTS-1:0]                   row_reserved,
    input logic [           PORTS-1:0][eo_pkg::PORT_W-1:0] row_select,

    // Grants
    input logic                                          strobe,
    input logic [           PORTS-1:0]                   grant,
    input logic [           PORTS-1:0][eo_pkg::PORT_W-1:0] grant_port,
    input logic                                          ring_read,
    input logic [  eo_pkg::RING_W-1:0]                   ring_index,
    input logic [           PORTS-1:0]                   ring_valid,
    input logic [           PORTS-1:0][eo_pkg::PORT_W-1:0] ring_select,

    // Pools
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_pool,
    input logic [PORTS-1:0]                      credit_init_write,
    input logic [eo_pkg::COUNT_W-1:0]            credit_init_value,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_init
);
  import eo_pkg::*;

  // ==========================================================================
  // Timing
  // ==========================================================================
  // The row of slot t is taken in cycle 6 of slot t - G - 3 and the grant
  // fields for departure slot t - G leave in cycle 3 of slot t - G - 1,
  // 13 cycles later. A set of pool p (CREDIT_INIT write or BE_RESET) in
  // cycle n is used from the first row taken at n + 2. Grants observed
  // before n + 15 were decided on the old pool but may be charged to the
  // new one, so the pool is not tracked across them.

  localparam int GRANT_DELAY  = 13;
  localparam int SET_USED     = 2;
  localparam int SET_SETTLE   = GRANT_DELAY + SET_USED;
  localparam int INIT_SETTLE  = 16;
  localparam int RING_ENTRIES = 1 << RING_W;
  localparam int SLOT_BITS    = $clog2(SLOTS);
  localparam int WAIT_W       = 5;

  typedef struct packed {
    logic              valid;
    logic [PORTS-1:0]  input_free;
    logic [PORTS-1:0]  output_free;
    logic [RING_W-1:0] ring_index;
  } row_record_t;

  // ==========================================================================
  // Rows in flight
  // ==========================================================================

  row_record_t               row_record;
  row_record_t [GRANT_DELAY-1:0] history_q;

  logic [RING_W-1:0] row_ring_index;

  // Ring entry p mod 64, p being the position of the row's slot
  if (SLOT_BITS >= RING_W) begin : g_ring_slot
    assign row_ring_index = row_slot[RING_W-1:0];
  end else begin : g_ring_position
    assign row_ring_index = {row_frame[RING_W-SLOT_BITS-1:0], row_slot[SLOT_BITS-1:0]};
  end

  always_comb begin
    logic [PORTS-1:0] input_reserved;

    input_reserved = '0;
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        if (row_reserved[output_port] && row_select[output_port] == PORT_W'(input_port)) begin
          input_reserved[input_port] = 1'b1;
        end
      end
    end

    row_record.valid = row_valid;
    row_record.input_free = (row_control || !be_enable) ? '0 :
        ~input_reserved & rx_active & tx_active;
    row_record.output_free = (row_control || !be_enable) ? '0 :
        ~row_reserved & rx_active & tx_active;
    row_record.ring_index = row_ring_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[GRANT_DELAY-2:0], row_record};
    end
  end

  row_record_t decided;

  assign decided = history_q[GRANT_DELAY-1];

  // ==========================================================================
  // Grant shape
  // ==========================================================================

  logic                    grants_free;
  logic                    grants_distinct;
  logic [PORTS-1:0]        granted_output;
  logic [PORTS-1:0][ROW_W-1:0] granted_input;

  always_comb begin
    grants_free     = 1'b1;
    grants_distinct = 1'b1;
    granted_output  = '0;
    granted_input   = '0;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (grant[input_port]) begin
        if ((PORT_W + 1)'(grant_port[input_port]) >= (PORT_W + 1)'(PORTS) ||
            !decided.input_free[input_port] ||
            !decided.output_free[ROW_W'(grant_port[input_port])]) begin
          grants_free = 1'b0;
        end
        if (granted_output[ROW_W'(grant_port[input_port])]) grants_distinct = 1'b0;
        granted_output[ROW_W'(grant_port[input_port])] = 1'b1;
        granted_input[ROW_W'(grant_port[input_port])]  = ROW_W'(input_port);
      end
    end
  end

  // ==========================================================================
  // Credit budget
  // ==========================================================================
  // After a set, a pool can only grow through a credit count or a refund,
  // so while neither has been seen the grants of the output may not exceed
  // the value it was set to.

  logic [PORTS-1:0]              tracked_q;
  logic [PORTS-1:0][COUNT_W-1:0] budget_q;
  logic [PORTS-1:0][ WAIT_W-1:0] settle_q;
  logic [PORTS-1:0][ WAIT_W-1:0] init_wait_q;
  logic [PORTS-1:0]              budget_short;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      budget_short[port] = strobe && granted_output[port] && tracked_q[port] &&
          settle_q[port] == '0 && budget_q[port] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= '0;
      settle_q    <= '0;
      init_wait_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (settle_q[port] != '0) settle_q[port] <= settle_q[port] - 1'b1;
        if (init_wait_q[port] != '0) init_wait_q[port] <= init_wait_q[port] - 1'b1;

        if (credit_init_write[port] || be_reset[port]) begin
          tracked_q[port] <= 1'b1;
          budget_q[port]  <= credit_init_write[port] ? credit_init_value : credit_init[port];
          settle_q[port]  <= WAIT_W'(SET_SETTLE);
        end else if ((header_valid[port] && credit_valid[port]) || refund[port] ||
                     (strobe && granted_output[port] && settle_q[port] != '0)) begin
          tracked_q[port] <= 1'b0;
        end else if (strobe && granted_output[port] && budget_q[port] != '0) begin
          budget_q[port] <= budget_q[port] - 1'b1;
        end

        if (credit_init_write[port]) init_wait_q[port] <= WAIT_W'(INIT_SETTLE);
      end
    end
  end

  logic pools_bounded;

  always_comb begin
    pools_bounded = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      if (init_wait_q[port] == '0 && !credit_init_write[port] &&
          credit_pool[port] > credit_init[port]) begin
        pools_bounded = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ring contents
  // ==========================================================================
  // Entries are kept from the grant fields and compared when the crossbar
  // reads them back one cycle after the read.

  logic [RING_ENTRIES-1:0][PORTS-1:0]            ring_valid_q;
  logic [RING_ENTRIES-1:0][PORTS-1:0][ROW_W-1:0] ring_input_q;
  logic                                          read_q;
  logic                                          ring_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
      read_q       <= 1'b0;
    end else begin
      read_q <= ring_read;
      if (ring_read) ring_valid_q[ring_index] <= '0;
      if (strobe && decided.valid) begin
        ring_valid_q[decided.ring_index] <= granted_output;
        ring_input_q[decided.ring_index] <= granted_input;
      end
    end
  end

  // Reads the entry before any write of this cycle lands
  logic [PORTS-1:0]            expected_valid_q;
  logic [PORTS-1:0][ROW_W-1:0] expected_input_q;

  always_ff @(posedge clk) begin
    expected_valid_q <= ring_valid_q[ring_index];
    expected_input_q <= ring_input_q[ring_index];
  end

  always_comb begin
    ring_match = ring_valid == expected_valid_q;
    for (int port = 0; port < PORTS; port++) begin
      if (expected_valid_q[port] && ring_select[port] != PORT_W'(expected_input_q[port])) begin
        ring_match = 1'b0;
      end
    end
  end

`ifndef FORMAL

  // ==========================================================================
  // Concurrent properties
  // ==========================================================================

  a_grant_after_row :
  assert property (@(posedge clk) disable iff (!rst_n) strobe && grant != '0 |-> decided.valid);

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |-> grants_free);

  a_grant_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |-> grants_distinct);

  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) budget_short == '0);

  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pools_bounded);

  a_ring_entry :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> ring_match);

`else

  // ==========================================================================
  // Formal properties
  // ==========================================================================

  logic check_strobe;
  logic check_grant;
  logic check_ring;

  assign check_strobe = rst_n && strobe && grant != '0;
  assign check_grant  = rst_n && strobe;
  assign check_ring   = rst_n && read_q;

  always @(posedge clk) begin
    if (check_strobe) begin
      a_grant_after_row : assert (decided.valid);
    end
    if (check_grant) begin
      a_grant_free : assert (grants_free);
      a_grant_distinct : assert (grants_distinct);
    end
    if (rst_n) begin
      a_grant_credit : assert (budget_short == '0);
      a_pool_bound : assert (pools_bounded);
    end
    if (check_ring) begin
      a_ring_entry : assert (ring_match);
    end
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_credit_scheduler eo_credit_grant_checker #(
    .PORTS(PORTS),
    .SLOTS(SLOTS)
) u_grant_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .rx_active        (port_ctrl.rx_active),
    .tx_active        (port_ctrl.tx_active),
    .be_reset         (port_ctrl.be_reset),
    .be_enable        (port_ctrl.be_enable),
    .header_valid     (headers.valid),
    .credit_valid     (headers.credit_valid),
    .refund           (ring.refund),
    .row_valid        (calendar.row_valid),
    .row_frame        (calendar.frame),
    .row_slot         (calendar.slot),
    .row_control      (calendar.control),
    .row_reserved     (calendar.reserved),
    .row_select       (calendar.select),
    .strobe           (grants.strobe),
    .grant            (grants.grant),
    .grant_port       (grants.port),
    .ring_read        (ring.read),
    .ring_index       (ring.index),
    .ring_valid       (ring.grant_valid),
    .ring_select      (ring.grant_select),
    .credit_pool      (credit_pool),
    .credit_init_write(credit_init_write),
    .credit_init_value(credit_init_value),
    .credit_init      (credit_init)
);
`endif
