// ----------------------------------------------------------------------------
// eo_fa_tb_pkg.sv : adapter testbench types, cell arithmetic and classes
// ----------------------------------------------------------------------------

package eo_fa_tb_pkg;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int BEAT_W          = 256;
  localparam int HEADER_W        = 128;
  localparam int PLANES          = 2;
  localparam int ADAPTERS_MAX    = 2;
  localparam int ELEMENT_PORTS   = 4;
  localparam int CYCLES_PER_SLOT = 8;
  localparam int FRAME_MODULUS   = 65536;
  localparam int READ_CHOICES    = 17;
  localparam int ACCESS_LIMIT    = 16;
  localparam int PROBE_GUARD     = 3;
  localparam int ERROR_LIMIT     = 30;
  localparam int LINE_DEPTH      = 128;

  localparam int TYPE_IDLE = 0;
  localparam int FLAG_FS   = 8;

  typedef bit [BEAT_W-1:0] beat_t;
  typedef bit [HEADER_W-1:0] header_t;

  // ==========================================================================
  // Pins of one adapter
  // ==========================================================================

  typedef struct {
    bit          cl_tx_valid;
    bit [5:0]    cl_tx_channel;
    beat_t       cl_tx_data;
    bit          cl_tx_fill;
    bit [1:0]    fab_tx_valid;
    beat_t       fab_tx_data[PLANES];
    bit          be_announce_valid;
    bit [15:0]   be_announce_frame;
    bit [9:0]    be_announce_slot;
    bit [1:0]    be_announce_reserved;
    bit [1:0]    be_announce_active;
    bit [1:0]    be_rx_header_valid;
    header_t     be_rx_header[PLANES];
    bit [1:0]    be_rx_beat_valid;
    bit [2:0]    be_rx_beat[PLANES];
    beat_t       be_rx_data[PLANES];
    bit [31:0]   prdata;
    bit          pready;
    bit          pslverr;
    bit          irq;
  } adapter_outputs_t;

  typedef struct {
    bit          cl_rx_valid;
    bit [5:0]    cl_rx_channel;
    beat_t       cl_rx_data;
    bit [1:0]    fab_rx_valid;
    beat_t       fab_rx_data[PLANES];
    bit [1:0]    be_request_valid;
    bit [4:0]    be_request_port[PLANES];
    bit [15:0]   be_request_count[PLANES];
    bit [1:0]    be_credit_valid;
    bit [15:0]   be_credit_count[PLANES];
    bit [1:0]    be_cell_valid;
    bit [23:0]   be_cell_tag[PLANES];
    beat_t       be_cell_data[PLANES];
  } adapter_inputs_t;

  typedef struct packed {
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [15:0] paddr;
    bit [31:0] pwdata;
  } apb_bus_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Completion rule of an access (interface specification, section 12.1)
  typedef enum {
    TIMING_REGISTER,
    TIMING_SWITCH,
    TIMING_SLOW,
    TIMING_FREE
  } access_timing_e;

  typedef struct {
    int             cycle;
    bit             write;
    int unsigned    address;
    int unsigned    data;
    int unsigned    values[READ_CHOICES];
    bit             single;
    int unsigned    mask;
    bit             error;
    access_timing_e timing;
    string          name;
    int             line;
  } apb_record_t;

  typedef struct {
    int     cycle;
    int     channel;
    longint index;
  } word_record_t;

  typedef struct {
    int     cycle;
    int     channel;
    bit     fill;
    bit     whole;
    longint index;
    beat_t  data;
    int     line;
  } out_record_t;

  typedef struct {
    int          cycle;
    int          channel;
    int unsigned freq;
    longint      phase;
    bit          acquire;
    int          line;
  } dpll_record_t;

  typedef struct {
    int cycle;
    int frame;
    int slot;
    int reserved;
    int active;
    int line;
  } announce_record_t;

  typedef struct {
    int cycle;
    bit level;
    int line;
  } irq_record_t;

  typedef struct {
    int      cycle;
    header_t header;
    int      line;
  } header_record_t;

  typedef struct {
    int    cycle;
    int    beat;
    beat_t data;
    int    line;
  } be_beat_record_t;

  typedef struct {
    int cycle;
    int value;
  } change_t;

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Record classes share this file with their types
  // verilator lint_off DECLFILENAME

  class eo_fa_log;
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
      if (errors >= ERROR_LIMIT) begin
        $display("NOTE error limit of %0d reached", ERROR_LIMIT);
        finish();
      end
    endfunction

    static function void summary_error(string text);
      count(text);
    endfunction

    // Case-file and setup faults end the run at once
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
  // Numbers
  // ==========================================================================

  // Decimal, or hex after 0x, up to 64 bits
  function automatic bit parse_number(string token, output longint value);
    bit hex;
    int first;
    value = 0;
    hex   = token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X");
    first = hex ? 2 : 0;
    if (token.len() <= first || token.len() - first > 19) return 0;
    for (int i = first; i < token.len(); i++) begin
      int digit;
      digit = hex_digit(token[i]);
      if (digit < 0 || (!hex && digit > 9)) return 0;
      value = value * (hex ? 16 : 10) + longint'(digit);
    end
    return 1;
  endfunction

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // Bare hex of up to 256 bits, as the case files write beats and headers
  function automatic bit parse_wide(string token, output beat_t value);
    value = '0;
    if (token.len() == 0 || token.len() > BEAT_W / 4) return 0;
    for (int i = 0; i < token.len(); i++) begin
      int digit;
      digit = hex_digit(token[i]);
      if (digit < 0) return 0;
      value = {value[BEAT_W-5:0], 4'(digit)};
    end
    return 1;
  endfunction

  // Tokens of a line, without a trailing comment
  function automatic void split_line(string line, ref string tokens[$]);
    int first;
    tokens.delete();
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte character;
      character = i < line.len() ? line[i] : 8'd32;
      if (character == "#") character = 8'd0;
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13 ||
          character == 8'd0) begin
        if (first >= 0) tokens.push_back(line.substr(first, i - 1));
        first = -1;
        if (character == 8'd0) break;
      end else if (first < 0) begin
        first = i;
      end
    end
  endfunction

  function automatic void split_list(string text, byte separator, ref string parts[$]);
    int first;
    parts.delete();
    first = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == separator) begin
        parts.push_back(i > first ? text.substr(first, i - 1) : "");
        first = i + 1;
      end
    end
  endfunction

  // ==========================================================================
  // Client words
  // ==========================================================================
  // Word k of channel c is four splitmix64 lanes of c x 2^40 + 4k + lane, lane
  // 0 in bits 255:192, as the case generator writes it.

  function automatic bit [63:0] splitmix(bit [63:0] x);
    bit [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic beat_t word_data(int channel, longint index);
    bit [63:0] base;
    beat_t     data;
    base = (64'(channel) << 40) | (64'(index) << 2);
    for (int lane = 0; lane < 4; lane++) begin
      data[BEAT_W-1-64*lane-:64] = splitmix(base + 64'(lane));
    end
    return data;
  endfunction

  // ==========================================================================
  // CRC and headers
  // ==========================================================================
  // CRC-16-CCITT (0x1021, init 0xFFFF, no reflection, no final XOR)

  function automatic bit [15:0] crc16_byte(bit [15:0] crc, bit [7:0] data);
    crc ^= {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      if (crc[15]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
      else crc = {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  // CRC of the first 14 bytes of a 16-byte field
  function automatic bit [15:0] field_crc(header_t field);
    bit [15:0] crc;
    crc = 16'hFFFF;
    for (int b = 0; b < 14; b++) crc = crc16_byte(crc, field[HEADER_W-1-8*b-:8]);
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

  function automatic header_t idle_header(int flags, int frame, int slot, int credit);
    header_t header;
    header          = '0;
    header[127:124] = 4'(TYPE_IDLE);
    header[123:120] = 4'(flags);
    header[95:80]   = 16'(frame);
    header[79:64]   = 16'(slot);
    header[39:24]   = 16'(credit);
    header[15:0]    = field_crc(header);
    return header;
  endfunction

  // First header or adaptation field in which two beat 0 values differ
  function automatic string beat0_difference(beat_t seen, beat_t expected);
    string names[15];
    int    msb[15];
    int    width[15];
    names = '{"type", "flags", "tag", "frame", "slot", "port", "count", "credit", "lead",
              "header crc", "TS_VALID and n", "W", "R", "TS", "adaptation crc"};
    msb   = '{255, 251, 247, 223, 207, 191, 183, 167, 151, 143, 127, 119, 103, 87, 15};
    width = '{4, 4, 24, 16, 16, 8, 16, 16, 8, 16, 8, 16, 16, 24, 16};
    for (int f = 0; f < 15; f++) begin
      longint seen_field;
      longint expected_field;
      seen_field     = 0;
      expected_field = 0;
      for (int i = 0; i < width[f]; i++) begin
        seen_field[i]     = seen[msb[f]-width[f]+1+i];
        expected_field[i] = expected[msb[f]-width[f]+1+i];
      end
      if (seen_field != expected_field) begin
        return $sformatf("%s 0x%0h, expected 0x%0h", names[f], seen_field, expected_field);
      end
    end
    return "payload bytes 24 to 29";
  endfunction

  // ==========================================================================
  // Register headers
  // ==========================================================================

  import "DPI-C" function int eo_fa_regs_constant(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int eo_fa_regs_address(
    input string name,
    input int first,
    input int second,
    output int unsigned address
  );

  // A name missing from a header is fatal, because every later address or
  // field would be guessed
  function automatic int unsigned header_constant(string name);
    int unsigned value;
    if (eo_fa_regs_constant(name, value) == 0) begin
      eo_fa_log::fatal($sformatf("%s is not defined in the register headers", name));
    end
    return value;
  endfunction

  function automatic int unsigned header_address(string name, int first = 0, int second = 0);
    int unsigned address;
    if (eo_fa_regs_address(name, first, second, address) == 0) begin
      eo_fa_log::fatal($sformatf("the register headers give no address for %s", name));
    end
    return address;
  endfunction

  `include "eo_fa_case.sv"
  `include "eo_fa_apb.sv"
  `include "eo_fa_bench.sv"
  `include "eo_fa_fabric.sv"

endpackage
