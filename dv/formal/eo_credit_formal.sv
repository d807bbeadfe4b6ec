// ----------------------------------------------------------------------------
// eo_credit_formal.sv : credit scheduler grant proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_credit_formal #(
    parameter int PORTS   = 4,
    parameter int SLOTS   = 16,
    parameter int CONTROL = 8,
    parameter int COUNT_MAX = 1 << 16
) (
    input logic clk,

    // Registers
    input logic [          PORTS-1:0] rx_active,
    input logic [          PORTS-1:0] tx_active,
    input logic [          PORTS-1:0] be_reset,
    input logic                       be_enable,
    input logic [ eo_pkg::LEAD_W-1:0] grant_lead,
    input logic [          PORTS-1:0] init_write,
    input logic [eo_pkg::COUNT_W-1:0] init_value,

    // Receive headers
    input logic [PORTS-1:0]                      header_valid,
    input logic [PORTS-1:0]                      request_valid,
    input logic [PORTS-1:0][ eo_pkg::PORT_W-1:0] request_port,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] request_count,
    input logic [PORTS-1:0]                      credit_valid,
    input logic [PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_count,

    // Calendar rows and refunds
    input logic [PORTS-1:0]                     row_reserved,
    input logic [PORTS-1:0][eo_pkg::PORT_W-1:0] row_select,
    input logic [PORTS-1:0]                     refund
);
  import eo_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + SLOT_BITS;

  // ==========================================================================
  // Reset and timer
  // ==========================================================================
  // Reset is held in the first cycle only. The timer runs freely from
  // frame 0, slot 0.

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [CYCLE_W-1:0]    cycle_q;
  logic [POSITION_W-1:0] position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q    <= '0;
      position_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == CYCLE_W'(CYCLES_PER_SLOT - 1)) position_q <= position_q + 1'b1;
    end
  end

  eo_timer_if timer ();
  eo_port_ctrl_if #(.PORTS(PORTS)) port_ctrl ();
  eo_rx_hdr_if #(.PORTS(PORTS)) headers ();
  eo_cal_sched_if #(.PORTS(PORTS)) calendar ();
  eo_ring_if #(.PORTS(PORTS)) ring ();
  eo_grant_tx_if #(.PORTS(PORTS)) grants ();
  eo_event_if #(.PORTS(PORTS)) events ();

  logic [POSITION_W-1:0] next_position;

  assign next_position = cycle_q == CYCLE_W'(CYCLES_PER_SLOT - 1) ? position_q + 1'b1 :
      position_q;

  assign timer.cycle      = cycle_q;
  assign timer.slot       = SLOT_W'(position_q[SLOT_BITS-1:0]);
  assign timer.frame      = position_q[POSITION_W-1:SLOT_BITS];
  assign timer.next_cycle = cycle_q + 1'b1;
  assign timer.next_slot  = SLOT_W'(next_position[SLOT_BITS-1:0]);
  assign timer.next_frame = next_position[POSITION_W-1:SLOT_BITS];

  // ==========================================================================
  // Registers
  // ==========================================================================
  // GRANT_LEAD is held for the whole run. The register block takes a
  // CREDIT_INIT write of at most CREDIT_INIT_MAX only with best effort
  // disabled for three cycles and the ring empty in the cycle before, and a
  // BE_ENABLE set never comes within two cycles after a CREDIT_INIT write, as
  // APB access spacing gives.

  logic                          ring_empty;
  logic [PORTS-1:0][COUNT_W-1:0] credit_pool;
  logic [PORTS-1:0][COUNT_W-1:0] credit_init_q;
  logic [LEAD_W-1:0]             past_lead;
  logic [1:0]                    past_enable;
  logic [1:0]                    past_write;
  logic                          past_empty;

  always_ff @(posedge clk) begin
    past_lead   <= grant_lead;
    past_enable <= rst_n ? {past_enable[0], be_enable} : '0;
    past_write  <= rst_n ? {past_write[0], init_write != '0} : '0;
    past_empty  <= ring_empty;
    if (!rst_n) begin
      credit_init_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (init_write[port]) credit_init_q[port] <= init_value;
      end
    end
  end

  always_comb begin
    assume (grant_lead >= LEAD_W'(GRANT_LEAD_MIN) && grant_lead <= LEAD_W'(GRANT_LEAD_MAX));
    assume (17'(init_value) < 17'(COUNT_MAX) && init_value <= COUNT_W'(CREDIT_INIT_MAX));
    if (rst_n) assume (grant_lead == past_lead);
    if (init_write != '0) begin
      assume (rst_n && !be_enable && past_enable == '0 && past_empty);
      assume (be_reset == '0);
    end
    assume ((init_write & (init_write - 1'b1)) == '0);
    if (be_enable && !past_enable[0]) assume (init_write == '0 && past_write == '0);
  end

  assign port_ctrl.rx_active  = rx_active;
  assign port_ctrl.tx_active  = tx_active;
  assign port_ctrl.be_reset   = be_reset;
  assign port_ctrl.be_enable  = be_enable;
  assign port_ctrl.grant_lead = grant_lead;

  // ==========================================================================
  // Receive headers
  // ==========================================================================
  // A port presents at most one header every two cycles. COUNT_MAX bounds
  // the counts and pool sizes to help the solver.

  logic [PORTS-1:0] past_header;

  always_ff @(posedge clk) past_header <= rst_n ? header_valid : '0;

  always_comb begin
    assume ((header_valid & past_header) == '0);
    for (int port = 0; port < PORTS; port++) begin
      assume (17'(request_count[port]) < 17'(COUNT_MAX));
      assume (17'(credit_count[port]) < 17'(COUNT_MAX));
    end
    assume ((request_valid & ~header_valid) == '0);
    assume ((credit_valid & ~header_valid) == '0);
  end

  assign headers.valid         = header_valid;
  assign headers.request_valid = request_valid;
  assign headers.request_port  = request_port;
  assign headers.request_count = request_count;
  assign headers.credit_valid  = credit_valid;
  assign headers.credit_count  = credit_count;

  // ==========================================================================
  // Calendar rows and grant ring
  // ==========================================================================
  // Row t comes in cycle 6 of slot t - G - 3. Entry t of the ring is read in
  // cycle 2 of slot t + 4 at its position modulo 64.

  localparam int ROW_CYCLE  = 6;
  localparam int READ_CYCLE = 2;
  localparam int READ_BEHIND = 4;

  logic [POSITION_W-1:0] row_position;
  logic [POSITION_W-1:0] read_position;

  assign row_position  = position_q + POSITION_W'(grant_lead) + POSITION_W'(3);
  assign read_position = position_q - POSITION_W'(READ_BEHIND);

  assign calendar.row_valid = rst_n && cycle_q == CYCLE_W'(ROW_CYCLE);
  assign calendar.frame     = row_position[POSITION_W-1:SLOT_BITS];
  assign calendar.slot      = SLOT_W'(row_position[SLOT_BITS-1:0]);
  assign calendar.control   = is_control_slot(calendar.slot, CONTROL);
  assign calendar.reserved  = calendar.control ? '0 : row_reserved;
  assign calendar.select    = row_select;

  assign ring.read   = rst_n && cycle_q == CYCLE_W'(READ_CYCLE);
  assign ring.index  = read_position[RING_W-1:0];
  assign ring.refund = refund;

  // ==========================================================================
  // Unit
  // ==========================================================================

  eo_credit_scheduler #(
      .PORTS  (PORTS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_scheduler (
      .clk              (clk),
      .rst_n            (rst_n),
      .timer            (timer),
      .port_ctrl        (port_ctrl),
      .headers          (headers),
      .calendar         (calendar),
      .ring             (ring),
      .grants           (grants),
      .events           (events),
      .ring_empty       (ring_empty),
      .credit_pool      (credit_pool),
      .credit_init_write(init_write),
      .credit_init_value(init_value),
      .credit_init      (credit_init_q)
  );

endmodule

`endif
