// ----------------------------------------------------------------------------
// eo_fa_ingress_tb.sv : ingress and segmenter against model cycle files
// ----------------------------------------------------------------------------
// Each line of the cycle file holds the inputs of one cycle and the outputs
// that the reference model expects in it. Cycle 0 is the first cycle after
// the reset.

module eo_fa_ingress_tb #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL      = eo_pkg::CONTROL_PERIOD,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int REPORT_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // ==========================================================================
  // Units
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_map_row_if ingress_row ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  logic                              cl_rx_valid;
  logic [CHANNEL_W-1:0]              cl_rx_channel;
  logic [   DATA_W-1:0]              cl_rx_data;
  logic                              be_announce_valid;
  logic [  FRAME_W-1:0]              be_announce_frame;
  logic [   SLOT_W-1:0]              be_announce_slot;
  logic [   PLANES-1:0]              be_announce_reserved;
  logic [   PLANES-1:0]              be_announce_active;
  logic [   PLANES-1:0]              be_request_valid;
  logic [   PLANES-1:0][ PORT_W-1:0] be_request_port;
  logic [   PLANES-1:0][COUNT_W-1:0] be_request_count;
  logic [   PLANES-1:0]              be_credit_valid;
  logic [   PLANES-1:0][COUNT_W-1:0] be_credit_count;
  logic [   PLANES-1:0]              be_cell_valid;
  logic [   PLANES-1:0][  TAG_W-1:0] be_cell_tag;
  logic [   PLANES-1:0][ DATA_W-1:0] be_cell_data;
  logic [   PLANES-1:0]              fab_tx_valid;
  logic [   PLANES-1:0][ DATA_W-1:0] fab_tx_data;

  eo_fa_ingress #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .timer        (timer),
      .config_regs  (config_regs),
      .cl_rx_valid  (cl_rx_valid),
      .cl_rx_channel(cl_rx_channel),
      .cl_rx_data   (cl_rx_data),
      .takes        (takes),
      .events       (events)
  );

  eo_fa_segmenter #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_segmenter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timer               (timer),
      .config_regs         (config_regs),
      .row                 (ingress_row),
      .takes               (takes),
      .events              (events),
      .be_announce_valid   (be_announce_valid),
      .be_announce_frame   (be_announce_frame),
      .be_announce_slot    (be_announce_slot),
      .be_announce_reserved(be_announce_reserved),
      .be_announce_active  (be_announce_active),
      .be_request_valid    (be_request_valid),
      .be_request_port     (be_request_port),
      .be_request_count    (be_request_count),
      .be_credit_valid     (be_credit_valid),
      .be_credit_count     (be_credit_count),
      .be_cell_valid       (be_cell_valid),
      .be_cell_tag         (be_cell_tag),
      .be_cell_data        (be_cell_data),
      .fab_tx_valid        (fab_tx_valid),
      .fab_tx_data         (fab_tx_data)
  );

  // ==========================================================================
  // Cycle file
  // ==========================================================================

  // Inputs of one cycle
  logic [   CYCLE_W-1:0]                in_tx_cycle;
  logic [    SLOT_W-1:0]                in_tx_slot;
  logic [   FRAME_W-1:0]                in_tx_frame;
  logic                                 in_tx_load;
  logic                                 in_locked;
  logic [    TIME_W-1:0]                in_local_time;
  logic [    PLANES-1:0]                in_tx_en;
  logic [  CHANNELS-1:0]                in_in_en;
  logic                                 in_row_valid;
  logic [    PLANES-1:0]                in_row_reserved;
  logic [    PLANES-1:0][CHANNEL_W-1:0] in_row_channel;

  // Outputs expected in that cycle
  logic [    PLANES-1:0]                want_valid;
  logic [    PLANES-1:0][   DATA_W-1:0] want_data;
  logic                                 want_announce;
  logic [   FRAME_W-1:0]                want_frame;
  logic [    SLOT_W-1:0]                want_slot;
  logic [    PLANES-1:0]                want_reserved;
  logic [    PLANES-1:0]                want_active;
  logic [  CHANNELS-1:0]                want_in_word;
  logic [  CHANNELS-1:0]                want_in_drop;
  logic [  CHANNELS-1:0]                want_in_overflow;
  logic [    PLANES-1:0]                want_tx_tdm;
  logic [    PLANES-1:0]                want_tx_be;
  logic [    PLANES-1:0]                want_tx_idle;
  logic [2*CHANNELS-1:0]                want_cells_sent;

  int                                   file;
  int                                   errors;
  int                                   checks;
  int                                   beats_seen;
  int                                   cycle;

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endtask

  task automatic read_cycle(output bit done);
    int                   fields;
    logic                 reserved0;
    logic                 reserved1;
    logic [CHANNEL_W-1:0] channel0;
    logic [CHANNEL_W-1:0] channel1;
    logic [   PORT_W-1:0] port0;
    logic [   PORT_W-1:0] port1;
    logic [  COUNT_W-1:0] request0;
    logic [  COUNT_W-1:0] request1;
    logic [  COUNT_W-1:0] credit0;
    logic [  COUNT_W-1:0] credit1;
    logic [    TAG_W-1:0] tag0;
    logic [    TAG_W-1:0] tag1;
    logic [   DATA_W-1:0] beat0;
    logic [   DATA_W-1:0] beat1;
    logic [   DATA_W-1:0] data0;
    logic [   DATA_W-1:0] data1;
    fields = $fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        in_tx_cycle,
        in_tx_slot,
        in_tx_frame,
        in_tx_load,
        in_locked,
        in_local_time,
        in_tx_en,
        in_in_en,
        in_row_valid,
        reserved0,
        channel0,
        reserved1,
        channel1,
        cl_rx_valid,
        cl_rx_channel,
        cl_rx_data,
        be_request_valid,
        port0,
        port1,
        request0,
        request1,
        be_credit_valid,
        credit0,
        credit1,
        be_cell_valid,
        tag0,
        tag1,
        beat0,
        beat1
    );
    if (fields != 29) begin
      done = 1'b1;
      return;
    end
    in_row_reserved = {reserved1, reserved0};
    in_row_channel = {channel1, channel0};
    be_request_port = {port1, port0};
    be_request_count = {request1, request0};
    be_credit_count = {credit1, credit0};
    be_cell_tag = {tag1, tag0};
    be_cell_data = {beat1, beat0};
    fields = $fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        want_valid,
        data0,
        data1,
        want_announce,
        want_frame,
        want_slot,
        want_reserved,
        want_active,
        want_in_word,
        want_in_drop,
        want_in_overflow,
        want_tx_tdm,
        want_tx_be,
        want_tx_idle,
        want_cells_sent
    );
    if (fields != 15) $fatal(1, "cycle %0d: short line in the cycle file", cycle);
    want_data = {data1, data0};
    done      = 1'b0;
  endtask

  task automatic apply_cycle();
    timer.tx_cycle    = in_tx_cycle;
    timer.tx_slot     = in_tx_slot;
    timer.tx_frame    = in_tx_frame;
    timer.tx_load     = in_tx_load;
    timer.locked      = in_locked;
    timer.local_time  = in_local_time;
    config_regs.tx_en = in_tx_en;
    config_regs.in_en = in_in_en;
    ingress_row.valid = in_row_valid;
    for (int plane = 0; plane < PLANES; plane++) begin
      ingress_row.entry[plane].reserved = in_row_reserved[plane];
      ingress_row.entry[plane].channel  = in_row_channel[plane];
    end
  endtask

  task automatic check_cycle();
    logic [2*CHANNELS-1:0] cells_sent;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (fab_tx_valid[plane] !== want_valid[plane]) begin
        fail($sformatf(
             "plane %0d valid %b, expected %b", plane, fab_tx_valid[plane], want_valid[plane]));
      end
      if (fab_tx_data[plane] !== want_data[plane]) begin
        fail($sformatf(
             "plane %0d beat\n  got      %h\n  expected %h",
             plane,
             fab_tx_data[plane],
             want_data[plane]
             ));
      end
      if (want_valid[plane]) beats_seen++;
    end
    if ({be_announce_valid, be_announce_frame, be_announce_slot, be_announce_reserved,
         be_announce_active} !== {want_announce, want_frame, want_slot, want_reserved,
                                  want_active}) begin
      fail($sformatf(
           "announce %b %h %h %b %b, expected %b %h %h %b %b",
           be_announce_valid,
           be_announce_frame,
           be_announce_slot,
           be_announce_reserved,
           be_announce_active,
           want_announce,
           want_frame,
           want_slot,
           want_reserved,
           want_active
           ));
    end
    if (events.in_word !== want_in_word || events.in_drop !== want_in_drop ||
        events.in_overflow !== want_in_overflow) begin
      fail($sformatf(
           "word events %h %h %h, expected %h %h %h",
           events.in_word,
           events.in_drop,
           events.in_overflow,
           want_in_word,
           want_in_drop,
           want_in_overflow
           ));
    end
    cells_sent = events.cells_sent;
    if (events.tx_tdm !== want_tx_tdm || events.tx_be !== want_tx_be ||
        events.tx_idle !== want_tx_idle || cells_sent !== want_cells_sent) begin
      fail($sformatf(
           "cell events %b %b %b %h, expected %b %b %b %h",
           events.tx_tdm,
           events.tx_be,
           events.tx_idle,
           cells_sent,
           want_tx_tdm,
           want_tx_be,
           want_tx_idle,
           want_cells_sent
           ));
    end
    checks++;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    string path;
    int    header_channels;
    int    header_beats;
    int    header_slots;
    int    header_words;
    bit    done;

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases=FILE");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(
        file, "%d %d %d %d\n", header_channels, header_beats, header_slots, header_words
    ));
    if (header_channels != CHANNELS || header_beats != BEATS || header_slots != SLOTS ||
        header_words != BUFFER_WORDS) begin
      $fatal(1, "cycle file sizes %0d %0d %0d %0d differ from the build", header_channels,
             header_beats, header_slots, header_words);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [ TAG_W-1:0] tag;
      logic [BASE_W-1:0] base;
      logic [SIZE_W-1:0] size;
      void'($fscanf(file, "%h %h %h\n", tag, base, size));
      config_regs.conn_tag[channel] = tag;
      config_regs.in_base[channel]  = base;
      config_regs.in_size[channel]  = size;
    end

    // Reset with the timers at zero
    rst_n             = 1'b0;
    timer.tx_cycle    = '0;
    timer.tx_slot     = '0;
    timer.tx_frame    = '0;
    timer.tx_load     = 1'b0;
    timer.locked      = 1'b0;
    timer.local_time  = '0;
    config_regs.tx_en = '0;
    config_regs.in_en = '0;
    ingress_row.valid = 1'b0;
    ingress_row.entry = '0;
    cl_rx_valid       = 1'b0;
    cl_rx_channel     = '0;
    cl_rx_data        = '0;
    be_request_valid  = '0;
    be_credit_valid   = '0;
    be_cell_valid     = '0;
    repeat (4) @(posedge clk);

    cycle = 0;
    forever begin
      #1;
      rst_n = 1'b1;
      read_cycle(done);
      if (done) break;
      apply_cycle();
      #2;
      check_cycle();
      @(posedge clk);
      cycle++;
    end

    $display("eo_fa_ingress_tb: %0d cycles, %0d beats expected, %0d errors", checks, beats_seen,
             errors);
    if (errors != 0 || checks == 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
