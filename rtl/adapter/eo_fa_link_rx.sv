// ----------------------------------------------------------------------------
// eo_fa_link_rx.sv : fabric link delineation, header checks and deskew
// ----------------------------------------------------------------------------

module eo_fa_link_rx #(
    parameter int BEATS = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS = eo_pkg::SLOTS_PER_FRAME
) (
    input logic clk,
    input logic rst_n,

    // Plane enable and local timer
    input logic               rx_en,
          eo_fa_timer_if.sink timer,

    // Fabric receive pins
    input logic                      fab_rx_valid,
    input logic [eo_pkg::DATA_W-1:0] fab_rx_data,

    // Good headers
    output logic                           header_valid,
    output logic [    eo_pkg::FRAME_W-1:0] header_frame,
    output logic [     eo_pkg::SLOT_W-1:0] header_slot,
    output logic [eo_fa_pkg::OFFSET_W-1:0] header_offset,
    output logic                           sync,

    // Deskewed cell
    output logic                                    cell_first,
    output logic                                    cell_present,
    output eo_pkg::cell_type_e                      cell_kind,
    output logic               [eo_pkg::DATA_W-1:0] cell_data,

    // Events
    output logic rx_good,
    output logic rx_crc_error,
    output logic rx_drop,
    output logic delineation_loss,
    output logic skew_early,
    output logic skew_late,

    // Best-effort receive pins
    output logic                        be_rx_header_valid,
    output logic [eo_pkg::HEADER_W-1:0] be_rx_header,
    output logic                        be_rx_beat_valid,
    output logic [  eo_pkg::BEAT_W-1:0] be_rx_beat,
    output logic [  eo_pkg::DATA_W-1:0] be_rx_data
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + SLOT_BITS;
  localparam int WIDE_OFFSET_W = POSITION_W + CYCLE_W;
  localparam int ENTRY_W = $clog2(DESKEW_CELLS);
  localparam int RAM_DEPTH = DESKEW_CELLS * BEATS_PER_CELL;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BEAT_COUNT_W = $clog2(BEATS);
  localparam int LAST_BEAT = BEATS - 1;
  localparam int HEADER_COUNT_W = $clog2(RX_LOSS_HEADERS);

  // Receive window in slots: offsets 7 to 31 are the last cycle of the
  // stamped slot and the three whole slots after it
  localparam int WINDOW_END = RX_WINDOW_OFFSET + SKEW_MAX_CYCLES + 1;
  localparam int WINDOW_SLOTS = WINDOW_END / CYCLES_PER_SLOT;

  // Deskew read of beat 0 and tag check, as cycle in slot and slots behind
  localparam int READ_CYCLE = RX_DESKEW_READ % CYCLES_PER_SLOT;
  localparam int CHECK_CYCLE = RX_DESKEW_TAG % CYCLES_PER_SLOT;
  localparam int CHECK_BEHIND = RX_DESKEW_TAG / CYCLES_PER_SLOT;

  typedef logic [POSITION_W-1:0] position_t;

  if (BEATS < 2 || BEATS > BEATS_PER_CELL || SLOTS < DESKEW_CELLS ||
      SLOTS != 2 ** SLOT_BITS) begin : g_bad_size
    $error("eo_fa_link_rx: BEATS or SLOTS out of range");
  end

  if (RX_WINDOW_OFFSET != CYCLES_PER_SLOT - 1 ||
      WINDOW_END % CYCLES_PER_SLOT != 0) begin : g_bad_window
    $error("eo_fa_link_rx: the receive window must end on slot boundaries");
  end

  // ==========================================================================
  // Timer copies
  // ==========================================================================
  // The copy loads the timer's next state, so it equals the timer in every
  // cycle, loads included. The pin copies hold the timer of the cycle in
  // which the beat under check was at the pins.

  logic      [     CYCLE_W-1:0] cycle_q;
  logic      [   SLOT_BITS-1:0] slot_q;
  logic      [     FRAME_W-1:0] frame_q;
  position_t                    timer_position;
  logic      [     CYCLE_W-1:0] pin_cycle_q;
  position_t                    pin_position_q;
  position_t [WINDOW_SLOTS-1:1] pin_behind_q;

  (* keep *)
  always_ff @(posedge clk) begin
    cycle_q <= timer.next_cycle;
    slot_q  <= timer.next_slot[SLOT_BITS-1:0];
    frame_q <= timer.next_frame;
  end

  assign timer_position = {frame_q, slot_q};

  always_ff @(posedge clk) begin
    pin_cycle_q    <= cycle_q;
    pin_position_q <= timer_position;
    for (int behind = 1; behind < WINDOW_SLOTS; behind++) begin
      pin_behind_q[behind] <= timer_position - position_t'(behind);
    end
  end

  // The unit reads only its copies, and slot bits above the frame length
  // stay zero in the proof build
  logic unused_timer;
  assign unused_timer = ^{
    timer.cycle,
    timer.slot,
    timer.frame,
    timer.next_slot,
    timer.local_time,
    timer.load,
    timer.tx_cycle,
    timer.tx_slot,
    timer.tx_frame,
    timer.tx_next_cycle,
    timer.tx_next_slot,
    timer.tx_next_frame,
    timer.tx_load,
    timer.locked,
    timer.mismatches,
    timer.lock_loss
  };

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic              rx_valid_q;
  logic [DATA_W-1:0] rx_data_q;

  // Valid is taken with RX_EN of the pin cycle, so a beat at the pins in the
  // last enabled cycle is still checked
  always_ff @(posedge clk) begin
    if (!rst_n) rx_valid_q <= 1'b0;
    else rx_valid_q <= fab_rx_valid && rx_en;
  end

  always_ff @(posedge clk) begin
    if (fab_rx_valid) rx_data_q <= fab_rx_data;
  end

  // ==========================================================================
  // Header fields and CRC
  // ==========================================================================

  header_t                 header;
  logic                    header_good;
  position_t               stamp_position;
  logic      [ENTRY_W-1:0] stamp_entry;
  logic                    type_be;
  logic                    type_stored;
  logic                    type_idle;

  assign header         = header_t'(rx_data_q[DATA_W-1-:HEADER_W]);
  assign header_good    = crc16_parallel(rx_data_q[DATA_W-1-:CRC_DATA_W]) == header.crc;
  assign stamp_position = {header.frame, header.slot[SLOT_BITS-1:0]};
  assign stamp_entry    = header.slot[ENTRY_W-1:0];
  assign type_be        = header.cell_type == CELL_BE;
  assign type_stored    = header.cell_type == CELL_TDM || type_be;
  assign type_idle      = header.cell_type == CELL_IDLE;

  // The best-effort port takes the other fields from the input register
  logic unused_header;
  assign unused_header = ^{
    header.flags, header.tag, header.slot, header.port, header.count, header.credit, header.lead
  };

  // ==========================================================================
  // Arrival offset and receive window
  // ==========================================================================
  // The offset is the slot distance with the pin cycle appended as low bits,
  // saturated to 16 bits. The window is decided by equality with the pin
  // positions, which keeps the carry chain of the distance off the tag write.

  position_t                     stamp_distance;
  logic      [WIDE_OFFSET_W-1:0] offset_wide;
  logic                          offset_negative;
  logic                          offset_fits;
  logic      [     OFFSET_W-1:0] offset;
  logic                          stamp_here;
  logic      [ WINDOW_SLOTS-1:1] stamp_behind;
  logic                          window_ok;
  logic                          window_early;
  logic                          window_late;

  assign stamp_distance = pin_position_q - stamp_position;
  assign offset_wide = {stamp_distance, pin_cycle_q};
  assign offset_negative = offset_wide[WIDE_OFFSET_W-1];
  assign offset_fits     = offset_wide[WIDE_OFFSET_W-1:OFFSET_W-1] == '0 ||
      offset_wide[WIDE_OFFSET_W-1:OFFSET_W-1] == '1;

  always_comb begin
    if (offset_fits) offset = offset_wide[OFFSET_W-1:0];
    else offset = {offset_negative, {(OFFSET_W - 1) {!offset_negative}}};
  end

  assign stamp_here = stamp_position == pin_position_q;
  for (genvar behind = 1; behind < WINDOW_SLOTS; behind++) begin : g_behind
    assign stamp_behind[behind] = stamp_position == pin_behind_q[behind];
  end

  assign window_ok    = |stamp_behind || (stamp_here && pin_cycle_q == CYCLE_W'(RX_WINDOW_OFFSET));
  assign window_early = !window_ok && (offset_negative || stamp_here);
  assign window_late  = !window_ok && !window_early;

  // ==========================================================================
  // Delineation
  // ==========================================================================

  rx_state_e                      state_q;
  logic      [  BEAT_COUNT_W-1:0] beat_count_q;
  logic      [HEADER_COUNT_W-1:0] good_count_q;
  logic      [HEADER_COUNT_W-1:0] bad_count_q;
  logic                           header_beat;
  logic                           header_sync;
  logic                           cell_accept;
  logic                           crc_error;
  logic                           loss;

  assign header_beat = rx_valid_q && (state_q == RX_HUNT || beat_count_q == '0);
  assign header_sync = state_q == RX_SYNC ||
      (state_q == RX_PRESYNC && good_count_q == HEADER_COUNT_W'(RX_SYNC_HEADERS - 1));
  assign cell_accept = header_beat && header_good && header_sync;
  assign crc_error = header_beat && !header_good && state_q == RX_SYNC;
  assign loss = crc_error && bad_count_q == HEADER_COUNT_W'(RX_LOSS_HEADERS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_en) begin
      state_q      <= RX_HUNT;
      beat_count_q <= '0;
      good_count_q <= '0;
      bad_count_q  <= '0;
    end else if (rx_valid_q) begin
      if (state_q == RX_HUNT) beat_count_q <= BEAT_COUNT_W'(header_good);
      else if (beat_count_q == BEAT_COUNT_W'(LAST_BEAT)) beat_count_q <= '0;
      else beat_count_q <= beat_count_q + 1'b1;

      unique case (state_q)
        RX_HUNT: begin
          if (header_good) begin
            state_q      <= RX_PRESYNC;
            good_count_q <= HEADER_COUNT_W'(1);
          end
        end
        RX_PRESYNC: begin
          if (header_beat && !header_good) begin
            state_q <= RX_HUNT;
          end else if (header_beat && header_sync) begin
            state_q     <= RX_SYNC;
            bad_count_q <= '0;
          end else if (header_beat) begin
            good_count_q <= good_count_q + 1'b1;
          end
        end
        RX_SYNC: begin
          if (header_beat && header_good) bad_count_q <= '0;
          else if (loss) state_q <= RX_HUNT;
          else if (crc_error) bad_count_q <= bad_count_q + 1'b1;
        end
        default: state_q <= RX_HUNT;
      endcase
    end
  end

  assign sync = state_q == RX_SYNC;

  // ==========================================================================
  // Cell checks
  // ==========================================================================

  logic                                    tag_match;
  logic                                    cell_candidate;
  logic                                    cell_store;
  logic                                    cell_write;
  logic                                    type_drop;
  logic                                    duplicate_drop;

  logic [DESKEW_CELLS-1:0]                 tag_valid_q;
  logic [DESKEW_CELLS-1:0][POSITION_W-1:0] tag_position_q;
  logic [DESKEW_CELLS-1:0]                 tag_be_q;

  assign tag_match      = tag_valid_q[stamp_entry] && tag_position_q[stamp_entry] == stamp_position;
  assign cell_candidate = cell_accept && type_stored && window_ok;
  assign cell_store     = cell_candidate && !tag_match;
  assign cell_write     = cell_store && rx_en;
  assign type_drop      = cell_accept && !type_idle && !type_stored;
  assign duplicate_drop = cell_candidate && tag_match;

  // ==========================================================================
  // Beat writes and gap detection
  // ==========================================================================

  logic               writing_q;
  logic [ BEAT_W-1:0] write_beat_q;
  logic [ENTRY_W-1:0] write_entry_q;
  logic               beat_write;
  logic               gap;

  // RX_EN is left out of the gap, so a disable that takes effect in the
  // check cycle still counts it. writing_q already holds RX_EN of the pin
  // cycle, because it is cleared while the plane is disabled.
  assign beat_write = writing_q && rx_valid_q && rx_en;
  assign gap        = writing_q && !rx_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_en) begin
      writing_q     <= 1'b0;
      write_beat_q  <= '0;
      write_entry_q <= '0;
    end else if (cell_write) begin
      writing_q     <= 1'b1;
      write_beat_q  <= BEAT_W'(1);
      write_entry_q <= stamp_entry;
    end else if (writing_q) begin
      if (gap || write_beat_q == BEAT_W'(LAST_BEAT)) writing_q <= 1'b0;
      write_beat_q <= write_beat_q + 1'b1;
    end
  end

  // ==========================================================================
  // Deskew tags
  // ==========================================================================
  // The tag check consumes the tag, because the same stamp comes round again
  // after 2^16 frames and a tag left valid would deliver its old cell again.

  position_t               check_position;
  logic      [ENTRY_W-1:0] check_entry;
  logic                    tag_check;
  logic                    check_hit;

  assign check_position = timer_position - position_t'(CHECK_BEHIND);
  assign check_entry = check_position[ENTRY_W-1:0];
  assign tag_check = cycle_q == CYCLE_W'(CHECK_CYCLE);
  assign check_hit      = rx_en && tag_valid_q[check_entry] &&
      tag_position_q[check_entry] == check_position;

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_en) begin
      tag_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < DESKEW_CELLS; entry++) begin
        if (cell_write && stamp_entry == ENTRY_W'(entry)) tag_valid_q[entry] <= 1'b1;
        else if (gap && write_entry_q == ENTRY_W'(entry)) tag_valid_q[entry] <= 1'b0;
        else if (tag_check && check_entry == ENTRY_W'(entry)) tag_valid_q[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_position_q <= '0;
      tag_be_q       <= '0;
    end else if (cell_write) begin
      tag_position_q[stamp_entry] <= stamp_position;
      tag_be_q[stamp_entry]       <= type_be;
    end
  end

  // ==========================================================================
  // Deskew RAM
  // ==========================================================================
  // Every RAM pin is driven by a flop. Writes are registered one cycle after
  // the check, and reads are decoded one cycle ahead from the timer's next
  // state, so they follow a timer load from its first cycle.

  logic                  ram_write;
  logic [RAM_ADDR_W-1:0] ram_write_address;
  logic                  ram_write_q;
  logic [RAM_ADDR_W-1:0] ram_write_address_q;
  logic [    DATA_W-1:0] ram_write_data_q;

  assign ram_write = cell_write || beat_write;
  assign ram_write_address = cell_write ? {stamp_entry, BEAT_W'(0)} : {write_entry_q, write_beat_q};

  always_ff @(posedge clk) begin
    if (!rst_n) ram_write_q <= 1'b0;
    else ram_write_q <= ram_write;
  end

  always_ff @(posedge clk) begin
    ram_write_address_q <= ram_write_address;
    ram_write_data_q    <= rx_data_q;
  end

  // Read schedule
  logic [    BEAT_W-1:0] read_beat;
  logic [   ENTRY_W-1:0] read_entry;
  logic                  ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_address;
  logic                  read_valid_q;
  logic [    DATA_W-1:0] ram_read_data;

  assign read_beat = BEAT_W'(timer.next_cycle - CYCLE_W'(READ_CYCLE));
  assign read_entry = timer.next_slot[ENTRY_W-1:0] -
      ENTRY_W'(timer.next_cycle < CYCLE_W'(READ_CYCLE));

  always_ff @(posedge clk) begin
    ram_read         <= {1'b0, read_beat} < (BEAT_W + 1)'(BEATS);
    ram_read_address <= {read_entry, read_beat};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid_q <= 1'b0;
    else read_valid_q <= ram_read;
  end

  eo_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk          (clk),
      .write_enable (ram_write_q),
      .write_address(ram_write_address_q),
      .write_data   (ram_write_data_q),
      .read_enable  (ram_read),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // ==========================================================================
  // Cell output
  // ==========================================================================
  // Beat 0 leaves with the tag check of its own cycle, the later beats with
  // the registered result.

  logic beat_present;

  assign beat_present = tag_check ? check_hit : cell_present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_first   <= 1'b0;
      cell_present <= 1'b0;
      cell_kind    <= CELL_IDLE;
    end else begin
      cell_first <= tag_check;
      if (tag_check) begin
        cell_present <= check_hit;
        if (!check_hit) cell_kind <= CELL_IDLE;
        else if (tag_be_q[check_entry]) cell_kind <= CELL_BE;
        else cell_kind <= CELL_TDM;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !read_valid_q || !beat_present) cell_data <= '0;
    else cell_data <= ram_read_data;
  end

  // ==========================================================================
  // Header report
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid  <= 1'b0;
      header_frame  <= '0;
      header_slot   <= '0;
      header_offset <= '0;
    end else begin
      header_valid <= cell_accept;
      if (cell_accept) begin
        header_frame  <= header.frame;
        header_slot   <= SLOT_W'(header.slot[SLOT_BITS-1:0]);
        header_offset <= offset;
      end
    end
  end

  // ==========================================================================
  // Best-effort receive pins
  // ==========================================================================
  // Beats of a best-effort cell follow its header straight from the input
  // register. A missing beat closes the cell.

  logic              be_open_q;
  logic [BEAT_W-1:0] be_beat_q;
  logic              be_start;
  logic              be_next;

  assign be_start = cell_accept && type_be;
  assign be_next  = be_open_q && rx_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_open_q <= 1'b0;
      be_beat_q <= '0;
    end else if (be_start) begin
      be_open_q <= 1'b1;
      be_beat_q <= BEAT_W'(1);
    end else if (be_open_q) begin
      if (!rx_valid_q || be_beat_q == BEAT_W'(LAST_BEAT)) be_open_q <= 1'b0;
      be_beat_q <= be_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_rx_header_valid <= 1'b0;
      be_rx_header       <= '0;
      be_rx_beat_valid   <= 1'b0;
      be_rx_beat         <= '0;
      be_rx_data         <= '0;
    end else begin
      be_rx_header_valid <= cell_accept;
      be_rx_header       <= cell_accept ? rx_data_q[DATA_W-1-:HEADER_W] : '0;
      be_rx_beat_valid   <= be_start || be_next;
      be_rx_beat         <= be_next && !be_start ? be_beat_q : '0;
      be_rx_data         <= be_start || be_next ? rx_data_q : '0;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_good          <= 1'b0;
      rx_crc_error     <= 1'b0;
      rx_drop          <= 1'b0;
      delineation_loss <= 1'b0;
      skew_early       <= 1'b0;
      skew_late        <= 1'b0;
    end else begin
      rx_good          <= cell_accept;
      rx_crc_error     <= crc_error;
      rx_drop          <= type_drop || duplicate_drop || gap;
      delineation_loss <= loss;
      skew_early       <= cell_accept && type_stored && window_early;
      skew_late        <= cell_accept && type_stored && window_late;
    end
  end

endmodule
