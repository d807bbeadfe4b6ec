// ----------------------------------------------------------------------------
// eo_line_card.sv : line-card and PCS model of one receive link
// ----------------------------------------------------------------------------

class eo_line_card;
  int     port;
  int     beats;
  int     delay;
  burst_t bursts[int];

  bit     active;
  burst_t current;
  int     next_start;
  bit     have_next;

  function new(int port_index, int cell_beats);
    port  = port_index;
    beats = cell_beats;
    delay = 0;
    flush();
  endfunction

  function void flush();
    bursts.delete();
    active    = 0;
    have_next = 0;
  endfunction

  // ==========================================================================
  // Queue building
  // ==========================================================================

  function void add_cell(int cycle, header_fields_t fields, string error_kind, int line);
    burst_t burst;
    burst.start    = cycle + delay;
    burst.beats    = beats;
    burst.length   = beats;
    burst.gap_beat    = -1;
    burst.junk        = 0;
    burst.best_effort = 0;
    burst.bad_crc     = error_kind == "crc";
    burst.slot_index  = -1;
    burst.seed        = payload_seed(port, fields.frame, fields.slot, fields.tag);
    burst.header      = pack_header(fields);
    burst.line        = line;

    if (error_kind == "crc") begin
      burst.header[15:0] = ~burst.header[15:0];
    end else if (error_kind.len() > 3 && error_kind.substr(0, 2) == "gap") begin
      longint gap_beat;
      longint gap_cycles;
      int     split;
      bit     parsed;
      split = error_kind.len();
      for (int i = 3; i < error_kind.len(); i++) if (error_kind[i] == "x") split = i;

      // Each parse stands alone, because Verilator may call a function with
      // an output argument even where || or && would skip it
      parsed = split > 3 && parse_number(error_kind.substr(3, split - 1), gap_beat);
      gap_cycles = 1;
      if (split < error_kind.len()) begin
        if (!parse_number(error_kind.substr(split + 1, error_kind.len() - 1), gap_cycles)) begin
          parsed = 0;
        end
      end
      if (!parsed || gap_beat < 1 || gap_beat >= longint'(beats) || gap_cycles < 1) begin
        eo_log::fatal($sformatf("stim line %0d: bad error kind %s", line, error_kind));
      end
      burst.gap_beat = int'(gap_beat);
      burst.length   = beats + int'(gap_cycles);
    end else if (error_kind != "none") begin
      eo_log::fatal($sformatf("stim line %0d: bad error kind %s", line, error_kind));
    end

    insert(burst);
  endfunction

  function void add_junk(int cycle, int count, int unsigned seed, int line);
    burst_t burst;
    burst.start    = cycle + delay;
    burst.beats    = count;
    burst.length   = count;
    burst.gap_beat    = -1;
    burst.junk        = 1;
    burst.best_effort = 0;
    burst.bad_crc     = 1;
    burst.slot_index  = -1;
    burst.seed        = seed;
    burst.header   = '0;
    burst.line     = line;
    insert(burst);
  endfunction

  // Header fields filled when beat 0 leaves, for closed-loop line cards
  // verilator lint_off UNUSEDSIGNAL
  virtual function void prepare(int cycle);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function void insert(burst_t burst);
    if (bursts.exists(burst.start)) begin
      eo_log::fatal($sformatf("stim lines %0d and %0d: two bursts on port %0d at pin cycle %0d",
                              bursts[burst.start].line, burst.line, port, burst.start));
    end
    bursts[burst.start] = burst;
  endfunction

  // Bursts are keyed by pin cycle, so iteration runs in time order
  function void seal();
    int key;
    int previous_end;
    int previous_line;
    previous_end = -2147483647;
    previous_line = 0;
    if (bursts.first(key) != 0) begin
      do begin
        if (key < previous_end) begin
          eo_log::fatal($sformatf("stim lines %0d and %0d: overlapping beats on port %0d",
                                  previous_line, bursts[key].line, port));
        end
        previous_end  = key + bursts[key].length;
        previous_line = bursts[key].line;
      end while (bursts.next(key) != 0);
    end
    have_next = bursts.first(next_start) != 0;
    active    = 0;
  endfunction

  // ==========================================================================
  // Pin drive
  // ==========================================================================

  function void step(int cycle, output bit valid, output beat_t data);
    int offset;
    int beat;
    int gap_cycles;
    valid = 0;
    data  = '0;

    if (active && cycle >= current.start + current.length) active = 0;
    if (!active && have_next && next_start <= cycle) begin
      current   = bursts[next_start];
      active    = 1;
      have_next = bursts.next(next_start) != 0;
    end
    if (!active || cycle < current.start) return;

    offset = cycle - current.start;
    beat   = offset;
    gap_cycles = current.length - current.beats;
    if (current.gap_beat >= 0 && offset >= current.gap_beat) begin
      if (offset < current.gap_beat + gap_cycles) return;
      beat = offset - gap_cycles;
    end

    if (offset == 0 && !current.junk) prepare(cycle);

    valid = 1;
    if (current.junk) data = junk_beat(current.seed, beat);
    else data = cell_beat(current.header, current.seed, 0, beat);
  endfunction
endclass
