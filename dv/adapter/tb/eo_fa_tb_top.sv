// ----------------------------------------------------------------------------
// eo_fa_tb_top.sv : top-level testbench of the fabric adapter
// ----------------------------------------------------------------------------

module eo_fa_tb_top #(
    parameter int CHANNELS     = 64,
    parameter int BEATS        = 8,
    parameter int SLOTS        = 1024,
    parameter int CONTROL      = 64,
    parameter int BUFFER_WORDS = 2048,
    parameter bit FABRIC       = 0
);

  import eo_fa_tb_pkg::*;

  localparam int CLOCK_PERIOD = 2500;
  localparam int FINAL_RESET  = 4;
  localparam int IDLE_MARGIN  = 100;
  localparam int SETUP_MARGIN = 8192;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // The second adapter and the elements see clock edges only in the cases
  // that use them. Their gates change at the falling edge.

  logic clk;
  logic second_enable;
  logic fabric_enable;
  logic second_clk;
  logic element_clk;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  assign second_clk  = clk & second_enable;
  assign element_clk = clk & fabric_enable;

  // ==========================================================================
  // Adapters
  // ==========================================================================

  logic                                    rst_n;
  logic                                    cl_rx_valid         [ADAPTERS_MAX];
  logic [5:0]                              cl_rx_channel       [ADAPTERS_MAX];
  logic [BEAT_W-1:0]                       cl_rx_data          [ADAPTERS_MAX];
  logic                                    cl_tx_valid         [ADAPTERS_MAX];
  logic [5:0]                              cl_tx_channel       [ADAPTERS_MAX];
  logic [BEAT_W-1:0]                       cl_tx_data          [ADAPTERS_MAX];
  logic                                    cl_tx_fill          [ADAPTERS_MAX];
  logic [PLANES-1:0]                       fab_tx_valid        [ADAPTERS_MAX];
  logic [PLANES-1:0][BEAT_W-1:0]           fab_tx_data         [ADAPTERS_MAX];
  logic [PLANES-1:0]                       fab_rx_valid        [ADAPTERS_MAX];
  logic [PLANES-1:0][BEAT_W-1:0]           fab_rx_data         [ADAPTERS_MAX];
  logic                                    be_announce_valid   [ADAPTERS_MAX];
  logic [15:0]                             be_announce_frame   [ADAPTERS_MAX];
  logic [9:0]                              be_announce_slot    [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_announce_reserved[ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_announce_active  [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_request_valid    [ADAPTERS_MAX];
  logic [PLANES-1:0][4:0]                  be_request_port     [ADAPTERS_MAX];
  logic [PLANES-1:0][15:0]                 be_request_count    [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_credit_valid     [ADAPTERS_MAX];
  logic [PLANES-1:0][15:0]                 be_credit_count     [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_cell_valid       [ADAPTERS_MAX];
  logic [PLANES-1:0][23:0]                 be_cell_tag         [ADAPTERS_MAX];
  logic [PLANES-1:0][BEAT_W-1:0]           be_cell_data        [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_rx_header_valid  [ADAPTERS_MAX];
  logic [PLANES-1:0][HEADER_W-1:0]         be_rx_header        [ADAPTERS_MAX];
  logic [PLANES-1:0]                       be_rx_beat_valid    [ADAPTERS_MAX];
  logic [PLANES-1:0][2:0]                  be_rx_beat          [ADAPTERS_MAX];
  logic [PLANES-1:0][BEAT_W-1:0]           be_rx_data          [ADAPTERS_MAX];
  logic [15:0]                             paddr               [ADAPTERS_MAX];
  logic                                    psel                [ADAPTERS_MAX];
  logic                                    penable             [ADAPTERS_MAX];
  logic                                    pwrite              [ADAPTERS_MAX];
  logic [31:0]                             pwdata              [ADAPTERS_MAX];
  logic [3:0]                              pstrb;
  logic [2:0]                              pprot;
  logic [31:0]                             prdata              [ADAPTERS_MAX];
  logic                                    pready              [ADAPTERS_MAX];
  logic                                    pslverr             [ADAPTERS_MAX];
  logic                                    irq                 [ADAPTERS_MAX];

  for (genvar a = 0; a < ADAPTERS_MAX; a++) begin : g_adapter
    eo_fa_top #(
        .CHANNELS    (CHANNELS),
        .BEATS       (BEATS),
        .SLOTS       (SLOTS),
        .CONTROL     (CONTROL),
        .BUFFER_WORDS(BUFFER_WORDS)
    ) u_adapter (
        .clk                 (a == 0 ? clk : second_clk),
        .rst_n               (rst_n),
        .cl_rx_valid         (cl_rx_valid[a]),
        .cl_rx_channel       (cl_rx_channel[a]),
        .cl_rx_data          (cl_rx_data[a]),
        .cl_tx_valid         (cl_tx_valid[a]),
        .cl_tx_channel       (cl_tx_channel[a]),
        .cl_tx_data          (cl_tx_data[a]),
        .cl_tx_fill          (cl_tx_fill[a]),
        .fab_tx_valid        (fab_tx_valid[a]),
        .fab_tx_data         (fab_tx_data[a]),
        .fab_rx_valid        (fab_rx_valid[a]),
        .fab_rx_data         (fab_rx_data[a]),
        .be_announce_valid   (be_announce_valid[a]),
        .be_announce_frame   (be_announce_frame[a]),
        .be_announce_slot    (be_announce_slot[a]),
        .be_announce_reserved(be_announce_reserved[a]),
        .be_announce_active  (be_announce_active[a]),
        .be_request_valid    (be_request_valid[a]),
        .be_request_port     (be_request_port[a]),
        .be_request_count    (be_request_count[a]),
        .be_credit_valid     (be_credit_valid[a]),
        .be_credit_count     (be_credit_count[a]),
        .be_cell_valid       (be_cell_valid[a]),
        .be_cell_tag         (be_cell_tag[a]),
        .be_cell_data        (be_cell_data[a]),
        .be_rx_header_valid  (be_rx_header_valid[a]),
        .be_rx_header        (be_rx_header[a]),
        .be_rx_beat_valid    (be_rx_beat_valid[a]),
        .be_rx_beat          (be_rx_beat[a]),
        .be_rx_data          (be_rx_data[a]),
        .paddr               (paddr[a]),
        .psel                (psel[a]),
        .penable             (penable[a]),
        .pwrite              (pwrite[a]),
        .pwdata              (pwdata[a]),
        .pstrb               (pstrb),
        .pprot               (pprot),
        .prdata              (prdata[a]),
        .pready              (pready[a]),
        .pslverr             (pslverr[a]),
        .irq                 (irq[a])
    );
  end

  // ==========================================================================
  // Elements of the joined fabric
  // ==========================================================================

  logic                                     element_rst_n   [PLANES];
  logic [ELEMENT_PORTS-1:0]                 element_rx_valid[PLANES];
  logic [ELEMENT_PORTS-1:0][BEAT_W-1:0]     element_rx_data [PLANES];
  logic [ELEMENT_PORTS-1:0]                 element_tx_valid[PLANES];
  logic [ELEMENT_PORTS-1:0][BEAT_W-1:0]     element_tx_data [PLANES];
  logic [15:0]                              element_paddr   [PLANES];
  logic                                     element_psel    [PLANES];
  logic                                     element_penable [PLANES];
  logic                                     element_pwrite  [PLANES];
  logic [31:0]                              element_pwdata  [PLANES];
  logic [31:0]                              element_prdata  [PLANES];
  logic                                     element_pready  [PLANES];
  logic                                     element_pslverr [PLANES];

  if (FABRIC) begin : g_fabric
    logic element_irq[PLANES];

    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      eo_top #(
          .PORTS  (ELEMENT_PORTS),
          .BEATS  (BEATS),
          .SLOTS  (SLOTS),
          .CONTROL(CONTROL)
      ) u_element (
          .clk     (element_clk),
          .rst_n   (element_rst_n[p]),
          .rx_valid(element_rx_valid[p]),
          .rx_data (element_rx_data[p]),
          .tx_valid(element_tx_valid[p]),
          .tx_data (element_tx_data[p]),
          .paddr   (element_paddr[p]),
          .psel    (element_psel[p]),
          .penable (element_penable[p]),
          .pwrite  (element_pwrite[p]),
          .pwdata  (element_pwdata[p]),
          .pstrb   (pstrb),
          .pprot   (3'b000),
          .prdata  (element_prdata[p]),
          .pready  (element_pready[p]),
          .pslverr (element_pslverr[p]),
          .irq     (element_irq[p])
      );
    end
  end else begin : g_no_fabric
    always_comb begin
      for (int p = 0; p < PLANES; p++) begin
        element_tx_valid[p] = '0;
        element_tx_data[p]  = '0;
        element_prdata[p]   = '0;
        element_pready[p]   = 1'b0;
        element_pslverr[p]  = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Inputs are driven and registered outputs sampled at the falling edge, so
  // the value seen for cycle n is the one held at the edge that ends cycle n.

  eo_fa_case_reader   reader;
  eo_fa_adapter_bench benches     [ADAPTERS_MAX];
  eo_fa_fabric        fabric;
  bit                 joined;
  int                 active_adapters;
  int                 reset_address;
  bit                 noise;
  bit [63:0]          noise_state;

  function automatic adapter_outputs_t sample(int a);
    adapter_outputs_t outputs;
    outputs.cl_tx_valid          = cl_tx_valid[a];
    outputs.cl_tx_channel        = cl_tx_channel[a];
    outputs.cl_tx_data           = cl_tx_data[a];
    outputs.cl_tx_fill           = cl_tx_fill[a];
    outputs.fab_tx_valid         = fab_tx_valid[a];
    outputs.be_announce_valid    = be_announce_valid[a];
    outputs.be_announce_frame    = be_announce_frame[a];
    outputs.be_announce_slot     = be_announce_slot[a];
    outputs.be_announce_reserved = be_announce_reserved[a];
    outputs.be_announce_active   = be_announce_active[a];
    outputs.be_rx_header_valid   = be_rx_header_valid[a];
    outputs.be_rx_beat_valid     = be_rx_beat_valid[a];
    for (int p = 0; p < PLANES; p++) begin
      outputs.fab_tx_data[p]  = fab_tx_data[a][p];
      outputs.be_rx_header[p] = be_rx_header[a][p];
      outputs.be_rx_beat[p]   = be_rx_beat[a][p];
      outputs.be_rx_data[p]   = be_rx_data[a][p];
    end
    outputs.prdata  = prdata[a];
    outputs.pready  = pready[a];
    outputs.pslverr = pslverr[a];
    outputs.irq     = irq[a];
    return outputs;
  endfunction

  function automatic void apply(int a, adapter_inputs_t inputs);
    cl_rx_valid[a]      = inputs.cl_rx_valid;
    cl_rx_channel[a]    = inputs.cl_rx_channel;
    cl_rx_data[a]       = inputs.cl_rx_data;
    fab_rx_valid[a]     = inputs.fab_rx_valid;
    be_request_valid[a] = inputs.be_request_valid;
    be_credit_valid[a]  = inputs.be_credit_valid;
    be_cell_valid[a]    = inputs.be_cell_valid;
    for (int p = 0; p < PLANES; p++) begin
      fab_rx_data[a][p]      = inputs.fab_rx_data[p];
      be_request_port[a][p]  = inputs.be_request_port[p];
      be_request_count[a][p] = inputs.be_request_count[p];
      be_credit_count[a][p]  = inputs.be_credit_count[p];
      be_cell_tag[a][p]      = inputs.be_cell_tag[p];
      be_cell_data[a][p]     = inputs.be_cell_data[p];
    end
  endfunction

  function automatic void drive_bus(int a, apb_bus_t bus);
    psel[a]    = bus.psel;
    penable[a] = bus.penable;
    pwrite[a]  = bus.pwrite;
    paddr[a]   = bus.paddr;
    pwdata[a]  = bus.pwdata;
  endfunction

  function automatic bit [63:0] next_noise();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 7;
    noise_state ^= noise_state << 17;
    return noise_state;
  endfunction

  // Inputs in reset carry valid beats and answers, which the adapter must
  // ignore, and an access that must not complete
  function automatic adapter_inputs_t reset_inputs(int a);
    adapter_inputs_t inputs;
    bit [63:0]       bits;
    bits                 = noise ? next_noise() : '0;
    inputs.cl_rx_valid   = bits[0];
    inputs.cl_rx_channel = bits[6:1];
    inputs.cl_rx_data    = benches[a].random_beat();
    inputs.fab_rx_valid  = bits[8:7];
    for (int p = 0; p < PLANES; p++) begin
      inputs.fab_rx_data[p]      = benches[a].random_beat();
      inputs.be_request_valid[p] = bits[9+p];
      inputs.be_request_port[p]  = bits[15:11];
      inputs.be_request_count[p] = bits[31:16];
      inputs.be_credit_valid[p]  = bits[32+p];
      inputs.be_credit_count[p]  = bits[49:34];
      inputs.be_cell_valid[p]    = bits[50+p];
      inputs.be_cell_tag[p]      = {bits[59:52], bits[31:16]};
      inputs.be_cell_data[p]     = benches[a].random_beat();
    end
    return inputs;
  endfunction

  function automatic string joined_note();
    return joined ? ", joined through one element per plane" : "";
  endfunction

  task automatic run_epoch(eo_fa_epoch epoch, int index);
    int first;
    first = -epoch.reset_cycles;
    if (joined) first = fabric.plan(epoch, active_adapters);
    for (int a = 0; a < active_adapters; a++) benches[a].load(epoch);
    for (int cycle = first; cycle < epoch.end_cycle; cycle++) begin
      @(negedge clk);
      step(epoch, cycle, cycle - first);
    end
    for (int a = 0; a < active_adapters; a++) begin
      benches[a].finish(epoch.end_cycle);
      benches[a].close_epoch();
    end
  endtask

  task automatic step(eo_fa_epoch epoch, int cycle, int reset_step);
    adapter_outputs_t outputs [ADAPTERS_MAX];
    adapter_inputs_t  inputs  [ADAPTERS_MAX];
    rst_n = cycle >= 0;
    pprot = 3'(cycle);
    for (int a = 0; a < active_adapters; a++) outputs[a] = sample(a);

    for (int a = 0; a < active_adapters; a++) begin
      if (cycle < 0) begin
        apb_bus_t bus;
        if (reset_step >= 1) benches[a].check_quiet(cycle, outputs[a]);
        inputs[a] = reset_inputs(a);
        bus       = '0;
        if (cycle < -1) bus = '{psel: 1, penable: reset_step > 0, pwrite: 0,
                                paddr: reset_address[15:0], pwdata: 0};
        drive_bus(a, bus);
      end else begin
        bit          done;
        bit          refused;
        apb_record_t access;
        benches[a].check(cycle, outputs[a]);
        benches[a].apb.step(cycle, outputs[a].pready, outputs[a].prdata, outputs[a].pslverr, done,
                            access, refused);
        if (done) benches[a].completed(cycle, access, refused);
        drive_bus(a, benches[a].apb.bus);
        benches[a].drive(cycle, !joined, inputs[a]);
      end
    end

    if (joined) link_fabric(cycle, outputs, inputs);
    for (int a = 0; a < active_adapters; a++) apply(a, inputs[a]);
  endtask

  // Adapter beats go up to the elements and element beats down to the
  // adapters through the link delays
  task automatic link_fabric(int cycle, adapter_outputs_t outputs[ADAPTERS_MAX],
                             ref adapter_inputs_t inputs[ADAPTERS_MAX]);
    for (int p = 0; p < PLANES; p++) begin
      bit          done;
      bit          refused;
      apb_record_t access;
      apb_bus_t    bus;
      for (int a = 0; a < active_adapters; a++) begin
        bit    valid;
        beat_t data;
        fabric.uplink(cycle, a, p, cycle >= 0 && outputs[a].fab_tx_valid[p],
                      outputs[a].fab_tx_data[p]);
        fabric.downlink(cycle, a, p, element_tx_valid[p][a], element_tx_data[p][a]);
        fabric.element_input(cycle, a, p, valid, data);
        element_rx_valid[p][a] = valid;
        element_rx_data[p][a]  = data;
        fabric.adapter_input(cycle, a, p, valid, data);
        if (cycle >= 0) begin
          inputs[a].fab_rx_valid[p] = valid;
          inputs[a].fab_rx_data[p]  = data;
        end
      end
      element_rst_n[p] = !fabric.element_reset(cycle, p);
      bus              = '0;
      if (element_rst_n[p]) begin
        fabric.setup[p].step(cycle, element_pready[p], element_prdata[p], element_pslverr[p],
                             done, access, refused);
        bus = fabric.setup[p].bus;
      end
      element_psel[p]    = bus.psel;
      element_penable[p] = bus.penable;
      element_pwrite[p]  = bus.pwrite;
      element_paddr[p]   = bus.paddr;
      element_pwdata[p]  = bus.pwdata;
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  string stim_path;
  string expect_path;
  string case_name;
  int    seed;
  int    total_cycles;

  initial begin
    adapter_inputs_t quiet;
    rst_n         = 1'b0;
    second_enable = 1'b0;
    fabric_enable = 1'b0;
    pstrb         = 4'hF;
    pprot         = 3'b000;
    quiet         = '{default: '0};
    for (int a = 0; a < ADAPTERS_MAX; a++) begin
      apply(a, quiet);
      drive_bus(a, '0);
    end
    for (int p = 0; p < PLANES; p++) begin
      element_rst_n[p]    = 1'b0;
      element_rx_valid[p] = '0;
      element_rx_data[p]  = '0;
      element_psel[p]     = 1'b0;
      element_penable[p]  = 1'b0;
      element_pwrite[p]   = 1'b0;
      element_paddr[p]    = '0;
      element_pwdata[p]   = '0;
    end

    if (!$value$plusargs("stim=%s", stim_path)) eo_fa_log::fatal("no +stim=FILE");
    if (!$value$plusargs("exp=%s", expect_path)) eo_fa_log::fatal("no +exp=FILE");
    if (!$value$plusargs("name=%s", case_name)) case_name = stim_path;
    eo_fa_log::name = case_name;
    noise           = !$test$plusargs("quiet_inputs");
    seed            = 1;
    void'($value$plusargs("noise_seed=%d", seed));
    noise_state     = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);

    if (!crc_self_test()) eo_fa_log::fatal("CRC-16 self test failed");
    reader = new(CHANNELS, BEATS, SLOTS, CONTROL);
    reader.read_stim(stim_path);
    reader.read_exp(expect_path);
    active_adapters = reader.adapters;
    joined          = FABRIC && active_adapters == 2;
    reset_address   = int'(header_address("ID"));
    for (int a = 0; a < ADAPTERS_MAX; a++) benches[a] = new(a, BEATS, CHANNELS, noise);
    fabric        = new(BEATS, SLOTS, CONTROL);
    second_enable = active_adapters == 2;
    fabric_enable = joined;
    $display("NOTE %s: %0d epochs, %0d adapters%s", case_name, reader.epochs.size(),
             active_adapters, joined_note());

    total_cycles = IDLE_MARGIN + FINAL_RESET;
    foreach (reader.epochs[e]) begin
      total_cycles += reader.epochs[e].end_cycle + reader.epochs[e].reset_cycles;
      if (joined) total_cycles += SETUP_MARGIN;
    end
    fork
      begin
        repeat (total_cycles) @(posedge clk);
        eo_fa_log::summary_error($sformatf("watchdog after %0d cycles", total_cycles));
        eo_fa_log::finish();
      end
    join_none

    foreach (reader.epochs[e]) begin
      eo_fa_log::epoch = e;
      run_epoch(reader.epochs[e], e);
    end

    // Closing reset
    for (int k = 0; k < FINAL_RESET; k++) begin
      @(negedge clk);
      rst_n = 1'b0;
      for (int a = 0; a < active_adapters; a++) begin
        if (k >= 1) benches[a].check_quiet(reader.epochs[$].end_cycle + k, sample(a));
        drive_bus(a, '0);
      end
    end

    for (int a = 0; a < active_adapters; a++) $display("NOTE %s", benches[a].summary());
    if (joined) $display("NOTE joined fabric: %0d beats at the adapter pins matched the rx records",
                         fabric.checked_beats);
    for (int a = 0; a < active_adapters; a++) begin
      if (benches[a].tx_cells == 0) begin
        eo_fa_log::summary_error($sformatf("adapter %0d: no cell checked", a));
      end
      if (benches[a].probe_records != 0 && benches[a].probed_total == 0) begin
        eo_fa_log::summary_error($sformatf("adapter %0d: no clock recovery record was read", a));
      end
    end
    eo_fa_log::finish();
  end

  final $display("%s", eo_fa_log::verdict());

endmodule
