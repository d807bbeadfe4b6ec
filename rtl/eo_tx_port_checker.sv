// ----------------------------------------------------------------------------
// eo_tx_port_checker.sv : transmit header and valid assertions
// ----------------------------------------------------------------------------

module eo_tx_port_checker #(
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [ eo_pkg::SLOT_W-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,
    input logic                       tx_active,

    input logic                               cell_first,
    input eo_pkg::kind_e                      cell_kind,
    input logic          [eo_pkg::DATA_W-1:0] cell_data,

    input logic                       grant_strobe,
    input logic                       grant_new,
    input logic                       grant_refresh,
    input logic [ eo_pkg::PORT_W-1:0] grant_port,
    input logic [eo_pkg::COUNT_W-1:0] grant_count,
    input logic [ eo_pkg::LEAD_W-1:0] grant_lead,

    input logic                      tx_valid,
    input logic [eo_pkg::DATA_W-1:0] tx_data,
    input logic                      sent_data,
    input logic                      sent_idle
);
  import eo_pkg::*;

  localparam int PAYLOAD_W = DATA_W - HEADER_W;
  localparam logic [CYCLE_W-1:0] CELL_CYCLE = CYCLE_W'(XBAR_TX_CYCLE % CYCLES_PER_SLOT);
  localparam logic [CYCLE_W-1:0] STROBE_CYCLE = CELL_CYCLE - 1'b1;

  // Byte-serial CRC-16-CCITT, written apart from the package function
  function automatic logic [CRC_W-1:0] reference_crc(input logic [HEADER_W-1:0] fields);
    logic [CRC_W-1:0] crc;
    crc = 16'hFFFF;
    for (int byte_index = 0; byte_index < HEADER_CRC_BYTES; byte_index++) begin
      crc = crc ^ {fields[HEADER_W-1-8*byte_index-:8], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[15] ? ({crc[14:0], 1'b0} ^ 16'h1021) : {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // ==========================================================================
  // Checker state
  // ==========================================================================

  logic [4:0] settle_q;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_q <= '0;
    else if (settle_q != '1) settle_q <= settle_q + 1'b1;
  end

  assign settled = settle_q >= 5'd16;

  header_t header;
  logic    beat0;
  logic    in_window;

  assign header    = tx_data[DATA_W-1-:HEADER_W];
  assign beat0     = tx_valid && timer_cycle == '0;
  assign in_window = int'(timer_cycle) < BEATS;

  // Departure position seen at the transmit input, one slot ahead of the timer
  logic [ SLOT_W-1:0] next_slot;
  logic [FRAME_W-1:0] next_frame;

  assign next_slot  = (int'(timer_slot) == SLOTS - 1) ? '0 : timer_slot + 1'b1;
  assign next_frame = (int'(timer_slot) == SLOTS - 1) ? timer_frame + 1'b1 : timer_frame;

  // Header type of the cell at the transmit input
  logic [TYPE_W-1:0] input_type;

  always_comb begin
    unique case (cell_kind)
      KIND_TDM: input_type = CELL_TDM;
      KIND_BE:  input_type = CELL_BE;
      default:  input_type = CELL_IDLE;
    endcase
  end

  // Own count of best-effort cells on the pins, and the idle flag of the cell
  logic [COUNT_W-1:0] best_effort_sent_q;
  logic               idle_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_effort_sent_q <= '0;
      idle_cell_q        <= 1'b0;
    end else if (beat0) begin
      if (header.cell_type == CELL_BE) best_effort_sent_q <= best_effort_sent_q + 1'b1;
      idle_cell_q <= header.cell_type == CELL_IDLE;
    end
  end

  // ==========================================================================
  // Transmit valid
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !tx_valid && tx_data == '0)
  else $error("transmit port active after reset");

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_valid |-> tx_data == '0)
  else $error("tx_data not zero with tx_valid low");

  a_valid_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !in_window |-> !tx_valid)
  else $error("tx_valid outside the beat cycles of a slot");

  a_valid_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && in_window && timer_cycle != '0 |-> tx_valid == $past(
      tx_valid
  ))
  else $error("tx_valid changed inside a slot");

  a_valid_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && timer_cycle == '0 |-> tx_valid == $past(
      tx_active
  ))
  else $error("tx_valid does not follow tx_active before the slot");

  a_sent_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_data == (beat0 && header.cell_type != CELL_IDLE))
  else $error("data cell event does not match the pins");

  a_sent_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_idle == (beat0 && header.cell_type == CELL_IDLE))
  else $error("idle cell event does not match the pins");

  // ==========================================================================
  // Header
  // ==========================================================================

  a_crc :
  assert property (@(posedge clk) disable iff (!rst_n) beat0 |-> header.crc == reference_crc(
      header
  ))
  else $error("transmit header CRC is wrong");

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && beat0 |-> header.slot == 16'(timer_slot) &&
      header.slot == 16'($past(
      next_slot, 4
  )) && header.frame == $past(
      next_frame, 4
  ) && header.flags[FLAG_FS] == (timer_slot == '0))
  else $error("transmit header departure position is wrong");

  a_type_tag :
  assert property (@(posedge clk) disable iff (!rst_n) settled && beat0 |-> $past(
      cell_first, 4
  ) && header.cell_type == $past(
      input_type, 4
  ) && header.tag == ($past(
      input_type, 4
  ) == CELL_IDLE ? '0 : $past(
      cell_data[DATA_W-9-:TAG_W], 4
  )))
  else $error("transmit header type or tag is wrong");

  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) settled && beat0 && $past(
      grant_strobe && grant_new, 5
  ) |-> header.flags[FLAG_RV] && !header.flags[FLAG_GR] && header.port == 8'($past(
      grant_port, 5
  )) && header.count == $past(
      grant_count, 5
  ) && header.lead == 8'($past(
      grant_lead, 5
  )))
  else $error("transmit header grant fields are wrong");

  a_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) settled && beat0 && $past(
      grant_strobe && !grant_new && grant_refresh, 5
  ) |-> !header.flags[FLAG_RV] && header.flags[FLAG_GR] && header.port == 8'($past(
      grant_port, 5
  )) && header.count == $past(
      grant_count, 5
  ) && header.lead == '0)
  else $error("transmit header refresh fields are wrong");

  a_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) settled && beat0 && !$past(
      grant_strobe && (grant_new || grant_refresh), 5
  ) |-> !header.flags[FLAG_RV] && !header.flags[FLAG_GR] && header.port == '0 &&
      header.count == '0 && header.lead == '0)
  else $error("transmit header carries a grant that was not presented");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat0 |-> header.flags[FLAG_CV] && header.credit ==
      best_effort_sent_q + COUNT_W'(header.cell_type == CELL_BE))
  else $error("transmit header credit count is wrong");

  a_unused_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat0 |-> header.slot[15:SLOT_W] == '0 && header.port[7:PORT_W] == '0 &&
      header.lead[7:LEAD_W] == '0)
  else $error("transmit header unused bits set");

  // ==========================================================================
  // Payload
  // ==========================================================================

  a_payload_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && beat0 |-> tx_data[PAYLOAD_W-1:0] == $past(
      cell_data[PAYLOAD_W-1:0], 4
  ))
  else $error("beat 0 payload changed in the transmit port");

  a_payload_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && tx_valid && timer_cycle != '0 |-> tx_data == $past(
      cell_data, 4
  ))
  else $error("beat changed in the transmit port");

  a_idle_payload_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat0 && header.cell_type == CELL_IDLE |-> tx_data[PAYLOAD_W-1:0] == '0)
  else $error("idle cell with a payload in beat 0");

  a_idle_payload_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && timer_cycle != '0 && idle_cell_q |-> tx_data == '0)
  else $error("idle cell with a payload");

  // ==========================================================================
  // Input timing
  // ==========================================================================

  a_cell_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> cell_first == (timer_cycle == CELL_CYCLE))
  else $error("switched cell beat 0 outside its cycle");

  a_strobe_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) grant_strobe |-> timer_cycle == STROBE_CYCLE)
  else $error("grant strobe outside its cycle");

endmodule

`ifndef SYNTHESIS
bind eo_tx_port eo_tx_port_checker #(
    .BEATS(BEATS),
    .SLOTS(SLOTS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .timer_cycle  (timer_cycle),
    .timer_slot   (timer_slot),
    .timer_frame  (timer_frame),
    .tx_active    (tx_active),
    .cell_first   (cell_first),
    .cell_kind    (cell_kind),
    .cell_data    (cell_data),
    .grant_strobe (grant_strobe),
    .grant_new    (grant_new),
    .grant_refresh(grant_refresh),
    .grant_port   (grant_port),
    .grant_count  (grant_count),
    .grant_lead   (grant_lead),
    .tx_valid     (tx_valid),
    .tx_data      (tx_data),
    .sent_data    (sent_data),
    .sent_idle    (sent_idle)
);
`endif
