// ----------------------------------------------------------------------------
// tb_eo_fa_csr.sv : register block smoke test against the register map
// ----------------------------------------------------------------------------

module tb_eo_fa_csr #(
    parameter int CHANNELS     = 4,
    parameter int BEATS        = 2,
    parameter int SLOTS        = 16,
    parameter int CONTROL      = 8,
    parameter int BUFFER_WORDS = 32,
    parameter int SEED         = 1
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Register map, from the interface specification
  // ==========================================================================

  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] CONFIG = 16'h0004;
  localparam logic [15:0] CTRL = 16'h0008;
  localparam logic [15:0] ALIGN = 16'h000C;
  localparam logic [15:0] TX_OFFSET = 16'h0010;
  localparam logic [15:0] LOCK_STATUS = 16'h0014;
  localparam logic [15:0] TIMER = 16'h0018;
  localparam logic [15:0] SWITCH_FRAME = 16'h0020;
  localparam logic [15:0] SWITCH_CTRL = 16'h0024;
  localparam logic [15:0] MAP_STATUS = 16'h0028;
  localparam logic [15:0] MAP_ACCESS = 16'h0030;
  localparam logic [15:0] MAP_DATA = 16'h0034;
  localparam logic [15:0] FILL0 = 16'h0040;
  localparam logic [15:0] LOCK_THRESHOLD = 16'h0060;
  localparam logic [15:0] HOLDOVER_SLOTS = 16'h0070;
  localparam logic [15:0] INT_STATUS = 16'h0078;
  localparam logic [15:0] INT_ENABLE = 16'h007C;

  localparam int PLANE_COUNT = 2;
  localparam int PLANE_EVENTS = 10;
  localparam int CHANNEL_EVENTS = 14;
  localparam int COUNTER_IDS = PLANE_COUNT * PLANE_EVENTS + CHANNELS * CHANNEL_EVENTS;
  localparam int ROWS = BUFFER_WORDS / 8;

  function automatic logic [15:0] plane_ctrl(int plane);
    return 16'(16'h0100 + 4 * plane);
  endfunction
  function automatic logic [15:0] plane_status(int plane);
    return 16'(16'h0120 + 4 * plane);
  endfunction
  function automatic logic [15:0] plane_offset(int plane);
    return 16'(16'h0140 + 4 * plane);
  endfunction
  function automatic logic [15:0] channel_register(int channel, int offset);
    return 16'(16'h1000 + 64 * channel + offset);
  endfunction
  function automatic logic [15:0] counter_address(int id);
    if (id < PLANE_COUNT * PLANE_EVENTS) begin
      return 16'(16'h0400 + 64 * (id / PLANE_EVENTS) + 4 * (id % PLANE_EVENTS));
    end
    return 16'(16'h4000 + 64 * ((id - PLANE_COUNT * PLANE_EVENTS) / CHANNEL_EVENTS) +
               4 * ((id - PLANE_COUNT * PLANE_EVENTS) % CHANNEL_EVENTS));
  endfunction

  // ==========================================================================
  // Design and interfaces
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [15:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  eo_fa_timer_if timer ();
  eo_fa_rx_header_if headers ();
  eo_fa_map_host_if maps ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_play_write_if #(
      .CHANNELS(CHANNELS),
      .ROW_W   ($clog2(ROWS))
  ) play ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_dpll_host_if #(.CHANNELS(CHANNELS)) dpll ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  eo_fa_csr #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .CONTROL     (CONTROL),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (3'b000),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .timer      (timer),
      .headers    (headers),
      .config_regs(config_regs),
      .maps       (maps),
      .dpll       (dpll),
      .events     (events),
      .levels     (takes),
      .counts     (play)
  );

  always #5 clk = !clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // The slot maps answer a switch request in the next cycle and a row access
  // in the cycle after the request is seen. Everything else is driven by the
  // test.

  logic                     ctrl_error_next = 1'b0;
  map_entry_t [ PLANES-1:0] map_read_value = '0;
  logic                     row_ack_q = 1'b0;
  logic                     ctrl_ack_q = 1'b0;
  logic                     ctrl_error_q = 1'b0;
  ctrl_op_e                 last_op;
  logic       [FRAME_W-1:0] last_frame;
  int                       ctrl_cycle = -1;
  logic                     row_write_seen;
  logic       [ SLOT_W-1:0] row_seen;
  map_entry_t [ PLANES-1:0] entry_seen;

  always @(posedge clk) begin
    ctrl_ack_q   <= maps.ctrl_req;
    ctrl_error_q <= ctrl_error_next;
    row_ack_q    <= maps.req && !row_ack_q;
    if (maps.ctrl_req) begin
      last_op    <= maps.ctrl_op;
      last_frame <= maps.ctrl_frame;
      ctrl_cycle <= cycle;
    end
    if (maps.req) begin
      row_write_seen <= maps.write;
      row_seen       <= maps.row;
      entry_seen     <= maps.write_entry;
    end
  end

  assign maps.ctrl_ack   = ctrl_ack_q;
  assign maps.ctrl_error = ctrl_error_q;
  assign maps.ack        = row_ack_q;
  assign maps.error      = 1'b0;
  assign maps.read_entry = map_read_value;

  initial begin
    maps.switch_frame       = '0;
    maps.active_valid       = 1'b0;
    maps.active_bank        = 1'b0;
    maps.egress_active_bank = 1'b0;
    maps.shadow_valid       = 1'b0;
    maps.armed              = 1'b0;
    maps.draining           = 1'b0;
    maps.switch_done        = 1'b0;
    maps.switch_missed      = 1'b0;
    timer.cycle             = '0;
    timer.slot              = 10'd5;
    timer.frame             = 16'h1234;
    timer.next_cycle        = '0;
    timer.next_slot         = '0;
    timer.next_frame        = '0;
    timer.local_time        = '0;
    timer.load              = 1'b0;
    timer.tx_cycle          = '0;
    timer.tx_slot           = '0;
    timer.tx_frame          = '0;
    timer.tx_next_cycle     = '0;
    timer.tx_next_slot      = '0;
    timer.tx_next_frame     = '0;
    timer.tx_load           = 1'b0;
    timer.locked            = 1'b1;
    timer.mismatches        = 3'd2;
    timer.lock_loss         = 1'b0;
    headers.valid           = '0;
    headers.frame           = '0;
    headers.slot            = '0;
    headers.offset          = '0;
    headers.sync            = '0;
    dpll.frequency          = '0;
    dpll.locked             = '0;
    dpll.holdover           = '0;
    dpll.unlock             = '0;
    takes.level             = '0;
    takes.received          = '0;
    takes.arrival           = '0;
    takes.ts_valid          = '0;
    takes.words             = '0;
    play.write              = '0;
    play.row                = '0;
    play.tag                = '0;
    play.data               = '0;
    play.acquire            = '0;
    play.acquire_channel    = '0;
    play.acquire_count      = '0;
    play.expected           = '0;
    play.generation         = '0;
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================
  // While random_events is set, every counter gets a random count in every
  // cycle. totals[id] holds the counts driven up to the cycle, and
  // after_cycle[c % 8] the totals after cycle c. A read completing in c
  // expects the totals after c - 3 less those after the completion of the
  // counter's last clear.

  bit              random_events = 1'b0;
  int unsigned     counts               [COUNTER_IDS];
  longint unsigned totals               [COUNTER_IDS];
  longint unsigned after_cycle          [          8] [COUNTER_IDS];
  longint unsigned cleared              [COUNTER_IDS];

  function automatic int event_max(int id);
    int index;
    if (id < PLANE_COUNT * PLANE_EVENTS) return 1;
    index = (id - PLANE_COUNT * PLANE_EVENTS) % CHANNEL_EVENTS;
    if (index == 2) return 2;
    if (index >= 7 && index <= 9) return 7;
    return 1;
  endfunction

  task automatic drive_events();
    int plane;
    int channel;
    int index;
    for (int id = 0; id < COUNTER_IDS; id++) begin
      counts[id] = random_events && $urandom_range(0, 3) != 0 ? $urandom_range(0, event_max(id)) :
          0;
    end
    for (plane = 0; plane < PLANE_COUNT; plane++) begin
      events.rx_good[plane]          = counts[plane*PLANE_EVENTS+0][0];
      events.rx_crc_error[plane]     = counts[plane*PLANE_EVENTS+1][0];
      events.rx_drop[plane]          = counts[plane*PLANE_EVENTS+2][0];
      events.delineation_loss[plane] = counts[plane*PLANE_EVENTS+3][0];
      events.skew_early[plane]       = counts[plane*PLANE_EVENTS+4][0];
      events.skew_late[plane]        = counts[plane*PLANE_EVENTS+5][0];
      events.unreserved[plane]       = counts[plane*PLANE_EVENTS+6][0];
      events.tx_tdm[plane]           = counts[plane*PLANE_EVENTS+7][0];
      events.tx_be[plane]            = counts[plane*PLANE_EVENTS+8][0];
      events.tx_idle[plane]          = counts[plane*PLANE_EVENTS+9][0];
    end
    for (channel = 0; channel < CHANNELS; channel++) begin
      index                          = PLANE_COUNT * PLANE_EVENTS + channel * CHANNEL_EVENTS;
      events.in_word[channel]        = counts[index+0][0];
      events.in_drop[channel]        = counts[index+1][0];
      events.cells_sent[channel]     = counts[index+2][1:0];
      events.cells_received[channel] = counts[index+3][0];
      events.drop_disabled[channel]  = counts[index+4][0];
      events.drop_tag[channel]       = counts[index+5][0];
      events.drop_adapt[channel]     = counts[index+6][0];
      events.duplicate[channel]      = counts[index+7][2:0];
      events.out_overflow[channel]   = counts[index+8][2:0];
      events.late[channel]           = counts[index+9][2:0];
      events.played_word[channel]    = counts[index+10][0];
      events.fill_lost[channel]      = counts[index+11][0];
      events.fill_underrun[channel]  = counts[index+12][0];
      events.acquisition[channel]    = counts[index+13][0];
      events.in_overflow[channel]    = 1'b0;
      events.acquired[channel]       = 1'b0;
    end
  endtask

  initial begin
    for (int id = 0; id < COUNTER_IDS; id++) begin
      totals[id]  = 0;
      cleared[id] = 0;
    end
    drive_events();
    forever begin
      @(posedge clk);
      #2;
      drive_events();
      #6;
      for (int id = 0; id < COUNTER_IDS; id++) begin
        if (!rst_n) begin
          totals[id]  = 0;
          cleared[id] = 0;
        end else begin
          totals[id] += counts[id];
        end
        after_cycle[cycle%8][id] = totals[id];
      end
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================

  logic [31:0] read_data;
  logic        error;
  int          access_cycle;
  int          complete_cycle;

  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe = 4'hF);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = address;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1;
    penable      = 1'b1;
    access_cycle = cycle;
    while (!pready) begin
      @(posedge clk);
      #1;
    end
    complete_cycle = cycle;
    read_data      = prdata;
    error          = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    apb(1'b1, address, data);
    check(!error, $sformatf("write 0x%04x accepted", address));
    check(complete_cycle == access_cycle + 1, $sformatf("write 0x%04x in a + 1", address));
  endtask

  task automatic write_refused(input logic [15:0] address, input logic [31:0] data,
                               input logic [3:0] strobe = 4'hF);
    apb(1'b1, address, data, strobe);
    check(error, $sformatf("write 0x%04x refused", address));
    check(complete_cycle == access_cycle + 1, $sformatf("refusal of 0x%04x in a + 1", address));
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    apb(1'b0, address, 32'h0);
    check(!error, $sformatf("read 0x%04x accepted", address));
    check((read_data & mask) == (expected & mask), $sformatf(
          "read 0x%04x: 0x%08x, expected 0x%08x", address, read_data, expected));
  endtask

  task automatic read_refused(input logic [15:0] address);
    apb(1'b0, address, 32'h0);
    check(error && read_data == 0, $sformatf("read 0x%04x refused with zero", address));
  endtask

  task automatic read_counter(input int id);
    longint unsigned expected;
    apb(1'b0, counter_address(id), 32'h0);
    expected = after_cycle[(complete_cycle-3)%8][id] - cleared[id];
    check(!error, $sformatf("counter %0d read accepted", id));
    check(read_data == 32'(expected), $sformatf(
          "counter %0d at 0x%04x: %0d, expected %0d",
          id,
          counter_address(
              id
          ),
          read_data,
          32'(expected)
          ));
    check(complete_cycle - access_cycle <= 16, "counter read within 16 cycles");
  endtask

  task automatic clear_counter(input int id);
    apb(1'b1, counter_address(id), 32'hFFFF_FFFF);
    check(!error, $sformatf("counter %0d clear accepted", id));
    cleared[id] = after_cycle[complete_cycle%8][id];
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int tx_load_cycle;

  always @(posedge clk) begin
    if (config_regs.tx_offset_load) tx_load_cycle <= cycle;
  end

  int signed offset_value;
  int        event_cycle;

  initial begin
    void'($urandom(SEED));
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Identity and reset values
    read_expect(ID, 32'h454F_4101);
    read_expect(CONFIG, 32'(CHANNELS) | 32'(BEATS) << 8 | 32'(SLOTS) << 16);
    read_expect(ALIGN, 32'd19 << 8);
    read_expect(CTRL, 32'h0);
    read_expect(LOCK_THRESHOLD, 32'h0080);
    read_expect(16'h0064, 32'h0200);
    read_expect(16'h0068, 32'h0800);
    read_expect(16'h006C, 32'd64);
    read_expect(HOLDOVER_SLOTS, 32'd1024);
    read_expect(TIMER, 32'h1234_0005);
    read_expect(LOCK_STATUS, 32'h0000_0201);
    read_expect(SWITCH_CTRL, 32'h0);
    read_expect(MAP_ACCESS, 32'h0);

    // Unmapped addresses
    read_refused(16'h0038);
    read_refused(16'h0002);
    read_refused(plane_ctrl(2));
    read_refused(channel_register(CHANNELS, 0));
    read_refused(channel_register(0, 16'h30));
    read_refused(counter_address(PLANE_EVENTS - 1) + 16'd4);
    read_refused(16'h4000 + 16'(64 * CHANNELS));
    read_refused(16'h4000 + 16'(4 * CHANNEL_EVENTS));

    // Strobes and read-only registers
    write_refused(CTRL, 32'h1, 4'h7);
    read_expect(CTRL, 32'h0);
    write_refused(ID, 32'h0);
    write_refused(TIMER, 32'h0);
    write_refused(channel_register(0, 16'h28), 32'h0);

    // ALIGN rules
    write_refused(ALIGN, 32'd6 << 8);
    write_ok(ALIGN, 32'd7 << 8 | 32'h1);
    read_expect(ALIGN, 32'd7 << 8 | 32'h1);
    check(config_regs.rx_align == 5'd7 && config_regs.ref_plane, "ALIGN drives the timer");
    write_ok(CTRL, 32'h1);
    check(config_regs.lock_enable, "LOCK_ENABLE set");
    write_refused(ALIGN, 32'd20 << 8);
    write_ok(CTRL, 32'h0);
    write_ok(ALIGN, 32'd31 << 8);
    read_expect(ALIGN, 32'd31 << 8);

    // TX_OFFSET range, enables and transmit timer load
    write_refused(TX_OFFSET, 32'd257);
    write_refused(TX_OFFSET, 32'h2FF);
    write_ok(TX_OFFSET, 32'h300);
    read_expect(TX_OFFSET, 32'h300);
    write_ok(TX_OFFSET, 32'd256);
    @(posedge clk);
    #1 check(tx_load_cycle == access_cycle + 2, "transmit timer loaded in a + 2");
    check(config_regs.tx_offset == 10'd256, "TX_OFFSET held");
    write_ok(plane_ctrl(1), 32'h2);
    read_expect(plane_ctrl(1), 32'h2);
    check(config_regs.tx_en == 2'b10 && config_regs.rx_en == 2'b00, "plane enables");
    write_refused(TX_OFFSET, 32'd5);
    write_ok(plane_ctrl(1), 32'h1);
    write_ok(TX_OFFSET, 32'd5);

    // Channel registers
    for (int channel = 0; channel < CHANNELS; channel++) begin
      write_ok(channel_register(channel, 16'h10), 32'hFF00_0000 | 32'(channel * 16'h0101 + 7));
      write_ok(channel_register(channel, 16'h18), 32'hABCD_EF00 + 32'(channel));
      write_ok(channel_register(channel, 16'h1C), 32'h1234_5678 + 32'(channel));
      write_ok(channel_register(channel, 16'h24), 32'hFFFF_FFFF);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      read_expect(channel_register(channel, 16'h10), 32'(channel * 16'h0101 + 7));
      read_expect(channel_register(channel, 16'h18), 32'h00CD_EF00 + 32'(channel));
      read_expect(channel_register(channel, 16'h1C), 32'h1234_5678 + 32'(channel));
      read_expect(channel_register(channel, 16'h24), 32'h0000_1F1F);
      check(config_regs.conn_tag[channel] == 24'(channel * 16'h0101 + 7), "CONN_TAG drives");
      check(dpll.kp[channel] == 5'h1F && dpll.ki[channel] == 5'h1F, "CH_LOOP drives");
    end

    // Buffer regions: base aligned, size code in range, inside the buffer
    write_ok(channel_register(1, 16'h08), 32'(ROWS - 1));
    read_expect(channel_register(1, 16'h08), 32'(ROWS - 1));
    if (ROWS < 256) write_refused(channel_register(1, 16'h08), 32'(ROWS));
    write_refused(channel_register(1, 16'h08), 32'(size_code_max(BUFFER_WORDS) + 1) << 16);
    write_ok(channel_register(1, 16'h0C), 32'(size_code_max(BUFFER_WORDS)) << 16);
    if (size_code_max(BUFFER_WORDS) > 0) begin
      write_refused(channel_register(1, 16'h0C), 32'h0001_0001);
      write_ok(channel_register(1, 16'h0C), 32'h0001_0002);
    end
    write_ok(channel_register(1, 16'h00), 32'h3);
    check(config_regs.in_en[1] && config_regs.out_en[1], "channel enables");
    write_refused(channel_register(1, 16'h08), 32'h0);
    write_refused(channel_register(1, 16'h0C), 32'h0);
    write_ok(channel_register(1, 16'h00), 32'h1);
    write_ok(channel_register(1, 16'h0C), 32'h0);
    write_refused(channel_register(1, 16'h08), 32'h0);

    // FILL words, FILL0 in the top bits
    write_ok(FILL0, 32'hDEAD_BEEF);
    write_ok(FILL0 + 16'd28, 32'h0BAD_F00D);
    check(config_regs.fill[255:224] == 32'hDEAD_BEEF && config_regs.fill[31:0] == 32'h0BAD_F00D,
          "FILL word order");
    read_expect(FILL0 + 16'd28, 32'h0BAD_F00D);

    // Switch control
    write_refused(SWITCH_CTRL, 32'h3);
    write_refused(SWITCH_CTRL, 32'h0);
    write_refused(SWITCH_CTRL, 32'h1);
    write_refused(SWITCH_CTRL, 32'h2);
    check(ctrl_cycle == -1, "refused switch writes never reach the maps");
    apb(1'b1, SWITCH_CTRL, 32'h4);
    check(!error && complete_cycle == access_cycle + 2, "COMMIT_VALID completes in a + 2");
    check(last_op == eo_pkg::CTRL_COMMIT_VALID, "COMMIT_VALID sent");
    maps.shadow_valid = 1'b1;
    apb(1'b1, SWITCH_FRAME, 32'h0000_ABCD);
    check(!error && complete_cycle == access_cycle + 2, "SWITCH_FRAME completes in a + 2");
    check(ctrl_cycle == access_cycle && last_frame == 16'hABCD, "SWITCH_FRAME decided in a");
    ctrl_error_next = 1'b1;
    apb(1'b1, SWITCH_CTRL, 32'h1);
    check(error && complete_cycle == access_cycle + 2, "arm refused by the maps in a + 2");
    check(last_op == eo_pkg::CTRL_ARM, "ARM sent");
    ctrl_error_next = 1'b0;
    maps.armed      = 1'b1;
    write_refused(SWITCH_CTRL, 32'h1);
    write_refused(SWITCH_CTRL, 32'h4);
    write_refused(SWITCH_FRAME, 32'h0);
    apb(1'b1, SWITCH_CTRL, 32'h2);
    check(!error && last_op == eo_pkg::CTRL_DISARM, "DISARM sent while armed");
    maps.armed = 1'b0;

    // Map rows
    write_ok(MAP_DATA, 32'h0000_8382);
    read_expect(MAP_DATA, 32'h0000_8382);
    write_refused(MAP_ACCESS, 32'h0001_0000);
    write_refused(MAP_ACCESS, 32'h0003_0001);
    write_refused(MAP_ACCESS, 32'h0001_0000 | 32'(SLOTS));
    maps.draining = 1'b1;
    write_refused(MAP_ACCESS, 32'h0001_0001);
    maps.draining = 1'b0;
    apb(1'b1, MAP_ACCESS, 32'h0005_0001);
    check(!error && row_write_seen && row_seen == 10'd1, "row write sent");
    check(entry_seen[0] == '{reserved: 1'b1, channel: 6'd2} && entry_seen[1] ==
          '{reserved: 1'b1, channel: 6'd3}, "row write carries MAP_DATA");
    if (CHANNELS < 64) begin
      write_ok(MAP_DATA, 32'h0000_0080 | 32'(CHANNELS));
      write_refused(MAP_ACCESS, 32'h0001_0001);
    end
    write_refused(MAP_ACCESS, 32'h0002_0001);
    map_read_value = '{'{reserved: 1'b1, channel: 6'd9}, '{reserved: 1'b0, channel: 6'd33}};
    apb(1'b1, MAP_ACCESS, 32'h0004_0002);
    check(!error && !row_write_seen && row_seen == 10'd2, "row read sent");
    read_expect(MAP_DATA, 32'h0000_8921);

    // Plane offsets and status
    write_ok(plane_ctrl(0), 32'h1);
    read_expect(plane_offset(1), 32'h0);
    @(posedge clk);
    #1 headers.valid = 2'b11;
    headers.offset = '{16'hFFFB, 16'd19};
    headers.sync   = 2'b11;
    @(posedge clk);
    #1 headers.valid = 2'b00;
    read_expect(plane_offset(0), 32'h8000_0013);
    read_expect(plane_offset(1), 32'h8000_FFFB);
    read_expect(plane_status(0), 32'h1);
    read_expect(plane_status(1), 32'h1);
    write_ok(plane_ctrl(1), 32'h0);
    read_expect(plane_offset(1), 32'h0000_FFFB);
    read_expect(plane_status(1), 32'h0);

    // Channel status, alarms and irq
    write_ok(INT_ENABLE, 32'h1F);
    @(posedge clk);
    #3 events.drop_tag[CHANNELS-1] = 1'b1;
    dpll.locked[CHANNELS-1] = 1'b1;
    event_cycle             = cycle;
    @(posedge clk);
    #3 events.drop_tag[CHANNELS-1] = 1'b0;
    check(!irq, "irq low in the cycle after the event");
    @(posedge clk);
    #1 check(irq, "irq high two cycles after the event");
    read_expect(channel_register(CHANNELS - 1, 16'h04), 32'h0000_0202);
    read_expect(INT_STATUS, 32'h2);
    write_ok(INT_STATUS, 32'h2);
    read_expect(INT_STATUS, 32'h2);
    write_ok(channel_register(CHANNELS - 1, 16'h04), 32'hFFFF_FFFF);
    read_expect(channel_register(CHANNELS - 1, 16'h04), 32'h0000_0002);
    read_expect(INT_STATUS, 32'h0);
    check(!irq, "irq low after the clear");
    @(posedge clk);
    #3 timer.lock_loss = 1'b1;
    events.skew_late[1] = 1'b1;
    @(posedge clk);
    #3 timer.lock_loss = 1'b0;
    events.skew_late[1] = 1'b0;
    read_expect(INT_STATUS, 32'h5);
    read_expect(plane_status(1), 32'h0000_0008);
    write_ok(plane_status(1), 32'h8);
    write_ok(INT_STATUS, 32'h4);
    read_expect(INT_STATUS, 32'h0);
    @(posedge clk);
    #1 check(!irq, "irq low with nothing pending");

    // A clear completing in the cycle of an event also clears that event,
    // and an event one cycle later stays
    for (int delay = 2; delay <= 3; delay++) begin
      fork
        apb(1'b1, channel_register(0, 16'h04), 32'h0000_0100);
        begin
          repeat (delay + 1) @(posedge clk);
          #3 events.in_overflow[0] = 1'b1;
          @(posedge clk);
          #3 events.in_overflow[0] = 1'b0;
        end
      join
      check(complete_cycle == access_cycle + 1, "CH_STATUS clear in a + 1");
      read_expect(channel_register(0, 16'h04), delay == 2 ? 32'h0 : 32'h0000_0100);
    end

    // CH_FREQ returns the frequency register of the setup cycle
    dpll.frequency[0] = 32'h1111_1111;
    @(posedge clk);
    #1 psel = 1'b1;
    penable = 1'b0;
    paddr   = channel_register(0, 16'h28);
    pwrite  = 1'b0;
    @(posedge clk);
    #1 penable = 1'b1;
    dpll.frequency[0] = 32'h2222_2222;
    @(posedge clk);
    #1 check(pready && prdata == 32'h1111_1111, "CH_FREQ holds f_c of the first access cycle");
    @(posedge clk);
    #1 psel = 1'b0;
    penable       = 1'b0;

    // Counters under random events, with clears and flush collisions
    random_events = 1'b1;
    for (int id = 0; id < COUNTER_IDS; id++) clear_counter(id);
    for (int round = 0; round < 6; round++) begin
      for (int id = 0; id < COUNTER_IDS; id++) begin
        if ($urandom_range(0, 5) == 0) clear_counter(id);
        read_counter(id);
      end
    end
    random_events = 1'b0;
    repeat (4) @(posedge clk);
    for (int id = 0; id < COUNTER_IDS; id++) read_counter(id);

    // Counters stop in reset and read zero after it
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    read_counter(0);
    read_counter(COUNTER_IDS - 1);
    read_expect(ALIGN, 32'd19 << 8);

    repeat (4) @(posedge clk);
    if (errors == 0) $display("PASS tb_eo_fa_csr: %0d checks", checks);
    else $display("FAIL tb_eo_fa_csr: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_eo_fa_csr: watchdog");
    $finish;
  end

endmodule
