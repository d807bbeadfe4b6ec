// ----------------------------------------------------------------------------
// eo_fa_case.sv : case records and the reader of stim and exp files
// ----------------------------------------------------------------------------

// ============================================================================
// Cells on a link
// ============================================================================
// One record is a cell with its words or raw beats, or a run of idle cells
// eight cycles apart.

class eo_fa_cell;
  int     cycle;
  int     length;
  int     count;
  bit     idle_run;
  beat_t  beat0;
  bit     raw;
  beat_t  raw_beats[$];
  int     channels[$];
  longint indices[$];
  int     frame;
  int     slot;
  int     flags;
  int     credit;
  int     line;

  function int last_cycle(int beats);
    if (idle_run) return cycle + CYCLES_PER_SLOT * (count - 1) + beats - 1;
    return cycle + length - 1;
  endfunction

  function beat_t beat_value(int beat);
    if (beat == 0) return beat0;
    if (raw) return beat - 1 < raw_beats.size() ? raw_beats[beat-1] : '0;
    if (beat - 1 < channels.size()) return word_data(channels[beat-1], indices[beat-1]);
    return '0;
  endfunction

  function string describe_beat(int beat);
    if (idle_run) return "idle cell";
    if (beat == 0) return "beat 0";
    if (raw) return $sformatf("raw beat %0d", beat);
    if (beat - 1 < channels.size()) begin
      return $sformatf("beat %0d, word %0d:%0d", beat, channels[beat-1], indices[beat-1]);
    end
    return $sformatf("beat %0d, zero", beat);
  endfunction
endclass

class eo_fa_cell_stream;
  eo_fa_cell cells[$];
  int        head;
  int        beats;
  int        slots;
  bit        add_start_flag;
  int        cached_number;
  header_t   cached_header;

  function new(int beats_per_cell, int slots_per_frame, bit receive_side);
    beats          = beats_per_cell;
    slots          = slots_per_frame;
    add_start_flag = receive_side;
    head           = 0;
    cached_number  = -1;
  endfunction

  function void rewind();
    head          = 0;
    cached_number = -1;
  endfunction

  // Beat on the link in cycle, for cycles that rise from call to call
  function bit beat_at(int cycle, output beat_t data, output eo_fa_cell item, output int beat);
    int offset;
    data = '0;
    item = null;
    beat = 0;
    while (head < cells.size() && cells[head].last_cycle(beats) < cycle) begin
      head++;
      cached_number = -1;
    end
    if (head >= cells.size() || cycle < cells[head].cycle) return 0;
    item   = cells[head];
    offset = cycle - item.cycle;
    if (!item.idle_run) begin
      if (offset >= item.length) return 0;
      beat = offset;
      data = item.beat_value(offset);
      return 1;
    end
    beat = offset % CYCLES_PER_SLOT;
    if (beat >= beats) return 0;
    if (beat == 0) data = {idle_cell_header(item, offset / CYCLES_PER_SLOT), 128'h0};
    return 1;
  endfunction

  function header_t idle_cell_header(eo_fa_cell item, int number);
    int position;
    int flags;
    if (number != cached_number) begin
      position      = (item.frame * slots + item.slot + number) % (FRAME_MODULUS * slots);
      flags         = item.flags;
      if (add_start_flag && position % slots == 0) flags |= FLAG_FS;
      cached_header = idle_header(flags, position / slots, position % slots, item.credit);
      cached_number = number;
    end
    return cached_header;
  endfunction

  function int size();
    return cells.size();
  endfunction
endclass

// ============================================================================
// Best-effort answers
// ============================================================================

class eo_fa_answer;
  int          cycle;
  bit          request_valid;
  int unsigned request_port;
  int unsigned request_count;
  bit          credit_valid;
  int unsigned credit_count;
  bit          offer;
  int unsigned tag;
  beat_t       beats[$];
  int          line;
endclass

// ============================================================================
// Epoch
// ============================================================================

class eo_fa_epoch;
  int               reset_cycles;
  int               end_cycle;
  int               up[ADAPTERS_MAX][PLANES];
  int               down[ADAPTERS_MAX][PLANES];
  int               fabric_records;
  apb_record_t      accesses[ADAPTERS_MAX][$];
  word_record_t     words[ADAPTERS_MAX][$];
  eo_fa_cell_stream received[ADAPTERS_MAX][PLANES];
  eo_fa_answer      answers[ADAPTERS_MAX][PLANES][$];
  eo_fa_cell_stream sent[ADAPTERS_MAX][PLANES];
  out_record_t      outs[ADAPTERS_MAX][$];
  dpll_record_t     dplls[ADAPTERS_MAX][$];
  announce_record_t announces[ADAPTERS_MAX][$];
  irq_record_t      irqs[ADAPTERS_MAX][$];
  header_record_t   headers[ADAPTERS_MAX][PLANES][$];
  be_beat_record_t  be_beats[ADAPTERS_MAX][PLANES][$];

  function new(int reset_length, int last_cycle, int beats, int slots);
    reset_cycles   = reset_length;
    end_cycle      = last_cycle;
    fabric_records = 0;
    for (int a = 0; a < ADAPTERS_MAX; a++) begin
      for (int p = 0; p < PLANES; p++) begin
        up[a][p]       = 0;
        down[a][p]     = 0;
        received[a][p] = new(beats, slots, 1);
        sent[a][p]     = new(beats, slots, 0);
      end
    end
  endfunction
endclass

// ============================================================================
// Reader
// ============================================================================

class eo_fa_case_reader;
  int         channels;
  int         beats;
  int         slots;
  int         control;
  int         adapters;
  eo_fa_epoch epochs[$];
  eo_fa_epoch current;
  string      file;
  int         line;
  string      tokens[$];

  function new(int build_channels, int build_beats, int build_slots, int build_control);
    channels = build_channels;
    beats    = build_beats;
    slots    = build_slots;
    control  = build_control;
    adapters = 0;
    current  = null;
  endfunction

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  function void reject(string text);
    eo_fa_log::fatal($sformatf("%s line %0d: %s", file, line, text));
  endfunction

  function void need(int count);
    if (tokens.size() != count) reject($sformatf("%s takes %0d fields", tokens[0], count - 1));
  endfunction

  function longint number(int index);
    longint value;
    if (!parse_number(tokens[index], value)) reject({"bad number ", tokens[index]});
    return value;
  endfunction

  function int field(int index);
    longint value;
    value = number(index);
    if (value > 64'h7FFF_FFFF) reject({"number out of range ", tokens[index]});
    return int'(value);
  endfunction

  // Every record falls inside its epoch, so none goes unchecked
  function int cycle_field(int index);
    int value;
    value = field(index);
    if (current == null || value >= current.end_cycle) begin
      reject($sformatf("cycle %0d outside the epoch", value));
    end
    return value;
  endfunction

  function beat_t wide(string token);
    beat_t value;
    if (!parse_wide(token, value)) reject({"bad hex ", token});
    return value;
  endfunction

  function int adapter_field(int index);
    int value;
    value = field(index);
    if (value >= adapters) reject($sformatf("adapter %0d of %0d", value, adapters));
    return value;
  endfunction

  function int plane_field(int index);
    int value;
    value = field(index);
    if (value >= PLANES) reject($sformatf("plane %0d", value));
    return value;
  endfunction

  function void check_config();
    int values[4];
    int build[4];
    need(6);
    build = '{channels, beats, slots, control};
    for (int i = 0; i < 4; i++) values[i] = field(i + 1);
    if (values != build) begin
      reject($sformatf("config %0d %0d %0d %0d differs from the build %0d %0d %0d %0d", values[0],
                       values[1], values[2], values[3], channels, beats, slots, control));
    end
    if (adapters != 0 && field(5) != adapters) reject("stim and exp differ in adapters");
    adapters = field(5);
    if (adapters < 1 || adapters > ADAPTERS_MAX) reject($sformatf("%0d adapters", adapters));
  endfunction

  function int open_file(string path, string role);
    int descriptor;
    descriptor = $fopen(path, "r");
    if (descriptor == 0) eo_fa_log::fatal($sformatf("cannot open %s", path));
    file = role;
    line = 0;
    return descriptor;
  endfunction

  // --------------------------------------------------------------------------
  // Cells
  // --------------------------------------------------------------------------

  // KIND A P CYCLE LENGTH BEAT0 WORDS
  function eo_fa_cell cell_record();
    eo_fa_cell item;
    string     items[$];
    string     pair[$];
    need(7);
    item          = new();
    item.cycle    = cycle_field(3);
    item.length   = field(4);
    item.count    = 1;
    item.idle_run = 0;
    item.beat0    = wide(tokens[5]);
    item.raw      = tokens[6] == "raw";
    item.line     = line;
    if (item.length < 1 || item.length > beats) reject($sformatf("length %0d", item.length));
    if (!item.raw && tokens[6] != "-") begin
      split_list(tokens[6], ",", items);
      if (items.size() > beats - 1) reject("more words than a cell holds");
      foreach (items[i]) begin
        longint channel;
        longint index;
        split_list(items[i], ":", pair);
        if (pair.size() != 2 || !parse_number(pair[0], channel) || !parse_number(pair[1], index))
        begin
          reject({"bad word ", items[i]});
        end
        item.channels.push_back(int'(channel));
        item.indices.push_back(index);
      end
    end
    return item;
  endfunction

  // KINDidle A P CYCLE COUNT FRAME SLOT FLAGS CREDIT
  function eo_fa_cell idle_record();
    eo_fa_cell item;
    need(9);
    item          = new();
    item.cycle    = cycle_field(3);
    item.count    = field(4);
    item.length   = beats;
    item.idle_run = 1;
    item.frame    = field(5);
    item.slot     = field(6);
    item.flags    = field(7);
    item.credit   = field(8);
    item.line     = line;
    if (item.count < 1 || item.slot >= slots || item.frame >= FRAME_MODULUS) reject("idle run");
    return item;
  endfunction

  function void add_cell(eo_fa_cell_stream stream, eo_fa_cell item);
    if (item.last_cycle(beats) >= current.end_cycle) reject("cell runs past the epoch end");
    if (stream.cells.size() > 0 && stream.cells[$].last_cycle(beats) >= item.cycle) begin
      reject($sformatf("cell at %0d overlaps the cell of line %0d", item.cycle,
                       stream.cells[$].line));
    end
    stream.cells.push_back(item);
  endfunction

  // KINDbeat A P CYCLE BEAT HEX, after its raw cell
  function void raw_beat(eo_fa_cell_stream stream);
    eo_fa_cell item;
    need(6);
    if (stream.cells.size() == 0) reject("beat without its cell");
    item = stream.cells[$];
    if (!item.raw || item.cycle != field(3) || field(4) != item.raw_beats.size() + 1 ||
        field(4) >= item.length) begin
      reject("beat does not follow its raw cell");
    end
    item.raw_beats.push_back(wide(tokens[5]));
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function void read_stim(string path);
    int         descriptor;
    string      text;
    eo_fa_epoch epoch;
    descriptor = open_file(path, "stim");
    epoch      = null;
    while ($fgets(text, descriptor) != 0) begin
      line++;
      split_line(text, tokens);
      if (tokens.size() == 0) continue;
      if (adapters == 0 && tokens[0] != "config") reject("config must come first");
      if (tokens[0] != "config" && tokens[0] != "epoch" && epoch == null) begin
        reject($sformatf("%s before the first epoch", tokens[0]));
      end
      case (tokens[0])
        "config": check_config();
        "epoch": begin
          need(3);
          epoch   = new(field(1), field(2), beats, slots);
          current = epoch;
          if (epoch.reset_cycles < 2) reject("reset of fewer than 2 cycles");
          if (epoch.end_cycle < 1) reject("epoch without cycles");
          epochs.push_back(epoch);
        end
        "link": begin
          need(5);
          epoch.up[adapter_field(1)][plane_field(2)]   = field(3);
          epoch.down[adapter_field(1)][plane_field(2)] = field(4);
          if (field(3) >= LINE_DEPTH || field(4) >= LINE_DEPTH) reject("link delay too long");
        end
        "fault": begin
          need(8);
          epoch.fabric_records++;
        end
        "renumber": begin
          need(4);
          epoch.fabric_records++;
        end
        "apb": read_access(epoch);
        "word": begin
          word_record_t word;
          int           adapter;
          need(5);
          adapter      = adapter_field(1);
          word.cycle   = cycle_field(2);
          word.channel = field(3);
          word.index   = number(4);
          if (word.channel >= 64) reject("channel beyond the client bus");
          if (epoch.words[adapter].size() > 0 && epoch.words[adapter][$].cycle >= word.cycle) begin
            reject("client words must rise in cycle, one per cycle");
          end
          epoch.words[adapter].push_back(word);
        end
        "rx": add_cell(epoch.received[adapter_field(1)][plane_field(2)], cell_record());
        "rxidle": add_cell(epoch.received[adapter_field(1)][plane_field(2)], idle_record());
        "rxbeat": raw_beat(epoch.received[adapter_field(1)][plane_field(2)]);
        "beanswer": read_answer(epoch);
        default: reject($sformatf("unknown record %s", tokens[0]));
      endcase
    end
    $fclose(descriptor);
    if (epochs.size() == 0) eo_fa_log::fatal("stim holds no epoch");
  endfunction

  // apb A CYCLE W ADDR DATA RESP NAME, or R ADDR VALUES MASK RESP NAME
  function void read_access(eo_fa_epoch epoch);
    apb_record_t access;
    int          adapter;
    string       values[$];
    adapter = adapter_field(1);
    access.cycle = cycle_field(2);
    access.line  = line;
    if (tokens[3] == "W") begin
      need(8);
      access.write   = 1;
      access.data    = int'(number(5));
      access.mask    = 0;
      access.single  = 1;
      access.values  = '{default: 0};
      access.error   = response(6);
      access.name    = tokens[7];
    end else if (tokens[3] == "R") begin
      need(9);
      access.write = 0;
      access.data  = 0;
      access.mask  = int'(number(6));
      access.error = response(7);
      access.name  = tokens[8];
      split_list(tokens[5], ",", values);
      if (values.size() != 1 && values.size() != READ_CHOICES) begin
        reject($sformatf("%0d read values", values.size()));
      end
      access.single = values.size() == 1;
      for (int i = 0; i < READ_CHOICES; i++) begin
        longint value;
        if (!parse_number(values[access.single ? 0 : i], value)) reject("bad read value");
        access.values[i] = int'(value);
      end
    end else begin
      reject({"direction ", tokens[3]});
    end
    access.address = named_address(tokens[4], access.name);
    access.timing  = timing_of(access.name, access.write);
    if (epoch.accesses[adapter].size() > 0 && epoch.accesses[adapter][$].cycle >= access.cycle)
    begin
      reject("accesses must rise in cycle");
    end
    epoch.accesses[adapter].push_back(access);
  endfunction

  function bit response(int index);
    if (tokens[index] != "ok" && tokens[index] != "err") reject({"response ", tokens[index]});
    return tokens[index] == "err";
  endfunction

  // Registers are driven at the address of the header, and a stimulus
  // address that differs from it stops the run
  function int unsigned named_address(string token, string name);
    longint      address;
    int unsigned header;
    string       base;
    int          first;
    int          second;
    if (!parse_number(token, address) || address > 64'hFFFF) reject({"bad address ", token});
    if (name.len() > 2 && name.substr(0, 1) == "0x") return int'(address);
    split_name(name, base, first, second);
    if (eo_fa_regs_address(base, first, second, header) == 0) begin
      reject({"the register header has no address for ", name});
    end
    if (header != int'(address)) begin
      reject($sformatf("the register header places %s at 0x%04h, the stimulus at 0x%04h", name,
                       header, address));
    end
    return header;
  endfunction

  // NAME, NAME[i], NAME[i][j] or FILLk
  function void split_name(string name, output string base, output int first, output int second);
    string parts[$];
    longint value;
    first  = 0;
    second = 0;
    split_list(name, "[", parts);
    base = parts[0];
    for (int i = 1; i < parts.size(); i++) begin
      if (parts[i].len() < 2 || parts[i][parts[i].len()-1] != "]" ||
          !parse_number(parts[i].substr(0, parts[i].len() - 2), value)) begin
        reject({"bad register name ", name});
      end
      if (i == 1) first = int'(value);
      else second = int'(value);
    end
    if (parts.size() == 1 && base.len() == 5 && base.substr(0, 3) == "FILL") begin
      if (!parse_number(base.substr(4, 4), value)) reject({"bad register name ", name});
      base  = "FILL";
      first = int'(value);
    end
  endfunction

  function access_timing_e timing_of(string name, bit write);
    string base;
    int    first;
    int    second;
    if (name.len() > 2 && name.substr(0, 1) == "0x") return TIMING_REGISTER;
    split_name(name, base, first, second);
    if (base == "SWITCH_FRAME" || base == "SWITCH_CTRL") return TIMING_SWITCH;
    if (base == "MAP_ACCESS") return TIMING_SLOW;
    if (!write && (base == "PLANE_COUNTER" || base == "CHANNEL_COUNTER")) return TIMING_SLOW;
    return TIMING_REGISTER;
  endfunction

  // beanswer A P CYCLE RV PORT COUNT CV CREDIT OFFER TAG BEATS
  function void read_answer(eo_fa_epoch epoch);
    eo_fa_answer answer;
    string       items[$];
    int          adapter;
    int          plane;
    if (tokens.size() != 11 && tokens.size() != 12) reject("beanswer takes 10 or 11 fields");
    adapter              = adapter_field(1);
    plane                = plane_field(2);
    answer               = new();
    answer.cycle         = cycle_field(3);
    answer.request_valid = field(4) != 0;
    answer.request_port  = int'(number(5));
    answer.request_count = int'(number(6));
    answer.credit_valid  = field(7) != 0;
    answer.credit_count  = int'(number(8));
    answer.offer         = field(9) != 0;
    answer.tag           = int'(number(10));
    answer.line          = line;
    if (tokens.size() == 12) begin
      split_list(tokens[11], ",", items);
      foreach (items[i]) answer.beats.push_back(wide(items[i]));
    end
    if (answer.beats.size() > beats) reject("more answer beats than a cell has");
    if (epoch.answers[adapter][plane].size() > 0 &&
        epoch.answers[adapter][plane][$].cycle + CYCLES_PER_SLOT > answer.cycle) begin
      reject("answers of a plane must be a slot apart");
    end
    epoch.answers[adapter][plane].push_back(answer);
  endfunction

  // --------------------------------------------------------------------------
  // Expectations
  // --------------------------------------------------------------------------

  function void read_exp(string path);
    int         descriptor;
    int         epoch_index;
    string      text;
    eo_fa_epoch epoch;
    int         stim_adapters;
    stim_adapters = adapters;
    descriptor    = open_file(path, "exp");
    epoch_index   = -1;
    epoch         = null;
    while ($fgets(text, descriptor) != 0) begin
      line++;
      split_line(text, tokens);
      if (tokens.size() == 0) continue;
      if (tokens[0] != "config" && tokens[0] != "epoch" && epoch == null) begin
        reject($sformatf("%s before the first epoch", tokens[0]));
      end
      case (tokens[0])
        "config": begin
          check_config();
          if (adapters != stim_adapters) reject("stim and exp differ in adapters");
        end
        "epoch": begin
          need(3);
          epoch_index++;
          if (epoch_index >= epochs.size()) reject("more epochs than the stim");
          epoch   = epochs[epoch_index];
          current = epoch;
          if (field(1) != epoch.reset_cycles || field(2) != epoch.end_cycle) begin
            reject("epoch differs from the stim");
          end
        end
        "tx": add_cell(epoch.sent[adapter_field(1)][plane_field(2)], cell_record());
        "txidle": add_cell(epoch.sent[adapter_field(1)][plane_field(2)], idle_record());
        "txbeat": raw_beat(epoch.sent[adapter_field(1)][plane_field(2)]);
        "out", "outbeat": read_out(epoch);
        "dpll": begin
          dpll_record_t record;
          int           adapter;
          need(7);
          adapter        = adapter_field(1);
          record.cycle   = cycle_field(2);
          record.channel = field(3);
          record.freq    = int'(number(4));
          record.phase   = number(5);
          record.acquire = tokens[6] == "acquire";
          record.line    = line;
          if (tokens[6] != "acquire" && tokens[6] != "track") reject({"dpll kind ", tokens[6]});
          if (record.channel >= channels) reject("dpll channel out of range");
          if (epoch.dplls[adapter].size() > 0 && epoch.dplls[adapter][$].cycle > record.cycle)
          begin
            reject("dpll records must rise in cycle");
          end
          epoch.dplls[adapter].push_back(record);
        end
        "announce": begin
          announce_record_t record;
          int               adapter;
          need(7);
          adapter         = adapter_field(1);
          record.cycle    = cycle_field(2);
          record.frame    = field(3);
          record.slot     = field(4);
          record.reserved = field(5);
          record.active   = field(6);
          record.line     = line;
          if (epoch.announces[adapter].size() > 0 &&
              epoch.announces[adapter][$].cycle >= record.cycle) begin
            reject("announces must rise in cycle");
          end
          epoch.announces[adapter].push_back(record);
        end
        "irq": begin
          irq_record_t record;
          int          adapter;
          need(4);
          adapter      = adapter_field(1);
          record.cycle = cycle_field(2);
          record.level = field(3) != 0;
          record.line  = line;
          if (epoch.irqs[adapter].size() > 0 && epoch.irqs[adapter][$].cycle >= record.cycle) begin
            reject("irq changes must rise in cycle");
          end
          epoch.irqs[adapter].push_back(record);
        end
        "behdr": begin
          header_record_t record;
          int             adapter;
          int             plane;
          beat_t          value;
          need(5);
          adapter       = adapter_field(1);
          plane         = plane_field(2);
          record.cycle  = cycle_field(3);
          value         = wide(tokens[4]);
          record.header = value[HEADER_W-1:0];
          record.line   = line;
          if (tokens[4].len() != HEADER_W / 4) reject("header of other than 16 bytes");
          if (epoch.headers[adapter][plane].size() > 0 &&
              epoch.headers[adapter][plane][$].cycle >= record.cycle) begin
            reject("headers must rise in cycle");
          end
          epoch.headers[adapter][plane].push_back(record);
        end
        "bebeat": begin
          be_beat_record_t record;
          int              adapter;
          int              plane;
          need(6);
          adapter      = adapter_field(1);
          plane        = plane_field(2);
          record.cycle = cycle_field(3);
          record.beat  = field(4);
          record.data  = wide(tokens[5]);
          record.line  = line;
          if (record.beat >= beats) reject("beat number beyond the cell");
          if (epoch.be_beats[adapter][plane].size() > 0 &&
              epoch.be_beats[adapter][plane][$].cycle >= record.cycle) begin
            reject("best-effort beats must rise in cycle");
          end
          epoch.be_beats[adapter][plane].push_back(record);
        end
        default: reject($sformatf("unknown record %s", tokens[0]));
      endcase
    end
    $fclose(descriptor);
    if (epoch_index != epochs.size() - 1) eo_fa_log::fatal("exp and stim differ in epochs");
  endfunction

  // out A CYCLE CHANNEL INDEX FILL, or outbeat A CYCLE CHANNEL HEX
  function void read_out(eo_fa_epoch epoch);
    out_record_t record;
    int          adapter;
    adapter        = adapter_field(1);
    record.cycle   = cycle_field(2);
    record.channel = field(3);
    record.line    = line;
    record.data    = '0;
    record.index   = -1;
    record.fill    = 0;
    record.whole   = tokens[0] == "outbeat";
    if (record.whole) begin
      need(5);
      record.data = wide(tokens[4]);
    end else begin
      need(6);
      if (tokens[4] == "-") begin
        if (tokens[5] != "lost" && tokens[5] != "underrun") reject({"fill kind ", tokens[5]});
        record.fill = 1;
      end else begin
        if (tokens[5] != "0") reject({"fill kind of a word ", tokens[5]});
        record.index = number(4);
        record.data  = word_data(record.channel, record.index);
      end
    end
    if (record.channel >= channels) reject("out channel out of range");
    if (epoch.outs[adapter].size() > 0 && epoch.outs[adapter][$].cycle >= record.cycle) begin
      reject("client words out must rise in cycle");
    end
    epoch.outs[adapter].push_back(record);
  endfunction
endclass
