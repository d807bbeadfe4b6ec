// ----------------------------------------------------------------------------
// eo_crossbar_checker.sv : crossbar mode and datapath assertions
// ----------------------------------------------------------------------------

module eo_crossbar_checker #(
    parameter int PORTS = eo_pkg::NUM_PORTS,
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    // Timer and port state
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_slot,
    input logic [          PORTS-1:0] tx_active,

    // Calendar row and grant ring
    input logic                                           row_valid,
    input logic [eo_pkg::FRAME_W-1:0]                     row_frame,
    input logic [ eo_pkg::SLOT_W-1:0]                     row_slot,
    input logic [          PORTS-1:0][eo_pkg::PORT_W-1:0] row_select,
    input logic [          PORTS-1:0]                     row_reserved,
    input logic                                           ring_read,
    input logic [ eo_pkg::RING_W-1:0]                     ring_index,
    input logic [          PORTS-1:0]                     grant_valid,
    input logic [          PORTS-1:0][eo_pkg::PORT_W-1:0] grant_select,
    input logic [          PORTS-1:0]                     refund,

    // Cells in and out
    input logic          [PORTS-1:0]                     cell_first,
    input logic          [PORTS-1:0]                     cell_present,
    input logic          [PORTS-1:0][eo_pkg::TYPE_W-1:0] cell_type,
    input logic          [PORTS-1:0][eo_pkg::DATA_W-1:0] cell_data,
    input logic          [PORTS-1:0]                     switched_first,
    input eo_pkg::kind_e [PORTS-1:0]                     switched_kind,
    input logic          [PORTS-1:0][eo_pkg::DATA_W-1:0] switched_data,

    // Events
    input logic [PORTS-1:0] missing_reserved,
    input logic [PORTS-1:0] unused_grant,
    input logic [PORTS-1:0] tx_unsent,

    // Mode state
    input logic [PORTS-1:0]                     mode_reserved,
    input logic [PORTS-1:0]                     mode_best_effort,
    input logic [PORTS-1:0]                     refund_due,
    input logic [PORTS-1:0][eo_pkg::PORT_W-1:0] mode_select
);
  import eo_pkg::*;

  localparam logic [CYCLE_W-1:0] TAKE_CYCLE = CYCLE_W'(CAL_XBAR_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] ARRIVE_CYCLE = CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] OUTPUT_CYCLE = CYCLE_W'(XBAR_TX_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] FORMED_CYCLE = TAKE_CYCLE + 2'd2;
  localparam logic [CYCLE_W-1:0] EVENT_CYCLE = ARRIVE_CYCLE + 2'd2;

  // ==========================================================================
  // Reset edge
  // ==========================================================================
  // Low in the first cycle after reset. The disable condition covers only the
  // cycles with rst_n low, and a reset may last one cycle, so every property
  // that compares a cycle with the one before it is gated by this flag.

  logic past_valid_q;

  always_ff @(posedge clk) past_valid_q <= rst_n;

  // ==========================================================================
  // Settling after reset
  // ==========================================================================
  // Checks that look back across a slot wait until the whole pipeline holds
  // post-reset values. The calendar may skip the rows before slot 0.

  logic [5:0] settle_q;
  logic       settled;
  logic       rows_settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_q <= '0;
    else if (settle_q != '1) settle_q <= settle_q + 1'b1;
  end

  assign settled      = settle_q >= 6'd16;
  assign rows_settled = settle_q >= 6'd40;

  // ==========================================================================
  // Expected modes and forward decisions
  // ==========================================================================

  logic [PORTS-1:0]             expect_reserved;
  logic [PORTS-1:0]             expect_best_effort;
  logic [PORTS-1:0]             expect_refund_due;
  logic [PORTS-1:0][PORT_W-1:0] expect_select;
  logic [PORTS-1:0]             row_reserved_q;
  logic [PORTS-1:0][PORT_W-1:0] row_select_q;
  logic [PORTS-1:0]             active_q;
  logic                         ring_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_reserved_q <= '0;
      row_select_q   <= '0;
      active_q       <= '0;
      ring_read_q    <= 1'b0;
    end else begin
      ring_read_q <= ring_read;
      if (timer_cycle == TAKE_CYCLE) begin
        row_reserved_q <= row_valid ? row_reserved : '0;
        row_select_q   <= row_select;
        active_q       <= tx_active;
      end
    end
  end

  always_comb begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      logic granted;
      granted = ring_read_q && grant_valid[output_index];
      expect_reserved[output_index] = row_reserved_q[output_index];
      expect_best_effort[output_index] = granted && !row_reserved_q[output_index] &&
          active_q[output_index];
      expect_refund_due[output_index] = granted && !expect_best_effort[output_index];
      expect_select[output_index]      = expect_best_effort[output_index] ?
          grant_select[output_index] : row_select_q[output_index];
    end
  end

  logic  [PORTS-1:0]             arrive_forward;
  kind_e [PORTS-1:0]             arrive_kind;
  logic  [PORTS-1:0]             arrive_missing;
  logic  [PORTS-1:0]             arrive_unused;
  logic  [PORTS-1:0]             forward_q;
  logic  [PORTS-1:0][PORT_W-1:0] source_q;
  kind_e [PORTS-1:0]             kind_q;
  logic  [PORTS-1:0]             missing_q;
  logic  [PORTS-1:0]             unused_q;

  always_comb begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      int   source;
      logic tdm;
      logic best_effort;
      source      = int'(mode_select[output_index]);
      tdm         = 1'b0;
      best_effort = 1'b0;
      if (source < PORTS) begin
        tdm = mode_reserved[output_index] && cell_first[source] && cell_present[source] &&
            cell_type[source] == CELL_TDM;
        best_effort = mode_best_effort[output_index] && cell_first[source] &&
            cell_present[source] && cell_type[source] == CELL_BE;
      end
      arrive_forward[output_index] = tdm || best_effort;
      arrive_kind[output_index] = tdm ? KIND_TDM : (best_effort ? KIND_BE : KIND_IDLE);
      arrive_missing[output_index] = mode_reserved[output_index] && !tdm;
      arrive_unused[output_index]  = (mode_best_effort[output_index] && !best_effort) ||
          refund_due[output_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= '0;
      source_q  <= '0;
      kind_q    <= {PORTS{KIND_IDLE}};
      missing_q <= '0;
      unused_q  <= '0;
    end else if (timer_cycle == ARRIVE_CYCLE) begin
      forward_q <= arrive_forward;
      source_q  <= mode_select;
      kind_q    <= arrive_kind;
      missing_q <= arrive_missing;
      unused_q  <= arrive_unused;
    end
  end

  // Expected switched beat, three cycles ahead of the crossbar output
  logic [PORTS-1:0][DATA_W-1:0] expect_data;
  logic                         in_window;

  assign in_window = int'(CYCLE_W'(timer_cycle - ARRIVE_CYCLE)) < BEATS;

  always_comb begin
    for (int output_index = 0; output_index < PORTS; output_index++) begin
      logic forward;
      int   source;
      forward = (timer_cycle == ARRIVE_CYCLE) ? arrive_forward[output_index] :
          forward_q[output_index];
      source = (timer_cycle == ARRIVE_CYCLE) ? int'(mode_select[output_index]) :
          int'(source_q[output_index]);
      expect_data[output_index] = '0;
      if (forward && in_window && source < PORTS) expect_data[output_index] = cell_data[source];
    end
  end

  // ==========================================================================
  // Input timing
  // ==========================================================================
  // The frame length is not known here. Across a frame start only the low
  // four slot bits are compared, which holds for every supported size.

  logic row_behind;

  assign row_behind = (timer_slot >= SLOT_W'(XBAR_READ_BEHIND)) ?
      row_slot == timer_slot - SLOT_W'(XBAR_READ_BEHIND) :
      4'(row_slot + SLOT_W'(XBAR_READ_BEHIND)) == 4'(timer_slot);

  a_row_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> timer_cycle == TAKE_CYCLE && row_behind)
  else $error("calendar row outside the take cycle or for the wrong slot");

  a_row_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_settled && timer_cycle == TAKE_CYCLE |-> row_valid)
  else $error("no calendar row in the take cycle");

  a_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_read |-> timer_cycle == TAKE_CYCLE && ring_index == RING_W'({row_frame, row_slot[$clog2(
      SLOTS
  )-1:0]}))
  else $error("grant ring read at the wrong cycle or index");

  a_cell_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) |cell_first |-> timer_cycle == ARRIVE_CYCLE)
  else $error("cell beat 0 outside its cycle");

  a_switched_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      switched_first == {PORTS{timer_cycle == OUTPUT_CYCLE}})
  else $error("switched first not exactly in the output cycle");

  // ==========================================================================
  // Per-output checks
  // ==========================================================================

  for (genvar output_index = 0; output_index < PORTS; output_index++) begin : g_output

    a_mode_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        {
          !(mode_reserved[output_index] || mode_best_effort[output_index]),
          mode_reserved[output_index],
          mode_best_effort[output_index]
        }
    ))
    else $error("output %0d has more than one mode", output_index);

    a_mode_formed :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && timer_cycle == FORMED_CYCLE |->
        mode_reserved[output_index] == $past(
        expect_reserved[output_index]
    ) && mode_best_effort[output_index] == $past(
        expect_best_effort[output_index]
    ) && refund_due[output_index] == $past(
        expect_refund_due[output_index]
    ))
    else $error("output %0d mode differs from row and ring entry", output_index);

    a_select_formed :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && timer_cycle == FORMED_CYCLE &&
        (mode_reserved[output_index] || mode_best_effort[output_index]) |->
        mode_select[output_index] == $past(
        expect_select[output_index]
    ))
    else $error("output %0d select differs from row or ring entry", output_index);

    a_mode_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && timer_cycle != TAKE_CYCLE + 1'b1 && timer_cycle != FORMED_CYCLE |->
        $stable(
        mode_reserved[output_index]
    ) && $stable(
        mode_best_effort[output_index]
    ) && $stable(
        mode_select[output_index]
    ))
    else $error("output %0d mode changed while in use", output_index);

    a_kind_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && switched_first[output_index] |->
        switched_kind[output_index] == kind_q[output_index])
    else $error("output %0d forwarded kind is wrong", output_index);

    a_kind_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && switched_first[output_index] && switched_kind[output_index] == KIND_TDM |->
        $past(
        mode_reserved[output_index], 2
    ))
    else $error("output %0d forwarded a TDM cell outside reserved mode", output_index);

    a_kind_best_effort :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && switched_first[output_index] && switched_kind[output_index] == KIND_BE |->
        $past(
        mode_best_effort[output_index], 2
    ))
    else $error("output %0d forwarded a best-effort cell outside best-effort mode", output_index);

    a_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> switched_data[output_index] == $past(
        expect_data[output_index], 3
    ))
    else $error("output %0d switched beat differs from the selected input", output_index);

    a_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> missing_reserved[output_index] ==
        (timer_cycle == EVENT_CYCLE && missing_q[output_index]))
    else $error("output %0d missing reserved cell event is wrong", output_index);

    a_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> unused_grant[output_index] ==
        (timer_cycle == EVENT_CYCLE && unused_q[output_index] || tx_unsent[output_index]))
    else $error("output %0d unused grant event is wrong", output_index);

    a_refund_with_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        refund[output_index] |-> unused_grant[output_index])
    else $error("output %0d refund without an unused grant", output_index);

    a_refund_once :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
        refund[output_index]
    ) |-> !refund[output_index])
    else $error("output %0d refund held for more than one cycle", output_index);
  end

endmodule

`ifndef SYNTHESIS
bind eo_crossbar eo_crossbar_checker #(
    .PORTS(PORTS),
    .BEATS(BEATS),
    .SLOTS(SLOTS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .timer_cycle     (timer.cycle),
    .timer_slot      (timer.slot),
    .tx_active       (port_ctrl.tx_active),
    .row_valid       (calendar.row_valid),
    .row_frame       (calendar.frame),
    .row_slot        (calendar.slot),
    .row_select      (calendar.select),
    .row_reserved    (calendar.reserved),
    .ring_read       (ring.read),
    .ring_index      (ring.index),
    .grant_valid     (ring.grant_valid),
    .grant_select    (ring.grant_select),
    .refund          (ring.refund),
    .cell_first      (cells.first),
    .cell_present    (cells.present),
    .cell_type       (cells.cell_type),
    .cell_data       (cells.data),
    .switched_first  (switched.first),
    .switched_kind   (switched.kind),
    .switched_data   (switched.data),
    .missing_reserved(events.missing_reserved),
    .unused_grant    (events.unused_grant),
    .tx_unsent       (events.tx_unsent),
    .mode_reserved   (mode_reserved_q),
    .mode_best_effort(mode_best_effort_q),
    .refund_due      (refund_due_q),
    .mode_select     (mode_select_q)
);
`endif
