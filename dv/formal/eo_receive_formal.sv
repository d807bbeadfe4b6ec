// ----------------------------------------------------------------------------
// eo_receive_formal.sv : receive port deskew delivery proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_receive_formal #(
    parameter int BEATS = 2,
    parameter int SLOTS = 16,

    // The payload check is run apart from the rest, in parallel
    parameter bit PAYLOAD = 1'b0
) (
    input logic clk,

    // Line card
    input logic                       rx_valid,
    input logic [ eo_pkg::TYPE_W-1:0] rx_type,
    input logic [  eo_pkg::TAG_W-1:0] rx_tag,
    input logic [eo_pkg::FRAME_W-1:0] rx_frame,
    input logic [               15:0] rx_slot,
    input logic [  eo_pkg::CRC_W-1:0] rx_crc,
    input logic [ eo_pkg::DATA_W-1:0] rx_payload,

    // Watched cell, held constant
    input logic [       eo_pkg::FRAME_W-1:0] watch_frame,
    input logic [         $clog2(SLOTS)-1:0] watch_slot,
    input logic [         $clog2(BEATS)-1:0] watch_beat,
    input logic [$clog2(eo_pkg::DATA_W)-1:0] watch_bit,
    input logic [         eo_pkg::TAG_W-1:0] watch_tag
);
  import eo_pkg::*;

  localparam int ROW_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + ROW_BITS;
  localparam int CYCLE_POSITION_W = POSITION_W + CYCLE_W;
  localparam int PAYLOAD_W = DATA_W - HEADER_W;
  localparam int BEAT_INDEX_W = $clog2(BEATS);
  localparam int SYNC_CELLS = 6;
  localparam int TAG_LSB = DATA_W - 8 - TAG_W;

  typedef logic [POSITION_W-1:0] position_t;

  // ==========================================================================
  // Reset and reference timer
  // ==========================================================================
  // Reset is held in the first cycle only. The reference timer counts from
  // the end of reset and is never loaded.

  logic                    rst_n = 1'b0;
  logic                    checking = 1'b0;
  logic      [CYCLE_W-1:0] cycle_q = '0;
  position_t               position_q = '0;

  always_ff @(posedge clk) begin
    rst_n    <= 1'b1;
    checking <= rst_n;
    if (rst_n) begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == CYCLE_W'(CYCLES_PER_SLOT - 1)) position_q <= position_q + 1'b1;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  eo_timer_if timer ();

  logic [DATA_W-1:0] rx_data;
  logic              cell_first;
  logic              cell_present;
  logic [TYPE_W-1:0] cell_type;
  logic [DATA_W-1:0] cell_data;

  eo_frame_timer #(
      .SLOTS_PER_FRAME(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_load (1'b0),
      .frame_value('0),
      .timer      (timer)
  );

  eo_rx_port #(
      .BEATS(BEATS),
      .SLOTS(SLOTS)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_data         (rx_data),
      .rx_active       (1'b1),
      .timer_cycle     (timer.cycle),
      .timer_slot      (timer.slot[ROW_BITS-1:0]),
      .timer_frame     (timer.frame),
      .cell_first      (cell_first),
      .cell_present    (cell_present),
      .cell_type       (cell_type),
      .cell_data       (cell_data),
      .header_valid    (),
      .request_valid   (),
      .request_port    (),
      .request_count   (),
      .credit_valid    (),
      .credit_count    (),
      .rx_good         (),
      .rx_crc_error    (),
      .rx_drop         (),
      .delineation_loss(),
      .skew_early      (),
      .skew_late       (),
      .sync            ()
  );

  // ==========================================================================
  // Line card
  // ==========================================================================
  // Every cell is BEATS valid beats in a row. Request, credit and flag fields
  // are zero, the rest of the header and the payload are free.

  logic    [BEAT_INDEX_W-1:0] beat_q;
  logic                       header_beat;
  header_t                    header;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else if (rx_valid) beat_q <= beat_q + 1'b1;
  end

  assign header_beat = rx_valid && beat_q == '0;

  always_comb begin
    header           = '0;
    header.cell_type = rx_type;
    header.tag       = rx_tag;
    header.frame     = rx_frame;
    header.slot      = rx_slot;
    header.crc       = rx_crc;

    if (!rx_valid) rx_data = '0;
    else if (header_beat) rx_data = {header, rx_payload[PAYLOAD_W-1:0]};
    else rx_data = rx_payload;
  end

  // Header check oracle
  // The sby script drives the port's header_good from this flag, which marks
  // exactly the line card's header beats one cycle later. SAT solvers take
  // far too long to show that a free header meets its CRC, so the CRC check
  // itself is left to simulation.
  logic header_sampled_q = 1'b0;

  always_ff @(posedge clk) header_sampled_q <= header_beat;

  // Watched constants
  logic                      held_q = 1'b0;
  logic [       FRAME_W-1:0] held_frame;
  logic [      ROW_BITS-1:0] held_slot;
  logic [  BEAT_INDEX_W-1:0] held_beat;
  logic [$clog2(DATA_W)-1:0] held_bit;
  logic [         TAG_W-1:0] held_tag;

  always_ff @(posedge clk) begin
    held_q     <= 1'b1;
    held_frame <= watch_frame;
    held_slot  <= watch_slot;
    held_beat  <= watch_beat;
    held_bit   <= watch_bit;
    held_tag   <= watch_tag;
  end

  always_comb begin
    if (held_q) begin
      assume (watch_frame == held_frame && watch_slot == held_slot);
      assume (watch_beat == held_beat && watch_bit == held_bit && watch_tag == held_tag);
    end
    assume (watch_tag != '0);
    assume (watch_beat != '0 || watch_bit < PAYLOAD_W);

    // Whole cells only, none during reset
    if (!rst_n) assume (!rx_valid);
    if (beat_q != '0) assume (rx_valid);

    // Only cells stamped for the watched slot carry the watched tag
    if (header_beat && rx_tag == watch_tag) begin
      assume (rx_frame == watch_frame && rx_slot[ROW_BITS-1:0] == watch_slot);
    end
  end

  // ==========================================================================
  // Reference deskew entry of the watched slot
  // ==========================================================================
  // With good headers in whole cells, delineation accepts every cell from the
  // sixth on. The first accepted cell stamped for the watched slot, of a
  // stored type and inside the receive window, is the cell that the deskew
  // entry must hold. Any later copy is a duplicate.

  position_t                        watch_position;
  logic      [CYCLE_POSITION_W-1:0] window_offset;
  logic                             watch_stored;

  logic      [                 2:0] cells_seen_q;
  logic                             stored_q = 1'b0;
  logic      [          TYPE_W-1:0] stored_type_q;
  logic      [           TAG_W-1:0] stored_tag_q;
  logic                             stored_bit_q;
  logic                             capturing_q = 1'b0;

  assign watch_position = {watch_frame, watch_slot};
  assign window_offset = {position_q, cycle_q} - {watch_position, CYCLE_W'(0)};
  assign watch_stored   = header_beat && {rx_frame, rx_slot[ROW_BITS-1:0]} == watch_position &&
      cells_seen_q >= 3'(SYNC_CELLS - 1) && (rx_type == CELL_TDM || rx_type == CELL_BE) &&
      window_offset >= CYCLE_POSITION_W'(RX_WINDOW_OFFSET) &&
      window_offset <= CYCLE_POSITION_W'(RX_WINDOW_OFFSET + SKEW_MAX_CYCLES) && !stored_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells_seen_q <= '0;
      stored_q     <= 1'b0;
      capturing_q  <= 1'b0;
    end else begin
      if (header_beat && cells_seen_q != 3'(SYNC_CELLS)) cells_seen_q <= cells_seen_q + 1'b1;

      if (watch_stored) begin
        stored_q      <= 1'b1;
        stored_type_q <= rx_type;
        stored_tag_q  <= rx_tag;
      end

      if (watch_stored && watch_beat == '0) stored_bit_q <= rx_payload[watch_bit];
      if (capturing_q && beat_q == watch_beat) stored_bit_q <= rx_payload[watch_bit];

      if (watch_stored) capturing_q <= 1'b1;
      else if (beat_q == BEAT_INDEX_W'(BEATS - 1)) capturing_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic check_slot;
  logic check_cycle;
  logic [TAG_W-1:0] cell_tag;

  assign check_slot  = position_q == watch_position + position_t'(CELL_IF_CYCLE / CYCLES_PER_SLOT);
  assign check_cycle = cycle_q == CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT);
  assign cell_tag    = cell_data[TAG_LSB+:TAG_W];

  always_ff @(posedge clk) begin
    if (checking && PAYLOAD) begin
      if (check_slot && cycle_q == CYCLE_W'(CELL_IF_CYCLE % CYCLES_PER_SLOT) + watch_beat &&
          stored_q) begin
        assert (cell_data[watch_bit] == stored_bit_q);
      end
    end

    if (checking && !PAYLOAD) begin
      // Beat 0 of every slot's cell in cycle T + 41
      assert (cell_first == check_cycle);

      // The watched entry holds the stored cell and nothing else
      if (check_slot && check_cycle) begin
        assert (cell_present == stored_q);
        if (stored_q) begin
          assert (cell_type == stored_type_q);
          assert (cell_tag == stored_tag_q);
        end
      end

      // The watched tag is presented in no other slot
      if (cell_first && cell_present && cell_tag == watch_tag) begin
        assert (check_slot && stored_q && stored_tag_q == watch_tag);
      end
    end
  end

endmodule

`endif
