// ----------------------------------------------------------------------------
// eo_fa_slot_maps_checker.sv : slot map bank and switchover checks
// ----------------------------------------------------------------------------

module eo_fa_slot_maps_checker #(
    parameter  int CHANNELS   = eo_fa_pkg::NUM_CHANNELS,
    parameter  int SLOTS      = eo_pkg::SLOTS_PER_FRAME,
    parameter  int CONTROL    = eo_pkg::CONTROL_PERIOD,
    localparam int ROW_ADDR_W = $clog2(SLOTS),
    localparam int POSITION_W = eo_pkg::FRAME_W + ROW_ADDR_W
) (
    input logic clk,
    input logic rst_n,

    // Timer copies
    input logic [eo_pkg::CYCLE_W-1:0] cycle_q,
    input logic [eo_pkg::CYCLE_W-1:0] tx_cycle_q,
    input logic [     POSITION_W-1:0] local_position,
    input logic [     POSITION_W-1:0] tx_position,
    input logic                       timer_load,

    // Schedule and banks
    input logic [1:0]                 read_q,
    input logic [1:0][ROW_ADDR_W-1:0] read_address_q,
    input logic [1:0]                 swap_q,
    input logic [1:0]                 pending_q,
    input logic [1:0]                 active_bank_q,
    input logic [1:0][           1:0] bank_enable,
    input logic [1:0][           1:0] bank_write,

    // Register side
    input logic                                   host_req,
    input logic                                   host_write,
    input logic                                   host_active,
    input logic                                   host_ack,
    input logic                                   ctrl_req,
    input eo_pkg::ctrl_op_e                       ctrl_op,
    input logic                                   ctrl_ack,
    input logic             [eo_pkg::FRAME_W-1:0] switch_frame,
    input logic                                   shadow_valid,
    input logic                                   armed,
    input logic                                   draining,
    input logic                                   switch_done,
    input logic                                   switch_missed,

    // Rows
    input logic                                          ingress_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] ingress_entry,
    input logic                                          egress_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] egress_entry
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int ACK_LIMIT = 16;
  localparam int WAIT_W = $clog2(ACK_LIMIT) + 1;

  typedef logic [POSITION_W-1:0] position_t;

  // ==========================================================================
  // Reference positions
  // ==========================================================================

  position_t boundary;
  logic      ingress_swap_point;
  logic      egress_swap_point;

  assign boundary = {switch_frame + 1'b1, ROW_ADDR_W'(0)};
  assign ingress_swap_point = tx_cycle_q == '0 &&
      tx_position + position_t'(TX_MAP_AHEAD_SLOTS) == boundary;
  assign egress_swap_point = cycle_q == '0 &&
      local_position - position_t'(EG_MAP_BEHIND_SLOTS) == boundary;

  // ==========================================================================
  // Previous cycles
  // ==========================================================================

  logic              past_valid_q;
  logic              past_valid2_q;
  logic [       1:0] past_read_q;
  logic [       1:0] past_read2_q;
  logic [       1:0] past_control_q;
  logic [       1:0] past_control2_q;
  logic [       1:0] past_bank_q;
  logic [       1:0] past_swap_q;
  logic [       1:0] past_pending_q;
  logic              past_load_q;
  logic              past_ctrl_req_q;
  logic              past_commit_q;
  logic              past_shadow_q;
  logic              past_done_q;
  logic [WAIT_W-1:0] host_wait_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    past_read_q  <= read_q;
    past_read2_q <= past_read_q;
    for (int map = 0; map < 2; map++) begin
      past_control_q[map] <= is_control_slot(SLOT_W'(read_address_q[map]), CONTROL);
    end
    past_control2_q <= past_control_q;
    past_bank_q     <= active_bank_q;
    past_swap_q     <= swap_q;
    past_pending_q  <= pending_q;
    past_load_q     <= timer_load;
    past_ctrl_req_q <= ctrl_req;
    past_commit_q   <= ctrl_req && ctrl_op == CTRL_COMMIT_VALID;
    past_valid2_q   <= rst_n && past_valid_q;
    past_shadow_q   <= shadow_valid;
    past_done_q     <= switch_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !host_req || host_ack) host_wait_q <= '0;
    else if (host_wait_q != WAIT_W'(ACK_LIMIT)) host_wait_q <= host_wait_q + 1'b1;
  end

  // ==========================================================================
  // Bank access
  // ==========================================================================

  for (genvar map = 0; map < 2; map++) begin : g_map
    a_one_bank_read :
    assert property (@(posedge clk)
        !rst_n || !read_q[map] || (bank_enable[map][0] != bank_enable[map][1] &&
        bank_write[map] == '0));

    a_read_cycle_only_read :
    assert property (@(posedge clk)
        !rst_n || !read_q[map] || bank_enable[map][active_bank_q[map] ^ swap_q[map]]);

    a_write_enabled :
    assert property (@(posedge clk) !rst_n || ((bank_write[map] & ~bank_enable[map]) == '0));

    a_no_write_active :
    assert property (@(posedge clk) !rst_n || !bank_write[map][active_bank_q[map]]);

    a_no_write_switching :
    assert property (@(posedge clk) !rst_n || pending_q == '0 || bank_write[map] == '0);

    // Swaps only at the read positions of the boundary, or by a load
    a_swap_position :
    assert property (@(posedge clk)
        !rst_n || !swap_q[map] ||
        (map == 0 ? ingress_swap_point : egress_swap_point));

    a_bank_change :
    assert property (@(posedge clk)
        !rst_n || !past_valid_q || active_bank_q[map] == past_bank_q[map] ||
        (past_pending_q[map] && (past_swap_q[map] || past_load_q)));
  end

  a_one_host_access :
  assert property (@(posedge clk) !rst_n || $countones(
      {bank_enable[0] & ~{2{read_q[0]}}, bank_enable[1] & ~{2{read_q[1]}}}
  ) <= 1);

  // ==========================================================================
  // Rows
  // ==========================================================================

  a_ingress_row_cycle :
  assert property (@(posedge clk) !rst_n || !past_valid2_q || ingress_valid == past_read2_q[0]);

  a_egress_row_cycle :
  assert property (@(posedge clk) !rst_n || !past_valid2_q || egress_valid == past_read2_q[1]);

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    a_ingress_entry_legal :
    assert property (@(posedge clk)
        !rst_n || !ingress_valid ||
        (ingress_entry[plane].reserved ?
         int'(ingress_entry[plane].channel) < CHANNELS && !past_control2_q[0] :
         ingress_entry[plane].channel == '0));

    a_egress_entry_legal :
    assert property (@(posedge clk)
        !rst_n || !egress_valid ||
        (egress_entry[plane].reserved ?
         int'(egress_entry[plane].channel) < CHANNELS && !past_control2_q[1] :
         egress_entry[plane].channel == '0));
  end

  // ==========================================================================
  // Switchover
  // ==========================================================================

  a_armed_or_draining :
  assert property (@(posedge clk)
      !rst_n || (armed == (pending_q == '1) && draining == (pending_q != '0 && pending_q != '1)));

  a_done_empties :
  assert property (@(posedge clk) !rst_n || !past_valid_q || !past_done_q || pending_q == '0);

  a_done_rule :
  assert property (@(posedge clk) !rst_n || !switch_done || (pending_q != '0 && !switch_missed));

  a_shadow_valid_set :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !shadow_valid || past_commit_q || past_shadow_q);

  a_shadow_invalid_after_done :
  assert property (@(posedge clk) !rst_n || !past_valid_q || !past_done_q || !shadow_valid);

  a_ctrl_ack :
  assert property (@(posedge clk) !rst_n || !past_valid_q || ctrl_ack == past_ctrl_req_q);

  // ==========================================================================
  // Register accesses
  // ==========================================================================

  a_ack_bound :
  assert property (@(posedge clk) !rst_n || !host_req || host_wait_q < WAIT_W'(ACK_LIMIT));

  a_ack_needs_req :
  assert property (@(posedge clk) !rst_n || !host_ack || host_req);

  // The register block refuses these, so they never reach the maps
  a_write_allowed :
  assert property (@(posedge clk)
      !rst_n || !host_req || !host_write || (!host_active && pending_q == '0));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_drain :
  cover property (@(posedge clk) rst_n && draining);
  c_done :
  cover property (@(posedge clk) rst_n && switch_done);
  c_missed :
  cover property (@(posedge clk) rst_n && switch_missed);
  c_load_draining :
  cover property (@(posedge clk) rst_n && timer_load && draining);

endmodule

`ifndef SYNTHESIS
bind eo_fa_slot_maps eo_fa_slot_maps_checker #(
    .CHANNELS(CHANNELS),
    .SLOTS   (SLOTS),
    .CONTROL (CONTROL)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle_q       (cycle_q),
    .tx_cycle_q    (tx_cycle_q),
    .local_position(local_position),
    .tx_position   (tx_position),
    .timer_load    (timer.tx_load),
    .read_q        (read_q),
    .read_address_q(read_address_q),
    .swap_q        (swap_q),
    .pending_q     (pending_q),
    .active_bank_q (active_bank_q),
    .bank_enable   (bank_enable),
    .bank_write    (bank_write),
    .host_req      (host.req),
    .host_write    (host.write),
    .host_active   (host.active),
    .host_ack      (host.ack),
    .ctrl_req      (host.ctrl_req),
    .ctrl_op       (host.ctrl_op),
    .ctrl_ack      (host.ctrl_ack),
    .switch_frame  (host.switch_frame),
    .shadow_valid  (host.shadow_valid),
    .armed         (host.armed),
    .draining      (host.draining),
    .switch_done   (host.switch_done),
    .switch_missed (host.switch_missed),
    .ingress_valid (ingress_row.valid),
    .ingress_entry (ingress_row.entry),
    .egress_valid  (egress_row.valid),
    .egress_entry  (egress_row.entry)
);
`endif
