// ----------------------------------------------------------------------------
// eo_fa_egress_formal.sv : reassembler and playout word order proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_egress_formal #(
    parameter int CHANNELS     = 4,
    parameter int BEATS        = 2,
    parameter int SLOTS        = 16,
    parameter int BUFFER_WORDS = 32,
    parameter bit NEAR_LOADS   = 1'b0
) (
    input logic clk,

    // Timer load and channel enables
    input logic                timer_load,
    input logic [CHANNELS-1:0] out_en,

    // Egress map row and the fields of each plane's cell
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0]                            row_entry,
    input logic                  [eo_fa_pkg::PLANES-1:0]                            cell_present,
    input logic                  [eo_fa_pkg::PLANES-1:0]                            cell_be,
    input logic                  [eo_fa_pkg::PLANES-1:0][        eo_pkg::TAG_W-1:0] cell_tag,
    input logic                  [eo_fa_pkg::PLANES-1:0]                            cell_ts_valid,
    input logic                  [eo_fa_pkg::PLANES-1:0][   eo_fa_pkg::WORDS_W-1:0] cell_words,
    input logic                  [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::WORD_NUM_W-1:0] cell_sent,
    input logic                  [eo_fa_pkg::PLANES-1:0][        eo_pkg::CRC_W-1:0] cell_crc,
    input logic                  [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::WORD_NUM_W-1:0] cell_other,

    // Clock recovery
    input logic [              CHANNELS-1:0] nco_tick,
    input logic                              nco_load,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] nco_load_channel,
    input logic [eo_fa_pkg::PHASE_INT_W-1:0] nco_load_phase,
    input logic                              reacquire,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] reacquire_channel
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int WORDS = BEATS - 1;
  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int STEPS_W = 3;
  localparam int STEPS_WRAP = 1 << GENERATION_W;
  localparam int EPOCH_W = 2;
  localparam int CHECK_PLANE0 = EG_CHECK_PLANE0 - RX_CELL;
  localparam int CHECK_PLANE1 = EG_CHECK_PLANE1 - RX_CELL;
  localparam int FIRST_CYCLE = RX_CELL % CYCLES_PER_SLOT;
  localparam int ROW_CYCLE = EG_MAP_ROW % CYCLES_PER_SLOT;

  typedef logic [WORD_NUM_W-1:0] word_t;
  typedef logic [STEPS_W-1:0] steps_t;

  // A client word carries its own word number and channel in its low bits
  function automatic logic [DATA_W-1:0] client_word(input logic [CHANNEL_W-1:0] channel,
                                                    input word_t number);
    return DATA_W'({channel, number});
  endfunction

  // Generation steps since a write, saturated at one full turn
  function automatic steps_t add_steps(input steps_t steps, input logic [1:0] step);
    return (int'(steps) + int'(step) > STEPS_WRAP) ? steps_t'(STEPS_WRAP) : steps + steps_t'(step);
  endfunction

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only.

  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= rst_n;
  end

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_map_row_if egress_row ();
  eo_fa_cell_if cells ();
  eo_fa_play_write_if #(
      .CHANNELS(CHANNELS),
      .ROW_W   (ROW_W)
  ) play ();
  eo_fa_sample_if samples ();
  eo_fa_nco_if #(.CHANNELS(CHANNELS)) nco ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  logic                 cl_tx_valid;
  logic [CHANNEL_W-1:0] cl_tx_channel;
  logic [   DATA_W-1:0] cl_tx_data;
  logic                 cl_tx_fill;

  assign timer.load                = timer_load;
  assign config_regs.out_en        = out_en;
  assign nco.tick                  = nco_tick;
  assign nco.load                  = nco_load;
  assign nco.load_channel          = nco_load_channel;
  assign nco.load_phase            = nco_load_phase;
  assign samples.reacquire         = reacquire;
  assign samples.reacquire_channel = reacquire_channel;

  eo_fa_reassembler #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_reassembler (
      .clk        (clk),
      .rst_n      (rst_n),
      .timer      (timer),
      .config_regs(config_regs),
      .row        (egress_row),
      .cells      (cells),
      .play       (play),
      .samples    (samples),
      .events     (events)
  );

  eo_fa_playout #(
      .CHANNELS    (CHANNELS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_playout (
      .clk          (clk),
      .rst_n        (rst_n),
      .config_regs  (config_regs),
      .nco          (nco),
      .play         (play),
      .events       (events),
      .cl_tx_valid  (cl_tx_valid),
      .cl_tx_channel(cl_tx_channel),
      .cl_tx_data   (cl_tx_data),
      .cl_tx_fill   (cl_tx_fill)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Free values held for the whole run. Regions are one row each and never
  // move, so every buffer row belongs to exactly one channel.

  logic [CHANNELS-1:0][   BASE_W-1:0] out_base_q;
  logic [CHANNELS-1:0][    TAG_W-1:0] expect_tag_q;
  logic [  DATA_W-1:0]                fill_q;
  logic [    ROWS-1:0][CHANNEL_W-1:0] row_owner;

  always_ff @(posedge clk) begin
    out_base_q   <= out_base_q;
    expect_tag_q <= expect_tag_q;
    fill_q       <= fill_q;
  end

  assign config_regs.out_base   = out_base_q;
  assign config_regs.out_size   = '0;
  assign config_regs.expect_tag = expect_tag_q;
  assign config_regs.fill       = fill_q;

  always_comb begin
    row_owner = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      row_owner[ROW_W'(out_base_q[channel])] = CHANNEL_W'(channel);
      assume (int'(out_base_q[channel]) < ROWS);
      for (int other = 0; other < channel; other++) begin
        assume (out_base_q[channel] != out_base_q[other]);
      end
    end
  end

  // ==========================================================================
  // Slot schedule
  // ==========================================================================
  // The egress row arrives in cycle T + 34 and beat 0 of the next cells in
  // T + 41, from the slot phase of the timer at reset. A timer load is a
  // free pulse that leaves this schedule as it was.

  logic [CYCLE_W-1:0] slot_cycle_q;
  logic [  ROW_W : 0] age_q;
  logic               sweeping;
  logic               beat_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_cycle_q <= '0;
      age_q        <= '0;
      beat_due_q   <= 1'b0;
    end else begin
      slot_cycle_q <= slot_cycle_q + 1'b1;
      if (int'(age_q) < ROWS) age_q <= age_q + 1'b1;
      beat_due_q <= cells.first;
    end
  end

  assign egress_row.valid = rst_n && slot_cycle_q == CYCLE_W'(ROW_CYCLE);
  assign cells.first      = rst_n && slot_cycle_q == CYCLE_W'(FIRST_CYCLE);
  assign sweeping         = rst_n && int'(age_q) < ROWS;

  // ==========================================================================
  // Cells
  // ==========================================================================
  // Beat 0 carries the tag, TS_VALID, n, W and a free CRC, with R, TS and the
  // fields that the reassembler ignores at zero. Beat 1 of a TDM cell
  // carries word W - 1 of the channel that the egress map names when n is 1,
  // and zero otherwise. A best-effort cell carries a free word. Every other
  // beat is zero. The map entries and the word numbers are the only wide
  // free values, so the data path holds few free bits.

  map_entry_t    [PLANES-1:0]             row_q;
  adapt_header_t [PLANES-1:0]             adapt;
  header_t       [PLANES-1:0]             header;
  logic          [PLANES-1:0]             present;
  cell_type_e    [PLANES-1:0]             kind;
  logic          [PLANES-1:0][DATA_W-1:0] data;
  logic          [PLANES-1:0]             present_q;
  cell_type_e    [PLANES-1:0]             kind_q;
  logic          [PLANES-1:0][DATA_W-1:0] beat_q;

  assign egress_row.entry = row_entry;
  assign cells.present    = present;
  assign cells.kind       = kind;
  assign cells.data       = data;

  always_ff @(posedge clk) begin
    if (!rst_n) row_q <= '0;
    else if (egress_row.valid) row_q <= row_entry;
  end

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      adapt[plane]          = '0;
      adapt[plane].ts_valid = cell_ts_valid[plane];
      adapt[plane].words    = cell_words[plane];
      adapt[plane].sent     = cell_sent[plane];
      adapt[plane].crc      = cell_crc[plane];
      header[plane]         = '0;
      header[plane].tag     = cell_tag[plane];
      if (cells.first) begin
        present[plane] = cell_present[plane];
        if (!cell_present[plane]) kind[plane] = CELL_IDLE;
        else if (cell_be[plane]) kind[plane] = CELL_BE;
        else kind[plane] = CELL_TDM;
        data[plane] = cell_present[plane] ? {header[plane], adapt[plane]} : '0;
      end else begin
        present[plane] = present_q[plane];
        kind[plane]    = kind_q[plane];
        data[plane]    = beat_due_q ? beat_q[plane] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      present_q[plane] <= present[plane];
      kind_q[plane]    <= kind[plane];
      if (cells.first) begin
        if (!cell_present[plane]) begin
          beat_q[plane] <= '0;
        end else if (cell_be[plane]) begin
          beat_q[plane] <= client_word('0, cell_other[plane]);
        end else if (cell_words[plane] == WORDS_W'(1)) begin
          beat_q[plane] <= client_word(row_q[plane].channel, cell_sent[plane] - 1'b1);
        end else begin
          beat_q[plane] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Environment assumptions
  // ==========================================================================

  always_comb begin
    // Map rows: a reserved entry names a channel below CHANNELS, and an
    // unreserved entry is zero
    for (int plane = 0; plane < PLANES; plane++) begin
      assume (row_entry[plane].reserved ? int'(row_entry[plane].channel) < CHANNELS :
              row_entry[plane].channel == '0);
    end

    // Clock recovery: a loaded channel has no tick, and requests name a
    // channel below CHANNELS
    if (nco_load) begin
      assume (int'(nco_load_channel) < CHANNELS);
      assume (!nco_tick[nco_load_channel]);
      if (NEAR_LOADS) begin
        assume (WORD_NUM_W'(nco_load_phase - play.played[nco_load_channel] + 16'h4000) < 16'h8000);
      end
    end
    if (reacquire) assume (int'(reacquire_channel) < CHANNELS);
  end

  // ==========================================================================
  // Reference acquisition state
  // ==========================================================================
  // Section 8.2: the acquisition of each cell from its check, the losses,
  // and the generation that steps with both.

  typedef struct packed {
    logic                  tdm;
    map_entry_t            entry;
    logic [TAG_W-1:0]      tag;
    logic                  good;
    logic                  ts_valid;
    logic [WORDS_W-1:0]    count;
    logic [WORD_NUM_W-1:0] sent;
  } cell_t;

  cell_t [    PLANES-1:0] cell_q;
  logic  [CHECK_PLANE1:0] first_trail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) first_trail_q <= '0;
    else first_trail_q <= {first_trail_q[CHECK_PLANE1-1:0], cells.first};
  end

  always_ff @(posedge clk) begin
    if (cells.first) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        cell_q[plane].tdm      <= cell_present[plane] && !cell_be[plane];
        cell_q[plane].entry    <= row_q[plane];
        cell_q[plane].tag      <= cell_tag[plane];
        cell_q[plane].good     <= int'(cell_words[plane]) <= WORDS;
        cell_q[plane].ts_valid <= cell_ts_valid[plane];
        cell_q[plane].count    <= cell_words[plane];
        cell_q[plane].sent     <= cell_sent[plane];
      end
    end
  end

  // SAT solvers cannot show in useful time that two forms of the CRC agree,
  // so the CRC of beat 0 is computed with the reassembler's own function on
  // the beat that its header stage holds. The CRC itself is left to the
  // simulation tests.
  logic [PLANES-1:0] crc_good_q;
  logic              head_crc_good;

  assign head_crc_good = crc16_parallel(
      u_reassembler.head_beat[HEADER_W-1:CRC_W]
  ) == u_reassembler.head_beat[CRC_W-1:0];

  always_ff @(posedge clk) begin
    if (cells.first) crc_good_q[0] <= head_crc_good;
    if (beat_due_q) crc_good_q[1] <= head_crc_good;
  end

  logic                                   check;
  cell_t                                  check_cell;
  logic                                   check_accepted;
  logic                                   expect_acquire;
  logic  [CHANNELS-1:0]                   acquire_hit;
  logic  [CHANNELS-1:0]                   lose;
  logic  [CHANNELS-1:0]                   held;
  logic  [CHANNELS-1:0][             1:0] step;
  logic  [CHANNELS-1:0]                   acquired_q;
  logic  [CHANNELS-1:0][GENERATION_W-1:0] generation_q;
  logic  [CHANNELS-1:0]                   loss_q;
  logic  [CHANNELS-1:0][     EPOCH_W-1:0] epoch_q;

  always_comb begin
    check      = 1'b0;
    check_cell = cell_q[0];
    if (first_trail_q[CHECK_PLANE0-1]) check = 1'b1;
    if (first_trail_q[CHECK_PLANE1-1]) begin
      check      = 1'b1;
      check_cell = cell_q[1];
    end
  end

  assign check_accepted = check && check_cell.tdm && check_cell.entry.reserved &&
      out_en[check_cell.entry.channel] && expect_tag_q[check_cell.entry.channel] == check_cell.tag &&
      check_cell.good && crc_good_q[first_trail_q[CHECK_PLANE1-1]];
  assign expect_acquire = check_accepted && check_cell.ts_valid &&
      !acquired_q[check_cell.entry.channel];

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      acquire_hit[channel] = play.acquire && play.acquire_channel == CHANNEL_W'(channel);
      lose[channel] = !out_en[channel] || timer_load ||
          (reacquire && reacquire_channel == CHANNEL_W'(channel) && !acquire_hit[channel]);
      held[channel] = acquired_q[channel] || acquire_hit[channel];
      step[channel] = 2'(acquire_hit[channel]) + 2'(held[channel] && lose[channel]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acquired_q   <= '0;
      generation_q <= '0;
      loss_q       <= '0;
      epoch_q      <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        acquired_q[channel]   <= held[channel] && !lose[channel];
        generation_q[channel] <= generation_q[channel] + GENERATION_W'(step[channel]);
        loss_q[channel]       <= held[channel] && lose[channel];
        epoch_q[channel]      <= epoch_q[channel] + EPOCH_W'(acquire_hit[channel]);
      end
    end
  end

  // ==========================================================================
  // Buffer entries
  // ==========================================================================
  // Each entry keeps the word number written to it by the reassembler and
  // the generation steps of its channel since the write, which are zero
  // while the write belongs to the current generation. The sweep clears row
  // r in cycle r after reset in every lane without a write.

  logic   [LANES-1:0][ROWS-1:0] written_q;
  word_t  [LANES-1:0][ROWS-1:0] word_q;
  steps_t [LANES-1:0][ROWS-1:0] steps_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [CHANNEL_W-1:0] owner;
        owner = row_owner[row];
        if (!rst_n) begin
          written_q[lane][row] <= 1'b0;
        end else if (play.write[lane] && int'(play.row[lane]) == row) begin
          written_q[lane][row] <= 1'b1;
          word_q[lane][row]    <= play.data[lane][WORD_NUM_W-1:0];
          steps_q[lane][row]   <= add_steps(steps_t'(loss_q[owner]), step[owner]);
        end else begin
          if (sweeping && !play.write[lane] && int'(age_q) == row) written_q[lane][row] <= 1'b0;
          steps_q[lane][row] <= add_steps(steps_q[lane][row], step[owner]);
        end
      end
    end
  end

  // ==========================================================================
  // Picks in flight
  // ==========================================================================
  // A pick of cycle y is reported in y + 1, reads its entry in y + 2 and
  // leaves in y + 4. Word k is the channel's played count in cycle y.

  typedef struct packed {
    logic                 valid;
    logic [CHANNEL_W-1:0] channel;
    word_t                word;
    logic                 acquired;
    logic [EPOCH_W-1:0]   epoch;
    logic                 swept;
    logic                 holds;
    logic                 stale_match;
  } pick_t;

  logic  [CHANNELS-1:0][WORD_NUM_W-1:0] past_played;
  logic  [CHANNELS-1:0]                 past_acquire_hit;
  word_t                                past_acquire_count;
  logic  [CHANNELS-1:0][   EPOCH_W-1:0] past_epoch;
  pick_t                                reported;
  pick_t                                read_q;
  pick_t                                compare_q;
  pick_t                                leave_q;
  pick_t                                read_entry;

  always_ff @(posedge clk) begin
    past_played        <= play.played;
    past_acquire_hit   <= acquire_hit;
    past_acquire_count <= play.acquire_count;
    past_epoch         <= epoch_q;
  end

  always_comb begin
    reported          = '0;
    reported.valid    = past_valid && play.picked;
    reported.channel  = play.picked_channel;
    reported.word     = past_played[play.picked_channel];
    reported.acquired = past_acquire_hit[play.picked_channel];
    reported.epoch    = past_epoch[play.picked_channel];
  end

  // Entry of the pick in its read cycle
  always_comb begin
    logic [LANE_W-1:0] lane;
    logic [ ROW_W-1:0] row;
    read_entry = read_q;
    lane = read_q.word[LANE_W-1:0];
    row = ROW_W'(out_base_q[read_q.channel]);
    read_entry.swept = sweeping;
    read_entry.holds = written_q[lane][row] && word_q[lane][row] == read_q.word &&
        steps_q[lane][row] == '0;
    read_entry.stale_match = written_q[lane][row] && word_q[lane][row] == read_q.word &&
        int'(steps_q[lane][row]) >= STEPS_WRAP;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q    <= '0;
      compare_q <= '0;
      leave_q   <= '0;
    end else begin
      read_q    <= reported;
      compare_q <= read_entry;
      leave_q   <= compare_q;
    end
  end

  // ==========================================================================
  // Words left per acquisition
  // ==========================================================================

  logic  [CHANNELS-1:0] left_seen_q;
  word_t [CHANNELS-1:0] left_word_q;
  logic                 leave_data;
  logic                 leave_current;
  word_t                leave_gap;

  assign leave_data    = leave_q.valid && cl_tx_valid && !cl_tx_fill;
  assign leave_current = leave_q.epoch == epoch_q[leave_q.channel];
  assign leave_gap     = leave_q.word - left_word_q[leave_q.channel];

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!rst_n || acquire_hit[channel]) begin
        left_seen_q[channel] <= 1'b0;
      end else if (leave_data && leave_current && leave_q.channel == CHANNEL_W'(channel)) begin
        left_seen_q[channel] <= 1'b1;
        left_word_q[channel] <= leave_q.word;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // Acquisition and channel state of section 8.2
      assert (play.acquire == expect_acquire);
      if (expect_acquire) begin
        assert (play.acquire_channel == check_cell.entry.channel);
        assert (play.acquire_count == check_cell.sent - WORD_NUM_W'(check_cell.count));
      end
      assert (events.acquired == acquired_q);
      assert (play.generation == generation_q);

      // Played count: one step per pick, or the count of an acquisition
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (past_acquire_hit[channel]) begin
          assert (play.played[channel] == past_acquire_count);
        end else begin
          assert (play.played[channel] == past_played[channel] +
                  WORD_NUM_W'(play.picked && play.picked_channel == CHANNEL_W'(channel)));
        end
      end

      // A write lands in the lane and region of its word, with the tag of
      // its word and generation
      for (int lane = 0; lane < LANES; lane++) begin
        if (play.write[lane]) begin
          logic  [CHANNEL_W-1:0] owner;
          word_t                 number;
          owner  = row_owner[play.row[lane]];
          number = play.data[lane][WORD_NUM_W-1:0];
          assert (play.data[lane] == client_word(owner, number));
          assert (int'(number[LANE_W-1:0]) == lane);
          assert (play.tag[lane] == {generation_q[owner] - GENERATION_W'(loss_q[owner]),
                                     number[WORD_NUM_W-1:LANE_W]});
        end
      end

      // Every pick leaves four cycles later on its own channel
      assert (cl_tx_valid == leave_q.valid);
      if (leave_q.valid) begin
        assert (cl_tx_channel == leave_q.channel);

        // Data only for an entry that holds the word in the current
        // generation (or one that survived four generation steps unwritten,
        // which section 9.3 leaves uncovered), and fill only where it does
        // not
        if (!cl_tx_fill) begin
          assert (cl_tx_data == client_word(leave_q.channel, leave_q.word));
          assert (!leave_q.acquired && !leave_q.swept);
          assert (leave_q.holds || leave_q.stale_match);
        end else begin
          assert (cl_tx_data == fill_q);
          assert (leave_q.acquired || leave_q.swept || !leave_q.holds);
        end

        // In order and never twice within one acquisition
        if (leave_data && leave_current && left_seen_q[leave_q.channel]) begin
          assert (leave_gap != '0 && !leave_gap[WORD_NUM_W-1]);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A data word, a second data word of one acquisition, a fill word for an
  // absent word, and a data word after two generation steps
  always_ff @(posedge clk) begin
    if (past_valid) begin
      cover (leave_data);
      cover (leave_data && left_seen_q[leave_q.channel] && leave_current);
      cover (leave_q.valid && cl_tx_fill && !leave_q.acquired && !leave_q.swept);
      cover (leave_data && leave_q.channel != '0 && generation_q[leave_q.channel] == 2'd2);
    end
  end

endmodule

`endif
