// ----------------------------------------------------------------------------
// eo_csr_checker.sv : APB protocol and register block assertions
// ----------------------------------------------------------------------------

module eo_csr_checker #(
    parameter int PORTS      = eo_pkg::NUM_PORTS,
    parameter int COUNTERS   = 9,
    parameter int INTERRUPTS = 6,
    parameter int PENDING_W  = 7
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
    input logic                  irq,
    input logic [INTERRUPTS-1:0] int_status,
    input logic [INTERRUPTS-1:0] int_enable,

    // Calendar and engine handshakes
    input logic       switch_req,
    input logic       switch_decided,
    input logic       ctrl_req,
    input logic       ctrl_ack,
    input logic       ctrl_error,
    input logic       commit_inflight,
    input logic       cal_req,
    input logic       cal_ack,
    input logic       cal_write,
    input logic       cal_active,
    input logic [9:0] cal_row,
    input logic       demand_req,
    input logic       demand_ack,
    input logic       demand_write,
    input logic [9:0] demand_index,
    input logic       engine_start,
    input logic       engine_busy,
    input logic       frame_load,
    input logic       enable,
    input logic       ring_empty,
    input logic       armed,
    input logic       draining,

    // Credit pool sizes
    input logic [          PORTS-1:0] credit_init_write,
    input logic [eo_pkg::COUNT_W-1:0] credit_init_value,

    // Counters
    input logic [PORTS-1:0][COUNTERS-1:0]                counter_events,
    input logic [PORTS-1:0][COUNTERS-1:0][PENDING_W-1:0] pending
);

  localparam int MAX_ACCESS_CYCLES = 16;
  localparam int PORT_SELECT_W = $clog2(PORTS);

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // APB protocol
  // ==========================================================================

  logic        setup_q;
  logic        access_open_q;
  logic [ 4:0] access_cycles_q;
  logic        first_access;
  logic [52:0] apb_fields;
  logic [52:0] apb_fields_q;

  // Address and controls of the previous cycle, for the stability checks
  assign apb_fields = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) apb_fields_q <= apb_fields;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q         <= 1'b0;
      access_open_q   <= 1'b0;
      access_cycles_q <= '0;
    end else begin
      setup_q         <= psel && !penable;
      access_open_q   <= psel && penable && !pready;
      access_cycles_q <= (psel && penable && !pready) ? access_cycles_q + 1'b1 : '0;
    end
  end

  assign first_access = psel && penable && !access_open_q;

  enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> setup_q);

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      psel && !penable
  ) |-> psel && penable && apb_fields == apb_fields_q);

  access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      psel && penable && !pready
  ) |-> psel && penable && apb_fields == apb_fields_q);

  ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && access_cycles_q == 5'(MAX_ACCESS_CYCLES - 1) |-> pready);

  error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pslverr && !pwrite |-> prdata == '0);

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic irq_expected_q;
  logic reset_seen_q;

  always_ff @(posedge clk) begin
    irq_expected_q <= rst_n && |(int_status & int_enable);
    reset_seen_q   <= !rst_n || reset_seen_q;
  end

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> irq == irq_expected_q);

  // ==========================================================================
  // Calendar and engine handshakes
  // ==========================================================================

  logic [11:0] cal_fields;
  logic [11:0] cal_fields_q;
  logic [10:0] demand_fields;
  logic [10:0] demand_fields_q;

  assign cal_fields    = {cal_write, cal_active, cal_row};
  assign demand_fields = {demand_write, demand_index};

  always_ff @(posedge clk) begin
    cal_fields_q    <= cal_fields;
    demand_fields_q <= demand_fields;
  end

  // The switch request keeps the general access decision
  a_switch_request :
  assert property (@(posedge clk) disable iff (!rst_n) switch_req == switch_decided);

  ctrl_ack_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> ctrl_ack == $past(
      ctrl_req
  ));

  ctrl_req_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      ctrl_req
  ) |-> !ctrl_req);

  commit_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) commit_inflight && ctrl_ack |-> !ctrl_error);

  cal_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      cal_req && !cal_ack
  ) |-> cal_req && cal_fields == cal_fields_q);

  cal_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      cal_req && cal_ack
  ) |-> !cal_req);

  demand_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      demand_req && !demand_ack
  ) |-> demand_req && demand_fields == demand_fields_q);

  demand_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      demand_req && demand_ack
  ) |-> !demand_req);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_start |-> !engine_busy && !armed && !draining);

  frame_load_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_load |-> !enable && ring_empty && !armed && !draining);

  credit_init_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_init_write != '0 |-> 32'(credit_init_value) <= 32'(eo_pkg::CREDIT_INIT_MAX));

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Every counter is modelled here from its events. A read must return a
  // value between the count at the start of its access phase and the count
  // at its completion, and must never step back from the previous read of the
  // same counter unless a clear came between them.

  logic [             31:0] model_q       [PORTS][COUNTERS];
  logic [             31:0] last_read_q   [PORTS][COUNTERS];
  logic                     last_valid_q  [PORTS][COUNTERS];
  logic [             31:0] start_value_q;
  logic                     counter_hit;
  logic [              4:0] counter_port;
  logic [PORT_SELECT_W-1:0] model_port;
  logic [              3:0] counter_index;
  logic                     counter_done;

  assign counter_port = paddr[10:6];
  assign model_port = PORT_SELECT_W'(counter_port);
  assign counter_index = paddr[5:2];
  assign counter_hit = paddr[15:11] == 5'h04 && paddr[1:0] == 2'b00 &&
      int'(counter_port) < PORTS && int'(counter_index) < COUNTERS;
  assign counter_done = pready && psel && penable && !pslverr && counter_hit;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < COUNTERS; index++) begin
        if (!rst_n) begin
          model_q[port][index]      <= '0;
          last_valid_q[port][index] <= 1'b0;
        end else if (counter_done && pwrite && int'(counter_port) == port && int'(counter_index) == index) begin
          model_q[port][index]      <= '0;
          last_valid_q[port][index] <= 1'b0;
        end else begin
          model_q[port][index] <= model_q[port][index] + 32'(counter_events[port][index]);
        end
      end
    end
    if (rst_n && counter_done && !pwrite) begin
      last_read_q[model_port][counter_index]  <= prdata;
      last_valid_q[model_port][counter_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (first_access && counter_hit) start_value_q <= model_q[model_port][counter_index];
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q && counter_done && !pwrite) begin
      counter_in_window :
      assert (prdata - start_value_q <= model_q[model_port][counter_index] - start_value_q)
      else
        $error(
            "counter %0d of port %0d read %0d, events %0d to %0d",
            counter_index,
            counter_port,
            prdata,
            start_value_q,
            model_q[model_port][counter_index]
        );
      if (last_valid_q[model_port][counter_index]) begin
        counter_never_back :
        assert (prdata - last_read_q[model_port][counter_index] < 32'h8000_0000)
        else
          $error(
              "counter %0d of port %0d stepped back from %0d to %0d",
              counter_index,
              counter_port,
              last_read_q[model_port][counter_index],
              prdata
          );
      end
    end
  end

  // A full pre-counter would wrap on its next event
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int index = 0; index < COUNTERS; index++) begin
          pending_headroom : assert (pending[port][index] != '1);
        end
      end
    end
  end

endmodule

`ifndef SYNTHESIS
bind eo_csr eo_csr_checker #(
    .PORTS     (PORTS),
    .COUNTERS  (COUNTERS),
    .INTERRUPTS(INTERRUPTS),
    .PENDING_W ($clog2(PORTS) + 2)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .int_status       (int_status),
    .int_enable       (int_enable),
    .switch_req       (sw_ctrl_req),
    .switch_decided   (access_start && !access_error && access_kind == eo_csr_pkg::ACCESS_CTRL),
    .ctrl_req         (ctrl_req),
    .ctrl_ack         (calendar.ctrl_ack),
    .ctrl_error       (calendar.ctrl_error),
    .commit_inflight  (commit_inflight_q),
    .cal_req          (cal_req_q),
    .cal_ack          (calendar.ack),
    .cal_write        (cal_write_q),
    .cal_active       (cal_active_q),
    .cal_row          (cal_row_q),
    .demand_req       (demand_req_q),
    .demand_ack       (engine.ack),
    .demand_write     (demand_write_q),
    .demand_index     (demand_index_q),
    .engine_start     (engine_start_q),
    .engine_busy      (engine_busy),
    .frame_load       (frame_load_q),
    .enable           (enable_q),
    .ring_empty       (ring_empty),
    .credit_init_write(credit_init_write_q),
    .credit_init_value(credit_init_value_q),
    .armed            (calendar.armed),
    .draining         (calendar.draining),
    .counter_events   (counter_events),
    .pending          (u_counters.pending_q)
);
`endif
