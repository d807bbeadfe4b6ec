// ----------------------------------------------------------------------------
// eo_csr.sv : APB register block
// ----------------------------------------------------------------------------

module eo_csr #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                  [               15:0]                      paddr,
    input  logic                                                             psel,
    input  logic                                                             penable,
    input  logic                                                             pwrite,
    input  logic                  [               31:0]                      pwdata,
    input  logic                  [                3:0]                      pstrb,
    input  logic                  [                2:0]                      pprot,
    output logic                  [               31:0]                      prdata,
    output logic                                                             pready,
    output logic                                                             pslverr,
    output logic                                                             irq,
           eo_timer_if.sink                                                  timer,
    output logic                                                             frame_load,
    output logic                  [eo_pkg::FRAME_W-1:0]                      frame_value,
           eo_cal_host_if.host                                               calendar,
           eo_engine_host_if.host                                            engine,
           eo_port_ctrl_if.csr                                               port_ctrl,
           eo_event_if.csr                                                   events,
    input  logic                                                             ring_empty,
    input  logic                  [          PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_pool,
    output logic                  [          PORTS-1:0]                      credit_init_write,
    output logic                  [eo_pkg::COUNT_W-1:0]                      credit_init_value,
    output logic                  [          PORTS-1:0][eo_pkg::COUNT_W-1:0] credit_init
);
  import eo_pkg::*;
  import eo_csr_pkg::*;

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int COUNTERS = 9;
  localparam int ALARMS = 4;
  localparam int INTERRUPTS = 6;
  localparam int PORT_SELECT_W = $clog2(PORTS);

  typedef logic [PORT_SELECT_W-1:0] port_select_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_CTRL,
    STATE_CAL,
    STATE_DEMAND,
    STATE_COUNTER,
    STATE_RESPOND
  } state_e;

  // ==========================================================================
  // Register state
  // ==========================================================================

  state_e                                           state_q;
  logic                                             pready_q;
  logic                                             pslverr_q;
  logic         [               31:0]               prdata_q;

  logic                                             enable_q;
  logic                                             be_enable_q;
  logic         [         LEAD_W-1:0]               grant_lead_q;
  cal_entry_t   [          PORTS-1:0]               cal_data_q;
  logic         [          PORTS-1:0]               rx_en_q;
  logic         [          PORTS-1:0]               tx_en_q;
  logic         [          PORTS-1:0]               port_reset_q;
  logic         [          PORTS-1:0][ COUNT_W-1:0] credit_init_q;

  // Pulses, raised in the cycle the access completes
  logic                                             frame_load_q;
  logic         [        FRAME_W-1:0]               frame_value_q;
  logic         [          PORTS-1:0]               be_reset_q;
  logic                                             engine_start_q;
  logic                                             engine_abort_q;
  logic         [          PORTS-1:0]               credit_init_write_q;
  logic         [        COUNT_W-1:0]               credit_init_value_q;

  // Calendar row and demand requests
  logic                                             cal_req_q;
  logic                                             cal_write_q;
  logic                                             cal_active_q;
  logic         [         SLOT_W-1:0]               cal_row_q;
  logic                                             demand_req_q;
  logic                                             demand_write_q;
  logic         [       2*PORT_W-1:0]               demand_index_q;
  logic         [       DEMAND_W-1:0]               demand_value_q;

  // Shadow commit after an engine run
  logic                                             engine_busy_q;
  logic                                             commit_pending_q;
  logic                                             commit_inflight_q;
  logic                                             commit_issue;
  logic                                             engine_busy;

  // Calendar and interrupt status
  logic         [          PORTS-1:0][  ALARMS-1:0] alarm;
  logic         [     INTERRUPTS-1:0]               int_status;
  logic         [     INTERRUPTS-1:0]               int_enable;

  // Counters
  logic         [          PORTS-1:0][COUNTERS-1:0] counter_events;
  logic                                             counter_read_done;
  logic         [               31:0]               counter_read_value;

  // ==========================================================================
  // Address decode and access decision
  // ==========================================================================

  port_select_t                                     port_select;
  logic         [         PORT_W-1:0]               demand_input;
  logic         [         PORT_W-1:0]               demand_output;
  port_select_t                                     counter_select;
  logic         [COUNTER_INDEX_W-1:0]               counter_index;
  logic         [                2:0]               cal_data_index;
  address_hit_t                                     hit_q;
  logic                                             access_start;
  logic                                             access_error;
  logic                                             switch_accept;
  access_e                                          access_kind;
  ctrl_op_e                                         switch_op;
  logic                                             sw_ctrl_req;
  logic         [               31:0]               local_data;

  eo_csr_decode #(
      .PORTS   (PORTS),
      .COUNTERS(COUNTERS)
  ) u_decode (
      .clk           (clk),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .enable        (enable_q),
      .be_enable     (be_enable_q),
      .ring_empty    (ring_empty),
      .armed         (calendar.armed),
      .draining      (calendar.draining),
      .engine_busy   (engine_busy),
      .hit_q         (hit_q),
      .port_select   (port_select),
      .demand_input  (demand_input),
      .demand_output (demand_output),
      .counter_select(counter_select),
      .counter_index (counter_index),
      .cal_data_index(cal_data_index),
      .access_error  (access_error),
      .switch_accept (switch_accept),
      .access_kind   (access_kind),
      .switch_op     (switch_op)
  );

  assign access_start = rst_n && psel && penable && state_q == STATE_IDLE;

  // rst_n is left out of the switch request, because it reaches the pin of
  // this unit too late for a net that the calendar store decodes in the same
  // cycle, and the store ignores every request while it is in reset.
  assign sw_ctrl_req  = psel && penable && state_q == STATE_IDLE && switch_accept;

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    local_data = '0;
    if (hit_q.id) begin
      local_data = ID_VALUE;
    end else if (hit_q.configuration) begin
      local_data[6:0]   = 7'(PORTS);
      local_data[11:8]  = 4'(BEATS);
      local_data[27:16] = 12'(SLOTS);
    end else if (hit_q.ctrl) begin
      local_data[BIT_ENABLE]    = enable_q;
      local_data[BIT_BE_ENABLE] = be_enable_q;
    end else if (hit_q.grant_lead) begin
      local_data[LEAD_W-1:0] = grant_lead_q;
    end else if (hit_q.status) begin
      local_data[0] = ring_empty;
      local_data[1] = engine_busy;
    end else if (hit_q.timer) begin
      local_data[SLOT_W-1:0] = timer.slot;
      local_data[31:16]      = timer.frame;
    end else if (hit_q.switch_frame) begin
      local_data[FRAME_W-1:0] = calendar.switch_frame;
    end else if (hit_q.cal_status) begin
      local_data[0] = calendar.active_valid;
      local_data[1] = calendar.active_bank_id;
      local_data[2] = calendar.shadow_valid;
      local_data[3] = calendar.armed;
      local_data[4] = calendar.draining;
    end else if (hit_q.cal_data) begin
      for (int byte_index = 0; byte_index < BYTES_PER_WORD; byte_index++) begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          if (output_port == int'(cal_data_index) * BYTES_PER_WORD + byte_index) begin
            local_data[byte_index*8+7]       = cal_data_q[output_port].reserved;
            local_data[byte_index*8+:PORT_W] = cal_data_q[output_port].select;
          end
        end
      end
    end else if (hit_q.engine_status) begin
      local_data[0]    = engine_busy;
      local_data[1]    = engine.done;
      local_data[2]    = engine.demand_error;
      local_data[3]    = engine.internal_error;
      local_data[13:8] = engine.error_index;
    end else if (hit_q.engine_cycles) begin
      local_data = engine.cycles;
    end else if (hit_q.perm_count) begin
      local_data = engine.perm_count;
    end else if (hit_q.int_status) begin
      local_data[INTERRUPTS-1:0] = int_status;
    end else if (hit_q.int_enable) begin
      local_data[INTERRUPTS-1:0] = int_enable;
    end else if (hit_q.port_ctrl) begin
      local_data[BIT_RX_EN]      = rx_en_q[port_select];
      local_data[BIT_TX_EN]      = tx_en_q[port_select];
      local_data[BIT_PORT_RESET] = port_reset_q[port_select];
    end else if (hit_q.port_status) begin
      local_data[0]        = events.sync[port_select];
      local_data[ALARMS:1] = alarm[port_select];
    end else if (hit_q.credit_init) begin
      local_data[COUNT_W-1:0] = credit_init_q[port_select];
    end else if (hit_q.credit_pool) begin
      local_data[COUNT_W-1:0] = credit_pool[port_select];
    end
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= STATE_IDLE;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
      cal_req_q      <= 1'b0;
      cal_write_q    <= 1'b0;
      cal_active_q   <= 1'b0;
      cal_row_q      <= '0;
      demand_req_q   <= 1'b0;
      demand_write_q <= 1'b0;
      demand_index_q <= '0;
      demand_value_q <= '0;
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
                ACCESS_CAL: begin
                  cal_req_q    <= 1'b1;
                  cal_write_q  <= pwdata[BIT_CAL_WRITE];
                  cal_active_q <= pwdata[BIT_CAL_ACTIVE];
                  cal_row_q    <= pwdata[SLOT_W-1:0];
                  state_q      <= STATE_CAL;
                end
                ACCESS_DEMAND: begin
                  demand_req_q   <= 1'b1;
                  demand_write_q <= pwrite;
                  demand_index_q <= {demand_input, demand_output};
                  demand_value_q <= pwdata[DEMAND_W-1:0];
                  state_q        <= STATE_DEMAND;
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
          if (calendar.ctrl_ack) begin
            pready_q  <= 1'b1;
            pslverr_q <= calendar.ctrl_error;
            state_q   <= STATE_RESPOND;
          end
        end

        STATE_CAL: begin
          if (calendar.ack) begin
            cal_req_q <= 1'b0;
            pready_q  <= 1'b1;
            pslverr_q <= calendar.error;
            state_q   <= STATE_RESPOND;
          end
        end

        STATE_DEMAND: begin
          if (engine.ack) begin
            demand_req_q <= 1'b0;
            pready_q     <= 1'b1;
            pslverr_q    <= engine.error;
            if (!engine.error && !demand_write_q) prdata_q <= 32'(engine.read_demand);
            state_q <= STATE_RESPOND;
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
      enable_q      <= 1'b0;
      be_enable_q   <= 1'b0;
      grant_lead_q  <= LEAD_W'(GRANT_LEAD_RESET);
      cal_data_q    <= '0;
      rx_en_q       <= '0;
      tx_en_q       <= '0;
      port_reset_q  <= '0;
      credit_init_q <= '0;
    end else begin
      if (commit && hit_q.ctrl) begin
        enable_q    <= pwdata[BIT_ENABLE];
        be_enable_q <= pwdata[BIT_BE_ENABLE];
      end
      if (commit && hit_q.grant_lead) grant_lead_q <= pwdata[LEAD_W-1:0];
      if (commit && hit_q.port_ctrl) begin
        rx_en_q[port_select]      <= pwdata[BIT_RX_EN];
        tx_en_q[port_select]      <= pwdata[BIT_TX_EN];
        port_reset_q[port_select] <= pwdata[BIT_PORT_RESET];
      end
      if (commit && hit_q.credit_init) credit_init_q[port_select] <= pwdata[COUNT_W-1:0];

      // Staging words, written by software or by a calendar row read
      if (commit && hit_q.cal_data) begin
        for (int byte_index = 0; byte_index < BYTES_PER_WORD; byte_index++) begin
          for (int output_port = 0; output_port < PORTS; output_port++) begin
            if (output_port == int'(cal_data_index) * BYTES_PER_WORD + byte_index) begin
              cal_data_q[output_port].reserved <= pwdata[byte_index*8+7];
              cal_data_q[output_port].select   <= pwdata[byte_index*8+:PORT_W];
            end
          end
        end
      end
      if (state_q == STATE_CAL && calendar.ack && !calendar.error && !cal_write_q) begin
        cal_data_q <= calendar.read_entry;
      end
    end
  end

  // Pulses decided with the access and raised in its completing cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_load_q        <= 1'b0;
      frame_value_q       <= '0;
      be_reset_q          <= '0;
      engine_start_q      <= 1'b0;
      engine_abort_q      <= 1'b0;
      credit_init_write_q <= '0;
      credit_init_value_q <= '0;
    end else begin
      frame_load_q        <= 1'b0;
      be_reset_q          <= '0;
      engine_start_q      <= 1'b0;
      engine_abort_q      <= 1'b0;
      credit_init_write_q <= '0;
      if (access_start && pwrite && !access_error) begin
        frame_load_q <= hit_q.frame_load;
        if (hit_q.frame_load) frame_value_q <= pwdata[FRAME_W-1:0];
        if (hit_q.port_ctrl) be_reset_q[port_select] <= pwdata[BIT_BE_RESET];
        // A start and an abort together start an idle engine, and an abort of
        // an idle engine has no effect.
        engine_start_q <= hit_q.engine_ctrl && pwdata[BIT_START];
        engine_abort_q <= hit_q.engine_ctrl && !pwdata[BIT_START] && pwdata[BIT_ABORT];
        if (hit_q.credit_init) begin
          credit_init_write_q[port_select] <= 1'b1;
          credit_init_value_q              <= pwdata[COUNT_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Calendar control
  // ==========================================================================
  // Software operations are issued in the first access cycle, because an arm
  // is decided there. The shadow commit after an engine run waits for a cycle
  // in which no software operation is issued or acknowledged. A setup cycle
  // also holds it back, because the next cycle may issue a software operation.

  logic ctrl_blocked;

  assign ctrl_blocked = (psel && !penable) || sw_ctrl_req || state_q == STATE_CTRL;
  assign commit_issue = commit_pending_q && !engine.busy && !ctrl_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy_q     <= 1'b0;
      commit_pending_q  <= 1'b0;
      commit_inflight_q <= 1'b0;
    end else begin
      engine_busy_q <= engine.busy;
      if (engine.done_event) commit_pending_q <= 1'b1;
      else if (commit_issue) commit_pending_q <= 1'b0;
      commit_inflight_q <= commit_issue;
    end
  end

  // Busy as software sees it runs on until the shadow commit has been taken.
  // The cycle after the engine's busy falls is included, so a completion event
  // up to one cycle behind busy leaves no gap.
  assign engine_busy = engine.busy || engine_busy_q || engine.done_event || commit_pending_q ||
      commit_inflight_q;

  logic     ctrl_req;
  ctrl_op_e ctrl_op;

  assign ctrl_req             = sw_ctrl_req || commit_issue;
  assign ctrl_op              = sw_ctrl_req ? switch_op : CTRL_COMMIT_VALID;

  assign calendar.ctrl_req    = ctrl_req;
  assign calendar.ctrl_op     = ctrl_op;
  assign calendar.ctrl_frame  = pwdata[FRAME_W-1:0];
  assign calendar.req         = cal_req_q;
  assign calendar.write       = cal_write_q;
  assign calendar.active_bank = cal_active_q;
  assign calendar.row         = cal_row_q;
  assign calendar.write_entry = cal_data_q;
  assign calendar.grant_lead  = grant_lead_q;
  assign calendar.engine_busy = engine.busy;

  // ==========================================================================
  // Schedule engine
  // ==========================================================================

  assign engine.req           = demand_req_q;
  assign engine.write         = demand_write_q;
  assign engine.index         = demand_index_q;
  assign engine.write_demand  = demand_value_q;
  assign engine.start         = engine_start_q;
  assign engine.abort         = engine_abort_q;

  // ==========================================================================
  // Port control
  // ==========================================================================

  assign port_ctrl.rx_active  = {PORTS{enable_q}} & rx_en_q & ~port_reset_q;
  assign port_ctrl.tx_active  = {PORTS{enable_q}} & tx_en_q & ~port_reset_q;
  assign port_ctrl.be_reset   = be_reset_q;
  assign port_ctrl.be_enable  = be_enable_q;
  assign port_ctrl.grant_lead = grant_lead_q;

  assign frame_load           = frame_load_q;
  assign frame_value          = frame_value_q;
  assign credit_init_write    = credit_init_write_q;
  assign credit_init_value    = credit_init_value_q;
  assign credit_init          = credit_init_q;

  // ==========================================================================
  // Alarms and interrupts
  // ==========================================================================

  logic [INTERRUPTS-1:1] interrupt_event;

  assign interrupt_event = {
    calendar.switch_missed,
    calendar.switch_done,
    engine.internal_error_event,
    engine.demand_error_event,
    engine.done_event
  };

  logic [PORTS-1:0][ALARMS-1:0] alarm_event;

  for (genvar port = 0; port < PORTS; port++) begin : g_alarm_event
    assign alarm_event[port] = {
      events.credit_error[port],
      events.skew_late[port],
      events.skew_early[port],
      events.delineation_loss[port]
    };
  end

  eo_interrupts #(
      .PORTS     (PORTS),
      .ALARMS    (ALARMS),
      .INTERRUPTS(INTERRUPTS)
  ) u_interrupts (
      .clk              (clk),
      .rst_n            (rst_n),
      .alarm_event      (alarm_event),
      .interrupt_event  (interrupt_event),
      .alarm_clear      (commit && hit_q.port_status),
      .alarm_clear_port (port_select),
      .alarm_clear_bits (pwdata[ALARMS:1]),
      .status_clear     (commit && hit_q.int_status),
      .status_clear_bits(pwdata[INTERRUPTS-1:1]),
      .enable_write     (commit && hit_q.int_enable),
      .enable_value     (pwdata[INTERRUPTS-1:0]),
      .alarm            (alarm),
      .status           (int_status),
      .enable           (int_enable),
      .irq              (irq)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_counter_event
    assign counter_events[port] = {
      events.request_error[port],
      events.unused_grant[port],
      events.missing_reserved[port],
      events.tx_idle[port],
      events.tx_data[port],
      events.delineation_loss[port],
      events.rx_drop[port],
      events.rx_crc_error[port],
      events.rx_good[port]
    };
  end

  eo_counters #(
      .PORTS   (PORTS),
      .COUNTERS(COUNTERS),
      .INDEX_W (COUNTER_INDEX_W),
      .VALUE_W (32)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(counter_events),
      .read_start (access_start && !access_error && access_kind == ACCESS_COUNTER),
      .read_port  (counter_select),
      .read_index (counter_index),
      .read_done  (counter_read_done),
      .read_value (counter_read_value),
      .clear      (commit && hit_q.counter),
      .clear_port (counter_select),
      .clear_index(counter_index)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  logic unused;
  // verilator lint_off UNUSEDSIGNAL
  // pprot is ignored, the cycle is not reported, and some hits only steer the
  // access decision
  assign unused = ^{pprot, timer.cycle, hit_q.switch_ctrl, hit_q.cal_access, hit_q.demand};
  // verilator lint_on UNUSEDSIGNAL

endmodule
