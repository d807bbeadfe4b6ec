// ----------------------------------------------------------------------------
// eo_fa_egress_tb.sv : reassembler and playout against a cycle model
// ----------------------------------------------------------------------------

module eo_fa_egress_tb #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT,
    parameter int ACTIVE       = 6,
    parameter int CYCLES       = 40000,
    parameter int SEED         = 1
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int WORDS = BEATS - 1;
  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int SIZE = size_code_max(BUFFER_WORDS) < 2 ? size_code_max(BUFFER_WORDS) : 2;
  localparam int REGION_ROWS = 2 ** SIZE;
  localparam int DEPTH = 8 * REGION_ROWS;
  localparam int USED = ACTIVE < CHANNELS ? ACTIVE : CHANNELS;
  localparam int RESET_AGAIN = CYCLES / 2;

  typedef struct packed {
    logic                  written;
    logic [PLAY_TAG_W-1:0] tag;
    logic [DATA_W-1:0]     data;
  } entry_t;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic                                            timer_load = 1'b0;
  logic       [   CHANNELS-1:0]                    out_en = '0;
  logic       [   CHANNELS-1:0][       BASE_W-1:0] out_base = '0;
  logic       [   CHANNELS-1:0][       SIZE_W-1:0] out_size = '0;
  logic       [   CHANNELS-1:0][        TAG_W-1:0] expect_tag = '0;
  logic       [     DATA_W-1:0]                    fill = '0;
  logic                                            row_valid = 1'b0;
  map_entry_t [     PLANES-1:0]                    row_entry = '0;
  logic                                            cell_first = 1'b0;
  logic       [     PLANES-1:0]                    cell_present = '0;
  cell_type_e [     PLANES-1:0]                    cell_kind = '{default: CELL_IDLE};
  logic       [     PLANES-1:0][       DATA_W-1:0] cell_data = '0;
  logic                                            nco_load = 1'b0;
  logic       [   CHANNELS-1:0]                    nco_tick = '0;
  logic       [  CHANNEL_W-1:0]                    nco_load_channel = '0;
  logic       [PHASE_INT_W-1:0]                    nco_load_phase = '0;
  logic                                            reacquire = 1'b0;
  logic       [  CHANNEL_W-1:0]                    reacquire_channel = '0;

  logic                                            sample_valid;
  logic       [  CHANNEL_W-1:0]                    sample_channel;
  logic                                            sample_acquire;
  logic       [ WORD_NUM_W-1:0]                    sample_received;
  logic       [     TIME_W-1:0]                    sample_timestamp;
  logic       [   CHANNELS-1:0][   WORD_NUM_W-1:0] expected;
  logic       [   CHANNELS-1:0][   WORD_NUM_W-1:0] played;
  logic       [   CHANNELS-1:0]                    acquired;
  logic       [   CHANNELS-1:0]                    acquisition;
  logic       [     PLANES-1:0]                    unreserved;
  logic       [   CHANNELS-1:0]                    cells_received;
  logic       [   CHANNELS-1:0]                    drop_disabled;
  logic       [   CHANNELS-1:0]                    drop_tag;
  logic       [   CHANNELS-1:0]                    drop_adapt;
  logic       [   CHANNELS-1:0][EVENT_COUNT_W-1:0] duplicate;
  logic       [   CHANNELS-1:0][EVENT_COUNT_W-1:0] out_overflow;
  logic       [   CHANNELS-1:0][EVENT_COUNT_W-1:0] late;
  logic       [   CHANNELS-1:0]                    played_word;
  logic       [   CHANNELS-1:0]                    fill_lost;
  logic       [   CHANNELS-1:0]                    fill_underrun;
  logic                                            cl_tx_valid;
  logic       [  CHANNEL_W-1:0]                    cl_tx_channel;
  logic       [     DATA_W-1:0]                    cl_tx_data;
  logic                                            cl_tx_fill;

  eo_fa_egress_unit #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .timer_load       (timer_load),
      .out_en           (out_en),
      .out_base         (out_base),
      .out_size         (out_size),
      .expect_tag       (expect_tag),
      .fill             (fill),
      .row_valid        (row_valid),
      .row_entry        (row_entry),
      .cell_first       (cell_first),
      .cell_present     (cell_present),
      .cell_kind        (cell_kind),
      .cell_data        (cell_data),
      .nco_load         (nco_load),
      .nco_tick         (nco_tick),
      .nco_load_channel (nco_load_channel),
      .nco_load_phase   (nco_load_phase),
      .sample_valid     (sample_valid),
      .sample_channel   (sample_channel),
      .sample_acquire   (sample_acquire),
      .sample_received  (sample_received),
      .sample_timestamp (sample_timestamp),
      .reacquire        (reacquire),
      .reacquire_channel(reacquire_channel),
      .expected         (expected),
      .played           (played),
      .acquired         (acquired),
      .acquisition      (acquisition),
      .unreserved       (unreserved),
      .cells_received   (cells_received),
      .drop_disabled    (drop_disabled),
      .drop_tag         (drop_tag),
      .drop_adapt       (drop_adapt),
      .duplicate        (duplicate),
      .out_overflow     (out_overflow),
      .late             (late),
      .played_word      (played_word),
      .fill_lost        (fill_lost),
      .fill_underrun    (fill_underrun),
      .cl_tx_valid      (cl_tx_valid),
      .cl_tx_channel    (cl_tx_channel),
      .cl_tx_data       (cl_tx_data),
      .cl_tx_fill       (cl_tx_fill)
  );

  always #1 clk = !clk;

  // ==========================================================================
  // Word arithmetic of the specification
  // ==========================================================================

  // a is behind b when (b - a) mod 2^16 lies from 1 to 2^15
  function automatic bit behind(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] distance;
    distance = b - a;
    return distance >= 1 && distance <= 16'h8000;
  endfunction

  // a is ahead of b when (a - b) mod 2^16 lies from 1 to 2^15 - 1
  function automatic bit ahead(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] distance;
    distance = a - b;
    return distance >= 1 && distance < 16'h8000;
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int part = 0; part < DATA_W / 32; part++) word[32*part+:32] = $urandom;
    return word;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    bit                    tdm;
    map_entry_t            entry;
    logic [TAG_W-1:0]      tag;
    bit                    good;
    bit                    ts_valid;
    int                    count;
    logic [WORD_NUM_W-1:0] sent;
    logic [WORD_NUM_W-1:0] received;
    logic [TIME_W-1:0]     timestamp;
    logic [DATA_W-1:0]     beat[BEATS];
  } cell_t;

  typedef struct {
    bit                    valid;
    int                    channel;
    logic [WORD_NUM_W-1:0] word;
    bit                    acquired;
  } pick_t;

  typedef struct {
    bit                valid;
    int                channel;
    bit                match;
    bit                lost;
    logic [DATA_W-1:0] data;
  } out_t;

  logic       [  WORD_NUM_W-1:0] m_expected    [CHANNELS];
  logic       [  WORD_NUM_W-1:0] m_played      [CHANNELS];
  logic       [  WORD_NUM_W-1:0] m_backlog     [CHANNELS];
  bit                            m_acquired    [CHANNELS];
  logic       [GENERATION_W-1:0] m_generation  [CHANNELS];
  int                            m_pointer;
  entry_t                        m_memory      [   LANES] [ROWS];
  map_entry_t [      PLANES-1:0] m_row;
  cell_t                         m_cell        [  PLANES];
  int                            m_since_first;
  int                            m_cycle;

  // Pipelines of the model: lane writes, picks, outputs and the sample
  bit                            w_valid       [   LANES];
  logic       [       ROW_W-1:0] w_row         [   LANES];
  entry_t                        w_entry       [   LANES];
  pick_t                         m_pick        [       2];
  out_t                          m_out         [       2];
  bit                            s_valid;
  int                            s_channel;
  bit                            s_acquire;
  logic       [  WORD_NUM_W-1:0] s_received;
  logic       [      TIME_W-1:0] s_timestamp;

  // Reassembler events of the cycle
  bit                            e_unreserved  [  PLANES];
  bit                            e_received    [CHANNELS];
  bit                            e_disabled    [CHANNELS];
  bit                            e_tag         [CHANNELS];
  bit                            e_adapt       [CHANNELS];
  int                            e_duplicate   [CHANNELS];
  int                            e_late        [CHANNELS];
  int                            e_overflow    [CHANNELS];
  bit                            e_acquire     [CHANNELS];

  // Outcome totals
  int                            errors = 0;
  int                            total         [string];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", m_cycle, what);
  endtask

  task automatic model_reset();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      m_expected[channel]   = '0;
      m_played[channel]     = '0;
      m_backlog[channel]    = '0;
      m_acquired[channel]   = 1'b0;
      m_generation[channel] = '0;
    end
    m_pointer     = 0;
    m_row         = '0;
    m_since_first = 100;
    m_cycle       = 0;
    foreach (w_valid[lane]) w_valid[lane] = 1'b0;
    foreach (m_pick[index]) m_pick[index].valid = 1'b0;
    foreach (m_out[index]) m_out[index].valid = 1'b0;
    s_valid = 1'b0;
  endtask

  function automatic int region_row(input int channel, input logic [WORD_NUM_W-1:0] word);
    return int'(out_base[channel]) + (int'(word[15:3]) % (2 ** int'(out_size[channel])));
  endfunction

  // ==========================================================================
  // Model cycle
  // ==========================================================================
  // Runs at the edge that ends cycle m_cycle. Every value read is the value
  // of that cycle, and every value written is the value of the next cycle.

  task automatic model_cycle();
    logic   [  WORD_NUM_W-1:0] expected_now  [CHANNELS];
    logic   [  WORD_NUM_W-1:0] played_now    [CHANNELS];
    logic   [GENERATION_W-1:0] generation_now[CHANNELS];
    bit                        acquire_hit   [CHANNELS];
    logic   [  WORD_NUM_W-1:0] acquire_count [CHANNELS];
    int                        check_plane;
    bit                        pick_valid;
    int                        pick_channel;
    bit                        next_w_valid  [   LANES];
    logic   [       ROW_W-1:0] next_w_row    [   LANES];
    entry_t                    next_w_entry  [   LANES];
    bit                        next_s_valid;
    out_t                      read_now;

    expected_now   = m_expected;
    played_now     = m_played;
    generation_now = m_generation;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      e_received[channel]  = 0;
      e_disabled[channel]  = 0;
      e_tag[channel]       = 0;
      e_adapt[channel]     = 0;
      e_duplicate[channel] = 0;
      e_late[channel]      = 0;
      e_overflow[channel]  = 0;
      e_acquire[channel]   = 0;
      acquire_hit[channel] = 0;
    end
    foreach (e_unreserved[plane]) e_unreserved[plane] = 0;
    foreach (next_w_valid[lane]) next_w_valid[lane] = 0;
    next_s_valid = 0;

    // Cell check, plane 0 in T + 48 and plane 1 in T + 49
    check_plane  = m_since_first == 7 ? 0 : m_since_first == 8 ? 1 : -1;
    if (check_plane >= 0 && m_cell[check_plane].tdm) begin
      cell_t                  item;
      int                     channel;
      logic  [WORD_NUM_W-1:0] first;
      logic  [WORD_NUM_W-1:0] expected_count;
      logic  [WORD_NUM_W-1:0] played_count;
      bit                     acquire;
      item    = m_cell[check_plane];
      channel = int'(item.entry.channel);
      if (!item.entry.reserved) e_unreserved[check_plane] = 1;
      else if (!out_en[channel]) e_disabled[channel] = 1;
      else if (expect_tag[channel] != item.tag) e_tag[channel] = 1;
      else if (!item.good) e_adapt[channel] = 1;
      else begin
        e_received[channel] = 1;
        first               = item.sent - WORD_NUM_W'(item.count);
        expected_count      = expected_now[channel];
        played_count        = played_now[channel];
        acquire             = item.ts_valid && !m_acquired[channel];
        if (acquire) begin
          expected_count         = first;
          played_count           = first;
          e_acquire[channel]     = 1;
          acquire_hit[channel]   = 1;
          acquire_count[channel] = first;
        end
        for (int word = 0; word < item.count; word++) begin
          logic [WORD_NUM_W-1:0] number;
          number = first + WORD_NUM_W'(word);
          if (behind(number, expected_count)) e_duplicate[channel]++;
          else if (behind(number, played_count)) e_late[channel]++;
          else if (int'(WORD_NUM_W'(number - played_count)) >= 8 * (2 ** int'(out_size[channel])))
            e_overflow[channel]++;
          else begin
            int lane;
            lane = int'(number[2:0]);
            next_w_valid[lane] = 1;
            next_w_row[lane] = ROW_W'(region_row(channel, number));
            next_w_entry[lane].written = 1'b1;
            next_w_entry[lane].tag = {
              generation_now[channel] + GENERATION_W'(acquire), number[15:3]
            };
            next_w_entry[lane].data = item.beat[word+1];
          end
        end
        if (acquire || ahead(item.sent, expected_count)) m_expected[channel] = item.sent;
        if (item.ts_valid) begin
          next_s_valid = 1;
          s_channel    = channel;
          s_acquire    = acquire;
          s_received   = item.received;
          s_timestamp  = item.timestamp;
        end
      end
    end

    // Pick: the first requesting channel at or after the pointer
    pick_valid   = 0;
    pick_channel = 0;
    for (int step = 0; step < CHANNELS && !pick_valid; step++) begin
      int channel;
      channel = (m_pointer + step) % CHANNELS;
      if (out_en[channel] && !m_backlog[channel][15] && m_backlog[channel] != 0) begin
        pick_valid   = 1;
        pick_channel = channel;
      end
    end
    if (pick_valid) m_pointer = (pick_channel + 1) % CHANNELS;

    // Lane read of the pick of two cycles back
    read_now.valid = 0;
    if (m_pick[1].valid) begin
      pick_t  pick;
      entry_t entry;
      pick = m_pick[1];
      entry = m_memory[int'(pick.word[2:0])][region_row(pick.channel, pick.word)];
      read_now.valid = 1;
      read_now.channel = pick.channel;
      read_now.match = !pick.acquired && m_cycle >= ROWS && entry.written &&
          entry.tag == {generation_now[pick.channel], pick.word[15:3]};
      read_now.lost = !read_now.match && !pick.acquired &&
          behind(pick.word, expected_now[pick.channel]);
      read_now.data = entry.data;
    end

    // Played counts and due backlogs
    for (int channel = 0; channel < CHANNELS; channel++) begin
      bit picked_here;
      picked_here = pick_valid && pick_channel == channel;
      if (acquire_hit[channel]) m_played[channel] = acquire_count[channel];
      else m_played[channel] = played_now[channel] + WORD_NUM_W'(picked_here);
      if (acquire_hit[channel] || !out_en[channel]) m_backlog[channel] = '0;
      else if (nco_load && int'(nco_load_channel) == channel)
        m_backlog[channel] = nco_load_phase - m_played[channel];
      else
        m_backlog[channel] = m_backlog[channel] + WORD_NUM_W'(nco_tick[channel]) -
            WORD_NUM_W'(picked_here);
    end

    // Acquisition state and generation
    for (int channel = 0; channel < CHANNELS; channel++) begin
      bit lose;
      bit held;
      lose = !out_en[channel] || timer_load ||
          (reacquire && int'(reacquire_channel) == channel && !acquire_hit[channel]);
      held = m_acquired[channel] || acquire_hit[channel];
      m_acquired[channel] = held && !lose;
      m_generation[channel] = generation_now[channel] + GENERATION_W'(acquire_hit[channel]) +
          GENERATION_W'(held && lose);
    end

    // Buffer writes of this cycle and the sweep after rst_n
    for (int lane = 0; lane < LANES; lane++) begin
      if (w_valid[lane]) m_memory[lane][w_row[lane]] = w_entry[lane];
      else if (m_cycle < ROWS) m_memory[lane][m_cycle] = '0;
    end

    // Pipelines
    m_pick[1]          = m_pick[0];
    m_pick[0].valid    = pick_valid;
    m_pick[0].channel  = pick_channel;
    m_pick[0].word     = played_now[pick_channel];
    m_pick[0].acquired = pick_valid && acquire_hit[pick_channel];
    m_out[1]           = m_out[0];
    if (m_out[1].valid && !m_out[1].match) m_out[1].data = fill;
    m_out[0] = read_now;
    w_valid  = next_w_valid;
    w_row    = next_w_row;
    w_entry  = next_w_entry;
    s_valid  = next_s_valid;
  endtask

  // ==========================================================================
  // Comparison
  // ==========================================================================
  // The state and the pipelined outputs are compared before the model cycle
  // and the check events after it.

  task automatic compare_state();
    out_t out;
    out = m_out[1];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (expected[channel] != m_expected[channel]) fail($sformatf("E of channel %0d", channel));
      if (played[channel] != m_played[channel]) fail($sformatf("played of channel %0d", channel));
      if (acquired[channel] != m_acquired[channel])
        fail($sformatf("acquired of channel %0d", channel));
      if (played_word[channel] != (out.valid && out.channel == channel && out.match) ||
          fill_lost[channel] != (out.valid && out.channel == channel && !out.match && out.lost) ||
          fill_underrun[channel] != (out.valid && out.channel == channel && !out.match &&
                                     !out.lost))
        fail($sformatf("playout events of channel %0d", channel));
    end
    if (cl_tx_valid != out.valid) fail("cl_tx_valid");
    else if (out.valid) begin
      if (int'(cl_tx_channel) != out.channel) fail("cl_tx_channel");
      if (cl_tx_fill != !out.match) fail("cl_tx_fill");
      if (cl_tx_data != out.data) fail("cl_tx_data");
      if (out.match) total["played"]++;
      else if (out.lost) total["lost"]++;
      else total["underrun"]++;
    end else if (cl_tx_channel != '0 || cl_tx_data != '0 || cl_tx_fill) begin
      fail("egress data without valid");
    end
    if (sample_valid != s_valid) fail("sample_valid");
    else if (s_valid && (int'(sample_channel) != s_channel || sample_acquire != s_acquire ||
                         sample_received != s_received || sample_timestamp != s_timestamp))
      fail("sample fields");
  endtask

  task automatic compare_events();
    for (int plane = 0; plane < PLANES; plane++) begin
      if (unreserved[plane] != e_unreserved[plane]) fail($sformatf("unreserved[%0d]", plane));
      if (e_unreserved[plane]) total["unreserved"]++;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (cells_received[channel] != e_received[channel] ||
          drop_disabled[channel] != e_disabled[channel] ||
          drop_tag[channel] != e_tag[channel] || drop_adapt[channel] != e_adapt[channel] ||
          acquisition[channel] != e_acquire[channel])
        fail($sformatf("item events of channel %0d", channel));
      if (int'(duplicate[channel]) != e_duplicate[channel] ||
          int'(late[channel]) != e_late[channel] ||
          int'(out_overflow[channel]) != e_overflow[channel])
        fail($sformatf(
             "word events of channel %0d: %0d %0d %0d, model %0d %0d %0d",
             channel,
             duplicate[channel],
             late[channel],
             out_overflow[channel],
             e_duplicate[channel],
             e_late[channel],
             e_overflow[channel]
             ));
      total["duplicate"] += e_duplicate[channel];
      total["late"] += e_late[channel];
      total["overflow"] += e_overflow[channel];
      total["tag"] += int'(e_tag[channel]);
      total["adapt"] += int'(e_adapt[channel]);
      total["disabled"] += int'(e_disabled[channel]);
      total["acquire"] += int'(e_acquire[channel]);
      total["received"] += int'(e_received[channel]);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  logic  [WORD_NUM_W-1:0] far_sent       [CHANNELS];
  cell_t                  next_cell      [  PLANES];
  int                     tick_per_mille;

  function automatic cell_t make_cell(input int channel);
    cell_t                          item;
    logic          [    DATA_W-1:0] beat0;
    adapt_header_t                  adapt;
    logic          [WORD_NUM_W-1:0] first;
    int                             mode;
    item.tdm   = 1;
    item.count = $urandom_range(WORDS, 0);
    mode       = $urandom_range(99, 0);
    if (mode < 60) begin
      first = far_sent[channel];
    end else if (mode < 70) begin
      first = far_sent[channel] - WORD_NUM_W'($urandom_range(2 * WORDS + 2, 1));
    end else if (mode < 80) begin
      first = far_sent[channel] + WORD_NUM_W'($urandom_range(10, 1));
    end else if (mode < 84) begin
      first = WORD_NUM_W'($urandom);
    end else begin
      first = m_played[channel] + WORD_NUM_W'($urandom_range(DEPTH + 8, 0)) - 16'd4;
    end
    item.sent = first + WORD_NUM_W'(item.count);
    if (mode < 80 && ahead(item.sent, far_sent[channel])) far_sent[channel] = item.sent;
    item.ts_valid  = $urandom_range(9, 0) != 0;
    item.received  = WORD_NUM_W'($urandom);
    item.timestamp = TIME_W'($urandom);
    item.tag       = $urandom_range(24, 0) != 0 ? expect_tag[channel] : TAG_W'($urandom);
    for (int beat = 1; beat < BEATS; beat++) item.beat[beat] = random_word();

    adapt           = '0;
    adapt.ts_valid  = item.ts_valid;
    adapt.words     = WORDS_W'(item.count);
    adapt.sent      = item.sent;
    adapt.received  = item.received;
    adapt.timestamp = item.timestamp;
    adapt.zero_low  = $urandom_range(7, 0) == 0 ? 48'h1 : 48'h0;
    adapt.crc       = crc16_header({adapt[HEADER_W-1:CRC_W], 16'h0});
    item.good       = 1;
    if ($urandom_range(29, 0) == 0) begin
      adapt.crc = adapt.crc ^ 16'h0100;
      item.good = 0;
    end else if ($urandom_range(39, 0) == 0) begin
      adapt.words = WORDS_W'($urandom_range(15, BEATS));
      adapt.crc   = crc16_header({adapt[HEADER_W-1:CRC_W], 16'h0});
      item.good   = 0;
    end
    beat0                     = random_word();
    beat0[DATA_W-1-:HEADER_W] = '0;
    beat0[DATA_W-1-:TYPE_W]   = CELL_TDM;
    beat0[DATA_W-9-:TAG_W]    = item.tag;
    beat0[HEADER_W-1:0]       = adapt;
    item.beat[0]              = beat0;
    return item;
  endfunction

  // Inputs of cycle m_cycle, set between edges
  task automatic drive_cycle();
    int phase;
    phase     = m_cycle % CYCLES_PER_SLOT;

    // Egress map row in T + 34, cells from T + 41
    row_valid = phase == 2;
    if (row_valid) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        row_entry[plane].reserved = $urandom_range(11, 0) != 0;
        row_entry[plane].channel  = CHANNEL_W'($urandom_range(USED - 1, 0));
      end
    end
    cell_first = phase == 1;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (cell_first) begin
        int kind;
        kind                   = $urandom_range(19, 0);
        next_cell[plane]       = make_cell(int'(m_row[plane].channel));
        next_cell[plane].entry = m_row[plane];
        if (kind == 0) next_cell[plane].tdm = 0;
        cell_present[plane] = kind != 0 && kind != 1;
        cell_kind[plane]    = kind == 2 ? CELL_BE : kind <= 1 ? CELL_IDLE : CELL_TDM;
        if (kind == 2) next_cell[plane].tdm = 0;
        if (kind == 1) next_cell[plane].tdm = 0;
        cell_data[plane] = cell_present[plane] ? next_cell[plane].beat[0] : '0;
      end else if (m_since_first < BEATS && cell_present[plane]) begin
        cell_data[plane] = next_cell[plane].beat[m_since_first];
      end else begin
        cell_present[plane] = 0;
        cell_kind[plane]    = CELL_IDLE;
        cell_data[plane]    = '0;
      end
    end

    // Settings
    for (int channel = 0; channel < USED; channel++) begin
      if (m_cycle == 20) out_en[channel] = 1'b1;
      else if (out_en[channel] && $urandom_range(2999, 0) == 0) out_en[channel] = 1'b0;
      else if (!out_en[channel] && m_cycle > 20 && $urandom_range(199, 0) == 0)
        out_en[channel] = 1'b1;
      if ($urandom_range(9999, 0) == 0) expect_tag[channel] = TAG_W'($urandom);
    end
    if ($urandom_range(499, 0) == 0) fill = random_word();

    // Clock recovery and timer
    timer_load        = $urandom_range(3999, 0) == 0;
    reacquire         = $urandom_range(299, 0) == 0;
    reacquire_channel = CHANNEL_W'($urandom_range(USED - 1, 0));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      nco_tick[channel] = channel < USED && $urandom_range(999, 0) < tick_per_mille;
    end
    nco_load         = $urandom_range(149, 0) == 0;
    nco_load_channel = CHANNEL_W'($urandom_range(USED - 1, 0));
    nco_load_phase   = m_played[nco_load_channel] + WORD_NUM_W'($urandom_range(8, 0)) - 16'd2;
    if (nco_load) nco_tick[nco_load_channel] = 1'b0;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_init
    initial begin
      for (int row = 0; row < ROWS; row++) begin
        entry_t entry;
        entry.written                                 = 1'($urandom);
        entry.tag                                     = PLAY_TAG_W'($urandom);
        entry.data                                    = random_word();
        dut.u_playout.g_lane[lane].u_lane.memory[row] = entry;
        m_memory[lane][row]                           = entry;
      end
    end
  end

  initial begin
    void'($urandom(SEED));
    tick_per_mille = (1000 * 2 * 17 * WORDS) / (20 * 2 * USED * CYCLES_PER_SLOT);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      far_sent[channel]   = WORD_NUM_W'($urandom);
      expect_tag[channel] = TAG_W'($urandom);
      out_base[channel]   = BASE_W'(channel * REGION_ROWS % ROWS);
      out_size[channel]   = SIZE_W'(SIZE);
    end
    model_reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drive_cycle();
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (!rst_n) begin
        model_reset();
      end else begin
        compare_state();
        model_cycle();
        compare_events();
        if (cell_first) begin
          m_cell        = next_cell;
          m_since_first = 1;
        end else begin
          m_since_first++;
        end
        if (row_valid) m_row = row_entry;
        m_cycle++;
      end
      @(negedge clk);
      rst_n = !(cycle >= RESET_AGAIN && cycle < RESET_AGAIN + 3);
      if (rst_n) drive_cycle();
      else begin
        cell_first = 0;
        row_valid  = 0;
      end
    end
    $display("egress: %0d cycles, %0d errors", CYCLES, errors);
    foreach (total[name]) $display("  %-10s %0d", name, total[name]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
