// ----------------------------------------------------------------------------
// eo_rx_port_checker.sv : receive port assertions
// ----------------------------------------------------------------------------

module eo_rx_port_checker #(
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

    // Inputs of the port
    input logic                       rx_active,
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [      SLOT_BITS-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,

    // Input register and delineation
    input logic                                     rx_valid_q,
    input logic              [eo_pkg::HEADER_W-1:0] header_q,
    input eo_pkg::rx_state_e                        state_q,
    input logic              [    BEAT_COUNT_W-1:0] beat_count_q,
    input logic              [  HEADER_COUNT_W-1:0] good_count_q,
    input logic              [  HEADER_COUNT_W-1:0] bad_count_q,
    input logic                                     cell_accept,
    input logic                                     cell_write,

    // Deskew tags and RAM
    input logic [eo_pkg::DESKEW_CELLS-1:0]                     tag_valid_q,
    input logic [eo_pkg::DESKEW_CELLS-1:0][    POSITION_W-1:0] tag_position_q,
    input logic [eo_pkg::DESKEW_CELLS-1:0][eo_pkg::TYPE_W-1:0] tag_type_q,
    input logic                                                ram_write,
    input logic [          RAM_ADDR_W-1:0]                     ram_write_address,
    input logic                                                ram_write_q,
    input logic [          RAM_ADDR_W-1:0]                     ram_write_address_q,
    input logic                                                ram_read,
    input logic [          RAM_ADDR_W-1:0]                     ram_read_address,

    // Outputs of the port
    input logic                      cell_first,
    input logic                      cell_present,
    input logic [eo_pkg::TYPE_W-1:0] cell_type,
    input logic                      header_valid,
    input logic                      rx_good,
    input logic                      rx_crc_error,
    input logic                      rx_drop,
    input logic                      delineation_loss,
    input logic                      skew_early,
    input logic                      skew_late,
    input logic                      sync
);
  import eo_pkg::*;

  localparam int CYCLE_POSITION_W = POSITION_W + CYCLE_W;
  localparam int FIRST_CYCLE = CELL_IF_CYCLE % CYCLES_PER_SLOT;

  // ==========================================================================
  // Reference header decode
  // ==========================================================================
  // Decoded here from the byte layout rather than through header_t, so a
  // field placement error in the port shows up as a mismatch.

  logic [    TYPE_W-1:0] header_type;
  logic [POSITION_W-1:0] header_stamp;
  logic [   ENTRY_W-1:0] header_entry;
  logic                  header_good;
  logic                  header_stored;

  assign header_type   = header_q[HEADER_W-1-:TYPE_W];
  assign header_stamp  = {header_q[HEADER_W-33-:FRAME_W], header_q[HEADER_W-64+:SLOT_BITS]};
  assign header_entry  = header_stamp[ENTRY_W-1:0];
  assign header_good   = crc16_header(header_q) == header_q[CRC_W-1:0];
  assign header_stored = header_type == CELL_TDM || header_type == CELL_BE;

  // ==========================================================================
  // Reference window
  // ==========================================================================

  logic [POSITION_W-1:0] timer_position;
  logic [POSITION_W-1:0] stamp_difference;
  int                    stamp_slots;
  int                    stamp_offset;
  logic                  in_window;

  assign timer_position = {timer_frame, timer_slot};
  assign stamp_difference = timer_position - header_stamp;
  assign stamp_slots = int'($signed(stamp_difference));
  assign stamp_offset = stamp_slots * CYCLES_PER_SLOT + int'(timer_cycle) - RX_WINDOW_OFFSET - 1;
  assign in_window = stamp_offset >= 0 && stamp_offset <= SKEW_MAX_CYCLES;

  // ==========================================================================
  // Reference delineation
  // ==========================================================================
  // Counts the valid beats left before the next header, the reverse of the
  // port's own beat count.

  rx_state_e                      model_state_q;
  logic      [  BEAT_COUNT_W-1:0] model_left_q;
  logic      [HEADER_COUNT_W-1:0] model_good_q;
  logic      [HEADER_COUNT_W-1:0] model_bad_q;
  logic                           expected_header;
  logic                           accept;
  logic                           crc_error;
  logic                           loss;
  logic                           duplicate;
  logic                           storable;
  logic                           store;
  logic                           header_drop;

  // rx_valid_q already holds rx_active of the pin cycle
  assign expected_header = rx_valid_q && (model_state_q == RX_HUNT || model_left_q == '0);
  assign accept = expected_header && header_good && (model_state_q == RX_SYNC ||
      (model_state_q == RX_PRESYNC && int'(model_good_q) == RX_SYNC_HEADERS - 1));
  assign crc_error = expected_header && !header_good && model_state_q == RX_SYNC;
  assign loss = crc_error && int'(model_bad_q) == RX_LOSS_HEADERS - 1;

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_active) begin
      model_state_q <= RX_HUNT;
      model_left_q  <= '0;
      model_good_q  <= '0;
      model_bad_q   <= '0;
    end else if (rx_valid_q && model_state_q == RX_HUNT) begin
      if (header_good) begin
        model_state_q <= RX_PRESYNC;
        model_left_q  <= BEAT_COUNT_W'(BEATS - 1);
        model_good_q  <= HEADER_COUNT_W'(1);
      end
    end else if (rx_valid_q && model_left_q != '0) begin
      model_left_q <= model_left_q - 1'b1;
    end else if (rx_valid_q) begin
      model_left_q <= BEAT_COUNT_W'(BEATS - 1);
      if (model_state_q == RX_PRESYNC) begin
        if (!header_good) model_state_q <= RX_HUNT;
        else if (accept) model_state_q <= RX_SYNC;
        else model_good_q <= model_good_q + 1'b1;
        model_bad_q <= '0;
      end else begin
        if (header_good) model_bad_q <= '0;
        else if (loss) model_state_q <= RX_HUNT;
        else model_bad_q <= model_bad_q + 1'b1;
      end
    end
  end

  always_comb begin
    duplicate = 1'b0;
    for (int entry = 0; entry < DESKEW_CELLS; entry++) begin
      if (tag_valid_q[entry] && tag_position_q[entry] == header_stamp) duplicate = 1'b1;
    end
  end

  // A cell checked in the first cycle of a port reset is not stored and not
  // counted as dropped
  assign storable    = accept && header_stored && in_window && !duplicate;
  assign store       = storable && rx_active;
  assign header_drop = accept && header_type != CELL_IDLE && !storable;

  // ==========================================================================
  // Reference cell tracking
  // ==========================================================================

  logic                  past_valid_q;
  logic                  cell_open_q;
  logic [    BEAT_W-1:0] cell_beats_q;
  logic [POSITION_W-1:0] cell_stamp_q;
  logic                  gap;
  logic                  drop_seen_q;

  // cell_open_q holds rx_active of the pin cycle, as rx_valid_q does
  assign gap = cell_open_q && !rx_valid_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_active) begin
      cell_open_q  <= 1'b0;
      cell_beats_q <= '0;
      cell_stamp_q <= '0;
    end else if (store) begin
      cell_open_q  <= 1'b1;
      cell_beats_q <= BEAT_W'(1);
      cell_stamp_q <= header_stamp;
    end else if (cell_open_q) begin
      if (gap || int'(cell_beats_q) == BEATS - 1) cell_open_q <= 1'b0;
      cell_beats_q <= cell_beats_q + 1'b1;
    end
  end

  // Drops since the last good header
  always_ff @(posedge clk) begin
    if (!rst_n) drop_seen_q <= 1'b0;
    else if (rx_good) drop_seen_q <= rx_drop;
    else if (rx_drop) drop_seen_q <= 1'b1;
  end

  // ==========================================================================
  // Reference read schedule
  // ==========================================================================
  // Beat j of slot t is read in cycle 8t + 39 + j and its tag is checked in
  // cycle 8t + 40. Both are found by subtracting a constant from the cycle
  // count.

  // verilator lint_off UNUSEDSIGNAL
  logic [CYCLE_POSITION_W-1:0] read_cycles;  // only the beat and entry bits address the RAM
  // verilator lint_on UNUSEDSIGNAL
  logic [CYCLE_POSITION_W-1:0] check_cycles;
  logic [          BEAT_W-1:0] read_beat;
  logic [      POSITION_W-1:0] check_stamp;
  logic                        check_now;
  logic                        check_hit;
  logic [          TYPE_W-1:0] check_type;

  assign read_cycles  = {timer_position, timer_cycle} - CYCLE_POSITION_W'(DESKEW_READ_CYCLE);
  assign check_cycles = {timer_position, timer_cycle} - CYCLE_POSITION_W'(DESKEW_READ_CYCLE + 1);
  assign read_beat    = read_cycles[BEAT_W-1:0];
  assign check_stamp  = check_cycles[CYCLE_POSITION_W-1:CYCLE_W];
  assign check_now    = check_cycles[CYCLE_W-1:0] == '0;

  always_comb begin
    check_hit  = 1'b0;
    check_type = CELL_IDLE;
    for (int entry = 0; entry < DESKEW_CELLS; entry++) begin
      if (tag_valid_q[entry] && tag_position_q[entry] == check_stamp) begin
        check_hit  = rx_active;
        check_type = tag_type_q[entry];
      end
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                                    past_active_q;
  logic                                    past_active2_q;
  logic                                    past_sync_q;
  logic                                    past_accept_q;
  logic                                    past_crc_error_q;
  logic                                    past_loss_q;
  logic                                    past_drop_q;
  logic                                    past_early_q;
  logic                                    past_late_q;
  logic                                    past_store_q;
  logic [     ENTRY_W-1:0]                 past_entry_q;
  logic [  POSITION_W-1:0]                 past_stamp_q;
  logic [      TYPE_W-1:0]                 past_type_q;
  logic                                    past_gap_q;
  logic [     ENTRY_W-1:0]                 past_gap_entry_q;
  logic                                    past_ram_write_q;
  logic [  RAM_ADDR_W-1:0]                 past_ram_address_q;
  logic                                    past_check_now_q;
  logic [     ENTRY_W-1:0]                 past_check_entry_q;
  logic                                    past_check_hit_q;
  logic [      TYPE_W-1:0]                 past_check_type_q;
  logic                                    past_present_q;
  logic [      TYPE_W-1:0]                 past_cell_type_q;
  logic [DESKEW_CELLS-1:0]                 past_valid_tags_q;
  logic [DESKEW_CELLS-1:0][POSITION_W-1:0] past_positions_q;
  logic [DESKEW_CELLS-1:0][    TYPE_W-1:0] past_types_q;

  always_ff @(posedge clk) begin
    past_active_q      <= rx_active;
    past_active2_q     <= past_active_q;
    past_sync_q        <= sync;
    past_accept_q      <= accept;
    past_crc_error_q   <= crc_error;
    past_loss_q        <= loss;
    past_drop_q        <= header_drop || gap;
    past_early_q       <= accept && header_stored && stamp_offset < 0;
    past_late_q        <= accept && header_stored && stamp_offset > SKEW_MAX_CYCLES;
    past_store_q       <= store;
    past_entry_q       <= header_entry;
    past_stamp_q       <= header_stamp;
    past_type_q        <= header_type;
    past_gap_q         <= gap;
    past_gap_entry_q   <= cell_stamp_q[ENTRY_W-1:0];
    past_ram_write_q   <= ram_write;
    past_ram_address_q <= ram_write_address;
    past_check_now_q   <= check_now;
    past_check_entry_q <= check_stamp[ENTRY_W-1:0];
    past_check_hit_q   <= check_hit;
    past_check_type_q  <= check_type;
    past_present_q     <= cell_present;
    past_cell_type_q   <= cell_type;
    past_valid_tags_q  <= tag_valid_q;
    past_positions_q   <= tag_position_q;
    past_types_q       <= tag_type_q;
  end

  // ==========================================================================
  // Delineation state
  // ==========================================================================

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {RX_HUNT, RX_PRESYNC, RX_SYNC});

  a_counts_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(beat_count_q) < BEATS && int'(good_count_q) < RX_SYNC_HEADERS &&
      int'(bad_count_q) < RX_LOSS_HEADERS);

  a_accept_matches :
  assert property (@(posedge clk) disable iff (!rst_n) cell_accept == accept);

  a_state_matches :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == model_state_q);

  a_sync_level :
  assert property (@(posedge clk) disable iff (!rst_n) sync == (state_q == RX_SYNC));

  a_sync_rise_accepts :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && sync && !past_sync_q |-> rx_good);

  a_inactive_hunt :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !past_active_q |-> state_q == RX_HUNT && tag_valid_q == '0);

  // ==========================================================================
  // Deskew tags
  // ==========================================================================

  a_write_matches :
  assert property (@(posedge clk) disable iff (!rst_n) cell_write == store);

  for (genvar entry = 0; entry < DESKEW_CELLS; entry++) begin : g_entry
    logic tag_written;
    logic stored_here;

    assign tag_written = tag_valid_q[entry] && (!past_valid_tags_q[entry] ||
        tag_position_q[entry] != past_positions_q[entry] ||
        tag_type_q[entry] != past_types_q[entry]);
    assign stored_here = past_store_q && past_entry_q == ENTRY_W'(entry);

    a_tag_written_by_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && tag_written |->
        stored_here && tag_position_q[entry] == past_stamp_q &&
        tag_type_q[entry] == past_type_q);

    a_store_writes_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && stored_here |->
        tag_valid_q[entry] && tag_position_q[entry] == past_stamp_q);

    a_tag_cleared_by_gap_or_check :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && past_valid_tags_q[entry] && !tag_valid_q[entry] |->
        !past_active_q || (past_gap_q && past_gap_entry_q == ENTRY_W'(entry)) ||
        (past_check_now_q && past_check_entry_q == ENTRY_W'(entry)));

    a_check_consumes_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && past_check_now_q && past_check_entry_q == ENTRY_W'(entry) &&
        !stored_here |-> !tag_valid_q[entry]);

    a_gap_clears_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && past_gap_q && past_gap_entry_q == ENTRY_W'(entry) |->
        !tag_valid_q[entry]);

    a_tag_in_own_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_valid_q[entry] |->
        tag_position_q[entry][ENTRY_W-1:0] == ENTRY_W'(entry) &&
        tag_type_q[entry] inside {CELL_TDM, CELL_BE});
  end

  // ==========================================================================
  // Deskew RAM
  // ==========================================================================

  a_header_beat_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      store |-> ram_write && ram_write_address == {header_entry, BEAT_W'(0)});

  a_beat_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write && !store |->
      cell_open_q && rx_valid_q &&
      tag_valid_q[ram_write_address[RAM_ADDR_W-1-:ENTRY_W]] &&
      tag_position_q[ram_write_address[RAM_ADDR_W-1-:ENTRY_W]] == cell_stamp_q &&
      ram_write_address == {cell_stamp_q[ENTRY_W-1:0], cell_beats_q});

  a_beat_write_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && ram_write && !store |->
      past_ram_write_q && ram_write_address == past_ram_address_q + 1'b1);

  a_no_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_active |-> !ram_write);

  a_read_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read == (int'(read_beat) < BEATS) &&
      (!ram_read || ram_read_address == {read_cycles[CYCLE_W+:ENTRY_W], read_beat}));

  a_no_read_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write_q && ram_read && ram_write_address_q == ram_read_address));

  // ==========================================================================
  // Cell output
  // ==========================================================================

  a_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_first == (int'(timer_cycle) == FIRST_CYCLE));

  a_present_from_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && past_check_now_q |->
      cell_present == past_check_hit_q && (!cell_present || cell_type == past_check_type_q));

  a_present_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !cell_first |->
      cell_present == past_present_q && cell_type == past_cell_type_q);

  // ==========================================================================
  // Events
  // ==========================================================================

  a_good_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> rx_good == past_accept_q && header_valid == rx_good);

  a_crc_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> rx_crc_error == past_crc_error_q);

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> rx_drop == past_drop_q);

  a_skew_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> skew_early == past_early_q && skew_late == past_late_q);

  a_one_event_per_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rx_good && rx_crc_error) && !(rx_drop && rx_crc_error) && !(skew_early && skew_late));

  a_one_drop_per_cell :
  assert property (@(posedge clk) disable iff (!rst_n) rx_drop && !rx_good |-> !drop_seen_q);

  a_skew_is_drop :
  assert property (@(posedge clk) disable iff (!rst_n) skew_early || skew_late |-> rx_drop);

  a_loss_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> delineation_loss == past_loss_q);

  a_loss_leaves_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && delineation_loss |-> rx_crc_error && !sync && past_sync_q);

  // A beat presented in the last active cycle is checked in the first
  // inactive one, so events stop one cycle later
  a_no_event_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !past_active_q && !past_active2_q |->
      !(rx_good || rx_crc_error || rx_drop || delineation_loss || skew_early || skew_late ||
        header_valid));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_sync :
  cover property (@(posedge clk) disable iff (!rst_n) sync && !past_sync_q);
  c_offset_first :
  cover property (@(posedge clk) disable iff (!rst_n) store && stamp_offset == 0);
  c_offset_last :
  cover property (@(posedge clk) disable iff (!rst_n) store && stamp_offset == SKEW_MAX_CYCLES);
  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) skew_late);
  c_early :
  cover property (@(posedge clk) disable iff (!rst_n) skew_early);
  c_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap);
  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) accept && duplicate);
  c_loss :
  cover property (@(posedge clk) disable iff (!rst_n) delineation_loss);
  c_present :
  cover property (@(posedge clk) disable iff (!rst_n) cell_first && cell_present);

endmodule

`ifndef SYNTHESIS
bind eo_rx_port eo_rx_port_checker #(
    .BEATS(BEATS),
    .SLOTS(SLOTS)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_active          (rx_active),
    .timer_cycle        (timer_cycle),
    .timer_slot         (timer_slot),
    .timer_frame        (timer_frame),
    .rx_valid_q         (rx_valid_q),
    .header_q           (rx_data_q[eo_pkg::DATA_W-1-:eo_pkg::HEADER_W]),
    .state_q            (state_q),
    .beat_count_q       (beat_count_q),
    .good_count_q       (good_count_q),
    .bad_count_q        (bad_count_q),
    .cell_accept        (cell_accept),
    .cell_write         (cell_write),
    .tag_valid_q        (tag_valid_q),
    .tag_position_q     (tag_position_q),
    .tag_type_q         (tag_type_q),
    .ram_write          (ram_write),
    .ram_write_address  (ram_write_address),
    .ram_write_q        (ram_write_q),
    .ram_write_address_q(ram_write_address_q),
    .ram_read           (ram_read),
    .ram_read_address   (ram_read_address),
    .cell_first         (cell_first),
    .cell_present       (cell_present),
    .cell_type          (cell_type),
    .header_valid       (header_valid),
    .rx_good            (rx_good),
    .rx_crc_error       (rx_crc_error),
    .rx_drop            (rx_drop),
    .delineation_loss   (delineation_loss),
    .skew_early         (skew_early),
    .skew_late          (skew_late),
    .sync               (sync)
);
`endif
