// ----------------------------------------------------------------------------
// eo_rx_port.sv : receive delineation, cell checks and deskew
// ----------------------------------------------------------------------------

module eo_rx_port #(
    parameter  int BEATS     = eo_pkg::BEATS_PER_CELL,
    parameter  int SLOTS     = eo_pkg::SLOTS_PER_FRAME,
    localparam int SLOT_BITS = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Receive pins and port control
    input logic                      rx_valid,
    input logic [eo_pkg::DATA_W-1:0] rx_data,
    input logic                      rx_active,

    // Frame timer
    input logic [eo_pkg::CYCLE_W-1:0] timer_cycle,
    input logic [      SLOT_BITS-1:0] timer_slot,
    input logic [eo_pkg::FRAME_W-1:0] timer_frame,

    // Deskewed cell
    output logic                      cell_first,
    output logic                      cell_present,
    output logic [eo_pkg::TYPE_W-1:0] cell_type,
    output logic [eo_pkg::DATA_W-1:0] cell_data,

    // Request and credit fields
    output logic                       header_valid,
    output logic                       request_valid,
    output logic [ eo_pkg::PORT_W-1:0] request_port,
    output logic [eo_pkg::COUNT_W-1:0] request_count,
    output logic                       credit_valid,
    output logic [eo_pkg::COUNT_W-1:0] credit_count,

    // Events and alarms
    output logic rx_good,
    output logic rx_crc_error,
    output logic rx_drop,
    output logic delineation_loss,
    output logic skew_early,
    output logic skew_late,
    output logic sync
);
  import eo_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam int POSITION_W = FRAME_W + SLOT_BITS;
  localparam int ENTRY_W = $clog2(DESKEW_CELLS);
  localparam int RAM_DEPTH = DESKEW_CELLS * BEATS_PER_CELL;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BEAT_COUNT_W = $clog2(BEATS);
  localparam int LAST_BEAT = BEATS - 1;
  localparam int HEADER_COUNT_W = $clog2(RX_LOSS_HEADERS);

  // Header-check cycle of beat 0, counted from the start of the stamped slot
  localparam int WINDOW_FIRST = RX_WINDOW_OFFSET + 1;
  localparam int WINDOW_LAST = WINDOW_FIRST + SKEW_MAX_CYCLES;
  localparam int WINDOW_W = POSITION_W + CYCLE_W;

  // Deskew read of beat 0 and tag check, as cycle in slot and slots behind
  localparam int READ_CYCLE = DESKEW_READ_CYCLE % CYCLES_PER_SLOT;
  localparam int CHECK_CYCLE = (DESKEW_READ_CYCLE + 1) % CYCLES_PER_SLOT;
  localparam int CHECK_BEHIND = (DESKEW_READ_CYCLE + 1) / CYCLES_PER_SLOT;

  if (BEATS < 2 || BEATS > BEATS_PER_CELL || SLOTS < DESKEW_CELLS ||
      SLOTS != 2 ** SLOT_BITS) begin : g_bad_size
    $error("eo_rx_port: BEATS or SLOTS out of range");
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic              rx_valid_q;
  logic [DATA_W-1:0] rx_data_q;
  logic              beat_valid;

  // Valid is taken with rx_active of the pin cycle. A beat presented in the
  // cycle before a port reset takes effect is still checked, and a beat
  // presented during the reset is not.
  always_ff @(posedge clk) begin
    if (!rst_n) rx_valid_q <= 1'b0;
    else rx_valid_q <= rx_valid && rx_active;
  end

  always_ff @(posedge clk) begin
    if (rx_valid) rx_data_q <= rx_data;
  end

  assign beat_valid = rx_valid_q;

  // ==========================================================================
  // Header fields and CRC
  // ==========================================================================

  logic [CRC_W-1:0] header_crc;

  assign header_crc = crc16_parallel(rx_data_q[DATA_W-1-:CRC_DATA_W]);

  // verilator lint_off UNUSEDSIGNAL
  header_t                  header;  // tag and lead are carried in the stored beat only
  // verilator lint_on UNUSEDSIGNAL
  logic                     header_good;
  logic    [POSITION_W-1:0] stamp_position;
  logic    [   ENTRY_W-1:0] stamp_entry;
  logic                     type_stored;
  logic                     type_idle;

  assign header         = header_t'(rx_data_q[DATA_W-1-:HEADER_W]);
  assign header_good    = header_crc == header.crc;
  assign stamp_position = {header.frame, header.slot[SLOT_BITS-1:0]};
  assign stamp_entry    = header.slot[ENTRY_W-1:0];
  assign type_stored    = header.cell_type == CELL_TDM || header.cell_type == CELL_BE;
  assign type_idle      = header.cell_type == CELL_IDLE;

  // ==========================================================================
  // Receive window
  // ==========================================================================
  // The cycle of the header check, counted from the start of the stamped
  // slot, is the slot distance with the timer cycle appended as low bits.

  logic [POSITION_W-1:0] timer_position;
  logic [POSITION_W-1:0] stamp_distance;
  logic [  WINDOW_W-1:0] stamp_cycles;
  logic                  stamp_ahead;
  logic                  window_early;
  logic                  window_late;
  logic                  window_ok;

  assign timer_position = {timer_frame, timer_slot};
  assign stamp_distance = timer_position - stamp_position;
  assign stamp_cycles   = {stamp_distance, timer_cycle};
  assign stamp_ahead    = stamp_distance[POSITION_W-1];
  assign window_early   = stamp_ahead || stamp_cycles < WINDOW_W'(WINDOW_FIRST);
  assign window_late    = !stamp_ahead && stamp_cycles > WINDOW_W'(WINDOW_LAST);
  assign window_ok      = !window_early && !window_late;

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

  assign header_beat = beat_valid && (state_q == RX_HUNT || beat_count_q == '0);
  assign header_sync = state_q == RX_SYNC ||
      (state_q == RX_PRESYNC && good_count_q == HEADER_COUNT_W'(RX_SYNC_HEADERS - 1));
  assign cell_accept = header_beat && header_good && header_sync;
  assign crc_error = header_beat && !header_good && state_q == RX_SYNC;
  assign loss = crc_error && bad_count_q == HEADER_COUNT_W'(RX_LOSS_HEADERS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_active) begin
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

  // ==========================================================================
  // Cell checks
  // ==========================================================================

  logic                                    duplicate;
  logic                                    cell_store;
  logic                                    cell_write;
  logic                                    header_drop;

  logic [DESKEW_CELLS-1:0]                 tag_valid_q;
  logic [DESKEW_CELLS-1:0][POSITION_W-1:0] tag_position_q;
  logic [DESKEW_CELLS-1:0][    TYPE_W-1:0] tag_type_q;

  assign duplicate   = tag_valid_q[stamp_entry] && tag_position_q[stamp_entry] == stamp_position;
  assign cell_store  = cell_accept && type_stored && window_ok && !duplicate;
  assign cell_write  = cell_store && rx_active;
  assign header_drop = cell_accept && !type_idle && !cell_store;

  // ==========================================================================
  // Beat writes and gap detection
  // ==========================================================================

  logic               writing_q;
  logic [ BEAT_W-1:0] write_beat_q;
  logic [ENTRY_W-1:0] write_entry_q;
  logic               beat_write;
  logic               gap;

  // rx_active is left out of the gap, so a reset or disable that takes effect
  // in the check cycle still counts it. writing_q already holds rx_active of
  // the pin cycle, because it is cleared while the port is inactive.
  assign beat_write = writing_q && beat_valid && rx_active;
  assign gap        = writing_q && !rx_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_active) begin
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
  // after 2^16 frames and a tag left valid would send its old cell again.

  logic [POSITION_W-1:0] check_position;
  logic [   ENTRY_W-1:0] check_entry;
  logic                  tag_check;

  assign check_position = timer_position - POSITION_W'(CHECK_BEHIND);
  assign check_entry    = check_position[ENTRY_W-1:0];
  assign tag_check      = timer_cycle == CYCLE_W'(CHECK_CYCLE);


  always_ff @(posedge clk) begin
    if (!rst_n || !rx_active) begin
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
      tag_type_q     <= '0;
    end else if (cell_write) begin
      tag_position_q[stamp_entry] <= stamp_position;
      tag_type_q[stamp_entry]     <= header.cell_type;
    end
  end

  // ==========================================================================
  // Deskew RAM
  // ==========================================================================
  // Every macro pin is driven by a flop of this port. Writes are registered
  // one cycle after the header check, which leaves six cycles before the read
  // of the same beat. Reads are decoded one cycle ahead from the timer copy.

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
  // Beats after the first are read in the slot after the one that read beat 0.
  // The timer leaves reset at zero, so the look-ahead is zero during reset.
  logic                  slot_end;
  logic [   CYCLE_W-1:0] ahead_cycle;
  logic [   ENTRY_W-1:0] ahead_entry;
  logic [    BEAT_W-1:0] read_beat;
  logic [   ENTRY_W-1:0] read_entry;
  logic                  ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_address;
  logic [    DATA_W-1:0] ram_read_data;

  assign slot_end    = timer_cycle == CYCLE_W'(CYCLES_PER_SLOT - 1);
  assign ahead_cycle = rst_n ? timer_cycle + 1'b1 : '0;
  assign ahead_entry = rst_n ? timer_slot[ENTRY_W-1:0] + ENTRY_W'(slot_end) : '0;
  assign read_beat   = ahead_cycle - CYCLE_W'(READ_CYCLE);
  assign read_entry  = ahead_entry - ENTRY_W'(ahead_cycle < CYCLE_W'(READ_CYCLE));

  always_ff @(posedge clk) begin
    ram_read         <= {1'b0, read_beat} < (BEAT_W + 1)'(BEATS);
    ram_read_address <= {read_entry, read_beat};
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
  // Tag check and cell output
  // ==========================================================================

  logic check_hit;

  assign check_hit = rx_active && tag_valid_q[check_entry] &&
      tag_position_q[check_entry] == check_position;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_first   <= 1'b0;
      cell_present <= 1'b0;
      cell_type    <= CELL_IDLE;
    end else begin
      cell_first <= tag_check;
      if (tag_check) begin
        cell_present <= check_hit;
        cell_type    <= check_hit ? tag_type_q[check_entry] : CELL_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    cell_data <= ram_read_data;
  end

  // ==========================================================================
  // Request and credit fields
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid  <= 1'b0;
      request_valid <= 1'b0;
      request_port  <= '0;
      request_count <= '0;
      credit_valid  <= 1'b0;
      credit_count  <= '0;
    end else begin
      header_valid  <= cell_accept;
      request_valid <= cell_accept && header.flags[FLAG_RV];
      credit_valid  <= cell_accept && header.flags[FLAG_CV];
      if (cell_accept) begin
        request_port  <= header.port[PORT_W-1:0];
        request_count <= header.count;
        credit_count  <= header.credit;
      end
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
      rx_drop          <= header_drop || gap;
      delineation_loss <= loss;
      skew_early       <= cell_accept && type_stored && window_early;
      skew_late        <= cell_accept && type_stored && window_late;
    end
  end

  assign sync = state_q == RX_SYNC;

endmodule
