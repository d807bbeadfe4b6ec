// ----------------------------------------------------------------------------
// eo_tb_pkg.sv : testbench types, CRC, payload and case-file parsing
// ----------------------------------------------------------------------------

package eo_tb_pkg;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int BEAT_W           = 256;
  localparam int HEADER_W         = 128;
  localparam int CRC_BYTES        = 14;
  localparam int WORDS_PER_BEAT   = BEAT_W / 32;
  localparam int CYCLES_PER_SLOT  = 8;
  localparam int TARGET_LATENCY   = 48;
  localparam int TAG_READ_CYCLE   = 40;
  localparam int WINDOW_FIRST     = 7;
  localparam int WINDOW_LAST      = 31;
  localparam int APB_ACCESS_LIMIT = 16;
  localparam int ERROR_LIMIT      = 20;

  typedef bit [BEAT_W-1:0] beat_t;
  typedef bit [HEADER_W-1:0] header_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct {
    int unsigned cell_type;
    int unsigned flags;
    int unsigned tag;
    int unsigned frame;
    int unsigned slot;
    int unsigned port;
    int unsigned count;
    int unsigned credit;
    int unsigned lead;
  } header_fields_t;

  // One run of beats on a receive link, placed at the pins
  typedef struct {
    int          start;
    int          length;
    int          beats;
    int          gap_beat;
    bit          junk;
    bit          best_effort;
    bit          bad_crc;
    int          slot_index;
    header_t     header;
    int unsigned seed;
    int          line;
  } burst_t;

  typedef struct {
    bit          irq_wait;
    int          cycle;
    bit          write;
    int unsigned addr;
    int unsigned data;
    int unsigned mask;
    bit          expect_error;
    bit          exact;
    int          line;
  } apb_op_t;

  // Level of irq in one cycle, or a number of cycles after an access completes
  typedef struct {
    bit after;
    int cycle;
    int operation;
    bit level;
    int line;
  } irq_check_t;

  typedef struct packed {
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [15:0] paddr;
    bit [31:0] pwdata;
  } apb_bus_t;

  typedef enum {
    EXPECT_DATA,
    EXPECT_IDLE,
    EXPECT_OFF,
    EXPECT_ANY,
    EXPECT_BE
  } expect_kind_e;

  typedef struct {
    expect_kind_e kind;
    int           port;
    int           cycle;
    bit           reserved;
    header_t      header;
    header_t      header_mask;
    int unsigned  seed;
    int unsigned  source_port;
    int unsigned  source_frame;
    int unsigned  source_slot;
    int unsigned  source_tag;
    int           line;
  } expect_t;

  typedef struct {
    int first;
    int last;
  } window_t;

  // Record classes share this file with their types
  // verilator lint_off DECLFILENAME

  // Line-card record kept until the epoch's link delays are known
  typedef struct {
    bit             junk;
    bit             best_effort;
    int             port;
    int             cycle;
    header_fields_t fields;
    string          error_kind;
    int             count;
    int unsigned    seed;
    int             line;
  } stim_cell_t;

  // Closed-loop records of a best-effort epoch
  typedef struct {
    int port;
    int output_port;
    int cycle;
    int count;
  } be_queue_t;

  // A best-effort cell sent by a line card, due at the transmit pins
  typedef struct {
    int          output_port;
    int          cycle;
    int unsigned source_port;
    int unsigned source_frame;
    int unsigned source_slot;
    int unsigned tag;
    int unsigned seed;
  } be_departure_t;

  typedef struct {
    string label;
    int    first;
    int    last;
    int    capacity;
  } be_measure_t;

  typedef enum int {
    FAULT_KIND_BACK,
    FAULT_KIND_LEAD,
    FAULT_KIND_CREDIT,
    FAULT_KIND_BOTH
  } fault_kind_e;

  // Request or credit fault in the next good header of a line card
  typedef struct {
    int          port;
    int          cycle;
    fault_kind_e kind;
  } be_fault_t;

  // Events of one counter that a case makes on purpose, port -1 for the sum
  typedef struct {
    int port;
    int counter;
    int count;
    int line;
  } tally_t;

  // Access of an abort race, with the read value of each outcome
  typedef struct {
    string       role;
    int          offset;
    int unsigned aborted;
    int unsigned aborted_mask;
    int unsigned completed;
    int unsigned completed_mask;
  } race_mark_t;

  class eo_epoch;
    int          reset_cycles;
    int          end_cycle;
    // verilator lint_off UNUSEDSIGNAL
    bit          best_effort;
    int          pool[int];
    be_queue_t   queues[$];
    window_t     tx_errors[int];
    window_t     overruns[int];
    be_measure_t measures[$];
    window_t     be_resets[$];
    window_t     held[int];
    window_t     skips[int];
    be_fault_t   faults[$];
    tally_t      tallies[$];
    bit          ring_claims[int];
    race_mark_t  race_marks[int];
    int          quiet;
    // verilator lint_on UNUSEDSIGNAL
    int         delay[int];
    stim_cell_t cells[$];
    apb_op_t    operations[$];
    irq_check_t irq_checks[$];
    window_t    windows[$];
    expect_t    records[$];

    function new(int reset_length, int last_cycle);
      reset_cycles = reset_length;
      end_cycle    = last_cycle;
      best_effort  = 0;
      quiet        = -1;
    endfunction

    function int cycles();
      return reset_cycles + end_cycle + 1;
    endfunction
  endclass

  // ==========================================================================
  // Error log
  // ==========================================================================

  class eo_log;
    static string name        = "unnamed";
    static string first_error = "";
    static int    errors      = 0;
    static int    epoch       = 0;
    static bit    done        = 0;

    static function void count(string message);
      errors++;
      if (errors == 1) first_error = message;
      $display("ERROR %s", message);
    endfunction

    static function void error(int cycle, string text);
      count($sformatf("epoch %0d cycle %0d: %s", epoch, cycle, text));
      if (errors >= ERROR_LIMIT) finish();
    endfunction

    static function void summary_error(string text);
      count(text);
    endfunction

    // Parse and setup faults end the run at once
    static function void fatal(string text);
      count(text);
      finish();
    endfunction

    static function void finish();
      done = 1;
      $finish;
    endfunction

    // Printed from a final block, after the simulator's own finish message
    static function string verdict();
      if (!done) return $sformatf("FAIL %s: run stopped before the test ended", name);
      if (errors == 0) return $sformatf("PASS %s", name);
      return $sformatf("FAIL %s: %s (%0d errors)", name, first_error, errors);
    endfunction
  endclass

  // verilator lint_on DECLFILENAME

  // ==========================================================================
  // Header CRC
  // ==========================================================================
  // Byte-wise CRC-16-CCITT (0x1021, init 0xFFFF, no reflection, no final XOR)

  function automatic bit [15:0] crc16_byte(bit [15:0] crc, bit [7:0] data);
    crc ^= {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      if (crc[15]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
      else crc = {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic bit [15:0] header_crc(header_t header);
    bit [15:0] crc;
    crc = 16'hFFFF;
    for (int b = 0; b < CRC_BYTES; b++) begin
      crc = crc16_byte(crc, header[HEADER_W-1-8*b-:8]);
    end
    return crc;
  endfunction

  // 0x29B1 is the catalogued check value of this CRC over "123456789"
  function automatic bit crc_self_test();
    string     check;
    bit [15:0] crc;
    check = "123456789";
    crc   = 16'hFFFF;
    for (int i = 0; i < check.len(); i++) crc = crc16_byte(crc, check[i]);
    return crc == 16'h29B1;
  endfunction

  // ==========================================================================
  // Header assembly
  // ==========================================================================

  function automatic header_t pack_header(header_fields_t fields);
    header_t header;
    header          = '0;
    header[127:124] = fields.cell_type[3:0];
    header[123:120] = fields.flags[3:0];
    header[119:96]  = fields.tag[23:0];
    header[95:80]   = fields.frame[15:0];
    header[79:64]   = fields.slot[15:0];
    header[63:56]   = fields.port[7:0];
    header[55:40]   = fields.count[15:0];
    header[39:24]   = fields.credit[15:0];
    header[23:16]   = fields.lead[7:0];
    header[15:0]    = header_crc(header);
    return header;
  endfunction

  // Header bits a best-effort epoch checks at reserved outputs: type, FS, tag, frame, slot
  localparam header_t BE_HEADER_MASK = {8'hF8, 56'hFF_FFFF_FFFF_FFFF, 64'h0};

  // verilator lint_off UNUSEDSIGNAL
  function automatic void unpack_header(header_t header, output header_fields_t fields);
    fields.cell_type = 32'(header[127:124]);
    fields.flags     = 32'(header[123:120]);
    fields.tag       = 32'(header[119:96]);
    fields.frame     = 32'(header[95:80]);
    fields.slot      = 32'(header[79:64]);
    fields.port      = 32'(header[63:56]);
    fields.count     = 32'(header[55:40]);
    fields.credit    = 32'(header[39:24]);
    fields.lead      = 32'(header[23:16]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic string header_difference(header_t seen, header_t expected);
    string names[10];
    int    msb[10];
    int    width[10];
    names = '{"type", "flags", "tag", "frame", "slot", "port", "count", "credit", "lead", "crc"};
    msb   = '{127, 123, 119, 95, 79, 63, 55, 39, 23, 15};
    width = '{4, 4, 24, 16, 16, 8, 16, 16, 8, 16};
    for (int f = 0; f < 10; f++) begin
      int unsigned seen_field;
      int unsigned expected_field;
      seen_field     = 0;
      expected_field = 0;
      for (int i = 0; i < width[f]; i++) begin
        seen_field[i]     = seen[msb[f]-width[f]+1+i];
        expected_field[i] = expected[msb[f]-width[f]+1+i];
      end
      if (seen_field != expected_field) begin
        return $sformatf("header %s 0x%0h, expected 0x%0h", names[f], seen_field, expected_field);
      end
    end
    return "";
  endfunction

  // ==========================================================================
  // Payload function
  // ==========================================================================

  function automatic int unsigned mix32(int unsigned x);
    x ^= x >> 16;
    x *= 32'h7feb352d;
    x ^= x >> 15;
    x *= 32'h846ca68b;
    x ^= x >> 16;
    return x;
  endfunction

  function automatic int unsigned payload_seed(int unsigned port, int unsigned frame,
                                               int unsigned slot, int unsigned tag);
    return tag * 32'd2654435761 + port * 32'd40503 + frame * 32'd65599 + slot * 32'd131;
  endfunction

  // Word j of beat b holds payload word 8b + j - 4, the header fills the gap
  function automatic beat_t cell_beat(header_t header, int unsigned seed, bit zero_payload,
                                      int beat);
    beat_t data;
    data = '0;
    for (int j = 0; j < WORDS_PER_BEAT; j++) begin
      int word;
      word = WORDS_PER_BEAT * beat + j - 4;
      if (word >= 0 && !zero_payload) data[BEAT_W-1-32*j-:32] = mix32(seed + word);
    end
    if (beat == 0) data[BEAT_W-1-:HEADER_W] = header;
    return data;
  endfunction

  // Junk beats carry an inverted CRC so no beat can pass as a header
  function automatic beat_t junk_beat(int unsigned seed, int beat);
    beat_t   data;
    header_t header;
    for (int j = 0; j < WORDS_PER_BEAT; j++) begin
      data[BEAT_W-1-32*j-:32] = mix32(seed * 32'h9E3779B9 + WORDS_PER_BEAT * beat + j);
    end
    header = data[BEAT_W-1-:HEADER_W];
    header[15:0] = ~header_crc(header);
    data[BEAT_W-1-:HEADER_W] = header;
    return data;
  endfunction

  // ==========================================================================
  // Case-file parsing
  // ==========================================================================

  function automatic void split_line(string line, ref string tokens[$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      byte character;
      character = line[i];
      if (character == "#") break;
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(character)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic bit parse_number(string token, output longint value);
    bit hex;
    int first;
    value = 0;
    hex   = token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X");
    first = hex ? 2 : 0;
    if (token.len() <= first) return 0;
    for (int i = first; i < token.len(); i++) begin
      byte    character;
      longint digit;
      character = token[i];
      if (character >= "A" && character <= "F") character += 8'd32;
      if (character >= "0" && character <= "9") begin
        digit = longint'(character) - longint'("0");
      end else if (hex && character >= "a" && character <= "f") begin
        digit = longint'(character) - longint'("a") + 10;
      end else begin
        return 0;
      end
      value = value * (hex ? 16 : 10) + digit;
      if (value > 64'hFFFF_FFFF) return 0;
    end
    return 1;
  endfunction

  // Slot start of a stamp, derived from the arrival cycle alone
  function automatic int source_slot_start(int arrival, int unsigned slot, int slots);
    int period;
    int base;
    int offset;
    period = slots * CYCLES_PER_SLOT;
    base   = int'(slot % slots) * CYCLES_PER_SLOT;
    offset = (arrival - WINDOW_FIRST - base) % period;
    if (offset < 0) offset += period;
    return arrival - WINDOW_FIRST - offset;
  endfunction

  typedef bit [127:0] source_key_t;

  function automatic source_key_t source_key(int unsigned port, int unsigned frame,
                                             int unsigned slot, int unsigned tag);
    return {port, frame, slot, tag};
  endfunction

  `include "eo_regs_map.sv"
  `include "eo_line_card.sv"
  `include "eo_apb_driver.sv"
  `include "eo_tx_checker.sv"
  `include "eo_be_line_card.sv"
  `include "eo_request_tracker.sv"
  `include "eo_counter_monitor.sv"
  `include "eo_be_scoreboard.sv"
  `include "eo_irq_monitor.sv"
  `include "eo_race_monitor.sv"

endpackage
