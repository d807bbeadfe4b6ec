// ----------------------------------------------------------------------------
// eo_fa_segmenter.sv : transmit slot pipeline, takes and best-effort announce
// ----------------------------------------------------------------------------

module eo_fa_segmenter #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS    = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS    = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL  = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    eo_fa_timer_if.sink      timer,
    eo_fa_config_if.unit     config_regs,
    eo_fa_map_row_if.reader  row,
    eo_fa_take_if.segmenter  takes,
    eo_fa_event_if.segmenter events,

    // Best-effort port, transmit side
    output logic                                              be_announce_valid,
    output logic [  eo_pkg::FRAME_W-1:0]                      be_announce_frame,
    output logic [   eo_pkg::SLOT_W-1:0]                      be_announce_slot,
    output logic [eo_fa_pkg::PLANES-1:0]                      be_announce_reserved,
    output logic [eo_fa_pkg::PLANES-1:0]                      be_announce_active,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_request_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][ eo_pkg::PORT_W-1:0] be_request_port,
    input  logic [eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_request_count,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_credit_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][eo_pkg::COUNT_W-1:0] be_credit_count,
    input  logic [eo_fa_pkg::PLANES-1:0]                      be_cell_valid,
    input  logic [eo_fa_pkg::PLANES-1:0][  eo_pkg::TAG_W-1:0] be_cell_tag,
    input  logic [eo_fa_pkg::PLANES-1:0][ eo_pkg::DATA_W-1:0] be_cell_data,

    // Fabric transmit
    output logic [eo_fa_pkg::PLANES-1:0]                     fab_tx_valid,
    output logic [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] fab_tx_data
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int POSITION_W = FRAME_W + SLOT_BITS;
  localparam int INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int WORDS = BEATS - 1;
  localparam int BEAT_ADDRESS_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int PAYLOAD_W = DATA_W - HEADER_W;

  // Step cycles within the transmit slot
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(CYCLES_PER_SLOT - 1);
  localparam logic [CYCLE_W-1:0] MAP_READ_CYCLE = CYCLE_W'(TX_MAP_READ);
  localparam logic [CYCLE_W-1:0] MAP_ROW_CYCLE = CYCLE_W'(TX_MAP_ROW);
  localparam logic [CYCLE_W-1:0] ANSWER_CYCLE = CYCLE_W'(TX_ANSWER);
  localparam logic [CYCLE_W-1:0] TAG_CYCLE = CYCLE_W'(TX_TAG_SAMPLE);
  localparam logic [CYCLE_W-1:0] TAKE_CYCLE = CYCLE_W'(TX_TAKE);
  localparam logic [CYCLE_W-1:0] CRC_CYCLE = CYCLE_W'(TX_WORDS_PLANE0);
  localparam logic [CYCLE_W-1:0] WORDS0_CYCLE = CYCLE_W'(TX_WORDS_PLANE0);
  localparam logic [CYCLE_W-1:0] WORDS1_CYCLE = CYCLE_W'(TX_WORDS_PLANE1);

  if (BEATS < 2 || BEATS > CYCLES_PER_SLOT || CHANNELS > NUM_CHANNELS ||
      SLOTS != 2 ** SLOT_BITS || SLOTS % CONTROL != 0) begin : g_bad_size
    $error("eo_fa_segmenter: BEATS, CHANNELS, SLOTS or CONTROL out of range");
  end

  // ==========================================================================
  // Slot pipeline
  // ==========================================================================
  // One stage per transmit slot in flight, from the map read five slots
  // ahead to the beats. Every entry moves on in the last cycle of a slot,
  // and a transmit timer load kills them all, so a slot lives only when its
  // map read came after the load.

  typedef struct packed {
    logic                           alive;
    logic [POSITION_W-1:0]          position;
    logic [PLANES-1:0]              reserved;
    logic [PLANES-1:0][INDEX_W-1:0] channel;
    logic [PLANES-1:0]              active;
  } slot_t;

  typedef struct packed {
    logic               request_valid;
    logic [PORT_W-1:0]  request_port;
    logic [COUNT_W-1:0] request_count;
    logic               credit_valid;
    logic [COUNT_W-1:0] credit_count;
    logic               best_effort;
    logic [TAG_W-1:0]   tag;
  } answer_t;

  typedef struct packed {
    logic                  tdm;
    logic                  best_effort;
    logic                  request_valid;
    logic [PORT_W-1:0]     request_port;
    logic [COUNT_W-1:0]    request_count;
    logic                  credit_valid;
    logic [COUNT_W-1:0]    credit_count;
    logic [TAG_W-1:0]      tag;
    logic [INDEX_W-1:0]    channel;
    logic [WORDS_W-1:0]    count;
    logic [WORD_NUM_W-1:0] sent;
    logic [WORD_NUM_W-1:0] received;
    logic [TIME_W-1:0]     arrival;
    logic                  ts_valid;
  } cell_t;

  logic last_cycle;
  logic kill;

  assign last_cycle = timer.tx_cycle == LAST_CYCLE;
  assign kill       = timer.tx_load;

  logic                                map_alive_q;
  logic  [POSITION_W-1:0]              map_position_q;
  logic  [    PLANES-1:0]              map_reserved_q;
  logic  [    PLANES-1:0][INDEX_W-1:0] map_channel_q;
  slot_t                               announce_q;
  slot_t                               wait_q;
  slot_t                               form_q;
  logic                                cell_alive_q;
  logic  [POSITION_W-1:0]              cell_position_q;
  logic                                beat_alive_q;

  // Map read and row
  logic  [POSITION_W-1:0]              read_position;

  assign read_position = {timer.tx_frame, timer.tx_slot[SLOT_BITS-1:0]} +
      POSITION_W'(TX_MAP_AHEAD_SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      map_alive_q <= 1'b0;
    end else if (timer.tx_cycle == MAP_READ_CYCLE) begin
      map_alive_q <= 1'b1;
    end else if (last_cycle) begin
      map_alive_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_reserved_q <= '0;
    end else if (timer.tx_cycle == MAP_READ_CYCLE) begin
      map_reserved_q <= '0;
    end else if (timer.tx_cycle == MAP_ROW_CYCLE && row.valid) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        map_reserved_q[plane] <= row.entry[plane].reserved;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (timer.tx_cycle == MAP_READ_CYCLE) map_position_q <= read_position;
    if (timer.tx_cycle == MAP_ROW_CYCLE && row.valid) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        map_channel_q[plane] <= row.entry[plane].channel[INDEX_W-1:0];
      end
    end
  end

  // Active planes, sampled as the entry leaves the map stage
  logic [PLANES-1:0] active;

  assign active = {PLANES{timer.locked}} & config_regs.tx_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announce_q <= '0;
      wait_q     <= '0;
      form_q     <= '0;
    end else begin
      if (last_cycle) begin
        announce_q <= '{
            alive: map_alive_q,
            position: map_position_q,
            reserved: map_reserved_q,
            channel: map_channel_q,
            active: active
        };
        wait_q <= announce_q;
        form_q <= wait_q;
      end
      if (kill) begin
        announce_q.alive <= 1'b0;
        wait_q.alive     <= 1'b0;
        form_q.alive     <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Best-effort announce
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_announce_valid    <= 1'b0;
      be_announce_frame    <= '0;
      be_announce_slot     <= '0;
      be_announce_reserved <= '0;
      be_announce_active   <= '0;
    end else if (last_cycle && map_alive_q && !kill) begin
      be_announce_valid    <= 1'b1;
      be_announce_frame    <= map_position_q[POSITION_W-1-:FRAME_W];
      be_announce_slot     <= SLOT_W'(map_position_q[SLOT_BITS-1:0]);
      be_announce_reserved <= map_reserved_q;
      be_announce_active   <= active;
    end else begin
      be_announce_valid    <= 1'b0;
      be_announce_frame    <= '0;
      be_announce_slot     <= '0;
      be_announce_reserved <= '0;
      be_announce_active   <= '0;
    end
  end

  // ==========================================================================
  // Best-effort answer and connection tags
  // ==========================================================================
  // Answer fields of an inactive plane are dropped here, and the offered
  // cell is kept only for a plane that is active and not reserved.

  answer_t [PLANES-1:0]            answer_q;
  logic    [PLANES-1:0][TAG_W-1:0] conn_tag_q;
  logic    [PLANES-1:0]            request_keep;
  logic    [PLANES-1:0]            credit_keep;

  assign request_keep = {PLANES{rst_n}} & form_q.active & be_request_valid;
  assign credit_keep  = {PLANES{rst_n}} & form_q.active & be_credit_valid;

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      if (timer.tx_cycle == ANSWER_CYCLE) begin
        answer_q[plane].request_valid <= request_keep[plane];
        answer_q[plane].request_port <= request_keep[plane] ? be_request_port[plane] : '0;
        answer_q[plane].request_count <= request_keep[plane] ? be_request_count[plane] : '0;
        answer_q[plane].credit_valid <= credit_keep[plane];
        answer_q[plane].credit_count <= credit_keep[plane] ? be_credit_count[plane] : '0;
        answer_q[plane].best_effort   <= rst_n && form_q.active[plane] &&
            !form_q.reserved[plane] && be_cell_valid[plane];
        answer_q[plane].tag <= be_cell_tag[plane];
      end
      if (timer.tx_cycle == TAG_CYCLE) begin
        conn_tag_q[plane] <= config_regs.conn_tag[form_q.channel[plane]];
      end
    end
  end

  // ==========================================================================
  // Takes
  // ==========================================================================
  // Plane 0 takes first. When both planes name one channel, plane 1 takes
  // from what plane 0 leaves and starts after plane 0's words.

  logic [CHANNELS-1:0][WORD_NUM_W-1:0] sent_q;

  logic [  PLANES-1:0]                 taking;
  logic [  PLANES-1:0][   LEVEL_W-1:0] level;
  logic [  PLANES-1:0][   LEVEL_W-1:0] left;
  logic [  PLANES-1:0][   WORDS_W-1:0] count;
  logic [  PLANES-1:0][WORD_NUM_W-1:0] first;
  logic                                shared;

  assign shared = form_q.channel[0] == form_q.channel[1] && taking[0];

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_take
    assign taking[plane] = form_q.alive && form_q.active[plane] && form_q.reserved[plane] &&
        config_regs.in_en[form_q.channel[plane]];
    assign level[plane] = takes.level[form_q.channel[plane]];
    assign count[plane] = !taking[plane] ? '0 :
        (left[plane] < LEVEL_W'(WORDS)) ? WORDS_W'(left[plane]) : WORDS_W'(WORDS);
  end

  assign left[0]  = level[0];
  assign left[1]  = shared ? level[1] - LEVEL_W'(count[0]) : level[1];
  assign first[0] = sent_q[form_q.channel[0]];
  assign first[1] = sent_q[form_q.channel[1]] + (shared ? WORD_NUM_W'(count[0]) : '0);

  logic                              form_cycle;
  logic [PLANES-1:0]                 take_q;
  logic [PLANES-1:0][   INDEX_W-1:0] take_channel_q;
  logic [PLANES-1:0][   WORDS_W-1:0] take_count_q;
  logic [PLANES-1:0][WORD_NUM_W-1:0] take_first_q;

  assign form_cycle = last_cycle && !kill;

  always_ff @(posedge clk) begin
    if (!rst_n) take_q <= '0;
    else take_q <= form_cycle ? taking : '0;
  end

  always_ff @(posedge clk) begin
    if (form_cycle) begin
      take_channel_q <= form_q.channel;
      take_count_q   <= count;
      take_first_q   <= first;
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_take_out
    assign takes.take[plane]       = take_q[plane];
    assign takes.channel[plane]    = CHANNEL_W'(take_channel_q[plane]);
    assign takes.count[plane]      = take_count_q[plane];
    assign takes.first_word[plane] = take_first_q[plane];
  end

  // ==========================================================================
  // Sent counts
  // ==========================================================================
  // W rises in the take cycle, together with the fall of the level, so the
  // level always equals R - W. The flush of a disabled channel wins.

  logic [PLANES-1:0][WORD_NUM_W-1:0] take_sent;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_sent
    assign take_sent[plane] = take_first_q[plane] + WORD_NUM_W'(take_count_q[plane]);
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!rst_n) begin
        sent_q[channel] <= '0;
      end else if (!config_regs.in_en[channel]) begin
        sent_q[channel] <= takes.received[channel];
      end else if (take_q[1] && int'(take_channel_q[1]) == channel) begin
        sent_q[channel] <= take_sent[1];
      end else if (take_q[0] && int'(take_channel_q[0]) == channel) begin
        sent_q[channel] <= take_sent[0];
      end
    end
  end

  // ==========================================================================
  // Cell fields
  // ==========================================================================

  cell_t [PLANES-1:0] cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) cell_alive_q <= 1'b0;
    else if (last_cycle) cell_alive_q <= form_q.alive;
  end

  always_ff @(posedge clk) begin
    if (last_cycle) begin
      cell_position_q <= form_q.position;
      for (int plane = 0; plane < PLANES; plane++) begin
        cell_q[plane].tdm <= taking[plane];
        cell_q[plane].best_effort <= answer_q[plane].best_effort;
        cell_q[plane].request_valid <= answer_q[plane].request_valid;
        cell_q[plane].request_port <= answer_q[plane].request_port;
        cell_q[plane].request_count <= answer_q[plane].request_count;
        cell_q[plane].credit_valid <= answer_q[plane].credit_valid;
        cell_q[plane].credit_count <= answer_q[plane].credit_count;
        cell_q[plane].tag           <= taking[plane] ? conn_tag_q[plane] :
            answer_q[plane].best_effort ? answer_q[plane].tag : '0;
        cell_q[plane].channel <= form_q.channel[plane];
        cell_q[plane].count <= count[plane];
        cell_q[plane].received <= takes.received[form_q.channel[plane]];
        cell_q[plane].arrival <= takes.arrival[form_q.channel[plane]];
        cell_q[plane].ts_valid <= takes.ts_valid[form_q.channel[plane]];
      end
    end
    if (timer.tx_cycle == TAKE_CYCLE) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        cell_q[plane].sent <= take_sent[plane];
      end
    end
  end

  // ==========================================================================
  // Headers
  // ==========================================================================

  header_t       [PLANES-1:0]            header;
  adapt_header_t [PLANES-1:0]            adapt;
  logic          [PLANES-1:0][CRC_W-1:0] header_crc_q;
  logic          [PLANES-1:0][CRC_W-1:0] adapt_crc_q;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      header[plane] = '0;
      header[plane].cell_type      = cell_q[plane].tdm ? CELL_TDM :
          cell_q[plane].best_effort ? CELL_BE : CELL_IDLE;
      header[plane].flags[FLAG_RV] = cell_q[plane].request_valid;
      header[plane].flags[FLAG_CV] = cell_q[plane].credit_valid;
      header[plane].tag = cell_q[plane].tag;
      header[plane].frame = cell_position_q[POSITION_W-1-:FRAME_W];
      header[plane].slot = 16'(cell_position_q[SLOT_BITS-1:0]);
      header[plane].port = 8'(cell_q[plane].request_port);
      header[plane].count = cell_q[plane].request_count;
      header[plane].credit = cell_q[plane].credit_count;
      header[plane].crc = header_crc_q[plane];

      adapt[plane] = '0;
      adapt[plane].ts_valid = cell_q[plane].ts_valid;
      adapt[plane].words = cell_q[plane].count;
      adapt[plane].sent = cell_q[plane].sent;
      adapt[plane].received = cell_q[plane].received;
      adapt[plane].timestamp = cell_q[plane].arrival;
      adapt[plane].crc = adapt_crc_q[plane];
    end
  end

  always_ff @(posedge clk) begin
    if (timer.tx_cycle == CRC_CYCLE) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        header_crc_q[plane] <= crc16_parallel(header[plane][HEADER_W-1-:CRC_DATA_W]);
        adapt_crc_q[plane]  <= crc16_parallel(adapt[plane][HEADER_W-1-:CRC_DATA_W]);
      end
    end
  end

  // ==========================================================================
  // Beat sources
  // ==========================================================================
  // Best-effort beat j is stored as it is sampled in T - 8 + j and read
  // back in T + j - 2, one cycle ahead of its output register. Words are
  // copied as they arrive, because the next slot's words come back before
  // the last beats of this cell leave.

  logic [ PLANES-1:0]                         beat_tdm_q;
  logic [ PLANES-1:0]                         beat_best_effort_q;
  logic [ PLANES-1:0][ WORDS-1:0][DATA_W-1:0] words_q;
  logic [ PLANES-1:0][DATA_W-1:0]             stored_beat;
  logic [CYCLE_W-1:0]                         read_beat;

  assign read_beat = timer.tx_cycle + CYCLE_W'(2);

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_store
    eo_ram_1r1w #(
        .DEPTH(BEATS),
        .WIDTH(DATA_W)
    ) u_best_effort (
        .clk          (clk),
        .write_enable (rst_n && int'(timer.tx_cycle) < BEATS),
        .write_address(BEAT_ADDRESS_W'(timer.tx_cycle)),
        .write_data   (be_cell_data[plane]),
        .read_enable  (int'(read_beat) < BEATS),
        .read_address (BEAT_ADDRESS_W'(read_beat)),
        .read_data    (stored_beat[plane])
    );
  end

  always_ff @(posedge clk) begin
    if (timer.tx_cycle == WORDS0_CYCLE) words_q[0] <= takes.words[0];
    if (timer.tx_cycle == WORDS1_CYCLE) words_q[1] <= takes.words[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) beat_alive_q <= 1'b0;
    else if (last_cycle) beat_alive_q <= cell_alive_q;
  end

  always_ff @(posedge clk) begin
    if (last_cycle) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        beat_tdm_q[plane]         <= cell_q[plane].tdm;
        beat_best_effort_q[plane] <= cell_q[plane].best_effort;
      end
    end
  end

  // ==========================================================================
  // Fabric transmit
  // ==========================================================================
  // The output register takes beat 0 of the next cell in the last cycle of
  // a slot and beat j of the current cell in cycle j - 1.

  logic [CYCLE_W-1:0] next_beat;
  logic [CYCLE_W-1:0] later_word;
  logic               send_first;
  logic               send_later;

  assign next_beat  = timer.tx_cycle + 1'b1;
  assign later_word = timer.tx_cycle;
  assign send_first = last_cycle && cell_alive_q && !kill;
  assign send_later = !last_cycle && int'(next_beat) < BEATS && beat_alive_q && !kill;

  logic [PLANES-1:0][PAYLOAD_W-1:0] payload;
  logic [PLANES-1:0][   DATA_W-1:0] later;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      payload[plane] = '0;
      later[plane]   = '0;
      if (cell_q[plane].tdm) payload[plane] = adapt[plane];
      else if (cell_q[plane].best_effort) payload[plane] = stored_beat[plane][PAYLOAD_W-1:0];
      if (beat_tdm_q[plane] && int'(later_word) < WORDS) later[plane] = words_q[plane][later_word];
      else if (beat_best_effort_q[plane]) later[plane] = stored_beat[plane];
    end
  end

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      if (!rst_n) begin
        fab_tx_valid[plane] <= 1'b0;
        fab_tx_data[plane]  <= '0;
      end else if (send_first) begin
        fab_tx_valid[plane] <= 1'b1;
        fab_tx_data[plane]  <= {header[plane], payload[plane]};
      end else if (send_later) begin
        fab_tx_valid[plane] <= 1'b1;
        fab_tx_data[plane]  <= later[plane];
      end else begin
        fab_tx_valid[plane] <= 1'b0;
        fab_tx_data[plane]  <= '0;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.tx_tdm     <= '0;
      events.tx_be      <= '0;
      events.tx_idle    <= '0;
      events.cells_sent <= '0;
    end else begin
      events.cells_sent <= '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        events.tx_tdm[plane]  <= send_first && cell_q[plane].tdm;
        events.tx_be[plane]   <= send_first && cell_q[plane].best_effort && !cell_q[plane].tdm;
        events.tx_idle[plane] <= send_first && !cell_q[plane].tdm && !cell_q[plane].best_effort;
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        events.cells_sent[channel] <=
            2'(send_first && cell_q[0].tdm && int'(cell_q[0].channel) == channel) +
            2'(send_first && cell_q[1].tdm && int'(cell_q[1].channel) == channel);
      end
    end
  end

endmodule
