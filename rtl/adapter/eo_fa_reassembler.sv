// ----------------------------------------------------------------------------
// eo_fa_reassembler.sv : egress cell checks, acquisition and buffer writes
// ----------------------------------------------------------------------------

module eo_fa_reassembler #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Timer, settings and egress map row
    eo_fa_timer_if.sink     timer,
    eo_fa_config_if.unit    config_regs,
    eo_fa_map_row_if.reader row,

    // Cells, buffer writes, samples and events
    eo_fa_cell_if.reassembler       cells,
    eo_fa_play_write_if.reassembler play,
    eo_fa_sample_if.reassembler     samples,
    eo_fa_event_if.reassembler      events
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int WORDS = BEATS - 1;
  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int OCTET_W = WORD_NUM_W - LANE_W;

  // Picks of the checked channel between its played count read and the check
  localparam int PICKS_MAX = 3;
  localparam int PICK_COUNT_W = 2;
  localparam int OFFSETS = WORDS + PICKS_MAX;

  if (CHANNELS < 2 || CHANNELS > 2 ** CHANNEL_W || BEATS < 2 || BEATS > BEATS_PER_CELL ||
      SLOTS < CYCLES_PER_SLOT || ROWS < 2 || ROWS != 2 ** ROW_W || ROW_W > BASE_W)
  begin : g_bad_size
    $error("eo_fa_reassembler: CHANNELS, BEATS, SLOTS or BUFFER_WORDS out of range");
  end

  typedef struct packed {
    logic                  plane;
    logic                  tdm;
    logic                  reserved;
    logic [CHANNEL_W-1:0]  channel;
    logic [TAG_W-1:0]      tag;
    logic                  good;
    logic                  ts_valid;
    logic [WORDS_W-1:0]    count;
    logic [WORD_NUM_W-1:0] sent;
    logic [WORD_NUM_W-1:0] first;
    logic [WORD_NUM_W-1:0] received;
    logic [TIME_W-1:0]     timestamp;
  } cell_t;

  // ==========================================================================
  // Egress map row
  // ==========================================================================

  map_entry_t [PLANES-1:0] row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) row_q <= '0;
    else if (row.valid) row_q <= row.entry;
  end

  // ==========================================================================
  // Beat 0 of both planes
  // ==========================================================================
  // Plane 1 enters the pipeline one cycle after plane 0, so its beat 0 and
  // map entry wait in a register.

  logic                    plane1_pending_q;
  logic                    plane1_cell_q;
  map_entry_t              plane1_entry_q;
  logic       [DATA_W-1:0] plane1_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) plane1_pending_q <= 1'b0;
    else plane1_pending_q <= cells.first;
  end

  always_ff @(posedge clk) begin
    if (cells.first) begin
      plane1_cell_q  <= cells.present[1] && cells.kind[1] == CELL_TDM;
      plane1_entry_q <= row_q[1];
      plane1_beat_q  <= cells.data[1];
    end
  end

  logic                    head_valid;
  logic                    head_plane;
  logic                    head_cell;
  map_entry_t              head_entry;
  logic       [DATA_W-1:0] head_beat;

  assign head_valid = cells.first || plane1_pending_q;
  assign head_plane = !cells.first;
  assign head_cell  = cells.first ? cells.present[0] && cells.kind[0] == CELL_TDM : plane1_cell_q;
  assign head_entry = cells.first ? row_q[0] : plane1_entry_q;
  assign head_beat  = cells.first ? cells.data[0] : plane1_beat_q;

  // ==========================================================================
  // Header decode (check - 7)
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  header_t       head_header;  // only the tag is read here
  adapt_header_t head_adapt;  // the zero fields are ignored on receipt
  // verilator lint_on UNUSEDSIGNAL
  cell_t         head;

  assign head_header = header_t'(head_beat[DATA_W-1-:HEADER_W]);
  assign head_adapt = adapt_header_t'(head_beat[HEADER_W-1:0]);

  assign head.plane = head_plane;
  assign head.tdm = head_cell;
  assign head.reserved = head_entry.reserved;
  assign head.channel = head_entry.channel;
  assign head.tag = head_header.tag;
  assign head.good = crc16_parallel(
      head_beat[HEADER_W-1:CRC_W]
  ) == head_adapt.crc && int'(head_adapt.words) <= WORDS;
  assign head.ts_valid = head_adapt.ts_valid;
  assign head.count = head_adapt.words;
  assign head.sent = head_adapt.sent;
  assign head.first = head_adapt.sent - WORD_NUM_W'(head_adapt.words);
  assign head.received = head_adapt.received;
  assign head.timestamp = head_adapt.timestamp;

  // ==========================================================================
  // Word lanes
  // ==========================================================================
  // Beat j of a cell holds word W - n + j - 1 and waits in the register of
  // its buffer lane until the write after the check.

  logic [BEAT_W-1:0]                         beats_left_q;
  logic [PLANES-1:0][LANE_W-1:0]             lane_next_q;
  logic [PLANES-1:0][ LANES-1:0][DATA_W-1:0] lane_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) beats_left_q <= '0;
    else if (cells.first) beats_left_q <= BEAT_W'(WORDS);
    else if (beats_left_q != '0) beats_left_q <= beats_left_q - 1'b1;
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane_lanes
    // verilator lint_off UNUSEDSIGNAL
    adapt_header_t beat_adapt;  // only the low bits of W and n place the words
    // verilator lint_on UNUSEDSIGNAL

    assign beat_adapt = adapt_header_t'(cells.data[plane][HEADER_W-1:0]);

    always_ff @(posedge clk) begin
      if (cells.first) begin
        lane_next_q[plane] <= beat_adapt.sent[LANE_W-1:0] - beat_adapt.words[LANE_W-1:0];
      end else if (beats_left_q != '0) begin
        lane_word_q[plane][lane_next_q[plane]] <= cells.data[plane];
        lane_next_q[plane]                     <= lane_next_q[plane] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Expected count read (check - 6)
  // ==========================================================================

  logic  [  CHANNELS-1:0][  WORD_NUM_W-1:0] expected_q;
  logic  [  CHANNELS-1:0]                   acquired_q;
  logic  [  CHANNELS-1:0][GENERATION_W-1:0] generation_q;

  logic                                     read_valid_q;
  cell_t                                    read_cell_q;
  logic  [WORD_NUM_W-1:0]                   read_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid_q <= 1'b0;
    else read_valid_q <= head_valid;
  end

  always_ff @(posedge clk) begin
    read_cell_q <= head;
  end

  always_comb begin
    read_expected = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (read_cell_q.channel == CHANNEL_W'(channel)) read_expected = expected_q[channel];
    end
  end

  // ==========================================================================
  // Distances to E (check - 5)
  // ==========================================================================
  // A plane 1 cell also measures against the plane 0 cell one stage ahead,
  // whose check may set E to its W or acquire the same channel.

  logic                   gap_valid_q;
  cell_t                  gap_cell_q;
  logic  [WORD_NUM_W-1:0] gap_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) gap_valid_q <= 1'b0;
    else gap_valid_q <= read_valid_q;
  end

  always_ff @(posedge clk) begin
    gap_cell_q     <= read_cell_q;
    gap_expected_q <= read_expected;
  end

  logic                   class_valid_q;
  cell_t                  class_cell_q;
  logic                   gap_same;
  logic  [WORD_NUM_W-1:0] duplicate_gap;
  logic  [WORD_NUM_W-1:0] advance_gap;
  logic  [WORD_NUM_W-1:0] pair_duplicate_gap;
  logic  [WORD_NUM_W-1:0] pair_advance_gap;
  logic  [WORD_NUM_W-1:0] pair_play_gap;

  assign gap_same           = gap_cell_q.plane && class_valid_q && !class_cell_q.plane &&
      class_cell_q.channel == gap_cell_q.channel;
  assign duplicate_gap = gap_cell_q.first - gap_expected_q;
  assign advance_gap = gap_cell_q.sent - gap_expected_q;
  assign pair_duplicate_gap = gap_cell_q.first - class_cell_q.sent;
  assign pair_advance_gap = gap_cell_q.sent - class_cell_q.sent;
  assign pair_play_gap = gap_cell_q.first - class_cell_q.first;

  // ==========================================================================
  // Duplicate and advance flags (check - 4)
  // ==========================================================================

  logic                  class_same_q;
  logic [WORD_NUM_W-1:0] class_duplicate_gap_q;
  logic [WORD_NUM_W-1:0] class_advance_gap_q;
  logic [WORD_NUM_W-1:0] class_pair_duplicate_gap_q;
  logic [WORD_NUM_W-1:0] class_pair_advance_gap_q;
  logic [WORD_NUM_W-1:0] class_pair_play_gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) class_valid_q <= 1'b0;
    else class_valid_q <= gap_valid_q;
  end

  always_ff @(posedge clk) begin
    class_cell_q               <= gap_cell_q;
    class_same_q               <= gap_same;
    class_duplicate_gap_q      <= duplicate_gap;
    class_advance_gap_q        <= advance_gap;
    class_pair_duplicate_gap_q <= pair_duplicate_gap;
    class_pair_advance_gap_q   <= pair_advance_gap;
    class_pair_play_gap_q      <= pair_play_gap;
  end

  logic [WORDS-1:0] duplicate;
  logic [WORDS-1:0] pair_duplicate;
  logic             advance;
  logic             pair_advance;

  // Word i is behind E when k - E, with k = W - n + i, is negative in half range
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      duplicate[word]      = behind_zero(class_duplicate_gap_q + WORD_NUM_W'(word));
      pair_duplicate[word] = behind_zero(class_pair_duplicate_gap_q + WORD_NUM_W'(word));
    end
  end

  assign advance      = ahead_of_zero(class_advance_gap_q);
  assign pair_advance = ahead_of_zero(class_pair_advance_gap_q);

  // ==========================================================================
  // Played count and region read (check - 3)
  // ==========================================================================
  // OUT_BASE and OUT_SIZE cannot change while OUT_EN is set, and a write of
  // them is at least three cycles ahead of a write that sets OUT_EN, so the
  // region of this cycle is the region of the check whenever the check
  // finds OUT_EN set.

  logic                   play_valid_q;
  cell_t                  play_cell_q;
  logic                   play_same_q;
  logic  [     WORDS-1:0] play_duplicate_q;
  logic  [     WORDS-1:0] play_pair_duplicate_q;
  logic                   play_advance_q;
  logic                   play_pair_advance_q;
  logic  [WORD_NUM_W-1:0] play_pair_gap_q;
  logic  [WORD_NUM_W-1:0] play_played;
  logic  [    BASE_W-1:0] play_base;
  logic  [    SIZE_W-1:0] play_size;

  always_ff @(posedge clk) begin
    if (!rst_n) play_valid_q <= 1'b0;
    else play_valid_q <= class_valid_q;
  end

  always_ff @(posedge clk) begin
    play_cell_q           <= class_cell_q;
    play_same_q           <= class_same_q;
    play_duplicate_q      <= duplicate;
    play_pair_duplicate_q <= pair_duplicate;
    play_advance_q        <= advance;
    play_pair_advance_q   <= pair_advance;
    play_pair_gap_q       <= class_pair_play_gap_q;
  end

  always_comb begin
    play_played = '0;
    play_base   = '0;
    play_size   = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (play_cell_q.channel == CHANNEL_W'(channel)) begin
        play_played = play.played[channel];
        play_base   = config_regs.out_base[channel];
        play_size   = config_regs.out_size[channel];
      end
    end
  end

  // ==========================================================================
  // Distance to the played count (check - 2)
  // ==========================================================================

  logic                   region_valid_q;
  cell_t                  region_cell_q;
  logic                   region_same_q;
  logic  [     WORDS-1:0] region_duplicate_q;
  logic  [     WORDS-1:0] region_pair_duplicate_q;
  logic                   region_advance_q;
  logic                   region_pair_advance_q;
  logic  [WORD_NUM_W-1:0] region_pair_gap_q;
  logic  [WORD_NUM_W-1:0] region_played_q;
  logic  [    BASE_W-1:0] region_base_q;
  logic  [    BASE_W-1:0] region_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) region_valid_q <= 1'b0;
    else region_valid_q <= play_valid_q;
  end

  always_ff @(posedge clk) begin
    region_cell_q           <= play_cell_q;
    region_same_q           <= play_same_q;
    region_duplicate_q      <= play_duplicate_q;
    region_pair_duplicate_q <= play_pair_duplicate_q;
    region_advance_q        <= play_advance_q;
    region_pair_advance_q   <= play_pair_advance_q;
    region_pair_gap_q       <= play_pair_gap_q;
    region_played_q         <= play_played;
    region_base_q           <= play_base;
    region_mask_q           <= (BASE_W'(1) << play_size) - 1'b1;
  end

  logic                  region_pick;
  logic [WORD_NUM_W-1:0] region_play_gap;
  logic [   OCTET_W-1:0] region_octet_next;
  logic [     WORDS-1:0] region_pair_late;
  logic [     WORDS-1:0] region_pair_overflow;

  assign region_pick       = play.picked && play.picked_channel == region_cell_q.channel;
  assign region_play_gap   = region_cell_q.first - region_played_q;
  assign region_octet_next = region_cell_q.first[WORD_NUM_W-1:LANE_W] + 1'b1;

  // The plane 0 cell acquired the channel: P is its first word
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      region_pair_late[word] = behind_zero(region_pair_gap_q + WORD_NUM_W'(word));
      region_pair_overflow[word] =
          beyond_region(region_pair_gap_q + WORD_NUM_W'(word), region_mask_q);
    end
  end

  // ==========================================================================
  // Late and overflow flags (check - 1)
  // ==========================================================================
  // Flags are formed for every pick count the check can still see, word i
  // with p more picks using offset i - p.

  logic                     flag_valid_q;
  cell_t                    flag_cell_q;
  logic                     flag_same_q;
  logic  [       WORDS-1:0] flag_duplicate_q;
  logic  [       WORDS-1:0] flag_pair_duplicate_q;
  logic                     flag_advance_q;
  logic                     flag_pair_advance_q;
  logic  [       WORDS-1:0] flag_pair_late_q;
  logic  [       WORDS-1:0] flag_pair_overflow_q;
  logic  [  WORD_NUM_W-1:0] flag_play_gap_q;
  logic  [PICK_COUNT_W-1:0] flag_picks_q;
  logic  [      BASE_W-1:0] flag_base_q;
  logic  [      BASE_W-1:0] flag_mask_q;
  logic  [     OCTET_W-1:0] flag_octet_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) flag_valid_q <= 1'b0;
    else flag_valid_q <= region_valid_q;
  end

  always_ff @(posedge clk) begin
    flag_cell_q           <= region_cell_q;
    flag_same_q           <= region_same_q;
    flag_duplicate_q      <= region_duplicate_q;
    flag_pair_duplicate_q <= region_pair_duplicate_q;
    flag_advance_q        <= region_advance_q;
    flag_pair_advance_q   <= region_pair_advance_q;
    flag_pair_late_q      <= region_pair_late;
    flag_pair_overflow_q  <= region_pair_overflow;
    flag_play_gap_q       <= region_play_gap;
    flag_picks_q          <= PICK_COUNT_W'(region_pick);
    flag_base_q           <= region_base_q;
    flag_mask_q           <= region_mask_q;
    flag_octet_next_q     <= region_octet_next;
  end

  logic                             flag_pick;
  logic [ OFFSETS-1:0]              late_at;
  logic [ OFFSETS-1:0]              overflow_at;
  logic [   LANES-1:0][  ROW_W-1:0] lane_row;
  logic [   LANES-1:0][OCTET_W-1:0] lane_octet;
  logic [CHANNELS-1:0]              flag_select;

  assign flag_pick = play.picked && play.picked_channel == flag_cell_q.channel;

  always_comb begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      late_at[offset] = behind_zero(flag_play_gap_q + WORD_NUM_W'(offset - PICKS_MAX));
      overflow_at[offset] =
          beyond_region(flag_play_gap_q + WORD_NUM_W'(offset - PICKS_MAX), flag_mask_q);
    end
  end

  // Lanes below the first word's lane hold words of the next octet
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANE_W'(lane) < flag_cell_q.first[LANE_W-1:0]) lane_octet[lane] = flag_octet_next_q;
      else lane_octet[lane] = flag_cell_q.first[WORD_NUM_W-1:LANE_W];
      lane_row[lane] = ROW_W'(flag_base_q | (BASE_W'(lane_octet[lane]) & flag_mask_q));
    end
  end

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      flag_select[channel] = flag_cell_q.channel == CHANNEL_W'(channel);
    end
  end

  // ==========================================================================
  // Check (plane 0 in T + 48, plane 1 in T + 49)
  // ==========================================================================

  logic                                  check_valid_q;
  cell_t                                 check_cell_q;
  logic                                  check_same_q;
  logic  [       WORDS-1:0]              check_duplicate_q;
  logic  [       WORDS-1:0]              check_pair_duplicate_q;
  logic                                  check_advance_q;
  logic                                  check_pair_advance_q;
  logic  [       WORDS-1:0]              check_pair_late_q;
  logic  [       WORDS-1:0]              check_pair_overflow_q;
  logic  [     OFFSETS-1:0]              check_late_q;
  logic  [     OFFSETS-1:0]              check_overflow_q;
  logic  [PICK_COUNT_W-1:0]              check_picks_q;
  logic  [       LANES-1:0][  ROW_W-1:0] check_row_q;
  logic  [       LANES-1:0][OCTET_W-1:0] check_octet_q;
  logic  [    CHANNELS-1:0]              check_select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= flag_valid_q;
  end

  always_ff @(posedge clk) begin
    check_cell_q           <= flag_cell_q;
    check_same_q           <= flag_same_q;
    check_duplicate_q      <= flag_duplicate_q;
    check_pair_duplicate_q <= flag_pair_duplicate_q;
    check_advance_q        <= flag_advance_q;
    check_pair_advance_q   <= flag_pair_advance_q;
    check_pair_late_q      <= flag_pair_late_q;
    check_pair_overflow_q  <= flag_pair_overflow_q;
    check_late_q           <= late_at;
    check_overflow_q       <= overflow_at;
    check_picks_q          <= flag_picks_q + PICK_COUNT_W'(flag_pick);
    check_row_q            <= lane_row;
    check_octet_q          <= lane_octet;
    check_select_q         <= flag_select;
  end

  // Channel state of the check cycle
  logic                    check_enabled;
  logic [       TAG_W-1:0] check_expect_tag;
  logic                    check_acquired;
  logic [GENERATION_W-1:0] check_generation;

  always_comb begin
    check_enabled    = 1'b0;
    check_expect_tag = '0;
    check_acquired   = 1'b0;
    check_generation = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (check_select_q[channel]) begin
        check_enabled    = config_regs.out_en[channel];
        check_expect_tag = config_regs.expect_tag[channel];
        check_acquired   = acquired_q[channel];
        check_generation = generation_q[channel];
      end
    end
  end

  // Result of the check one cycle earlier, seen by a plane 1 cell of the
  // same channel
  logic pair_expected_q;
  logic pair_acquired_q;
  logic pair_expected;
  logic pair_acquired;

  assign pair_expected = check_same_q && pair_expected_q;
  assign pair_acquired = check_same_q && pair_acquired_q;

  // Picks of the channel from the played count read on
  logic [PICK_COUNT_W-1:0] check_picks_total;

  assign check_picks_total = check_picks_q +
      PICK_COUNT_W'(play.picked && play.picked_channel == check_cell_q.channel);

  // Cell outcome
  logic check_cell;
  logic check_unreserved;
  logic check_disabled;
  logic check_tag_bad;
  logic check_adapt_bad;
  logic check_accepted;
  logic check_acquire;
  logic check_advance;
  logic check_expected_update;

  assign check_cell = check_valid_q && check_cell_q.tdm;
  assign check_unreserved = check_cell && !check_cell_q.reserved;
  assign check_disabled = check_cell && check_cell_q.reserved && !check_enabled;
  assign check_tag_bad = check_cell && check_cell_q.reserved && check_enabled &&
      check_expect_tag != check_cell_q.tag;
  assign check_adapt_bad = check_cell && check_cell_q.reserved && check_enabled &&
      check_expect_tag == check_cell_q.tag && !check_cell_q.good;
  assign check_accepted = check_cell && check_cell_q.reserved && check_enabled &&
      check_expect_tag == check_cell_q.tag && check_cell_q.good;
  assign check_acquire = check_accepted && check_cell_q.ts_valid && !check_acquired;
  assign check_advance = pair_expected ? check_pair_advance_q : check_advance_q;
  assign check_expected_update = check_accepted && (check_acquire || check_advance);

  // Word outcomes
  logic [WORDS-1:0] word_present;
  logic [WORDS-1:0] word_duplicate;
  logic [WORDS-1:0] word_late;
  logic [WORDS-1:0] word_overflow;
  logic [WORDS-1:0] word_write;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic duplicate_flag;
      logic late_flag;
      logic overflow_flag;
      word_present[word] = check_accepted && word < int'(check_cell_q.count);
      duplicate_flag     = pair_expected ? check_pair_duplicate_q[word] : check_duplicate_q[word];
      if (pair_acquired) begin
        late_flag     = check_pair_late_q[word];
        overflow_flag = check_pair_overflow_q[word];
      end else begin
        late_flag     = check_late_q[word+PICKS_MAX-int'(check_picks_total)];
        overflow_flag = check_overflow_q[word+PICKS_MAX-int'(check_picks_total)];
      end
      word_duplicate[word] = word_present[word] && !check_acquire && duplicate_flag;
      word_late[word] = word_present[word] && !check_acquire && !duplicate_flag && late_flag;
      word_overflow[word] = word_present[word] && !check_acquire && !duplicate_flag &&
          !late_flag && overflow_flag;
      word_write[word] = word_present[word] && !word_duplicate[word] && !word_late[word] &&
          !word_overflow[word];
    end
  end

  // ==========================================================================
  // Channel state
  // ==========================================================================
  // A channel loses acquisition at the end of a cycle with OUT_EN clear, a
  // timer load or a reacquire request. The request is ignored when the
  // same cycle acquires the channel.

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic acquire_hit;
    logic reacquire_hit;
    logic lose;
    logic held;

    assign acquire_hit = check_acquire && check_select_q[channel];
    assign reacquire_hit = samples.reacquire && samples.reacquire_channel == CHANNEL_W'(channel);
    assign lose = !config_regs.out_en[channel] || timer.load || (reacquire_hit && !acquire_hit);
    assign held = acquired_q[channel] || acquire_hit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expected_q[channel]   <= '0;
        acquired_q[channel]   <= 1'b0;
        generation_q[channel] <= '0;
      end else begin
        if (check_expected_update && check_select_q[channel]) begin
          expected_q[channel] <= check_cell_q.sent;
        end
        acquired_q[channel] <= held && !lose;
        generation_q[channel] <= generation_q[channel] + GENERATION_W'(acquire_hit) +
            GENERATION_W'(held && lose);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_expected_q <= 1'b0;
      pair_acquired_q <= 1'b0;
    end else begin
      pair_expected_q <= check_expected_update;
      pair_acquired_q <= check_acquire;
    end
  end

  assign play.expected   = expected_q;
  assign play.generation = generation_q;

  // ==========================================================================
  // Acquisition and lane writes (check + 1)
  // ==========================================================================

  logic [LANES-1:0] word_write_lanes;
  logic [LANES-1:0] lane_write;

  assign word_write_lanes = LANES'(word_write);

  // Word i lands in lane (W - n + i) mod 8
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_write[lane] = word_write_lanes[LANE_W'(lane)-check_cell_q.first[LANE_W-1:0]];
    end
  end

  logic                                 write_plane_q;
  logic [       LANES-1:0]              write_q;
  logic [       LANES-1:0][  ROW_W-1:0] write_row_q;
  logic [       LANES-1:0][OCTET_W-1:0] write_octet_q;
  logic [GENERATION_W-1:0]              write_generation_q;

  always_ff @(posedge clk) begin
    if (!rst_n) write_q <= '0;
    else write_q <= lane_write;
  end

  always_ff @(posedge clk) begin
    write_plane_q      <= check_cell_q.plane;
    write_row_q        <= check_row_q;
    write_octet_q      <= check_octet_q;
    write_generation_q <= check_generation + GENERATION_W'(check_acquire);
  end

  assign play.acquire         = check_acquire;
  assign play.acquire_channel = check_cell_q.channel;
  assign play.acquire_count   = check_cell_q.first;
  assign play.write           = write_q;
  assign play.row             = write_row_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_write
    assign play.tag[lane]  = {write_generation_q, write_octet_q[lane]};
    assign play.data[lane] = lane_word_q[write_plane_q][lane];
  end

  // ==========================================================================
  // Clock recovery sample (check + 1)
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples.valid     <= 1'b0;
      samples.channel   <= '0;
      samples.acquire   <= 1'b0;
      samples.received  <= '0;
      samples.timestamp <= '0;
    end else begin
      samples.valid     <= check_accepted && check_cell_q.ts_valid;
      samples.channel   <= check_cell_q.channel;
      samples.acquire   <= check_acquire;
      samples.received  <= check_cell_q.received;
      samples.timestamp <= check_cell_q.timestamp;
    end
  end

  // ==========================================================================
  // Events (check cycle)
  // ==========================================================================

  logic [EVENT_COUNT_W-1:0] duplicate_count;
  logic [EVENT_COUNT_W-1:0] late_count;
  logic [EVENT_COUNT_W-1:0] overflow_count;

  always_comb begin
    duplicate_count = '0;
    late_count      = '0;
    overflow_count  = '0;
    for (int word = 0; word < WORDS; word++) begin
      duplicate_count = duplicate_count + EVENT_COUNT_W'(word_duplicate[word]);
      late_count      = late_count + EVENT_COUNT_W'(word_late[word]);
      overflow_count  = overflow_count + EVENT_COUNT_W'(word_overflow[word]);
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane_events
    assign events.unreserved[plane] = check_unreserved && check_cell_q.plane == 1'(plane);
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_events
    logic hit;

    assign hit                            = check_select_q[channel];
    assign events.cells_received[channel] = hit && check_accepted;
    assign events.drop_disabled[channel]  = hit && check_disabled;
    assign events.drop_tag[channel]       = hit && check_tag_bad;
    assign events.drop_adapt[channel]     = hit && check_adapt_bad;
    assign events.duplicate[channel]      = hit ? duplicate_count : '0;
    assign events.late[channel]           = hit ? late_count : '0;
    assign events.out_overflow[channel]   = hit ? overflow_count : '0;
    assign events.acquisition[channel]    = hit && check_acquire;
    assign events.acquired[channel]       = acquired_q[channel];
  end

  // ==========================================================================
  // Word number arithmetic
  // ==========================================================================

  // A distance in half range that is negative: the word is behind
  function automatic logic behind_zero(input logic [WORD_NUM_W-1:0] distance);
    return distance[WORD_NUM_W-1];
  endfunction

  // A distance from 1 to 2^15 - 1
  function automatic logic ahead_of_zero(input logic [WORD_NUM_W-1:0] distance);
    return !distance[WORD_NUM_W-1] && distance != '0;
  endfunction

  // A non-negative distance of at least the region size, with the region's
  // row mask 2^OUT_SIZE - 1
  function automatic logic beyond_region(input logic [WORD_NUM_W-1:0] distance,
                                         input logic [BASE_W-1:0] mask);
    logic [OCTET_W-1:0] octets;
    octets = distance[WORD_NUM_W-1:LANE_W];
    return !distance[WORD_NUM_W-1] && (octets & ~OCTET_W'(mask)) != '0;
  endfunction

endmodule
