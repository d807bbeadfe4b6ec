// ----------------------------------------------------------------------------
// eo_csr_decode.sv : APB address decode and access decision
// ----------------------------------------------------------------------------

module eo_csr_decode #(
    parameter  int PORTS         = eo_pkg::NUM_PORTS,
    parameter  int COUNTERS      = 9,
    localparam int PORT_SELECT_W = $clog2(PORTS)
) (
    input logic clk,

    // APB
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,

    // State behind the refusal rules
    input logic enable,
    input logic be_enable,
    input logic ring_empty,
    input logic armed,
    input logic draining,
    input logic engine_busy,

    // Decoded address
    output eo_csr_pkg::address_hit_t                                   hit_q,
    output logic                     [              PORT_SELECT_W-1:0] port_select,
    output logic                     [             eo_pkg::PORT_W-1:0] demand_input,
    output logic                     [             eo_pkg::PORT_W-1:0] demand_output,
    output logic                     [              PORT_SELECT_W-1:0] counter_select,
    output logic                     [eo_csr_pkg::COUNTER_INDEX_W-1:0] counter_index,
    output logic                     [                            2:0] cal_data_index,

    // Decision for the first access cycle
    output logic                access_error,
    output logic                switch_accept,
    output eo_csr_pkg::access_e access_kind,
    output eo_pkg::ctrl_op_e    switch_op
);
  import eo_pkg::*;
  import eo_csr_pkg::*;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic                      aligned;
  logic                      full_strobe;
  logic         [PORT_W-1:0] port_index;
  logic                      port_mapped;
  logic         [PORT_W-1:0] counter_port;
  address_hit_t              hit;
  logic                      full_strobe_q;
  logic                      switch_ctrl_one_hot;
  logic                      lead_in_range;

  assign aligned = paddr[1:0] == 2'b00;
  assign full_strobe = pstrb == 4'hF;
  assign port_index = paddr[6:2];
  assign port_select = PORT_SELECT_W'(port_index);
  assign port_mapped = (PORT_W + 1)'(port_index) < (PORT_W + 1)'(PORTS);
  assign demand_input = paddr[11:7];
  assign demand_output = paddr[6:2];
  assign counter_port = paddr[10:6];
  assign counter_select = PORT_SELECT_W'(counter_port);
  assign counter_index = paddr[5:2];
  assign cal_data_index = paddr[4:2];

  assign hit.id = paddr == ADDR_ID;
  assign hit.configuration = paddr == ADDR_CONFIG;
  assign hit.ctrl = paddr == ADDR_CTRL;
  assign hit.grant_lead = paddr == ADDR_GRANT_LEAD;
  assign hit.status = paddr == ADDR_STATUS;
  assign hit.timer = paddr == ADDR_TIMER;
  assign hit.frame_load = paddr == ADDR_FRAME_LOAD;
  assign hit.switch_frame = paddr == ADDR_SWITCH_FRAME;
  assign hit.switch_ctrl = paddr == ADDR_SWITCH_CTRL;
  assign hit.cal_status = paddr == ADDR_CAL_STATUS;
  assign hit.cal_access = paddr == ADDR_CAL_ACCESS;
  assign hit.engine_ctrl = paddr == ADDR_ENGINE_CTRL;
  assign hit.engine_status = paddr == ADDR_ENGINE_STATUS;
  assign hit.engine_cycles = paddr == ADDR_ENGINE_CYCLES;
  assign hit.perm_count = paddr == ADDR_PERM_COUNT;
  assign hit.int_status = paddr == ADDR_INT_STATUS;
  assign hit.int_enable = paddr == ADDR_INT_ENABLE;

  assign hit.cal_data = aligned && paddr[15:5] == PAGE_CAL_DATA;
  assign hit.port_ctrl = aligned && port_mapped && paddr[15:7] == PAGE_PORT_CTRL;
  assign hit.port_status = aligned && port_mapped && paddr[15:7] == PAGE_PORT_STATUS;
  assign hit.credit_init = aligned && port_mapped && paddr[15:7] == PAGE_CREDIT_INIT;
  assign hit.credit_pool = aligned && port_mapped && paddr[15:7] == PAGE_CREDIT_POOL;
  assign hit.demand = aligned && paddr[15:12] == PAGE_DEMAND &&
      (PORT_W + 1)'(demand_input) < (PORT_W + 1)'(PORTS) &&
      (PORT_W + 1)'(demand_output) < (PORT_W + 1)'(PORTS);
  assign hit.counter = aligned && paddr[15:11] == PAGE_COUNTER &&
      (PORT_W + 1)'(counter_port) < (PORT_W + 1)'(PORTS) &&
      counter_index < COUNTER_INDEX_W'(COUNTERS);

  // Address and write data are valid from the setup cycle, so their decode is
  // registered there. It is taken in every setup cycle, also while rst_n is
  // low, so an access whose setup falls in the last reset cycle is decoded.
  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      hit_q <= hit;
      full_strobe_q <= full_strobe;
      switch_ctrl_one_hot <= pwdata[2:0] == 3'b001 || pwdata[2:0] == 3'b010 ||
          pwdata[2:0] == 3'b100;
      lead_in_range <= pwdata[LEAD_W-1:0] >= LEAD_W'(GRANT_LEAD_MIN) &&
          pwdata[LEAD_W-1:0] <= LEAD_W'(GRANT_LEAD_MAX);
    end
  end

  // ==========================================================================
  // Access decision
  // ==========================================================================
  // Refusals of the register block are decided in the first cycle of the
  // access phase. The calendar store and the engine refuse their own requests
  // through the error returned with the acknowledge.

  logic mapped;
  logic read_only;
  logic rule_refused;

  always_comb begin
    mapped       = 1'b1;
    read_only    = 1'b0;
    rule_refused = 1'b0;
    access_kind  = ACCESS_LOCAL;
    switch_op    = CTRL_SWITCH_FRAME;

    if (hit_q.id || hit_q.configuration || hit_q.status || hit_q.timer || hit_q.cal_status ||
        hit_q.engine_status || hit_q.engine_cycles || hit_q.perm_count || hit_q.credit_pool) begin
      read_only = 1'b1;
    end else if (hit_q.grant_lead) begin
      rule_refused = !lead_in_range || be_enable || !ring_empty || armed || draining;
    end else if (hit_q.frame_load) begin
      rule_refused = enable || !ring_empty || armed || draining;
    end else if (hit_q.switch_frame) begin
      if (pwrite) access_kind = ACCESS_CTRL;
    end else if (hit_q.switch_ctrl) begin
      rule_refused = !switch_ctrl_one_hot || (pwdata[BIT_COMMIT_VALID] && engine_busy);
      access_kind  = pwrite ? ACCESS_CTRL : ACCESS_LOCAL;
      if (pwdata[BIT_ARM]) switch_op = CTRL_ARM;
      else if (pwdata[BIT_DISARM]) switch_op = CTRL_DISARM;
      else switch_op = CTRL_COMMIT_VALID;
    end else if (hit_q.cal_access) begin
      // An engine that has finished but whose shadow commit is still on its
      // way counts as busy, to avoid a row write landing under the commit.
      rule_refused = pwdata[BIT_CAL_WRITE] && engine_busy;
      if (pwrite) access_kind = ACCESS_CAL;
    end else if (hit_q.engine_ctrl) begin
      rule_refused = pwdata[BIT_START] && (engine_busy || armed || draining);
    end else if (hit_q.demand) begin
      rule_refused = engine_busy;
      access_kind  = ACCESS_DEMAND;
    end else if (hit_q.counter) begin
      if (!pwrite) access_kind = ACCESS_COUNTER;
    end else if (hit_q.credit_init) begin
      rule_refused = be_enable || !ring_empty || pwdata[COUNT_W-1:0] > COUNT_W'(CREDIT_INIT_MAX);
    end else if (!(hit_q.ctrl || hit_q.int_status || hit_q.int_enable || hit_q.cal_data ||
                   hit_q.port_ctrl || hit_q.port_status)) begin
      mapped = 1'b0;
    end
  end

  assign access_error = !mapped || (pwrite && (!full_strobe_q || read_only || rule_refused));

  // Switch writes
  // A SWITCH_FRAME or SWITCH_CTRL write goes to the calendar store in the
  // cycle it is decided, so its acceptance is formed from its own rules
  // alone. Taken from access_error it would carry the ring and best-effort
  // status of the other registers' rules into the store's arm decision.
  assign switch_accept = pwrite && full_strobe_q && (hit_q.switch_frame || (hit_q.switch_ctrl &&
      switch_ctrl_one_hot && !(pwdata[BIT_COMMIT_VALID] && engine_busy)));

endmodule
