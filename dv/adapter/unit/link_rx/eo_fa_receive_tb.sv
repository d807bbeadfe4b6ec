// ----------------------------------------------------------------------------
// eo_fa_receive_tb.sv : timer and link receivers against a cycle model
// ----------------------------------------------------------------------------
// The model below follows the interface specification (sections 4.1 to 4.4,
// 5 and 10.2) one cycle at a time, and every output of the timer and of both
// link receivers is compared with it in every cycle.

module eo_fa_receive_tb #(
    parameter int BEATS = 8,
    parameter int SLOTS = 1024
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam longint POSITIONS = longint'(1) << (FRAME_W + SLOT_BITS);
  localparam longint RANGE = POSITIONS * CYCLES_PER_SLOT;
  localparam int ALIGN = 19;
  localparam int BASE = 200;
  localparam longint FIRST_STAMP = longint'(1000) * SLOTS + 3;
  localparam int RUN_CYCLES = 1400;
  localparam int TX_OFFSET_VALUE = -37;
  localparam int TX_OFFSET_CYCLE = 900;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [PLANES-1:0]               fab_rx_valid;
  logic [PLANES-1:0][  DATA_W-1:0] fab_rx_data;
  logic [PLANES-1:0]               be_rx_header_valid;
  logic [PLANES-1:0][HEADER_W-1:0] be_rx_header;
  logic [PLANES-1:0]               be_rx_beat_valid;
  logic [PLANES-1:0][  BEAT_W-1:0] be_rx_beat;
  logic [PLANES-1:0][  DATA_W-1:0] be_rx_data;
  logic [PLANES-1:0]               cell_first;

  always #1 clk = !clk;

  eo_fa_timer_if timer ();
  eo_fa_rx_header_if headers ();
  eo_fa_cell_if cells ();
  eo_fa_config_if config_regs ();
  eo_fa_event_if events ();

  assign config_regs.in_en      = '0;
  assign config_regs.out_en     = '0;
  assign config_regs.in_base    = '0;
  assign config_regs.in_size    = '0;
  assign config_regs.out_base   = '0;
  assign config_regs.out_size   = '0;
  assign config_regs.conn_tag   = '0;
  assign config_regs.expect_tag = '0;
  assign config_regs.fill       = '0;
  assign config_regs.tx_en      = '0;
  assign config_regs.ref_plane  = 1'b0;
  assign config_regs.rx_align   = ALIGN_W'(ALIGN);

  eo_fa_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .config_regs(config_regs),
      .headers    (headers),
      .timer      (timer)
  );

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_link
    eo_fa_link_rx #(
        .BEATS(BEATS),
        .SLOTS(SLOTS)
    ) u_link (
        .clk               (clk),
        .rst_n             (rst_n),
        .rx_en             (config_regs.rx_en[plane]),
        .timer             (timer),
        .fab_rx_valid      (fab_rx_valid[plane]),
        .fab_rx_data       (fab_rx_data[plane]),
        .header_valid      (headers.valid[plane]),
        .header_frame      (headers.frame[plane]),
        .header_slot       (headers.slot[plane]),
        .header_offset     (headers.offset[plane]),
        .sync              (headers.sync[plane]),
        .cell_first        (cell_first[plane]),
        .cell_present      (cells.present[plane]),
        .cell_kind         (cells.kind[plane]),
        .cell_data         (cells.data[plane]),
        .rx_good           (events.rx_good[plane]),
        .rx_crc_error      (events.rx_crc_error[plane]),
        .rx_drop           (events.rx_drop[plane]),
        .delineation_loss  (events.delineation_loss[plane]),
        .skew_early        (events.skew_early[plane]),
        .skew_late         (events.skew_late[plane]),
        .be_rx_header_valid(be_rx_header_valid[plane]),
        .be_rx_header      (be_rx_header[plane]),
        .be_rx_beat_valid  (be_rx_beat_valid[plane]),
        .be_rx_beat        (be_rx_beat[plane]),
        .be_rx_data        (be_rx_data[plane])
    );
  end

  // ==========================================================================
  // Cells on the links
  // ==========================================================================
  // A cell is stamped with slot index j counted from FIRST_STAMP, and its
  // beat 0 reaches the pins in cycle BASE + 8 j + arrival. A cell cut by a
  // gap sends its later beats one cycle late, so delineation stays in step.

  typedef struct {
    int stamp;
    int arrival;
    int kind;
    int cut;
  } cell_plan_t;

  cell_plan_t              plans    [PLANES][$];

  logic                    pin_valid[PLANES][int];
  logic       [DATA_W-1:0] pin_data [PLANES][int];

  function automatic logic [DATA_W-1:0] payload(int plane, longint stamp, int beat);
    return {
      8'(plane),
      8'(beat),
      48'(stamp),
      64'hA5C3_0000_0000_0000 ^ 64'(stamp * 77 + beat),
      128'(stamp * 1013 + beat * 7 + plane)
    };
  endfunction

  function automatic logic [HEADER_W-1:0] header_of(int kind, longint stamp);
    logic   [HEADER_W-1:0] header;
    longint                position;
    position        = (FIRST_STAMP + stamp) % POSITIONS;
    header          = '0;
    header[127:124] = 4'(kind);
    header[119:96]  = 24'h00_1234;
    header[95:80]   = 16'(position / SLOTS);
    header[79:64]   = 16'(position % SLOTS);
    header[15:0]    = crc16_header(header);
    return header;
  endfunction

  task automatic add_cell(int plane, int stamp, int arrival, int kind, int cut);
    int         start;
    int         cycle;
    cell_plan_t plan;
    plan = '{stamp: stamp, arrival: arrival, kind: kind, cut: cut};
    plans[plane].push_back(plan);
    start = BASE + CYCLES_PER_SLOT * stamp + arrival;
    cycle = start;
    for (int beat = 0; beat < BEATS; beat++) begin
      logic [DATA_W-1:0] data;
      if (cut != 0 && beat == cut) cycle++;
      data = payload(plane, stamp, beat);
      if (beat == 0) data[DATA_W-1-:HEADER_W] = header_of(kind, stamp);
      if (pin_valid[plane].exists(cycle))
        $fatal(1, "plane %0d: beats overlap in %0d", plane, cycle);
      pin_valid[plane][cycle] = 1'b1;
      pin_data[plane][cycle]  = data;
      cycle++;
    end
  endtask

  initial begin
    // Reference plane: six cells to SYNC and the load, then seven at one
    // cycle late for a lock loss and a second load
    for (int stamp = 0; stamp < 30; stamp++) add_cell(0, stamp, ALIGN, CELL_TDM, 0);
    for (int stamp = 30; stamp < 130; stamp++) add_cell(0, stamp, ALIGN + 1, CELL_TDM, 0);

    // Other plane: window edges, types, a gap and a duplicate stamp
    for (int stamp = 0; stamp < 10; stamp++) add_cell(1, stamp, 27, CELL_TDM, 0);
    add_cell(1, 10, 31, CELL_TDM, 0);
    add_cell(1, 11, 32, CELL_TDM, 0);
    add_cell(1, 16, 7, CELL_TDM, 0);
    add_cell(1, 18, 6, CELL_TDM, 0);
    add_cell(1, 19, 15, CELL_BE, 0);
    add_cell(1, 20, 15, 5, 0);
    add_cell(1, 21, 15, CELL_TDM, BEATS / 2);
    add_cell(1, 22, 16, CELL_IDLE, 0);
    add_cell(1, 23, 16, CELL_TDM, 0);
    add_cell(1, 23, 24, CELL_TDM, 0);
    add_cell(1, 24, 30, CELL_BE, BEATS - 1);
    for (int stamp = 26; stamp < 130; stamp++) begin
      if (stamp % 7 != 0) add_cell(1, stamp, 27, stamp % 3 == 0 ? CELL_BE : CELL_TDM, 0);
    end
  end

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  typedef struct {
    logic   valid;
    longint stamp;
    logic   be;
  } tag_t;

  typedef struct {
    logic                good;
    logic                header_valid;
    logic [FRAME_W-1:0]  frame;
    logic [SLOT_W-1:0]   slot;
    logic [OFFSET_W-1:0] offset;
    logic                drop;
    logic                early;
    logic                late;
    logic                be_header_valid;
    logic [HEADER_W-1:0] be_header;
    logic                be_beat_valid;
    logic [BEAT_W-1:0]   be_beat;
    logic [DATA_W-1:0]   be_data;
    logic                first;
    logic                present;
    cell_type_e          kind;
    logic [DATA_W-1:0]   data;
  } plane_out_t;

  plane_out_t              expect_out        [PLANES] [int];
  logic       [DATA_W-1:0] read_out          [PLANES] [int];

  int                      cycle = 0;
  longint                  local_now;
  longint                  local_offset_q;
  longint                  tx_offset_applied;
  logic                    model_locked;
  logic                    model_locked_next;
  int                      model_mismatches;
  logic                    model_load_next;
  longint                  model_load_value;
  logic                    lock_loss_expected[int];

  // Delineation and deskew state of each plane
  int                      state             [PLANES];
  int                      good_count        [PLANES];
  int                      to_next           [PLANES];
  tag_t                    tags              [PLANES] [DESKEW_CELLS];
  logic       [DATA_W-1:0] ram               [PLANES] [DESKEW_CELLS] [BEATS];
  logic                    writing           [PLANES];
  int                      write_entry       [PLANES];
  int                      write_beat        [PLANES];
  logic                    be_open           [PLANES];
  int                      be_beat           [PLANES];
  logic                    last_valid        [PLANES];
  logic       [DATA_W-1:0] last_data         [PLANES];
  longint                  last_local        [PLANES];

  // Accepted reference headers as (pin cycle, offset, stamp index)
  int                      ref_pin           [     $];
  int                      ref_offset        [     $];
  longint                  ref_stamp         [     $];

  function automatic longint wrap(longint value, longint modulus);
    longint result;
    result = value % modulus;
    return result < 0 ? result + modulus : result;
  endfunction

  function automatic int saturate(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic plane_out_t quiet();
    plane_out_t out;
    out = '{default: '0, kind: CELL_IDLE};
    return out;
  endfunction

  function automatic void ensure(int plane, int at);
    if (!expect_out[plane].exists(at)) expect_out[plane][at] = quiet();
  endfunction

  // Header check in cycle n + 1 of a beat at the pins in cycle n
  task automatic header_check(int plane, int pin);
    logic   [HEADER_W-1:0] header;
    logic                  good;
    int                    kind;
    longint                position;
    longint                stamp;
    longint                distance;
    longint                arrival;
    int                    entry;
    logic                  expected_beat;
    logic                  accept;

    header        = last_data[plane][DATA_W-1-:HEADER_W];
    good          = crc16_header(header) == header[15:0];
    kind          = int'(header[127:124]);
    position      = longint'(header[95:80]) * SLOTS + longint'(header[79:64] % SLOTS);

    // Delineation on valid beats
    expected_beat = state[plane] == 0 || to_next[plane] == 0;
    accept        = 1'b0;
    if (state[plane] == 0) begin
      if (good) begin
        state[plane]      = 1;
        good_count[plane] = 1;
        to_next[plane]    = BEATS - 1;
      end
    end else if (to_next[plane] != 0) begin
      to_next[plane]--;
    end else begin
      to_next[plane] = BEATS - 1;
      if (!good) $fatal(1, "plane %0d: the plan sends a bad header", plane);
      if (state[plane] == 1) begin
        good_count[plane]++;
        if (good_count[plane] == RX_SYNC_HEADERS) begin
          state[plane] = 2;
          accept       = 1'b1;
        end
      end else begin
        accept = 1'b1;
      end
    end
    if (!accept) return;

    // Arrival offset on the timer of the pin cycle
    distance = wrap(last_local[plane] / CYCLES_PER_SLOT - position, POSITIONS);
    if (distance >= POSITIONS / 2) distance -= POSITIONS;
    arrival = distance * CYCLES_PER_SLOT + wrap(last_local[plane], CYCLES_PER_SLOT);
    stamp   = last_local[plane] / CYCLES_PER_SLOT - distance;

    ensure(plane, pin + 2);
    expect_out[plane][pin+2].good            = 1'b1;
    expect_out[plane][pin+2].header_valid    = 1'b1;
    expect_out[plane][pin+2].frame           = header[95:80];
    expect_out[plane][pin+2].slot            = SLOT_W'(header[79:64] % SLOTS);
    expect_out[plane][pin+2].offset          = OFFSET_W'(saturate(arrival));
    expect_out[plane][pin+2].be_header_valid = 1'b1;
    expect_out[plane][pin+2].be_header       = header;

    if (plane == 0) begin
      ref_pin.push_back(pin);
      ref_offset.push_back(saturate(arrival));
      ref_stamp.push_back(position);
    end

    if (kind == CELL_BE) begin
      expect_out[plane][pin+2].be_beat_valid = 1'b1;
      expect_out[plane][pin+2].be_beat       = '0;
      expect_out[plane][pin+2].be_data       = last_data[plane];
      be_open[plane]                         = 1'b1;
      be_beat[plane]                         = 1;
    end

    if (kind != CELL_TDM && kind != CELL_BE) begin
      if (kind != CELL_IDLE) expect_out[plane][pin+2].drop = 1'b1;
      return;
    end
    if (arrival < RX_WINDOW_OFFSET) begin
      expect_out[plane][pin+2].early = 1'b1;
      return;
    end
    if (arrival > RX_WINDOW_OFFSET + SKEW_MAX_CYCLES) begin
      expect_out[plane][pin+2].late = 1'b1;
      return;
    end
    entry = int'(wrap(stamp, DESKEW_CELLS));
    if (tags[plane][entry].valid && tags[plane][entry].stamp == stamp) begin
      expect_out[plane][pin+2].drop = 1'b1;
      return;
    end
    tags[plane][entry]   = '{valid: 1'b1, stamp: stamp, be: kind == CELL_BE};
    ram[plane][entry][0] = last_data[plane];
    writing[plane]       = 1'b1;
    write_entry[plane]   = entry;
    write_beat[plane]    = 1;
  endtask

  // Later beats of the cell under write and of a best-effort cell
  task automatic beat_check(int plane, int pin);
    if (writing[plane]) begin
      if (!last_valid[plane]) begin
        writing[plane]                        = 1'b0;
        tags[plane][write_entry[plane]].valid = 1'b0;
        ensure(plane, pin + 2);
        expect_out[plane][pin+2].drop = 1'b1;
      end else begin
        ram[plane][write_entry[plane]][write_beat[plane]] = last_data[plane];
        write_beat[plane]++;
        if (write_beat[plane] == BEATS) writing[plane] = 1'b0;
      end
    end
    if (be_open[plane]) begin
      if (!last_valid[plane]) begin
        be_open[plane] = 1'b0;
      end else begin
        ensure(plane, pin + 2);
        expect_out[plane][pin+2].be_beat_valid = 1'b1;
        expect_out[plane][pin+2].be_beat       = BEAT_W'(be_beat[plane]);
        expect_out[plane][pin+2].be_data       = last_data[plane];
        be_beat[plane]++;
        if (be_beat[plane] == BEATS) be_open[plane] = 1'b0;
      end
    end
  endtask

  // Deskew reads and tag check of cycle now, from the local timer alone
  task automatic deskew(int plane, int now);
    longint slot_start;
    int     beat;
    int     entry;
    longint stamp;
    logic   hit;

    // Beat j of the cell stamped T is read in T + 39 + j
    beat       = int'(wrap(local_now - RX_DESKEW_READ, CYCLES_PER_SLOT));
    slot_start = local_now - RX_DESKEW_READ - beat;
    entry      = int'(wrap(slot_start / CYCLES_PER_SLOT, DESKEW_CELLS));

    // Tag read in T + 40
    if (wrap(local_now, CYCLES_PER_SLOT) == RX_DESKEW_TAG % CYCLES_PER_SLOT) begin
      stamp = (local_now - RX_DESKEW_TAG) / CYCLES_PER_SLOT;
      hit = tags[plane][entry].valid && tags[plane][entry].stamp == stamp &&
          config_regs.rx_en[plane];
      ensure(plane, now + 1);
      expect_out[plane][now+1].first = 1'b1;
      expect_out[plane][now+1].present = hit;
      expect_out[plane][now+1].kind = !hit ? CELL_IDLE : tags[plane][entry].be ? CELL_BE : CELL_TDM;
      if (tags[plane][entry].stamp == stamp) tags[plane][entry].valid = 1'b0;
    end

    // The beat leaves two cycles later when its cell is present then
    if (beat < BEATS) read_out[plane][now+2] = ram[plane][entry][beat];
  endtask

  // Lock decision in cycle n + 2 of an accepted reference header
  task automatic lock_step(int now);
    model_load_next = 1'b0;
    while (ref_pin.size() != 0 && ref_pin[0] + 2 < now) begin
      void'(ref_pin.pop_front());
      void'(ref_offset.pop_front());
      void'(ref_stamp.pop_front());
    end
    if (ref_pin.size() == 0 || ref_pin[0] + 2 != now) return;
    if (!model_locked) begin
      model_load_next   = 1'b1;
      model_load_value  = ref_stamp[0] * CYCLES_PER_SLOT + ALIGN + RX_LOAD_LEAD;
      model_locked_next = 1'b1;
      model_mismatches  = 0;
    end else if (ref_offset[0] == ALIGN) begin
      model_mismatches = 0;
    end else if (model_mismatches == LOCK_MISMATCH_LIMIT - 1) begin
      model_locked_next       = 1'b0;
      model_mismatches        = 0;
      lock_loss_expected[now] = 1'b1;
    end else begin
      model_mismatches++;
    end
  endtask

  // ==========================================================================
  // Stimulus, model step and comparison
  // ==========================================================================

  int errors = 0;
  int checked_present = 0;
  int checked_be_beats = 0;
  int checked_headers = 0;
  int checked_events = 0;
  int checked_loads = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic compare_timer();
    longint local_value;
    longint tx_value;
    local_value = wrap(local_now, RANGE);
    tx_value    = wrap(local_now - tx_offset_applied, RANGE);
    if (timer.cycle != CYCLE_W'(local_value % CYCLES_PER_SLOT) ||
        timer.slot != SLOT_W'((local_value / CYCLES_PER_SLOT) % SLOTS) ||
        timer.frame != FRAME_W'(local_value / CYCLES_PER_SLOT / SLOTS)) begin
      fail(
          $sformatf(
          "local timer %0d/%0d/%0d, expected %0d", timer.frame, timer.slot, timer.cycle, local_value
          ));
    end
    if (timer.local_time != TIME_W'(wrap(local_value, longint'(1) << time_width(SLOTS)))) begin
      fail("local time");
    end
    if (timer.tx_cycle != CYCLE_W'(tx_value % CYCLES_PER_SLOT) ||
        timer.tx_slot != SLOT_W'((tx_value / CYCLES_PER_SLOT) % SLOTS) ||
        timer.tx_frame != FRAME_W'(tx_value / CYCLES_PER_SLOT / SLOTS)) begin
      fail($sformatf(
           "transmit timer %0d/%0d/%0d, expected %0d",
           timer.tx_frame,
           timer.tx_slot,
           timer.tx_cycle,
           tx_value
           ));
    end
    if (timer.locked != model_locked) fail("lock state");
    if (timer.lock_loss != lock_loss_expected.exists(cycle)) fail("lock loss pulse");
    if (timer.load != model_load_next) fail("load pulse");
    if (model_load_next) checked_loads++;
  endtask

  // Present and kind hold from one tag check to the next
  logic       held_present[PLANES] = '{default: 1'b0};
  cell_type_e held_kind   [PLANES] = '{default: CELL_IDLE};

  task automatic compare_plane(int plane);
    plane_out_t out;
    out = expect_out[plane].exists(cycle) ? expect_out[plane][cycle] : quiet();
    if (out.first) begin
      held_present[plane] = out.present;
      held_kind[plane]    = out.kind;
    end
    out.present = held_present[plane];
    out.kind    = held_kind[plane];
    if (events.rx_good[plane] != out.good || headers.valid[plane] != out.header_valid) begin
      fail($sformatf(
           "plane %0d: good header %0b, expected %0b", plane, headers.valid[plane], out.header_valid
           ));
    end
    if (out.header_valid) begin
      checked_headers++;
      if (headers.frame[plane] != out.frame || headers.slot[plane] != out.slot ||
          headers.offset[plane] != out.offset) begin
        fail($sformatf(
             "plane %0d: header %0d/%0d offset %0d, expected %0d/%0d offset %0d",
             plane,
             headers.frame[plane],
             headers.slot[plane],
             $signed(
                 headers.offset[plane]
             ),
             out.frame,
             out.slot,
             $signed(
                 out.offset
             )
             ));
      end
    end
    if (events.rx_drop[plane] != out.drop || events.skew_early[plane] != out.early ||
        events.skew_late[plane] != out.late || events.rx_crc_error[plane] ||
        events.delineation_loss[plane]) begin
      fail($sformatf(
           "plane %0d: events drop %0b early %0b late %0b, expected %0b %0b %0b",
           plane,
           events.rx_drop[plane],
           events.skew_early[plane],
           events.skew_late[plane],
           out.drop,
           out.early,
           out.late
           ));
    end
    if (out.drop || out.early || out.late) checked_events++;
    if (be_rx_header_valid[plane] != out.be_header_valid ||
        be_rx_header[plane] != out.be_header) begin
      fail($sformatf("plane %0d: best-effort header", plane));
    end
    if (be_rx_beat_valid[plane] != out.be_beat_valid || be_rx_beat[plane] != out.be_beat ||
        be_rx_data[plane] != out.be_data) begin
      fail($sformatf(
           "plane %0d: best-effort beat %0b/%0d, expected %0b/%0d",
           plane,
           be_rx_beat_valid[plane],
           be_rx_beat[plane],
           out.be_beat_valid,
           out.be_beat
           ));
    end
    if (out.be_beat_valid) checked_be_beats++;
    if (cell_first[plane] != out.first || cells.present[plane] != out.present ||
        cells.kind[plane] != out.kind) begin
      fail($sformatf(
           "plane %0d: cell first %0b present %0b kind %0d, expected %0b %0b %0d",
           plane,
           cell_first[plane],
           cells.present[plane],
           cells.kind[plane],
           out.first,
           out.present,
           out.kind
           ));
    end
    if (out.present && read_out[plane].exists(cycle)) out.data = read_out[plane][cycle];
    if (cells.data[plane] !== out.data) begin
      fail($sformatf(
           "plane %0d: cell data %h, expected %h",
           plane,
           cells.data[plane][255:192],
           out.data[255:192]
           ));
    end
    if (out.first && out.present) checked_present++;
  endtask

  initial begin
    for (int plane = 0; plane < PLANES; plane++) begin
      state[plane]      = 0;
      good_count[plane] = 0;
      to_next[plane]    = 0;
      writing[plane]    = 1'b0;
      be_open[plane]    = 1'b0;
      last_valid[plane] = 1'b0;
      for (int entry = 0; entry < DESKEW_CELLS; entry++) tags[plane][entry] = '{default: '0};
    end
    local_now                  = 0;
    tx_offset_applied          = 0;
    model_locked               = 1'b0;
    model_locked_next          = 1'b0;
    model_mismatches           = 0;
    model_load_next            = 1'b0;

    config_regs.lock_enable    = 1'b0;
    config_regs.rx_en          = '0;
    config_regs.tx_offset      = '0;
    config_regs.tx_offset_load = 1'b0;
    fab_rx_valid               = '0;
    fab_rx_data                = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Cycle 0 is the first cycle after reset
    while (cycle < RUN_CYCLES) begin
      @(negedge clk);

      // Settings and pins of this cycle
      config_regs.rx_en          = cycle >= 8 ? '1 : '0;
      config_regs.lock_enable    = cycle >= 8;
      config_regs.tx_offset_load = cycle == TX_OFFSET_CYCLE;
      if (cycle == TX_OFFSET_CYCLE) config_regs.tx_offset = TX_OFFSET_W'(TX_OFFSET_VALUE);
      for (int plane = 0; plane < PLANES; plane++) begin
        fab_rx_valid[plane] = pin_valid[plane].exists(cycle);
        fab_rx_data[plane]  = fab_rx_valid[plane] ? pin_data[plane][cycle] : 'x;
      end

      // Model: deskew first, then the beats of the last cycle, the cell
      // under write before a new header
      lock_step(cycle);
      for (int plane = 0; plane < PLANES; plane++) begin
        deskew(plane, cycle);
        beat_check(plane, cycle - 1);
        if (last_valid[plane]) header_check(plane, cycle - 1);
      end

      #0.5;
      compare_timer();
      for (int plane = 0; plane < PLANES; plane++) compare_plane(plane);

      // Inputs of this cycle become the model's last cycle
      for (int plane = 0; plane < PLANES; plane++) begin
        last_valid[plane] = fab_rx_valid[plane] && config_regs.rx_en[plane];
        last_data[plane]  = fab_rx_data[plane];
        last_local[plane] = local_now;
      end
      if (config_regs.tx_offset_load || model_load_next) begin
        tx_offset_applied = longint'($signed(config_regs.tx_offset));
      end
      local_now    = model_load_next ? model_load_value : local_now + 1;
      model_locked = model_locked_next;
      @(posedge clk);
      cycle++;
    end

    if (checked_present < 100 || checked_be_beats < 20 || checked_headers < 200 ||
        checked_events < 4 || checked_loads != 2) begin
      fail($sformatf(
           "too little checked: %0d cells, %0d beats, %0d headers, %0d events, %0d loads",
           checked_present,
           checked_be_beats,
           checked_headers,
           checked_events,
           checked_loads
           ));
    end
    $display("checked %0d cells, %0d best-effort beats, %0d headers, %0d events, %0d loads",
             checked_present, checked_be_beats, checked_headers, checked_events, checked_loads);
    if (errors == 0) $display("PASS receive BEATS=%0d SLOTS=%0d", BEATS, SLOTS);
    else $display("FAIL receive: %0d errors", errors);
    $finish;
  end

endmodule
