// ----------------------------------------------------------------------------
// eo_fa_csr.sv : adapter APB register block, counters and interrupts
// ----------------------------------------------------------------------------

module eo_fa_csr #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL      = eo_pkg::CONTROL_PERIOD,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                       [15:0] paddr,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic                       [31:0] pwdata,
    input  logic                       [ 3:0] pstrb,
    input  logic                       [ 2:0] pprot,
    output logic                       [31:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    output logic                              irq,
           eo_fa_timer_if.sink                timer,
           eo_fa_rx_header_if.sink            headers,
           eo_fa_config_if.csr                config_regs,
           eo_fa_map_host_if.host             maps,
           eo_fa_dpll_host_if.csr             dpll,
           eo_fa_event_if.csr                 events,
           eo_fa_take_if.monitor              levels,
           eo_fa_play_write_if.monitor        counts
);
  import eo_pkg::*;
  import eo_fa_pkg::*;
  import eo_fa_csr_pkg::*;

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int CHANNEL_SELECT_W = $clog2(CHANNELS);
  localparam int PLANE_SELECT_W = $clog2(PLANES);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_CTRL,
    STATE_MAP,
    STATE_COUNTER,
    STATE_RESPOND
  } state_e;

  // ==========================================================================
  // Register state
  // ==========================================================================

  state_e                                            state_q;
  logic                                              pready_q;
  logic                                              pslverr_q;
  logic         [                31:0]               prdata_q;

  logic                                              lock_enable_q;
  logic                                              ref_plane_q;
  logic         [         ALIGN_W-1:0]               rx_align_q;
  logic         [     TX_OFFSET_W-1:0]               tx_offset_q;
  logic                                              tx_offset_load_q;
  logic         [          PLANES-1:0]               rx_en_q;
  logic         [          PLANES-1:0]               tx_en_q;
  logic         [          DATA_W-1:0]               fill_q;
  map_entry_t   [          PLANES-1:0]               map_data_q;
  logic         [     THRESHOLD_W-1:0]               lock_threshold_q;
  logic         [     THRESHOLD_W-1:0]               unlock_threshold_q;
  logic         [     THRESHOLD_W-1:0]               reacquire_threshold_q;
  logic         [    LOCK_CELLS_W-1:0]               lock_cells_q;
  logic         [      HOLDOVER_W-1:0]               holdover_slots_q;

  // Plane offsets
  logic         [          PLANES-1:0]               seen_q;
  logic         [          PLANES-1:0][OFFSET_W-1:0] offset_q;
  logic         [          PLANES-1:0]               seen_next;
  logic         [          PLANES-1:0][OFFSET_W-1:0] offset_next;

  // Slot map row access
  logic                                              map_req_q;
  logic                                              map_write_q;
  logic                                              map_active_q;
  logic                                              map_egress_q;
  logic         [          SLOT_W-1:0]               map_row_q;

  // ==========================================================================
  // Address decode and access decision
  // ==========================================================================

  address_hit_t                                      hit_q;
  logic                                              plane_select;
  logic         [CHANNEL_SELECT_W-1:0]               channel_select;
  logic         [REGISTER_INDEX_W-1:0]               register_index;
  logic         [ COUNTER_INDEX_W-1:0]               counter_index;
  logic         [    FILL_INDEX_W-1:0]               fill_index;
  logic                                              access_start;
  logic                                              access_error;
  logic                                              switch_accept;
  access_e                                           access_kind;
  ctrl_op_e                                          switch_op;
  logic                                              channel_in_en;
  logic                                              channel_out_en;
  logic         [                31:0]               local_data;
  logic         [                31:0]               channel_data;
  logic                                              counter_read_done;
  logic         [                31:0]               counter_read_value;

  eo_fa_csr_decode #(
      .CHANNELS    (CHANNELS),
      .SLOTS       (SLOTS),
      .CONTROL     (CONTROL),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_decode (
      .clk           (clk),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .lock_enable   (lock_enable_q),
      .tx_enabled    (|tx_en_q),
      .armed         (maps.armed),
      .draining      (maps.draining),
      .shadow_valid  (maps.shadow_valid),
      .active_valid  (maps.active_valid),
      .map_data      (map_data_q),
      .channel_in_en (channel_in_en),
      .channel_out_en(channel_out_en),
      .hit_q         (hit_q),
      .plane_select  (plane_select),
      .channel_select(channel_select),
      .register_index(register_index),
      .counter_index (counter_index),
      .fill_index    (fill_index),
      .access_error  (access_error),
      .switch_accept (switch_accept),
      .access_kind   (access_kind),
      .switch_op     (switch_op)
  );

  assign access_start = rst_n && psel && penable && state_q == STATE_IDLE;

  // ==========================================================================
  // Alarms and interrupts
  // ==========================================================================

  logic [    PLANES-1:0][  PLANE_ALARMS-1:0] plane_alarm_event;
  logic [    PLANES-1:0][  PLANE_ALARMS-1:0] plane_alarm;
  logic [    PLANES-1:0][  PLANE_ALARMS-1:0] plane_alarm_next;
  logic                                      plane_any;
  logic                                      plane_any_next;
  logic [  CHANNELS-1:0][CHANNEL_ALARMS-1:0] channel_alarm_event;
  logic                                      channel_any;
  logic                                      channel_any_next;
  logic [INTERRUPTS-1:0]                     int_status;
  logic [INTERRUPTS-1:0]                     int_status_next;
  logic [INTERRUPTS-1:0]                     int_enable_q;

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    local_data = '0;
    if (hit_q.id) begin
      local_data = ID_VALUE;
    end else if (hit_q.configuration) begin
      local_data[6:0]   = 7'(CHANNELS);
      local_data[11:8]  = 4'(BEATS);
      local_data[27:16] = 12'(SLOTS);
    end else if (hit_q.ctrl) begin
      local_data[BIT_LOCK_ENABLE] = lock_enable_q;
    end else if (hit_q.align) begin
      local_data[BIT_REF_PLANE]         = ref_plane_q;
      local_data[RX_ALIGN_LSB+:ALIGN_W] = rx_align_q;
    end else if (hit_q.tx_offset) begin
      local_data[TX_OFFSET_W-1:0] = tx_offset_q;
    end else if (hit_q.lock_status) begin
      local_data[BIT_TIMER_LOCKED]           = timer.locked;
      local_data[MISMATCHES_LSB+:MISMATCH_W] = timer.mismatches;
    end else if (hit_q.timer) begin
      local_data[SLOT_W-1:0]               = timer.slot;
      local_data[TIMER_FRAME_LSB+:FRAME_W] = timer.frame;
    end else if (hit_q.tx_timer) begin
      local_data[SLOT_W-1:0]               = timer.tx_slot;
      local_data[TIMER_FRAME_LSB+:FRAME_W] = timer.tx_frame;
    end else if (hit_q.switch_frame) begin
      local_data[FRAME_W-1:0] = maps.switch_frame;
    end else if (hit_q.map_status) begin
      local_data[BIT_ACTIVE_VALID]       = maps.active_valid;
      local_data[BIT_ACTIVE_BANK]        = maps.active_bank;
      local_data[BIT_SHADOW_VALID]       = maps.shadow_valid;
      local_data[BIT_ARMED]              = maps.armed;
      local_data[BIT_DRAINING]           = maps.draining;
      local_data[BIT_EGRESS_ACTIVE_BANK] = maps.egress_active_bank;
    end else if (hit_q.map_data) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        local_data[plane*MAP_PLANE_BITS+:CHANNEL_W]       = map_data_q[plane].channel;
        local_data[plane*MAP_PLANE_BITS+BIT_MAP_RESERVED] = map_data_q[plane].reserved;
      end
    end else if (hit_q.fill) begin
      local_data = fill_q[(FILL_WORDS-1-int'(fill_index))*32+:32];
    end else if (hit_q.lock_threshold) begin
      local_data[THRESHOLD_W-1:0] = lock_threshold_q;
    end else if (hit_q.unlock_threshold) begin
      local_data[THRESHOLD_W-1:0] = unlock_threshold_q;
    end else if (hit_q.reacquire_threshold) begin
      local_data[THRESHOLD_W-1:0] = reacquire_threshold_q;
    end else if (hit_q.lock_cells) begin
      local_data[LOCK_CELLS_W-1:0] = lock_cells_q;
    end else if (hit_q.holdover_slots) begin
      local_data[HOLDOVER_W-1:0] = holdover_slots_q;
    end else if (hit_q.int_status) begin
      local_data[INTERRUPTS-1:0] = int_status_next;
    end else if (hit_q.int_enable) begin
      local_data[INTERRUPTS-1:0] = int_enable_q;
    end else if (hit_q.plane_ctrl) begin
      local_data[BIT_RX_EN] = rx_en_q[plane_select];
      local_data[BIT_TX_EN] = tx_en_q[plane_select];
    end else if (hit_q.plane_status) begin
      local_data[BIT_SYNC] = headers.sync[plane_select] && rx_en_q[plane_select];
      local_data[PLANE_ALARM_LSB+:PLANE_ALARMS] = plane_alarm_next[plane_select];
    end else if (hit_q.plane_offset) begin
      local_data[OFFSET_W-1:0]    = offset_next[plane_select];
      local_data[BIT_OFFSET_SEEN] = seen_next[plane_select];
    end else if (hit_q.ch_ctrl || hit_q.ch_status || hit_q.ch_in_buffer || hit_q.ch_out_buffer ||
                 hit_q.ch_conn_tag || hit_q.ch_expect_tag || hit_q.ch_delay || hit_q.ch_nominal ||
                 hit_q.ch_range || hit_q.ch_loop || hit_q.ch_freq || hit_q.ch_level) begin
      local_data = channel_data;
    end
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= STATE_IDLE;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      map_req_q    <= 1'b0;
      map_write_q  <= 1'b0;
      map_active_q <= 1'b0;
      map_egress_q <= 1'b0;
      map_row_q    <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;

      case (state_q)
        STATE_IDLE: begin
          if (access_start) begin
            if (access_error) begin
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
              state_q   <= STATE_RESPOND;
            end else begin
              case (access_kind)
                ACCESS_CTRL:    state_q <= STATE_CTRL;
                ACCESS_MAP: begin
                  map_req_q    <= 1'b1;
                  map_write_q  <= pwdata[BIT_MAP_WRITE];
                  map_active_q <= pwdata[BIT_MAP_ACTIVE];
                  map_egress_q <= pwdata[BIT_MAP_EGRESS];
                  map_row_q    <= pwdata[SLOT_W-1:0];
                  state_q      <= STATE_MAP;
                end
                ACCESS_COUNTER: state_q <= STATE_COUNTER;
                default: begin
                  pready_q <= 1'b1;
                  prdata_q <= pwrite ? '0 : local_data;
                  state_q  <= STATE_RESPOND;
                end
              endcase
            end
          end
        end

        STATE_CTRL: begin
          if (maps.ctrl_ack) begin
            pready_q  <= 1'b1;
            pslverr_q <= maps.ctrl_error;
            state_q   <= STATE_RESPOND;
          end
        end

        STATE_MAP: begin
          if (maps.ack) begin
            map_req_q <= 1'b0;
            pready_q  <= 1'b1;
            pslverr_q <= maps.error;
            state_q   <= STATE_RESPOND;
          end
        end

        STATE_COUNTER: begin
          if (counter_read_done) begin
            pready_q <= 1'b1;
            prdata_q <= counter_read_value;
            state_q  <= STATE_RESPOND;
          end
        end

        STATE_RESPOND: state_q <= STATE_IDLE;

        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  // A completion seen by the bus is masked while rst_n is low, because the
  // synchronous reset clears pready_q only at the end of that cycle.
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata  = prdata_q;

  // ==========================================================================
  // Register writes
  // ==========================================================================
  // A write takes effect at the end of the cycle in which it completes.

  logic commit;

  assign commit = pready_q && rst_n && pwrite && !pslverr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_enable_q         <= 1'b0;
      ref_plane_q           <= 1'b0;
      rx_align_q            <= ALIGN_W'(RX_ALIGN_RESET);
      tx_offset_q           <= '0;
      tx_offset_load_q      <= 1'b0;
      rx_en_q               <= '0;
      tx_en_q               <= '0;
      fill_q                <= '0;
      map_data_q            <= '0;
      lock_threshold_q      <= LOCK_THRESHOLD_RESET;
      unlock_threshold_q    <= UNLOCK_THRESHOLD_RESET;
      reacquire_threshold_q <= REACQUIRE_THRESHOLD_RESET;
      lock_cells_q          <= LOCK_CELLS_RESET;
      holdover_slots_q      <= HOLDOVER_SLOTS_RESET;
      int_enable_q          <= '0;
    end else begin
      tx_offset_load_q <= commit && hit_q.tx_offset;
      if (commit && hit_q.ctrl) lock_enable_q <= pwdata[BIT_LOCK_ENABLE];
      if (commit && hit_q.align) begin
        ref_plane_q <= pwdata[BIT_REF_PLANE];
        rx_align_q  <= pwdata[RX_ALIGN_LSB+:ALIGN_W];
      end
      if (commit && hit_q.tx_offset) tx_offset_q <= pwdata[TX_OFFSET_W-1:0];
      if (commit && hit_q.plane_ctrl) begin
        rx_en_q[plane_select] <= pwdata[BIT_RX_EN];
        tx_en_q[plane_select] <= pwdata[BIT_TX_EN];
      end
      if (commit && hit_q.fill) fill_q[(FILL_WORDS-1-int'(fill_index))*32+:32] <= pwdata;
      if (commit && hit_q.lock_threshold) lock_threshold_q <= pwdata[THRESHOLD_W-1:0];
      if (commit && hit_q.unlock_threshold) unlock_threshold_q <= pwdata[THRESHOLD_W-1:0];
      if (commit && hit_q.reacquire_threshold) reacquire_threshold_q <= pwdata[THRESHOLD_W-1:0];
      if (commit && hit_q.lock_cells) lock_cells_q <= pwdata[LOCK_CELLS_W-1:0];
      if (commit && hit_q.holdover_slots) holdover_slots_q <= pwdata[HOLDOVER_W-1:0];
      if (commit && hit_q.int_enable) int_enable_q <= pwdata[INTERRUPTS-1:0];

      // Staging word, written by software or by a map row read
      if (commit && hit_q.map_data) begin
        for (int plane = 0; plane < PLANES; plane++) begin
          map_data_q[plane].channel  <= pwdata[plane*MAP_PLANE_BITS+:CHANNEL_W];
          map_data_q[plane].reserved <= pwdata[plane*MAP_PLANE_BITS+BIT_MAP_RESERVED];
        end
      end
      if (state_q == STATE_MAP && maps.ack && !maps.error && !map_write_q) begin
        map_data_q <= maps.read_entry;
      end
    end
  end

  // ==========================================================================
  // Plane offsets
  // ==========================================================================

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_offset
    assign seen_next[plane]   = rx_en_q[plane] && (seen_q[plane] || headers.valid[plane]);
    assign offset_next[plane] = headers.valid[plane] ? headers.offset[plane] : offset_q[plane];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q   <= '0;
      offset_q <= '0;
    end else begin
      seen_q   <= seen_next;
      offset_q <= offset_next;
    end
  end

  // ==========================================================================
  // Slot maps
  // ==========================================================================
  // Switch writes are issued in the first access cycle, where an arm is
  // decided, and the maps answer in the next cycle.

  assign maps.ctrl_req              = access_start && switch_accept;
  assign maps.ctrl_op               = switch_op;
  assign maps.ctrl_frame            = pwdata[FRAME_W-1:0];
  assign maps.req                   = map_req_q;
  assign maps.write                 = map_write_q;
  assign maps.active                = map_active_q;
  assign maps.egress                = map_egress_q;
  assign maps.row                   = map_row_q;
  assign maps.write_entry           = map_data_q;

  // ==========================================================================
  // Settings
  // ==========================================================================

  assign config_regs.lock_enable    = lock_enable_q;
  assign config_regs.ref_plane      = ref_plane_q;
  assign config_regs.rx_align       = rx_align_q;
  assign config_regs.tx_offset      = tx_offset_q;
  assign config_regs.tx_offset_load = tx_offset_load_q;
  assign config_regs.rx_en          = rx_en_q;
  assign config_regs.tx_en          = tx_en_q;
  assign config_regs.fill           = fill_q;

  assign dpll.lock_threshold        = lock_threshold_q;
  assign dpll.unlock_threshold      = unlock_threshold_q;
  assign dpll.reacquire_threshold   = reacquire_threshold_q;
  assign dpll.lock_cells            = lock_cells_q;
  assign dpll.holdover_slots        = holdover_slots_q;

  // ==========================================================================
  // Channel registers
  // ==========================================================================

  logic channel_write;

  assign channel_write = commit && (hit_q.ch_ctrl || hit_q.ch_status || hit_q.ch_in_buffer ||
      hit_q.ch_out_buffer || hit_q.ch_conn_tag || hit_q.ch_expect_tag || hit_q.ch_delay ||
      hit_q.ch_nominal || hit_q.ch_range || hit_q.ch_loop);

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_alarm
    always_comb begin
      channel_alarm_event[channel]                     = '0;
      channel_alarm_event[channel][ALARM_IN_OVERFLOW]  = events.in_overflow[channel];
      channel_alarm_event[channel][ALARM_TAG]          = events.drop_tag[channel];
      channel_alarm_event[channel][ALARM_ADAPT]        = events.drop_adapt[channel];
      channel_alarm_event[channel][ALARM_OUT_OVERFLOW] = |events.out_overflow[channel];
      channel_alarm_event[channel][ALARM_LATE]         = |events.late[channel];
      channel_alarm_event[channel][ALARM_LOST]         = events.fill_lost[channel];
      channel_alarm_event[channel][ALARM_UNDERRUN]     = events.fill_underrun[channel];
      channel_alarm_event[channel][ALARM_UNLOCK]       = dpll.unlock[channel];
    end
  end

  eo_fa_csr_channels #(
      .CHANNELS(CHANNELS)
  ) u_channels (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup          (psel && !penable),
      .setup_channel  (channel_select),
      .setup_register (register_index),
      .write          (channel_write),
      .write_data     (pwdata),
      .read_data      (channel_data),
      .selected_in_en (channel_in_en),
      .selected_out_en(channel_out_en),
      .in_en          (config_regs.in_en),
      .out_en         (config_regs.out_en),
      .in_base        (config_regs.in_base),
      .in_size        (config_regs.in_size),
      .out_base       (config_regs.out_base),
      .out_size       (config_regs.out_size),
      .conn_tag       (config_regs.conn_tag),
      .expect_tag     (config_regs.expect_tag),
      .delay          (dpll.delay),
      .nominal        (dpll.nominal),
      .range          (dpll.range),
      .kp             (dpll.kp),
      .ki             (dpll.ki),
      .acquired       (events.acquired),
      .locked         (dpll.locked),
      .holdover       (dpll.holdover),
      .frequency      (dpll.frequency),
      .level          (levels.level),
      .expected       (counts.expected),
      .played         (counts.played),
      .alarm_event    (channel_alarm_event),
      .any_alarm      (channel_any),
      .any_alarm_next (channel_any_next)
  );

  // ==========================================================================
  // Plane alarms and interrupt status
  // ==========================================================================

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane_alarm
    always_comb begin
      plane_alarm_event[plane]                         = '0;
      plane_alarm_event[plane][ALARM_DELINEATION_LOSS] = events.delineation_loss[plane];
      plane_alarm_event[plane][ALARM_SKEW_EARLY]       = events.skew_early[plane];
      plane_alarm_event[plane][ALARM_SKEW_LATE]        = events.skew_late[plane];
      plane_alarm_event[plane][ALARM_UNRESERVED]       = events.unreserved[plane];
    end
  end

  eo_fa_csr_alarms #(
      .UNITS (PLANES),
      .ALARMS(PLANE_ALARMS)
  ) u_plane_alarms (
      .clk           (clk),
      .rst_n         (rst_n),
      .alarm_event   (plane_alarm_event),
      .clear         (commit && hit_q.plane_status),
      .clear_unit    (PLANE_SELECT_W'(plane_select)),
      .clear_bits    (pwdata[PLANE_ALARM_LSB+:PLANE_ALARMS]),
      .alarm         (plane_alarm),
      .alarm_next    (plane_alarm_next),
      .any_alarm     (plane_any),
      .any_alarm_next(plane_any_next)
  );

  // Bits 0 and 1 are cleared only through the plane and channel status
  logic [INTERRUPTS-1:INT_LOCK_LOSS] int_event;
  logic [INTERRUPTS-1:INT_LOCK_LOSS] int_status_q;
  logic                              irq_q;

  assign int_event = {maps.switch_missed, maps.switch_done, timer.lock_loss};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (commit && hit_q.int_status) begin
        int_status_q <= (int_status_q | int_event) & ~pwdata[INTERRUPTS-1:INT_LOCK_LOSS];
      end else begin
        int_status_q <= int_status_q | int_event;
      end
      irq_q <= |(int_status & int_enable_q);
    end
  end

  // irq follows the held status by one cycle, and reads also see the events
  // of their own cycle
  assign int_status      = {int_status_q, channel_any, plane_any};
  assign int_status_next = {int_status_q | int_event, channel_any_next, plane_any_next};
  assign irq             = irq_q;

  logic unused_alarm;
  assign unused_alarm = ^plane_alarm;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [  PLANES-1:0][  PLANE_COUNTERS-1:0][              0:0] plane_events;
  logic [CHANNELS-1:0][CHANNEL_COUNTERS-1:0][EVENT_COUNT_W-1:0] channel_events;
  logic                                                         counter_read;
  logic                                                         plane_read_done;
  logic                                                         channel_read_done;
  logic [        31:0]                                          plane_read_value;
  logic [        31:0]                                          channel_read_value;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane_counter
    assign plane_events[plane][PLANE_RX_GOOD]          = events.rx_good[plane];
    assign plane_events[plane][PLANE_RX_CRC_ERROR]     = events.rx_crc_error[plane];
    assign plane_events[plane][PLANE_RX_DROP]          = events.rx_drop[plane];
    assign plane_events[plane][PLANE_DELINEATION_LOSS] = events.delineation_loss[plane];
    assign plane_events[plane][PLANE_SKEW_EARLY]       = events.skew_early[plane];
    assign plane_events[plane][PLANE_SKEW_LATE]        = events.skew_late[plane];
    assign plane_events[plane][PLANE_UNRESERVED]       = events.unreserved[plane];
    assign plane_events[plane][PLANE_TX_TDM]           = events.tx_tdm[plane];
    assign plane_events[plane][PLANE_TX_BE]            = events.tx_be[plane];
    assign plane_events[plane][PLANE_TX_IDLE]          = events.tx_idle[plane];
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_counter
    assign channel_events[channel][CHANNEL_IN_WORDS] = EVENT_COUNT_W'(events.in_word[channel]);
    assign channel_events[channel][CHANNEL_IN_DROP] = EVENT_COUNT_W'(events.in_drop[channel]);
    assign channel_events[channel][CHANNEL_CELLS_SENT] = EVENT_COUNT_W'(events.cells_sent[channel]);
    assign channel_events[channel][CHANNEL_CELLS_RECEIVED] =
        EVENT_COUNT_W'(events.cells_received[channel]);
    assign channel_events[channel][CHANNEL_DROP_DISABLED] =
        EVENT_COUNT_W'(events.drop_disabled[channel]);
    assign channel_events[channel][CHANNEL_DROP_TAG] = EVENT_COUNT_W'(events.drop_tag[channel]);
    assign channel_events[channel][CHANNEL_DROP_ADAPT] = EVENT_COUNT_W'(events.drop_adapt[channel]);
    assign channel_events[channel][CHANNEL_DUPLICATE] = events.duplicate[channel];
    assign channel_events[channel][CHANNEL_OUT_OVERFLOW] = events.out_overflow[channel];
    assign channel_events[channel][CHANNEL_LATE] = events.late[channel];
    assign channel_events[channel][CHANNEL_PLAYED] = EVENT_COUNT_W'(events.played_word[channel]);
    assign channel_events[channel][CHANNEL_FILL_LOST] = EVENT_COUNT_W'(events.fill_lost[channel]);
    assign channel_events[channel][CHANNEL_FILL_UNDERRUN] =
        EVENT_COUNT_W'(events.fill_underrun[channel]);
    assign channel_events[channel][CHANNEL_ACQUISITIONS] =
        EVENT_COUNT_W'(events.acquisition[channel]);
  end

  assign counter_read = access_start && !access_error && access_kind == ACCESS_COUNTER;

  eo_counters #(
      .PORTS   (PLANES),
      .COUNTERS(PLANE_COUNTERS),
      .INDEX_W (COUNTER_INDEX_W),
      .VALUE_W (32)
  ) u_plane_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(plane_events),
      .read_start (counter_read && hit_q.plane_counter),
      .read_port  (PLANE_SELECT_W'(paddr[6])),
      .read_index (counter_index),
      .read_done  (plane_read_done),
      .read_value (plane_read_value),
      .clear      (commit && hit_q.plane_counter),
      .clear_port (PLANE_SELECT_W'(paddr[6])),
      .clear_index(counter_index)
  );

  eo_counters #(
      .PORTS   (CHANNELS),
      .COUNTERS(CHANNEL_COUNTERS),
      .INDEX_W (COUNTER_INDEX_W),
      .VALUE_W (32),
      .EVENT_W (EVENT_COUNT_W)
  ) u_channel_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(channel_events),
      .read_start (counter_read && hit_q.channel_counter),
      .read_port  (channel_select),
      .read_index (counter_index),
      .read_done  (channel_read_done),
      .read_value (channel_read_value),
      .clear      (commit && hit_q.channel_counter),
      .clear_port (channel_select),
      .clear_index(counter_index)
  );

  // Only the block that was started completes
  assign counter_read_done  = plane_read_done || channel_read_done;
  assign counter_read_value = plane_read_done ? plane_read_value : channel_read_value;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  logic unused;
  // verilator lint_off UNUSEDSIGNAL
  // pprot is ignored, the units read the timer's other fields, headers give
  // only their offsets here, and some hits only steer the access decision
  assign unused = ^{
    pprot,
    timer.cycle,
    timer.next_cycle,
    timer.next_slot,
    timer.next_frame,
    timer.local_time,
    timer.load,
    timer.tx_cycle,
    timer.tx_next_cycle,
    timer.tx_next_slot,
    timer.tx_next_frame,
    timer.tx_load,
    headers.frame,
    headers.slot,
    hit_q.switch_ctrl,
    hit_q.map_access
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
