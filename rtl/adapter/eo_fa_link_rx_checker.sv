// ----------------------------------------------------------------------------
// eo_fa_link_rx_checker.sv : link receiver assertions
// ----------------------------------------------------------------------------

module eo_fa_link_rx_checker #(
    parameter  int BEATS          = eo_pkg::BEATS_PER_CELL,
    parameter  int SLOTS          = eo_pkg::SLOTS_PER_FRAME,
    localparam int SLOT_BITS      = $clog2(SLOTS),
    localparam int POSITION_W     = eo_pkg::FRAME_W + SLOT_BITS,
    localparam int ENTRY_W        = $clog2(eo_pkg::DESKEW_CELLS),
    localparam int RAM_ADDR_W     = ENTRY_W + eo_pkg::BEAT_W,
    localparam int BEAT_COUNT_W   = $clog2(BEATS),
    localparam int HEADER_COUNT_W = $clog2(eo_pkg::RX_LOSS_HEADERS)
) (
    input logic clk,
    input logic rst_n,
    input logic rx_en,

    // Timer copies
    input logic [eo_pkg::CYCLE_W-1:0] cycle_q,
    input logic [     POSITION_W-1:0] timer_position,
    input logic [eo_pkg::CYCLE_W-1:0] pin_cycle_q,
    input logic [     POSITION_W-1:0] pin_position_q,

    // Input register and delineation
    input logic                                     rx_valid_q,
    input logic              [eo_pkg::HEADER_W-1:0] header_q,
    input eo_pkg::rx_state_e                        state_q,
    input logic              [    BEAT_COUNT_W-1:0] beat_count_q,
    input logic              [  HEADER_COUNT_W-1:0] good_count_q,
    input logic              [  HEADER_COUNT_W-1:0] bad_count_q,
    input logic                                     cell_accept,
    input logic                                     cell_write,
    input logic                                     gap,
    input logic                                     writing_q,

    // Deskew tags and RAM
    input logic [eo_pkg::DESKEW_CELLS-1:0]                 tag_valid_q,
    input logic [eo_pkg::DESKEW_CELLS-1:0][POSITION_W-1:0] tag_position_q,
    input logic                                            ram_write_q,
    input logic [          RAM_ADDR_W-1:0]                 ram_write_address_q,
    input logic                                            ram_read,
    input logic [          RAM_ADDR_W-1:0]                 ram_read_address,

    // Outputs
    input logic                                         header_valid,
    input logic               [eo_fa_pkg::OFFSET_W-1:0] header_offset,
    input logic                                         sync,
    input logic                                         cell_first,
    input logic                                         cell_present,
    input eo_pkg::cell_type_e                           cell_kind,
    input logic               [     eo_pkg::DATA_W-1:0] cell_data,
    input logic                                         rx_good,
    input logic                                         rx_crc_error,
    input logic                                         rx_drop,
    input logic                                         delineation_loss,
    input logic                                         skew_early,
    input logic                                         skew_late,
    input logic                                         be_rx_header_valid,
    input logic               [   eo_pkg::HEADER_W-1:0] be_rx_header,
    input logic                                         be_rx_beat_valid,
    input logic               [     eo_pkg::BEAT_W-1:0] be_rx_beat,
    input logic               [     eo_pkg::DATA_W-1:0] be_rx_data
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int READ_CYCLE = RX_DESKEW_READ % CYCLES_PER_SLOT;
  localparam int CHECK_CYCLE = RX_DESKEW_TAG % CYCLES_PER_SLOT;
  localparam int CHECK_BEHIND = RX_DESKEW_TAG / CYCLES_PER_SLOT;

  typedef logic [POSITION_W-1:0] position_t;

  // ==========================================================================
  // Reference header decode and offset
  // ==========================================================================
  // Decoded from the byte layout, and the offset from whole-number
  // arithmetic, rather than through the unit's own fields.

  logic      [  TYPE_W-1:0] header_type;
  position_t                header_stamp;
  logic                     header_stored;
  position_t                stamp_difference;
  int                       stamp_offset;
  logic      [OFFSET_W-1:0] offset_saturated;
  logic                     in_window;

  assign header_type = header_q[HEADER_W-1-:TYPE_W];
  assign header_stamp = {header_q[HEADER_W-33-:FRAME_W], header_q[HEADER_W-64+:SLOT_BITS]};
  assign header_stored = header_type == CELL_TDM || header_type == CELL_BE;
  assign stamp_difference = pin_position_q - header_stamp;
  assign stamp_offset = int'($signed(stamp_difference)) * CYCLES_PER_SLOT + int'(pin_cycle_q);
  assign in_window = stamp_offset >= RX_WINDOW_OFFSET &&
      stamp_offset <= RX_WINDOW_OFFSET + SKEW_MAX_CYCLES;

  // Only the type and the stamp are decoded here
  logic unused_header;
  assign unused_header = ^header_q;

  always_comb begin
    if (stamp_offset > 32767) offset_saturated = 16'h7FFF;
    else if (stamp_offset < -32768) offset_saturated = 16'h8000;
    else offset_saturated = OFFSET_W'(stamp_offset);
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                      past_valid_q;
  logic                      past_enable_q;
  logic                      past_accept_q;
  logic                      past_stored_q;
  logic                      past_window_q;
  logic                      past_early_q;
  logic                      past_sync_q;
  logic                      past_check_q;
  logic                      past_present_q;
  cell_type_e                past_kind_q;
  logic                      past_be_valid_q;
  logic       [  BEAT_W-1:0] past_be_beat_q;
  logic       [OFFSET_W-1:0] past_offset_q;
  logic       [  BEAT_W-1:0] read_beat;

  always_ff @(posedge clk) begin
    past_valid_q    <= rst_n;
    past_enable_q   <= rx_en;
    past_accept_q   <= cell_accept;
    past_stored_q   <= header_stored;
    past_window_q   <= in_window;
    past_early_q    <= stamp_offset < RX_WINDOW_OFFSET;
    past_sync_q     <= sync;
    past_check_q    <= cycle_q == CYCLE_W'(CHECK_CYCLE);
    past_present_q  <= cell_present;
    past_kind_q     <= cell_kind;
    past_be_valid_q <= be_rx_beat_valid;
    past_be_beat_q  <= be_rx_beat;
    past_offset_q   <= offset_saturated;
  end

  assign read_beat = BEAT_W'(cycle_q - CYCLE_W'(READ_CYCLE));

  // ==========================================================================
  // Delineation
  // ==========================================================================

  a_state_legal :
  assert property (@(posedge clk) !rst_n || state_q inside {RX_HUNT, RX_PRESYNC, RX_SYNC});

  a_counts_legal :
  assert property (@(posedge clk)
      !rst_n || (int'(beat_count_q) < BEATS && int'(good_count_q) < RX_SYNC_HEADERS &&
      int'(bad_count_q) < RX_LOSS_HEADERS));

  a_sync_level :
  assert property (@(posedge clk) !rst_n || sync == (state_q == RX_SYNC));

  a_disabled_hunt :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || past_enable_q ||
      (state_q == RX_HUNT && tag_valid_q == '0 && !writing_q));

  a_accept_valid :
  assert property (@(posedge clk) !rst_n || !cell_accept || rx_valid_q);

  // ==========================================================================
  // Window, offset and deskew writes
  // ==========================================================================

  a_write_rule :
  assert property (@(posedge clk)
      !rst_n || !cell_write || (cell_accept && header_stored && in_window && rx_en));

  a_window_store :
  assert property (@(posedge clk)
      !rst_n || !cell_accept || !header_stored || !in_window || !rx_en || cell_write ||
      tag_valid_q[header_stamp[ENTRY_W-1:0]]);

  a_offset_report :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !header_valid || header_offset == past_offset_q);

  a_skew_events :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q ||
      (skew_early == (past_accept_q && past_stored_q && !past_window_q && past_early_q) &&
       skew_late == (past_accept_q && past_stored_q && !past_window_q && !past_early_q)));

  for (genvar entry = 0; entry < DESKEW_CELLS; entry++) begin : g_entry
    a_tag_in_own_entry :
    assert property (@(posedge clk)
        !rst_n || !tag_valid_q[entry] || tag_position_q[entry][ENTRY_W-1:0] == ENTRY_W'(entry));
  end

  // ==========================================================================
  // Deskew reads and cell output
  // ==========================================================================

  a_read_schedule :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q ||
      (ram_read == (int'(read_beat) < BEATS) &&
       (!ram_read || ram_read_address[BEAT_W-1:0] == read_beat)));

  a_no_read_write_collision :
  assert property (@(posedge clk)
      !rst_n || !(ram_write_q && ram_read && ram_write_address_q == ram_read_address));

  a_first_after_check :
  assert property (@(posedge clk) !rst_n || !past_valid_q || cell_first == past_check_q);

  a_present_held :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || cell_first ||
      (cell_present == past_present_q && cell_kind == past_kind_q));

  a_kind_legal :
  assert property (@(posedge clk)
      !rst_n || (cell_present ? cell_kind inside {CELL_TDM, CELL_BE} : cell_kind == CELL_IDLE));

  a_data_zero :
  assert property (@(posedge clk) !rst_n || cell_present || cell_data == '0);

  a_check_position :
  assert property (@(posedge clk)
      !rst_n || cycle_q != CYCLE_W'(CHECK_CYCLE) ||
      ram_read_address[RAM_ADDR_W-1-:ENTRY_W] ==
      ENTRY_W'(timer_position - position_t'(CHECK_BEHIND)) || !ram_read);

  // ==========================================================================
  // Events and best-effort pins
  // ==========================================================================

  a_good_event :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q ||
      (rx_good == past_accept_q && header_valid == rx_good && be_rx_header_valid == rx_good));

  a_one_event_per_header :
  assert property (@(posedge clk)
      !rst_n || (!(rx_good && rx_crc_error) && !(skew_early && skew_late) &&
      !(rx_drop && (skew_early || skew_late))));

  a_loss_leaves_sync :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !delineation_loss || (rx_crc_error && !sync && past_sync_q));

  a_gap_while_writing :
  assert property (@(posedge clk) !rst_n || !gap || writing_q);

  a_be_header_zero :
  assert property (@(posedge clk) !rst_n || be_rx_header_valid || be_rx_header == '0);

  a_be_beat_zero :
  assert property (@(posedge clk)
      !rst_n || be_rx_beat_valid || (be_rx_beat == '0 && be_rx_data == '0));

  a_be_beat_range :
  assert property (@(posedge clk) !rst_n || !be_rx_beat_valid || int'(be_rx_beat) < BEATS);

  a_be_beats_consecutive :
  assert property (@(posedge clk)
      !rst_n || !past_valid_q || !be_rx_beat_valid || be_rx_beat == '0 ||
      (past_be_valid_q && be_rx_beat == past_be_beat_q + 1'b1));

  a_be_first_with_header :
  assert property (@(posedge clk)
      !rst_n || !be_rx_beat_valid || be_rx_beat != '0 || be_rx_header_valid);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_sync :
  cover property (@(posedge clk) rst_n && past_valid_q && sync && !past_sync_q);
  c_write_first :
  cover property (@(posedge clk) rst_n && cell_write && stamp_offset == RX_WINDOW_OFFSET);
  c_write_last :
  cover property (@(posedge clk)
      rst_n && cell_write && stamp_offset == RX_WINDOW_OFFSET + SKEW_MAX_CYCLES);
  c_late :
  cover property (@(posedge clk) rst_n && skew_late);
  c_early :
  cover property (@(posedge clk) rst_n && skew_early);
  c_gap :
  cover property (@(posedge clk) rst_n && gap);
  c_present :
  cover property (@(posedge clk) rst_n && cell_first && cell_present);
  c_saturated :
  cover property (@(posedge clk) rst_n && header_valid && header_offset == 16'h8000);

endmodule

`ifndef SYNTHESIS
bind eo_fa_link_rx eo_fa_link_rx_checker #(
    .BEATS(BEATS),
    .SLOTS(SLOTS)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_en              (rx_en),
    .cycle_q            (cycle_q),
    .timer_position     (timer_position),
    .pin_cycle_q        (pin_cycle_q),
    .pin_position_q     (pin_position_q),
    .rx_valid_q         (rx_valid_q),
    .header_q           (rx_data_q[eo_pkg::DATA_W-1-:eo_pkg::HEADER_W]),
    .state_q            (state_q),
    .beat_count_q       (beat_count_q),
    .good_count_q       (good_count_q),
    .bad_count_q        (bad_count_q),
    .cell_accept        (cell_accept),
    .cell_write         (cell_write),
    .gap                (gap),
    .writing_q          (writing_q),
    .tag_valid_q        (tag_valid_q),
    .tag_position_q     (tag_position_q),
    .ram_write_q        (ram_write_q),
    .ram_write_address_q(ram_write_address_q),
    .ram_read           (ram_read),
    .ram_read_address   (ram_read_address),
    .header_valid       (header_valid),
    .header_offset      (header_offset),
    .sync               (sync),
    .cell_first         (cell_first),
    .cell_present       (cell_present),
    .cell_kind          (cell_kind),
    .cell_data          (cell_data),
    .rx_good            (rx_good),
    .rx_crc_error       (rx_crc_error),
    .rx_drop            (rx_drop),
    .delineation_loss   (delineation_loss),
    .skew_early         (skew_early),
    .skew_late          (skew_late),
    .be_rx_header_valid (be_rx_header_valid),
    .be_rx_header       (be_rx_header),
    .be_rx_beat_valid   (be_rx_beat_valid),
    .be_rx_beat         (be_rx_beat),
    .be_rx_data         (be_rx_data)
);
`endif
