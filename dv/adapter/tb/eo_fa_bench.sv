// ----------------------------------------------------------------------------
// eo_fa_bench.sv : drivers and pin checks of one adapter
// ----------------------------------------------------------------------------

class eo_fa_adapter_bench;
  int               adapter;
  int               beats;
  int               channels;
  bit               noise;
  bit               spare_announces;
  string            label;
  eo_fa_apb_master  apb;
  eo_fa_epoch       epoch;
  bit [63:0]        noise_state;

  // Stimulus cursors
  int               word_head;
  int               answer_head[PLANES];
  int               answer_beat_head[PLANES];

  // Expectation cursors
  int               out_head;
  int               announce_head;
  int               irq_head;
  int               header_head[PLANES];
  int               be_beat_head[PLANES];
  bit               irq_level;

  // FILL register as written through APB
  int unsigned      fill_address[int unsigned];
  bit [31:0]        fill_words[8];
  int               fill_cycles[$];
  beat_t            fill_values[$];
  int               fill_head;

  // Checked pins and records
  longint           tx_beats;
  longint           tx_cells;
  longint           words_out;
  longint           fills_out;
  longint           announces;
  longint           headers;
  longint           be_beats;
  longint           irq_changes;
  longint           accesses;
  longint           spared;
  longint           slipped;
  longint           probed_total;
  longint           probe_records;
  longint           superseded_total;
  longint           missed_total;

  function new(int index, int build_beats, int build_channels, bit drive_noise);
    adapter     = index;
    beats       = build_beats;
    channels    = build_channels;
    noise       = drive_noise;
    label       = $sformatf("adapter %0d", index);
    spare_announces = $test$plusargs("spare_announces");
    spared          = 0;
    slipped         = 0;
    apb         = new(label, 1);
    noise_state = 64'h2545_F491_4F6C_DD1D ^ 64'(index);
    for (int k = 0; k < 8; k++) fill_address[header_address("FILL", k)] = k;
    tx_beats    = 0;
    tx_cells    = 0;
    words_out   = 0;
    fills_out   = 0;
    announces   = 0;
    headers     = 0;
    be_beats    = 0;
    irq_changes = 0;
    accesses    = 0;
    probed_total     = 0;
    probe_records    = 0;
    superseded_total = 0;
    missed_total     = 0;
  endfunction

  function void load(eo_fa_epoch next);
    epoch         = next;
    word_head     = 0;
    out_head      = 0;
    announce_head = 0;
    irq_head      = 0;
    irq_level     = 0;
    fill_words    = '{default: 0};
    fill_cycles   = '{-1};
    fill_values   = '{'0};
    fill_head     = 0;
    for (int p = 0; p < PLANES; p++) begin
      answer_head[p]      = 0;
      answer_beat_head[p] = 0;
      header_head[p]      = 0;
      be_beat_head[p]     = 0;
      epoch.received[adapter][p].rewind();
      epoch.sent[adapter][p].rewind();
    end
    apb.load_accesses(epoch.accesses[adapter], epoch.end_cycle);
    apb.load_probes(epoch.dplls[adapter], channels);
  endfunction

  function beat_t random_beat();
    beat_t value;
    for (int i = 0; i < 4; i++) begin
      noise_state ^= noise_state << 13;
      noise_state ^= noise_state >> 7;
      noise_state ^= noise_state << 17;
      value[64*i+:64] = noise_state;
    end
    return noise ? value : '0;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Data inputs carry noise in cycles whose valid is low, since the adapter
  // samples them only with their valid.

  function void drive(int cycle, bit from_records, ref adapter_inputs_t inputs);
    eo_fa_cell item;
    int        beat;
    beat_t     filler;

    // Client words
    filler = random_beat();
    inputs.cl_rx_valid   = 0;
    inputs.cl_rx_channel = filler[5:0];
    inputs.cl_rx_data    = random_beat();
    if (word_head < epoch.words[adapter].size() && epoch.words[adapter][word_head].cycle == cycle)
    begin
      inputs.cl_rx_valid   = 1;
      inputs.cl_rx_channel = 6'(epoch.words[adapter][word_head].channel);
      inputs.cl_rx_data    = word_data(epoch.words[adapter][word_head].channel,
                                       epoch.words[adapter][word_head].index);
      word_head++;
    end

    for (int p = 0; p < PLANES; p++) begin
      eo_fa_answer answer;

      // Fabric receive beats
      if (from_records) begin
        beat_t data;
        inputs.fab_rx_valid[p] = epoch.received[adapter][p].beat_at(cycle, data, item, beat);
        inputs.fab_rx_data[p]  = inputs.fab_rx_valid[p] ? data : random_beat();
      end

      // Best-effort answer fields, in the answer cycle only
      inputs.be_request_valid[p] = 0;
      inputs.be_request_port[p]  = '0;
      inputs.be_request_count[p] = '0;
      inputs.be_credit_valid[p]  = 0;
      inputs.be_credit_count[p]  = '0;
      inputs.be_cell_valid[p]    = 0;
      inputs.be_cell_tag[p]      = '0;
      inputs.be_cell_data[p]     = random_beat();
      if (answer_head[p] < epoch.answers[adapter][p].size() &&
          epoch.answers[adapter][p][answer_head[p]].cycle == cycle) begin
        answer = epoch.answers[adapter][p][answer_head[p]];
        inputs.be_request_valid[p] = answer.request_valid;
        inputs.be_request_port[p]  = 5'(answer.request_port);
        inputs.be_request_count[p] = 16'(answer.request_count);
        inputs.be_credit_valid[p]  = answer.credit_valid;
        inputs.be_credit_count[p]  = 16'(answer.credit_count);
        inputs.be_cell_valid[p]    = answer.offer;
        inputs.be_cell_tag[p]      = 24'(answer.tag);
        answer_head[p]++;
      end

      // Answer beat j in the answer cycle + 8 + j
      while (answer_beat_head[p] < epoch.answers[adapter][p].size() &&
             epoch.answers[adapter][p][answer_beat_head[p]].cycle + CYCLES_PER_SLOT +
             epoch.answers[adapter][p][answer_beat_head[p]].beats.size() <= cycle) begin
        answer_beat_head[p]++;
      end
      if (answer_beat_head[p] < epoch.answers[adapter][p].size()) begin
        answer = epoch.answers[adapter][p][answer_beat_head[p]];
        beat   = cycle - answer.cycle - CYCLES_PER_SLOT;
        if (beat >= 0 && beat < answer.beats.size()) inputs.be_cell_data[p] = answer.beats[beat];
      end
    end
  endfunction

  // ==========================================================================
  // Pin checks
  // ==========================================================================

  function void report(int cycle, string pins, string text, string unit);
    eo_fa_log::error(cycle, $sformatf("%s %s: %s (%s)", label, pins, text, unit));
  endfunction

  function void check(int cycle, adapter_outputs_t outputs);
    for (int p = 0; p < PLANES; p++) begin
      check_fabric(cycle, p, outputs.fab_tx_valid[p], outputs.fab_tx_data[p]);
      check_header(cycle, p, outputs);
      check_be_beat(cycle, p, outputs);
    end
    check_client(cycle, outputs);
    check_announce(cycle, outputs);
    check_irq(cycle, outputs.irq);
  endfunction

  function void check_fabric(int cycle, int plane, bit valid, beat_t data);
    eo_fa_cell item;
    int        beat;
    beat_t     expected;
    bit        expect_valid;
    string     pins;
    pins         = $sformatf("fab_tx[%0d]", plane);
    expect_valid = epoch.sent[adapter][plane].beat_at(cycle, expected, item, beat);
    if (valid != expect_valid) begin
      string text;
      text = "valid high with no cell in the expectations";
      if (expect_valid) begin
        text = $sformatf("valid low, expected %s of the cell of exp line %0d",
                         item.describe_beat(beat), item.line);
      end
      report(cycle, pins, text, "segmenter and timer, sections 3.3, 4.3 and 4.5");
      return;
    end
    if (!valid) begin
      if (data != '0) report(cycle, pins, "data not zero while valid is low", "section 2");
      return;
    end
    tx_beats++;
    if (beat == 0) tx_cells++;
    if (data != expected) begin
      string difference;
      string unit;
      difference = beat == 0 ? beat0_difference(data, expected) : $sformatf("seen %h", data);
      unit       = "ingress buffer and segmenter, sections 6 and 7";
      if (beat == 0) unit = "segmenter, sections 3 and 7";
      report(cycle, pins, $sformatf("%s of the cell of exp line %0d differs: %s",
                                    item.describe_beat(beat), item.line, difference), unit);
    end
  endfunction

  function void check_client(int cycle, adapter_outputs_t outputs);
    out_record_t record;
    beat_t       expected;
    bit          expect_valid;
    expect_valid = out_head < epoch.outs[adapter].size() &&
        epoch.outs[adapter][out_head].cycle == cycle;
    if (!expect_valid) begin
      if (outputs.cl_tx_valid) begin
        report(cycle, "cl_tx", $sformatf("word of channel %0d, fill %0d, with none expected",
                                         outputs.cl_tx_channel, outputs.cl_tx_fill),
               "playout, section 9");
      end else if (outputs.cl_tx_channel != 0 || outputs.cl_tx_data != '0 || outputs.cl_tx_fill)
      begin
        report(cycle, "cl_tx", "channel, data or fill not zero while valid is low", "section 2");
      end
      return;
    end
    record = epoch.outs[adapter][out_head];
    out_head++;
    expected = record.fill ? fill_at(cycle - 1) : record.data;
    if (!outputs.cl_tx_valid) begin
      report(cycle, "cl_tx", $sformatf("no word, expected %s (exp line %0d)", describe_out(record),
                                       record.line), "playout, section 9");
      return;
    end
    if (record.fill) fills_out++;
    else words_out++;
    if (outputs.cl_tx_channel != 6'(record.channel) || outputs.cl_tx_fill != record.fill ||
        outputs.cl_tx_data != expected) begin
      report(cycle, "cl_tx", $sformatf("%s, expected %s (exp line %0d)",
                                       describe_seen(cycle, outputs, record), describe_out(record),
                                       record.line),
             "playout and reassembler, sections 8 and 9");
    end
  endfunction

  function string describe_out(out_record_t record);
    if (record.fill) return $sformatf("a fill word of channel %0d", record.channel);
    if (record.whole) return $sformatf("a whole word of channel %0d", record.channel);
    return $sformatf("word %0d:%0d", record.channel, record.index);
  endfunction

  // Names a seen word near the expected one, which tells an early or late
  // pick from a wrong word
  function string describe_seen(int cycle, adapter_outputs_t outputs, out_record_t record);
    string text;
    text = $sformatf("seen channel %0d fill %0d", outputs.cl_tx_channel, outputs.cl_tx_fill);
    if (record.fill || record.whole || outputs.cl_tx_fill) return text;
    for (longint d = -8; d <= 8; d++) begin
      if (record.index + d >= 0 &&
          word_data(int'(outputs.cl_tx_channel), record.index + d) == outputs.cl_tx_data) begin
        return $sformatf("%s, word %0d:%0d", text, outputs.cl_tx_channel, record.index + d);
      end
    end
    if (outputs.cl_tx_data == fill_at(cycle - 1)) return {text, ", the fill word"};
    return {text, ", other data"};
  endfunction

  function void check_announce(int cycle, adapter_outputs_t outputs);
    announce_record_t record;
    if (announce_head < epoch.announces[adapter].size() &&
        epoch.announces[adapter][announce_head].cycle == cycle) begin
      record = epoch.announces[adapter][announce_head];
      announce_head++;
      announces++;
      if (!outputs.be_announce_valid || outputs.be_announce_frame != 16'(record.frame) ||
          outputs.be_announce_slot != 10'(record.slot) ||
          outputs.be_announce_reserved != 2'(record.reserved) ||
          outputs.be_announce_active != 2'(record.active)) begin
        report(cycle, "be_announce", $sformatf(
               {"valid %0d frame %0d slot %0d reserved %0d active %0d, expected frame %0d ",
                "slot %0d reserved %0d active %0d (exp line %0d)"},
               outputs.be_announce_valid, outputs.be_announce_frame, outputs.be_announce_slot,
               outputs.be_announce_reserved, outputs.be_announce_active, record.frame, record.slot,
               record.reserved, record.active, record.line), "segmenter, section 10.1");
      end
    end else if (outputs.be_announce_valid && spare_announces) begin
      spared++;
    end else if (outputs.be_announce_valid) begin
      report(cycle, "be_announce", $sformatf("announce of frame %0d slot %0d with none expected",
                                             outputs.be_announce_frame, outputs.be_announce_slot),
             "segmenter, section 10.1");
    end else if (outputs.be_announce_frame != 0 || outputs.be_announce_slot != 0 ||
                 outputs.be_announce_reserved != 0 || outputs.be_announce_active != 0) begin
      report(cycle, "be_announce", "fields not zero while valid is low", "section 2");
    end
  endfunction

  function void check_header(int cycle, int plane, adapter_outputs_t outputs);
    header_record_t record;
    string          pins;
    pins = $sformatf("be_rx_header[%0d]", plane);
    if (header_head[plane] < epoch.headers[adapter][plane].size() &&
        epoch.headers[adapter][plane][header_head[plane]].cycle == cycle) begin
      record = epoch.headers[adapter][plane][header_head[plane]];
      header_head[plane]++;
      headers++;
      if (!outputs.be_rx_header_valid[plane]) begin
        report(cycle, pins, $sformatf("no header, expected %h (exp line %0d)", record.header,
                                      record.line), "link receive, sections 5 and 10.2");
      end else if (outputs.be_rx_header[plane] != record.header) begin
        report(cycle, pins, $sformatf("header %h, expected %h (exp line %0d)",
                                      outputs.be_rx_header[plane], record.header, record.line),
               "link receive, section 10.2");
      end
    end else if (outputs.be_rx_header_valid[plane]) begin
      report(cycle, pins, $sformatf("header %h with none expected", outputs.be_rx_header[plane]),
             "link receive, sections 5 and 10.2");
    end else if (outputs.be_rx_header[plane] != '0) begin
      report(cycle, pins, "header not zero while valid is low", "section 2");
    end
  endfunction

  function void check_be_beat(int cycle, int plane, adapter_outputs_t outputs);
    be_beat_record_t record;
    string           pins;
    pins = $sformatf("be_rx_data[%0d]", plane);
    if (be_beat_head[plane] < epoch.be_beats[adapter][plane].size() &&
        epoch.be_beats[adapter][plane][be_beat_head[plane]].cycle == cycle) begin
      record = epoch.be_beats[adapter][plane][be_beat_head[plane]];
      be_beat_head[plane]++;
      be_beats++;
      if (!outputs.be_rx_beat_valid[plane] || outputs.be_rx_beat[plane] != 3'(record.beat) ||
          outputs.be_rx_data[plane] != record.data) begin
        report(cycle, pins, $sformatf({"valid %0d beat %0d data %h, expected beat %0d data %h ",
                                       "(exp line %0d)"},
                                      outputs.be_rx_beat_valid[plane], outputs.be_rx_beat[plane],
                                      outputs.be_rx_data[plane], record.beat, record.data,
                                      record.line), "link receive, section 10.2");
      end
    end else if (outputs.be_rx_beat_valid[plane]) begin
      report(cycle, pins, $sformatf("beat %0d with none expected", outputs.be_rx_beat[plane]),
             "link receive, section 10.2");
    end else if (outputs.be_rx_beat[plane] != 0 || outputs.be_rx_data[plane] != '0) begin
      report(cycle, pins, "beat or data not zero while valid is low", "section 2");
    end
  endfunction

  // irq follows the expectations from each change on, and stays low in a
  // case that enables no interrupt
  function void check_irq(int cycle, bit irq);
    if (irq_head < epoch.irqs[adapter].size() && epoch.irqs[adapter][irq_head].cycle == cycle) begin
      irq_level = epoch.irqs[adapter][irq_head].level;
      irq_head++;
      irq_changes++;
    end
    if (irq != irq_level) begin
      report(cycle, "irq", $sformatf("level %0d, expected %0d", irq, irq_level),
             "control and status, section 13.3");
    end
  endfunction

  // Outputs in a cycle whose state comes from a reset edge
  function void check_quiet(int cycle, adapter_outputs_t outputs);
    if (outputs.fab_tx_valid != 0 || outputs.cl_tx_valid || outputs.be_announce_valid ||
        outputs.be_rx_header_valid != 0 || outputs.be_rx_beat_valid != 0 || outputs.pready ||
        outputs.irq) begin
      report(cycle, "outputs", $sformatf(
             {"in reset: fab_tx_valid %0d cl_tx_valid %0d be_announce_valid %0d ",
              "be_rx_header_valid %0d be_rx_beat_valid %0d pready %0d irq %0d"},
             outputs.fab_tx_valid, outputs.cl_tx_valid, outputs.be_announce_valid,
             outputs.be_rx_header_valid, outputs.be_rx_beat_valid, outputs.pready, outputs.irq),
             "section 14");
      return;
    end
    if (outputs.fab_tx_data[0] != '0 || outputs.fab_tx_data[1] != '0 || outputs.cl_tx_data != '0 ||
        outputs.cl_tx_channel != 0 || outputs.cl_tx_fill || outputs.be_announce_frame != 0 ||
        outputs.be_announce_slot != 0 || outputs.be_announce_reserved != 0 ||
        outputs.be_announce_active != 0 || outputs.be_rx_header[0] != '0 ||
        outputs.be_rx_header[1] != '0 || outputs.be_rx_beat[0] != 0 || outputs.be_rx_beat[1] != 0 ||
        outputs.be_rx_data[0] != '0 || outputs.be_rx_data[1] != '0) begin
      report(cycle, "outputs", "data not zero in reset while valid is low", "sections 2 and 14");
    end
  endfunction

  // ==========================================================================
  // Register side effects
  // ==========================================================================
  // A FILL write holds from the cycle after it completes (section 15).

  function void completed(int cycle, apb_record_t access, bit refused);
    beat_t value;
    accesses++;
    if (!access.write || refused || !fill_address.exists(access.address)) return;
    fill_words[fill_address[access.address]] = access.data;
    for (int k = 0; k < 8; k++) value[BEAT_W-1-32*k-:32] = fill_words[k];
    fill_cycles.push_back(cycle + 1);
    fill_values.push_back(value);
  endfunction

  function beat_t fill_at(int cycle);
    int index;
    index = 0;
    for (int i = 0; i < fill_cycles.size(); i++) begin
      if (fill_cycles[i] <= cycle) index = i;
    end
    return fill_values[index];
  endfunction

  // ==========================================================================
  // Epoch end
  // ==========================================================================

  function void finish(int cycle);
    apb.finish(cycle);
  endfunction

  function string summary();
    return $sformatf(
        {"%s: %0d fab_tx cells (%0d beats), %0d words and %0d fill words out, %0d announces ",
         "(%0d unexpected ones spared), %0d headers and %0d beats on be_rx, %0d irq changes, ",
         "%0d accesses (%0d started late), %0d of %0d clock recovery records read through ",
         "CH_FREQ (%0d superseded in their cycle, %0d missed)"},
        label, tx_cells, tx_beats, words_out, fills_out, announces, spared, headers, be_beats,
        irq_changes, accesses, slipped, probed_total, probe_records, superseded_total,
        missed_total);
  endfunction

  function void close_epoch();
    probed_total     += longint'(apb.probed);
    slipped          += longint'(apb.slipped);
    probe_records    += longint'(apb.probes.size());
    superseded_total += longint'(apb.superseded);
    missed_total     += longint'(apb.missed);
  endfunction
endclass
