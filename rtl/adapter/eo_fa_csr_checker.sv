// ----------------------------------------------------------------------------
// eo_fa_csr_checker.sv : adapter register block assertions
// ----------------------------------------------------------------------------

module eo_fa_csr_checker #(
    parameter int CHANNELS          = eo_fa_pkg::NUM_CHANNELS,
    parameter int SLOTS             = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL           = eo_pkg::CONTROL_PERIOD,
    parameter int BUFFER_WORDS      = eo_fa_pkg::BUFFER_WORDS_DEFAULT,
    parameter int PLANE_PENDING_W   = 3,
    parameter int CHANNEL_PENDING_W = 11
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    // Interrupts
    input logic                                 irq,
    input logic [eo_fa_csr_pkg::INTERRUPTS-1:0] int_status,
    input logic [eo_fa_csr_pkg::INTERRUPTS-1:0] int_enable,
    input logic                                 lock_loss,
    input logic                                 switch_done,
    input logic                                 switch_missed,

    // Slot map handshakes
    input logic                      ctrl_req,
    input logic                      ctrl_ack,
    input logic                      map_req,
    input logic                      map_ack,
    input logic                      map_write,
    input logic                      map_active,
    input logic                      map_egress,
    input logic [eo_pkg::SLOT_W-1:0] map_row,
    input logic                      armed,
    input logic                      draining,

    // Settings
    input logic [eo_fa_pkg::TX_OFFSET_W-1:0]                        tx_offset,
    input logic                                                     tx_offset_load,
    input logic [     eo_fa_pkg::PLANES-1:0]                        tx_en,
    input logic [    eo_fa_pkg::ALIGN_W-1:0]                        rx_align,
    input logic [              CHANNELS-1:0]                        in_en,
    input logic [              CHANNELS-1:0]                        out_en,
    input logic [              CHANNELS-1:0][eo_fa_pkg::BASE_W-1:0] in_base,
    input logic [              CHANNELS-1:0][eo_fa_pkg::SIZE_W-1:0] in_size,
    input logic [              CHANNELS-1:0][eo_fa_pkg::BASE_W-1:0] out_base,
    input logic [              CHANNELS-1:0][eo_fa_pkg::SIZE_W-1:0] out_size,

    // Plane events
    input logic [eo_fa_pkg::PLANES-1:0] rx_good,
    input logic [eo_fa_pkg::PLANES-1:0] rx_crc_error,
    input logic [eo_fa_pkg::PLANES-1:0] rx_drop,
    input logic [eo_fa_pkg::PLANES-1:0] delineation_loss,
    input logic [eo_fa_pkg::PLANES-1:0] skew_early,
    input logic [eo_fa_pkg::PLANES-1:0] skew_late,
    input logic [eo_fa_pkg::PLANES-1:0] unreserved,
    input logic [eo_fa_pkg::PLANES-1:0] tx_tdm,
    input logic [eo_fa_pkg::PLANES-1:0] tx_be,
    input logic [eo_fa_pkg::PLANES-1:0] tx_idle,

    // Channel events
    input logic [CHANNELS-1:0]                               in_word,
    input logic [CHANNELS-1:0]                               in_drop,
    input logic [CHANNELS-1:0]                               in_overflow,
    input logic [CHANNELS-1:0][                         1:0] cells_sent,
    input logic [CHANNELS-1:0]                               cells_received,
    input logic [CHANNELS-1:0]                               drop_disabled,
    input logic [CHANNELS-1:0]                               drop_tag,
    input logic [CHANNELS-1:0]                               drop_adapt,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] duplicate,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] out_overflow,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] late,
    input logic [CHANNELS-1:0]                               played_word,
    input logic [CHANNELS-1:0]                               fill_lost,
    input logic [CHANNELS-1:0]                               fill_underrun,
    input logic [CHANNELS-1:0]                               acquisition,
    input logic [CHANNELS-1:0]                               unlock,

    // Pre-counters
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::PLANE_COUNTERS-1:0][PLANE_PENDING_W-1:0]
        plane_pending,
    input logic [CHANNELS-1:0][eo_fa_pkg::CHANNEL_COUNTERS-1:0][CHANNEL_PENDING_W-1:0]
        channel_pending
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int MAX_ACCESS_CYCLES = 16;
  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int SIZE_CODE_LIMIT = size_code_max(BUFFER_WORDS);
  localparam int COUNTER_BEHIND = 3;

  // ==========================================================================
  // Reset edge
  // ==========================================================================

  logic past_valid_q;
  logic reset_seen_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    reset_seen_q <= !rst_n || reset_seen_q;
  end

  // ==========================================================================
  // APB protocol
  // ==========================================================================

  logic        setup_q;
  logic        access_open_q;
  logic [ 4:0] access_cycles_q;
  logic        first_access;
  logic [52:0] apb_fields;
  logic [52:0] apb_fields_q;

  assign apb_fields   = {paddr, pwrite, pwdata, pstrb};
  assign first_access = psel && penable && !access_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open_q   <= 1'b0;
      access_cycles_q <= '0;
    end else begin
      access_open_q   <= psel && penable && !pready;
      access_cycles_q <= (psel && penable && !pready) ? access_cycles_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    setup_q      <= rst_n && psel && !penable;
    apb_fields_q <= apb_fields;
  end

`ifndef FORMAL
  enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> setup_q);

  access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      psel && penable && !pready
  ) |-> psel && penable && apb_fields == apb_fields_q);

  ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && access_cycles_q == 5'(MAX_ACCESS_CYCLES - 1) |-> pready);

  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pslverr && !pwrite |-> prdata == '0);

`endif

  // ==========================================================================
  // Slot map handshakes
  // ==========================================================================

  logic [12:0] map_fields;
  logic [12:0] map_fields_q;

  assign map_fields = {map_write, map_active, map_egress, map_row};

  always_ff @(posedge clk) map_fields_q <= map_fields;

`ifndef FORMAL
  ctrl_in_first_access :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_req |-> first_access && pwrite);

  ctrl_ack_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> ctrl_ack == $past(
      ctrl_req
  ));

  map_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      map_req && !map_ack
  ) |-> map_req && map_fields == map_fields_q);

  map_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      map_req && map_ack
  ) |-> !map_req);

  map_ack_only_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) map_ack |-> map_req);

`endif

  // Only the accesses that the register rules allow reach the maps. A row
  // request starts in the cycle after its decision.
  logic map_req_q;
  logic switch_busy_q;

  always_ff @(posedge clk) begin
    map_req_q     <= rst_n && map_req;
    switch_busy_q <= armed || draining;
  end

  always_ff @(posedge clk) begin
    if (rst_n && map_req) begin
      map_row_in_range : assert (32'(map_row) < SLOTS);
      if (map_write) begin
        map_write_shadow : assert (!map_active);
        map_write_not_control : assert (!is_control_slot(map_row, CONTROL));
      end
      if (map_write && !map_req_q) begin
        map_write_no_switch : assert (!switch_busy_q);
      end
    end
  end

  // ==========================================================================
  // Settings
  // ==========================================================================

  int tx_offset_value;

  assign tx_offset_value = int'($signed(tx_offset));

  always_ff @(posedge clk) begin
    if (rst_n && reset_seen_q) begin
      rx_align_in_range : assert (32'(rx_align) >= RX_ALIGN_MIN);
      tx_offset_in_range :
      assert (tx_offset_value >= -TX_OFFSET_LIMIT && tx_offset_value <= TX_OFFSET_LIMIT);
      if (tx_offset_load) begin
        tx_offset_load_disabled : assert (tx_en == '0);
      end
    end
  end

  // A region never moves under the words of an enabled channel
  logic [CHANNELS-1:0]                    in_en_q;
  logic [CHANNELS-1:0]                    out_en_q;
  logic [CHANNELS-1:0][BASE_W+SIZE_W-1:0] in_region_q;
  logic [CHANNELS-1:0][BASE_W+SIZE_W-1:0] out_region_q;

  always_ff @(posedge clk) begin
    in_en_q  <= in_en;
    out_en_q <= out_en;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      in_region_q[channel]  <= {in_base[channel], in_size[channel]};
      out_region_q[channel] <= {out_base[channel], out_size[channel]};
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_region
    always_ff @(posedge clk) begin
      if (rst_n && reset_seen_q) begin
        in_region_legal :
        assert (32'(in_size[channel]) <= SIZE_CODE_LIMIT &&
            (32'(in_base[channel]) & ((1 << in_size[channel]) - 1)) == 0 &&
            32'(in_base[channel]) + (1 << in_size[channel]) <= ROWS);
        out_region_legal :
        assert (32'(out_size[channel]) <= SIZE_CODE_LIMIT &&
            (32'(out_base[channel]) & ((1 << out_size[channel]) - 1)) == 0 &&
            32'(out_base[channel]) + (1 << out_size[channel]) <= ROWS);
      end
      if (rst_n && past_valid_q && in_en_q[channel]) begin
        in_region_held : assert ({in_base[channel], in_size[channel]} == in_region_q[channel]);
      end
      if (rst_n && past_valid_q && out_en_q[channel]) begin
        out_region_held : assert ({out_base[channel], out_size[channel]} == out_region_q[channel]);
      end
    end
  end

  // ==========================================================================
  // Decode of the completing access
  // ==========================================================================
  // Addresses follow the register map, written out here apart from the
  // design's decoder.

  logic                 done_ok;
  logic                 plane_counter_hit;
  logic                 channel_counter_hit;
  logic                 plane_status_hit;
  logic                 channel_status_hit;
  logic                 int_status_hit;
  logic                 address_plane;
  logic [CHANNEL_W-1:0] address_channel;
  logic [          3:0] address_index;

  assign done_ok = pready && !pslverr;
  assign address_plane = paddr[6];
  assign address_channel = paddr[11:6];
  assign address_index = paddr[5:2];
  assign plane_counter_hit = paddr[15:7] == 9'h008 && paddr[1:0] == 2'b00 &&
      int'(address_index) < PLANE_COUNTERS;
  assign channel_counter_hit = paddr[15:12] == 4'h4 && paddr[1:0] == 2'b00 &&
      int'(address_channel) < CHANNELS && int'(address_index) < CHANNEL_COUNTERS;
  assign plane_status_hit = paddr[15:3] == 13'h0024 && paddr[1:0] == 2'b00;
  assign channel_status_hit = paddr[15:12] == 4'h1 && paddr[5:0] == 6'h04 &&
      int'(address_channel) < CHANNELS;
  assign int_status_hit = paddr == 16'h0078;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Every counter is counted again here from the events of the interface. A
  // read that completes in cycle c must return the events of cycle c - 3 and
  // earlier since the last clear, and a clear that completes in cycle w leaves
  // the events of w + 1 and later.

  logic [31:0] plane_model_q    [  PLANES][  PLANE_COUNTERS];
  logic [31:0] channel_model_q  [CHANNELS][CHANNEL_COUNTERS];
  logic [31:0] plane_increment  [  PLANES][  PLANE_COUNTERS];
  logic [31:0] channel_increment[CHANNELS][CHANNEL_COUNTERS];

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      plane_increment[plane][0] = 32'(rx_good[plane]);
      plane_increment[plane][1] = 32'(rx_crc_error[plane]);
      plane_increment[plane][2] = 32'(rx_drop[plane]);
      plane_increment[plane][3] = 32'(delineation_loss[plane]);
      plane_increment[plane][4] = 32'(skew_early[plane]);
      plane_increment[plane][5] = 32'(skew_late[plane]);
      plane_increment[plane][6] = 32'(unreserved[plane]);
      plane_increment[plane][7] = 32'(tx_tdm[plane]);
      plane_increment[plane][8] = 32'(tx_be[plane]);
      plane_increment[plane][9] = 32'(tx_idle[plane]);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_increment[channel][0]  = 32'(in_word[channel]);
      channel_increment[channel][1]  = 32'(in_drop[channel]);
      channel_increment[channel][2]  = 32'(cells_sent[channel]);
      channel_increment[channel][3]  = 32'(cells_received[channel]);
      channel_increment[channel][4]  = 32'(drop_disabled[channel]);
      channel_increment[channel][5]  = 32'(drop_tag[channel]);
      channel_increment[channel][6]  = 32'(drop_adapt[channel]);
      channel_increment[channel][7]  = 32'(duplicate[channel]);
      channel_increment[channel][8]  = 32'(out_overflow[channel]);
      channel_increment[channel][9]  = 32'(late[channel]);
      channel_increment[channel][10] = 32'(played_word[channel]);
      channel_increment[channel][11] = 32'(fill_lost[channel]);
      channel_increment[channel][12] = 32'(fill_underrun[channel]);
      channel_increment[channel][13] = 32'(acquisition[channel]);
    end
  end

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int index = 0; index < PLANE_COUNTERS; index++) begin
        if (!rst_n) begin
          plane_model_q[plane][index] <= '0;
        end else if (done_ok && pwrite && plane_counter_hit && int'(address_plane) == plane &&
                     int'(address_index) == index) begin
          plane_model_q[plane][index] <= '0;
        end else begin
          plane_model_q[plane][index] <= plane_model_q[plane][index] +
              plane_increment[plane][index];
        end
      end
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int index = 0; index < CHANNEL_COUNTERS; index++) begin
        if (!rst_n) begin
          channel_model_q[channel][index] <= '0;
        end else if (done_ok && pwrite && channel_counter_hit &&
                     int'(address_channel) == channel && int'(address_index) == index) begin
          channel_model_q[channel][index] <= '0;
        end else begin
          channel_model_q[channel][index] <= channel_model_q[channel][index] +
              channel_increment[channel][index];
        end
      end
    end
  end

  // The value of the addressed counter two cycles back holds the events of
  // cycle c - 3 and earlier in completion cycle c
  logic [31:0] addressed_value;
  logic [31:0] history_q       [COUNTER_BEHIND-1];

  always_comb begin
    addressed_value = '0;
    if (plane_counter_hit) begin
      addressed_value = plane_model_q[address_plane][address_index];
    end else if (channel_counter_hit) begin
      addressed_value = channel_model_q[$clog2(CHANNELS)'(address_channel)][address_index];
    end
  end

  always_ff @(posedge clk) begin
    history_q[0] <= addressed_value;
    history_q[1] <= history_q[0];
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q && done_ok && !pwrite && (plane_counter_hit || channel_counter_hit))
    begin
      counter_exact :
      assert (prdata == history_q[1])
      else $error("counter at 0x%04x read %0d, expected %0d", paddr, prdata, history_q[1]);
    end
  end

  // A full pre-counter would wrap on its next largest event
  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane_headroom
    for (genvar index = 0; index < PLANE_COUNTERS; index++) begin : g_index
      always_ff @(posedge clk) begin
        if (rst_n) begin
          plane_pending_headroom : assert (plane_pending[plane][index] != '1);
        end
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_headroom
    for (genvar index = 0; index < CHANNEL_COUNTERS; index++) begin : g_index
      always_ff @(posedge clk) begin
        if (rst_n) begin
          channel_pending_headroom :
          assert (32'(channel_pending[channel][index]) <=
              (1 << CHANNEL_PENDING_W) - (1 << EVENT_COUNT_W));
        end
      end
    end
  end

  // ==========================================================================
  // Alarms and interrupts
  // ==========================================================================
  // Alarms are modelled from their events. A read completing in cycle c
  // returns the bits as they stand in c, which holds the events of the cycle
  // before, and a clear completing in w also clears the events of w.

  logic [  PLANES-1:0][3:0] plane_alarm_q;
  logic [CHANNELS-1:0][7:0] channel_alarm_q;
  logic [         4:2]      int_model_q;
  logic [  PLANES-1:0][3:0] plane_alarm_event;
  logic [CHANNELS-1:0][7:0] channel_alarm_event;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      plane_alarm_event[plane] = {
        unreserved[plane], skew_late[plane], skew_early[plane], delineation_loss[plane]
      };
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_alarm_event[channel] = {
        unlock[channel],
        fill_underrun[channel],
        fill_lost[channel],
        late[channel] != '0,
        out_overflow[channel] != '0,
        drop_adapt[channel],
        drop_tag[channel],
        in_overflow[channel]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_alarm_q   <= '0;
      channel_alarm_q <= '0;
      int_model_q     <= '0;
    end else begin
      for (int plane = 0; plane < PLANES; plane++) begin
        if (done_ok && pwrite && plane_status_hit && int'(paddr[2]) == plane) begin
          plane_alarm_q[plane] <= (plane_alarm_q[plane] | plane_alarm_event[plane]) & ~pwdata[4:1];
        end else begin
          plane_alarm_q[plane] <= plane_alarm_q[plane] | plane_alarm_event[plane];
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (done_ok && pwrite && channel_status_hit && int'(address_channel) == channel) begin
          channel_alarm_q[channel] <= (channel_alarm_q[channel] | channel_alarm_event[channel]) &
              ~pwdata[15:8];
        end else begin
          channel_alarm_q[channel] <= channel_alarm_q[channel] | channel_alarm_event[channel];
        end
      end
      if (done_ok && pwrite && int_status_hit) begin
        int_model_q <= (int_model_q | {switch_missed, switch_done, lock_loss}) & ~pwdata[4:2];
      end else begin
        int_model_q <= int_model_q | {switch_missed, switch_done, lock_loss};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q && done_ok && !pwrite) begin
      if (plane_status_hit) begin
        plane_alarm_read : assert (prdata[4:1] == plane_alarm_q[paddr[2]]);
      end
      if (channel_status_hit) begin
        channel_alarm_read :
        assert (prdata[15:8] == channel_alarm_q[$clog2(CHANNELS)'(address_channel)]);
      end
      if (int_status_hit) begin
        int_status_read :
        assert (prdata[4:0] == {int_model_q, channel_alarm_q != '0, plane_alarm_q != '0});
      end
    end
  end

  logic irq_expected_q;

  always_ff @(posedge clk) irq_expected_q <= rst_n && |(int_status & int_enable);

`ifndef FORMAL
  status_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_status == {int_model_q, channel_alarm_q != '0, plane_alarm_q != '0});

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> irq == irq_expected_q);
`endif

  // ==========================================================================
  // Proof forms
  // ==========================================================================
  // The properties above on the design's side, each as an immediate assertion
  // on registered history, for Yosys. The APB protocol is the harness's
  // assumption there.

`ifdef FORMAL
  logic ctrl_req_q;
  logic map_pending_q;
  logic map_done_q;

  always_ff @(posedge clk) begin
    ctrl_req_q    <= ctrl_req;
    map_pending_q <= map_req && !map_ack;
    map_done_q    <= map_req && map_ack;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      formal_no_ready_in_reset : assert (!pready);
    end else begin
      formal_error_with_ready : assert (!pslverr || pready);
      formal_ready_in_access : assert (!pready || (psel && penable));
      formal_access_after_setup : assert (!first_access || setup_q);
      formal_refused_read_zero : assert (!(pready && pslverr && !pwrite) || prdata == '0);
      formal_ready_in_time :
      assert (!(psel && penable && access_cycles_q == 5'(MAX_ACCESS_CYCLES - 1)) || pready);
      formal_ctrl_in_first_access : assert (!ctrl_req || (first_access && pwrite));
      formal_status_matches_model :
      assert (int_status == {int_model_q, channel_alarm_q != '0, plane_alarm_q != '0});
      if (past_valid_q) begin
        formal_ctrl_ack_next_cycle : assert (ctrl_ack == ctrl_req_q);
        if (access_open_q) begin
          formal_access_stable : assert (psel && penable && apb_fields == apb_fields_q);
        end
        if (map_pending_q) begin
          formal_map_req_held : assert (map_req && map_fields == map_fields_q);
        end
        if (map_done_q) begin
          formal_map_req_released : assert (!map_req);
        end
        if (reset_seen_q) begin
          formal_irq_follows_status : assert (irq == irq_expected_q);
        end
      end
    end
  end
`endif

endmodule

`ifndef SYNTHESIS
bind eo_fa_csr eo_fa_csr_checker #(
    .CHANNELS         (CHANNELS),
    .SLOTS            (SLOTS),
    .CONTROL          (CONTROL),
    .BUFFER_WORDS     (BUFFER_WORDS),
    .PLANE_PENDING_W  ($clog2(eo_fa_pkg::PLANES) + 2),
    .CHANNEL_PENDING_W($clog2(CHANNELS) + 2 + eo_fa_pkg::EVENT_COUNT_W)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .int_status      (int_status),
    .int_enable      (int_enable_q),
    .lock_loss       (timer.lock_loss),
    .switch_done     (maps.switch_done),
    .switch_missed   (maps.switch_missed),
    .ctrl_req        (maps.ctrl_req),
    .ctrl_ack        (maps.ctrl_ack),
    .map_req         (maps.req),
    .map_ack         (maps.ack),
    .map_write       (maps.write),
    .map_active      (maps.active),
    .map_egress      (maps.egress),
    .map_row         (maps.row),
    .armed           (maps.armed),
    .draining        (maps.draining),
    .tx_offset       (config_regs.tx_offset),
    .tx_offset_load  (config_regs.tx_offset_load),
    .tx_en           (config_regs.tx_en),
    .rx_align        (config_regs.rx_align),
    .in_en           (config_regs.in_en),
    .out_en          (config_regs.out_en),
    .in_base         (config_regs.in_base),
    .in_size         (config_regs.in_size),
    .out_base        (config_regs.out_base),
    .out_size        (config_regs.out_size),
    .rx_good         (events.rx_good),
    .rx_crc_error    (events.rx_crc_error),
    .rx_drop         (events.rx_drop),
    .delineation_loss(events.delineation_loss),
    .skew_early      (events.skew_early),
    .skew_late       (events.skew_late),
    .unreserved      (events.unreserved),
    .tx_tdm          (events.tx_tdm),
    .tx_be           (events.tx_be),
    .tx_idle         (events.tx_idle),
    .in_word         (events.in_word),
    .in_drop         (events.in_drop),
    .in_overflow     (events.in_overflow),
    .cells_sent      (events.cells_sent),
    .cells_received  (events.cells_received),
    .drop_disabled   (events.drop_disabled),
    .drop_tag        (events.drop_tag),
    .drop_adapt      (events.drop_adapt),
    .duplicate       (events.duplicate),
    .out_overflow    (events.out_overflow),
    .late            (events.late),
    .played_word     (events.played_word),
    .fill_lost       (events.fill_lost),
    .fill_underrun   (events.fill_underrun),
    .acquisition     (events.acquisition),
    .unlock          (dpll.unlock),
    .plane_pending   (u_plane_counters.pending_q),
    .channel_pending (u_channel_counters.pending_q)
);
`endif
