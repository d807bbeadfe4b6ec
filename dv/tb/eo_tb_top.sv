// ----------------------------------------------------------------------------
// eo_tb_top.sv : top-level testbench of eo_top
// ----------------------------------------------------------------------------

module eo_tb_top #(
    parameter int PORTS   = 32,
    parameter int BEATS   = 8,
    parameter int SLOTS   = 1024,
    parameter int CONTROL = 64
);

  import eo_tb_pkg::*;

  localparam int CLOCK_PERIOD = 2500;
  localparam int IDLE_MARGIN  = 100;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                          clk;
  logic                          rst_n;
  logic [PORTS-1:0]              rx_valid;
  logic [PORTS-1:0][BEAT_W-1:0]  rx_data;
  logic [PORTS-1:0]              tx_valid;
  logic [PORTS-1:0][BEAT_W-1:0]  tx_data;
  logic [15:0]                   paddr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [31:0]                   pwdata;
  logic [3:0]                    pstrb;
  logic [2:0]                    pprot;
  logic [31:0]                   prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // A synthesized netlist has its parameters fixed and no bound checkers
`ifdef EO_GATE_LEVEL
  eo_top u_dut (
`else
  eo_top #(
      .PORTS  (PORTS),
      .BEATS  (BEATS),
      .SLOTS  (SLOTS),
      .CONTROL(CONTROL)
  ) u_dut (
`endif
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_valid(rx_valid),
      .rx_data (rx_data),
      .tx_valid(tx_valid),
      .tx_data (tx_data),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq)
  );

  // ==========================================================================
  // Case files
  // ==========================================================================

  eo_epoch epochs[$];

  function automatic void reject(string file, int line, string text);
    eo_log::fatal($sformatf("%s line %0d: %s", file, line, text));
  endfunction

  function automatic longint number(string token, string file, int line);
    longint value;
    if (!parse_number(token, value)) begin
      reject(file, line, {"bad number ", token});
    end
    return value;
  endfunction

  function automatic int port_number(string token, string file, int line);
    longint value;
    value = number(token, file, line);
    if (value >= longint'(PORTS)) reject(file, line, $sformatf("port %0d out of range", value));
    return int'(value);
  endfunction

  function automatic void need_tokens(string tokens[$], int count, string file, int line);
    bit exact;
    exact = tokens[0] == "apb" && tokens.size() == count + 1 && tokens[count] == "exact";
    if (tokens.size() != count && !exact) begin
      reject(file, line, $sformatf("%s takes %0d fields", tokens[0], count - 1));
    end
  endfunction

  // Mapped registers are driven at the address of the C header, and a stimulus
  // address that differs from it stops the run
  function automatic int unsigned stim_address(string token, string symbol, int line);
    int unsigned address;
    int unsigned header;
    string       problem;
    address = int'(number(token, "stim", line));
    if (symbol == "-") return address;
    if (!header_address(symbol, header, problem)) reject("stim", line, problem);
    if (header != address) begin
      reject("stim", line, $sformatf("register header places %s at 0x%04h, the stimulus at 0x%04h",
                                     symbol, header, address));
    end
    return header;
  endfunction

  function automatic void check_config(string tokens[$], string file, int line);
    int values[4];
    int build[4];
    need_tokens(tokens, 5, file, line);
    build = '{PORTS, BEATS, SLOTS, CONTROL};
    for (int i = 0; i < 4; i++) values[i] = int'(number(tokens[i+1], file, line));
    if (values != build) begin
      reject(file, line, $sformatf("config %0d %0d %0d %0d differs from the build %0d %0d %0d %0d",
                                   values[0], values[1], values[2], values[3], PORTS, BEATS,
                                   SLOTS, CONTROL));
    end
  endfunction

  function automatic int open_case(string path);
    int descriptor;
    descriptor = $fopen(path, "r");
    if (descriptor == 0) eo_log::fatal($sformatf("cannot open %s", path));
    return descriptor;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic void read_stim(string path);
    int      descriptor;
    int      line;
    string   text;
    string   tokens[$];
    bit      have_config;
    eo_epoch epoch;

    descriptor  = open_case(path);
    line        = 0;
    have_config = 0;
    epoch       = null;
    while ($fgets(text, descriptor) != 0) begin
      line++;
      split_line(text, tokens);
      if (tokens.size() == 0) continue;
      if (!have_config && tokens[0] != "config") reject("stim", line, "config must come first");
      if (have_config && tokens[0] != "epoch" && epoch == null) begin
        reject("stim", line, $sformatf("%s before the first epoch", tokens[0]));
      end

      case (tokens[0])
        "config": begin
          check_config(tokens, "stim", line);
          have_config = 1;
        end

        "epoch": begin
          need_tokens(tokens, 3, "stim", line);
          epoch = new(int'(number(tokens[1], "stim", line)), int'(number(tokens[2], "stim", line)));
          if (epoch.reset_cycles < 1) reject("stim", line, "reset of 0 cycles");
          epochs.push_back(epoch);
        end

        "link": begin
          need_tokens(tokens, 3, "stim", line);
          epoch.delay[port_number(tokens[1], "stim", line)] = int'(number(tokens[2], "stim", line));
        end

        "cell": begin
          stim_cell_t card_record;
          need_tokens(tokens, 12, "stim", line);
          card_record.junk             = 0;
          card_record.best_effort      = 0;
          card_record.port             = port_number(tokens[1], "stim", line);
          card_record.cycle            = int'(number(tokens[2], "stim", line));
          card_record.fields.cell_type = int'(number(tokens[3], "stim", line));
          card_record.fields.flags     = int'(number(tokens[4], "stim", line));
          card_record.fields.tag       = int'(number(tokens[5], "stim", line));
          card_record.fields.frame     = int'(number(tokens[6], "stim", line));
          card_record.fields.slot      = int'(number(tokens[7], "stim", line));
          card_record.fields.port      = int'(number(tokens[8], "stim", line));
          card_record.fields.count     = int'(number(tokens[9], "stim", line));
          card_record.fields.credit    = int'(number(tokens[10], "stim", line));
          card_record.fields.lead      = 0;
          card_record.error_kind       = tokens[11];
          card_record.count            = BEATS;
          card_record.seed             = 0;
          card_record.line             = line;
          epoch.cells.push_back(card_record);
        end

        "becell": begin
          stim_cell_t card_record;
          need_tokens(tokens, 6, "stim", line);
          card_record.junk         = 0;
          card_record.best_effort  = 1;
          card_record.port         = port_number(tokens[1], "stim", line);
          card_record.cycle        = int'(number(tokens[2], "stim", line));
          card_record.fields       = '{default: 0};
          card_record.fields.frame = int'(number(tokens[3], "stim", line));
          card_record.fields.slot  = int'(number(tokens[4], "stim", line));
          card_record.error_kind   = tokens[5];
          card_record.count        = BEATS;
          card_record.seed         = 0;
          card_record.line         = line;
          epoch.cells.push_back(card_record);
        end

        "best_effort": begin
          need_tokens(tokens, 1, "stim", line);
          epoch.best_effort = 1;
        end

        "pool": begin
          need_tokens(tokens, 3, "stim", line);
          epoch.pool[port_number(tokens[1], "stim", line)] = int'(number(tokens[2], "stim", line));
        end

        "voq": begin
          be_queue_t entry;
          need_tokens(tokens, 5, "stim", line);
          entry.port   = port_number(tokens[1], "stim", line);
          entry.output_port = port_number(tokens[2], "stim", line);
          entry.cycle  = int'(number(tokens[3], "stim", line));
          entry.count  = int'(number(tokens[4], "stim", line));
          epoch.queues.push_back(entry);
        end

        "txerr", "bereset": begin
          need_tokens(tokens, 3, "stim", line);
          if (tokens[0] == "txerr") begin
            epoch.tx_errors[port_number(tokens[1], "stim", line)] =
                '{first: int'(number(tokens[2], "stim", line)), last: -1};
          end else begin
            epoch.be_resets.push_back('{first: port_number(tokens[1], "stim", line),
                                        last: int'(number(tokens[2], "stim", line))});
          end
        end

        "held": begin
          need_tokens(tokens, 4, "stim", line);
          epoch.held[port_number(tokens[1], "stim", line)] =
              '{first: int'(number(tokens[2], "stim", line)),
                last: int'(number(tokens[3], "stim", line))};
        end

        "skip": begin
          need_tokens(tokens, 4, "stim", line);
          epoch.skips[port_number(tokens[1], "stim", line)] =
              '{first: int'(number(tokens[2], "stim", line)),
                last: int'(number(tokens[3], "stim", line))};
        end

        "fault": begin
          be_fault_t fault;
          need_tokens(tokens, 4, "stim", line);
          fault.port  = port_number(tokens[1], "stim", line);
          fault.cycle = int'(number(tokens[2], "stim", line));
          case (tokens[3])
            "back":   fault.kind = FAULT_KIND_BACK;
            "lead":   fault.kind = FAULT_KIND_LEAD;
            "credit": fault.kind = FAULT_KIND_CREDIT;
            "both":   fault.kind = FAULT_KIND_BOTH;
            default:  reject("stim", line, {"fault kind ", tokens[3]});
          endcase
          epoch.faults.push_back(fault);
        end

        "ringbusy": begin
          need_tokens(tokens, 1, "stim", line);
          if (epoch.operations.size() == 0 || epoch.operations[$].irq_wait) begin
            reject("stim", line, "ringbusy must follow an apb record");
          end
          epoch.ring_claims[epoch.operations[$].line] = 1;
        end

        "race": begin
          race_mark_t mark;
          need_tokens(tokens, 7, "stim", line);
          if (epoch.operations.size() == 0 || epoch.operations[$].irq_wait) begin
            reject("stim", line, "race must follow an apb record");
          end
          mark.role           = tokens[1];
          mark.offset         = int'(number(tokens[2], "stim", line));
          mark.aborted        = int'(number(tokens[3], "stim", line));
          mark.aborted_mask   = int'(number(tokens[4], "stim", line));
          mark.completed      = int'(number(tokens[5], "stim", line));
          mark.completed_mask = int'(number(tokens[6], "stim", line));
          if (!eo_race_monitor::known_role(mark.role)) reject("stim", line, {"race role ", mark.role});
          epoch.race_marks[epoch.operations[$].line] = mark;
        end

        "tally": begin
          tally_t tally;
          need_tokens(tokens, 4, "stim", line);
          tally.port    = tokens[1] == "all" ? -1 : port_number(tokens[1], "stim", line);
          tally.counter = int'(header_constant({"EO_CNT_", tokens[2]}));
          tally.count   = int'(number(tokens[3], "stim", line));
          tally.line    = line;
          epoch.tallies.push_back(tally);
        end

        "overrun": begin
          need_tokens(tokens, 4, "stim", line);
          epoch.overruns[port_number(tokens[1], "stim", line)] =
              '{first: int'(number(tokens[2], "stim", line)),
                last: int'(number(tokens[3], "stim", line))};
        end

        "quiet": begin
          need_tokens(tokens, 2, "stim", line);
          epoch.quiet = int'(number(tokens[1], "stim", line));
        end

        "measure": begin
          be_measure_t measure;
          need_tokens(tokens, 5, "stim", line);
          measure.label    = tokens[1];
          measure.first    = int'(number(tokens[2], "stim", line));
          measure.last     = int'(number(tokens[3], "stim", line));
          measure.capacity = int'(number(tokens[4], "stim", line));
          epoch.measures.push_back(measure);
        end

        "junk": begin
          stim_cell_t card_record;
          need_tokens(tokens, 5, "stim", line);
          card_record.best_effort = 0;
          card_record.junk       = 1;
          card_record.port       = port_number(tokens[1], "stim", line);
          card_record.cycle      = int'(number(tokens[2], "stim", line));
          card_record.count      = int'(number(tokens[3], "stim", line));
          card_record.seed       = int'(number(tokens[4], "stim", line));
          card_record.fields     = '{default: 0};
          card_record.error_kind = "none";
          card_record.line       = line;
          epoch.cells.push_back(card_record);
        end

        "apb": begin
          apb_op_t operation;
          need_tokens(tokens, 8, "stim", line);
          if (tokens[2] != "R" && tokens[2] != "W") reject("stim", line, {"direction ", tokens[2]});
          if (tokens[6] != "ok" && tokens[6] != "err") begin
            reject("stim", line, {"response ", tokens[6]});
          end
          operation.irq_wait     = 0;
          operation.cycle        = int'(number(tokens[1], "stim", line));
          operation.write        = tokens[2] == "W";
          operation.addr         = stim_address(tokens[3], tokens[7], line);
          operation.data         = int'(number(tokens[4], "stim", line));
          operation.mask         = int'(number(tokens[5], "stim", line));
          operation.expect_error = tokens[6] == "err";
          operation.exact        = tokens.size() == 9;
          operation.line         = line;
          epoch.operations.push_back(operation);
        end

        "irqwait": begin
          apb_op_t operation;
          need_tokens(tokens, 2, "stim", line);
          operation          = '{default: 0};
          operation.irq_wait = 1;
          operation.cycle    = int'(number(tokens[1], "stim", line));
          operation.line     = line;
          epoch.operations.push_back(operation);
        end

        "irq", "irqafter": begin
          irq_check_t check;
          need_tokens(tokens, 3, "stim", line);
          check.after     = tokens[0] == "irqafter";
          check.cycle     = int'(number(tokens[1], "stim", line));
          check.level     = number(tokens[2], "stim", line) != 0;
          check.operation = epoch.operations.size() - 1;
          check.line      = line;
          if (check.after && (check.operation < 0 || epoch.operations[check.operation].irq_wait)) begin
            reject("stim", line, "irqafter must follow an apb record");
          end
          epoch.irq_checks.push_back(check);
        end

        default: reject("stim", line, $sformatf("unknown record %s", tokens[0]));
      endcase
    end
    $fclose(descriptor);
    if (epochs.size() == 0) eo_log::fatal("stim holds no epoch");
  endfunction

  // --------------------------------------------------------------------------
  // Expectations
  // --------------------------------------------------------------------------

  function automatic void read_expect(string path);
    int      descriptor;
    int      line;
    int      epoch_index;
    string   text;
    string   tokens[$];
    bit      have_config;
    eo_epoch epoch;

    descriptor  = open_case(path);
    line        = 0;
    epoch_index = -1;
    have_config = 0;
    epoch       = null;
    while ($fgets(text, descriptor) != 0) begin
      line++;
      split_line(text, tokens);
      if (tokens.size() == 0) continue;
      if (!have_config && tokens[0] != "config") reject("exp", line, "config must come first");
      if (have_config && tokens[0] != "epoch" && epoch == null) begin
        reject("exp", line, $sformatf("%s before the first epoch", tokens[0]));
      end

      case (tokens[0])
        "config": begin
          check_config(tokens, "exp", line);
          have_config = 1;
        end

        "epoch": begin
          need_tokens(tokens, 1, "exp", line);
          epoch_index++;
          if (epoch_index >= epochs.size()) reject("exp", line, "more epochs than the stim");
          epoch = epochs[epoch_index];
        end

        "window": begin
          window_t window;
          need_tokens(tokens, 3, "exp", line);
          window.first = int'(number(tokens[1], "exp", line));
          window.last  = int'(number(tokens[2], "exp", line));
          epoch.windows.push_back(window);
        end

        "tx": begin
          expect_t        record;
          header_fields_t fields;
          need_tokens(tokens, 17, "exp", line);
          if (tokens[3] != "data" && tokens[3] != "idle") reject("exp", line, {"kind ", tokens[3]});
          record.kind      = tokens[3] == "data" ? EXPECT_DATA : EXPECT_IDLE;
          record.port      = port_number(tokens[1], "exp", line);
          record.cycle     = int'(number(tokens[2], "exp", line));
          fields.cell_type = int'(number(tokens[4], "exp", line));
          if (tokens[9] != "-") fields.flags = int'(number(tokens[5], "exp", line));
          fields.tag       = int'(number(tokens[6], "exp", line));
          fields.frame     = int'(number(tokens[7], "exp", line));
          fields.slot      = int'(number(tokens[8], "exp", line));
          // Grant fields written as - and flags as VALUE/MASK belong to the scoreboard
          record.header_mask = '1;
          if (tokens[9] == "-") begin
            record.header_mask = BE_HEADER_MASK;
            fields.flags       = int'(number(split_mask(tokens[5], "exp", line), "exp", line));
            fields.port        = 0;
            fields.count       = 0;
            fields.credit      = 0;
            fields.lead        = 0;
          end else begin
            fields.port   = int'(number(tokens[9], "exp", line));
            fields.count  = int'(number(tokens[10], "exp", line));
            fields.credit = int'(number(tokens[11], "exp", line));
            fields.lead   = int'(number(tokens[12], "exp", line));
          end
          record.header    = pack_header(fields);
          record.reserved  = record.kind == EXPECT_DATA && fields.cell_type == 1;
          record.line      = line;
          if (record.kind == EXPECT_DATA) begin
            record.source_port  = int'(number(tokens[13], "exp", line));
            record.source_frame = int'(number(tokens[14], "exp", line));
            record.source_slot  = int'(number(tokens[15], "exp", line));
            record.source_tag   = int'(number(tokens[16], "exp", line));
            record.seed = payload_seed(record.source_port, record.source_frame,
                                       record.source_slot, record.source_tag);
          end else begin
            record.source_port  = 0;
            record.source_frame = 0;
            record.source_slot  = 0;
            record.source_tag   = 0;
            record.seed         = 0;
          end
          add_record(epoch, record, line);
        end

        "off", "any", "be": begin
          expect_t record;
          need_tokens(tokens, 3, "exp", line);
          record.kind         = tokens[0] == "off" ? EXPECT_OFF :
                                tokens[0] == "be" ? EXPECT_BE : EXPECT_ANY;
          record.header_mask  = '1;
          record.port         = port_number(tokens[1], "exp", line);
          record.cycle        = int'(number(tokens[2], "exp", line));
          record.reserved     = 0;
          record.header       = '0;
          record.seed         = 0;
          record.source_port  = 0;
          record.source_frame = 0;
          record.source_slot  = 0;
          record.source_tag   = 0;
          record.line         = line;
          add_record(epoch, record, line);
        end

        "target1": ;

        default: reject("exp", line, $sformatf("unknown record %s", tokens[0]));
      endcase
    end
    $fclose(descriptor);
    if (epoch_index != epochs.size() - 1) begin
      eo_log::fatal("exp and stim differ in their number of epochs");
    end
  endfunction

  function automatic string split_mask(string token, string file, int line);
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] == "/") begin
        if (token.substr(i + 1, token.len() - 1) != "8") reject(file, line, {"flag mask ", token});
        return token.substr(0, i - 1);
      end
    end
    reject(file, line, {"flags without a mask ", token});
    return "";
  endfunction

  function automatic void add_record(eo_epoch epoch, expect_t record, int line);
    if (record.cycle % CYCLES_PER_SLOT != 0) begin
      reject("exp", line, $sformatf("cycle %0d is not a slot start", record.cycle));
    end
    epoch.records.push_back(record);
  endfunction

  // ==========================================================================
  // Components
  // ==========================================================================

  eo_be_line_card    line_cards[PORTS];
  eo_apb_driver      apb_driver;
  eo_tx_checker      tx_checker;
  eo_be_scoreboard   be_board;
  eo_counter_monitor counter_monitor;
  eo_irq_monitor     irq_monitor;
  eo_race_monitor    race_monitor;

  function automatic void load_epoch(eo_epoch epoch);
    foreach (line_cards[p]) begin
      line_cards[p].flush();
      line_cards[p].reset_state();
      line_cards[p].enabled = epoch.best_effort;
      line_cards[p].delay   = epoch.delay.exists(p) ? epoch.delay[p] : 0;
      if (epoch.tx_errors.exists(p)) line_cards[p].arm_tx_error(epoch.tx_errors[p]);
      if (epoch.overruns.exists(p)) line_cards[p].overrun = epoch.overruns[p];
      if (epoch.skips.exists(p)) line_cards[p].arm_skip(epoch.skips[p]);
    end
    foreach (epoch.faults[f]) line_cards[epoch.faults[f].port].add_fault(epoch.faults[f]);
    foreach (epoch.be_resets[r]) begin
      line_cards[epoch.be_resets[r].first].hold_credits(epoch.be_resets[r].last - CYCLES_PER_SLOT);
    end
    foreach (epoch.queues[q]) line_cards[epoch.queues[q].port].add_queue(epoch.queues[q]);

    tx_checker.start_epoch(epoch.records, epoch.windows);
    be_board.start_epoch(epoch);
    foreach (epoch.cells[i]) begin
      stim_cell_t  sent;
      eo_be_line_card card;
      sent = epoch.cells[i];
      card = line_cards[sent.port];
      if (sent.cycle >= epoch.end_cycle) continue;
      if (sent.best_effort) begin
        card.add_slot(sent.cycle, sent.fields.frame, sent.fields.slot, sent.error_kind, sent.line);
      end else if (sent.junk) begin
        card.add_junk(sent.cycle, sent.count, sent.seed, sent.line);
      end else begin
        card.add_cell(sent.cycle, sent.fields, sent.error_kind, sent.line);
        if (sent.error_kind == "none") begin
          tx_checker.add_arrival(source_key(sent.port, sent.fields.frame, sent.fields.slot,
                                            sent.fields.tag), sent.cycle + card.delay);
        end
      end
    end
    foreach (line_cards[p]) line_cards[p].seal();

    apb_driver.load(epoch.operations, epoch.end_cycle);
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Inputs are driven and registered outputs sampled at the falling edge, so
  // the value seen for cycle n is the one the element holds at the edge that
  // ends cycle n.

  bit lanes_running;
  int lane_cycle;
  int setup_cycle;

  int          port_ctrl_port[int unsigned];
  int unsigned be_reset_bit;

  task automatic drive_lanes();
    foreach (line_cards[p]) begin
      bit    valid;
      beat_t data;
      valid = 0;
      data  = '0;
      if (lanes_running) line_cards[p].step(lane_cycle, valid, data);
      rx_valid[p] = valid;
      rx_data[p]  = data;
    end
    lane_cycle++;
  endtask

  task automatic drive_apb(apb_bus_t bus);
    psel    = bus.psel;
    penable = bus.penable;
    pwrite  = bus.pwrite;
    paddr   = bus.paddr;
    pwdata  = bus.pwdata;
  endtask

  task automatic run_reset(eo_epoch epoch, int epoch_index);
    for (int k = 0; k < epoch.reset_cycles; k++) begin
      // The first rising edge of the run already samples the initial rst_n
      // low, so the first epoch waits for a falling edge one time fewer
      if (k > 0 || epoch_index > 0) @(negedge clk);
      rst_n = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (k > 0) tx_checker.check_reset(k - epoch.reset_cycles, p, tx_valid[p]);
        if (k > 0 || epoch_index > 0) begin
          tx_checker.check_zero_data(k - epoch.reset_cycles, p, tx_valid[p], tx_data[p]);
        end
      end

      // Probe access, setup in the first reset cycle and access after it
      if (epoch.reset_cycles >= 2) begin
        if (k > 0 && pready) begin
          eo_log::error(k - epoch.reset_cycles, "APB access completed while rst_n is low");
        end
        drive_apb('{psel: 1, penable: k > 0, pwrite: 0, paddr: 0, pwdata: 0});
      end else begin
        drive_apb('{default: 0});
      end

      drive_lanes();
    end
    if (epoch.reset_cycles < 2) begin
      $display("NOTE epoch %0d: reset too short for the APB probe", epoch_index);
    end
  endtask

  task automatic run_epoch(eo_epoch epoch);
    load_epoch(epoch);
    counter_monitor.start_epoch(epoch.best_effort, epoch.tallies);
    irq_monitor.start_epoch(epoch.irq_checks);
    lanes_running = 1;
    lane_cycle    = 0;
    for (int cycle = 0; cycle <= epoch.end_cycle; cycle++) begin
      apb_bus_t bus;
      @(negedge clk);
      rst_n = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        tx_checker.check_zero_data(cycle, p, tx_valid[p], tx_data[p]);
        tx_checker.step(cycle, p, tx_valid[p], tx_data[p]);
        be_board.step(cycle, p, tx_valid[p], tx_data[p]);
      end
      foreach (epoch.be_resets[r]) begin
        if (epoch.be_resets[r].last == cycle) begin
          be_board.best_effort_reset(cycle, epoch.be_resets[r].first);
        end
      end
      be_board.check_quiet(cycle);
      counter_monitor.apply_pending(cycle);
      irq_monitor.step(cycle, irq);
      if (psel && !penable) setup_cycle = cycle;
      if (psel && penable && pready) begin
        int line;
        line = apb_driver.current.line;
        counter_monitor.observe_access(cycle, pwrite, 32'(paddr), pwdata, prdata, pslverr, line);
        irq_monitor.completed(cycle, apb_driver.head - 1);
        if (epoch.race_marks.exists(line)) begin
          race_monitor.completed(epoch.race_marks[line], apb_driver.setup_start, cycle, prdata,
                                 pslverr);
        end
        be_board.access_done(setup_cycle, cycle, pwrite, 32'(paddr), prdata, pslverr, line,
                             epoch.ring_claims.exists(line));
        if (pwrite && !pslverr && port_ctrl_port.exists(32'(paddr)) &&
            (pwdata & be_reset_bit) != 0) begin
          be_board.reset_taken(cycle + 1, port_ctrl_port[32'(paddr)]);
        end
      end
      apb_driver.step(cycle, pready, prdata, pslverr, irq, bus);
      drive_apb(bus);
      drive_lanes();
      be_board.collect(cycle);
      for (int p = 0; p < PORTS; p++) begin
        counter_monitor.observe_rx(cycle, p, rx_valid[p], rx_data[p]);
        counter_monitor.observe_tx(cycle, p, tx_valid[p], tx_data[p]);
      end
      be_board.close_cycle(cycle);
      counter_monitor.close_cycle(cycle);
      be_board.step_bound(cycle);
    end
    be_board.finish_epoch(epoch.end_cycle);
    counter_monitor.finish_epoch();
    irq_monitor.finish_epoch(epoch.end_cycle);
    tx_checker.finish_epoch(epoch.end_cycle);
    apb_driver.finish(epoch.end_cycle);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  string stim_path;
  string expect_path;
  string case_name;
  int    total_cycles;

  initial begin
    rst_n    = 1'b0;
    rx_valid = '0;
    rx_data  = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = 4'hF;
    pprot    = 3'b000;

    if (!$value$plusargs("stim=%s", stim_path)) eo_log::fatal("no +stim=FILE");
    if (!$value$plusargs("exp=%s", expect_path)) eo_log::fatal("no +exp=FILE");
    if (!$value$plusargs("name=%s", case_name)) begin
      case_name = stim_path;
      for (int i = case_name.len() - 1; i >= 0; i--) begin
        if (case_name[i] == "/") begin
          case_name = case_name.substr(i + 1, case_name.len() - 1);
          break;
        end
      end
      if (case_name.len() > 5 &&
          case_name.substr(case_name.len() - 5, case_name.len() - 1) == ".stim") begin
        case_name = case_name.substr(0, case_name.len() - 6);
      end
    end
    eo_log::name = case_name;

    if (!crc_self_test()) eo_log::fatal("CRC-16 self test failed");
    read_stim(stim_path);
    read_expect(expect_path);

    foreach (line_cards[p]) line_cards[p] = new(p, BEATS, PORTS, SLOTS);
    apb_driver = new($test$plusargs("apb_trace"));
    tx_checker = new(PORTS, BEATS, SLOTS);
    be_board   = new(PORTS, BEATS, SLOTS, tx_checker);
    foreach (line_cards[p]) be_board.cards[p] = line_cards[p];
    counter_monitor = new(PORTS, BEATS, SLOTS, CONTROL, $test$plusargs("counter_diag"));
    be_board.counters = counter_monitor;
    be_reset_bit      = header_constant("EO_PORT_CTRL_BE_RESET_MASK");
    for (int p = 0; p < PORTS; p++) begin
      int unsigned address;
      string       problem;
      if (!header_address($sformatf("PORT_CTRL.%0d", p), address, problem)) eo_log::fatal(problem);
      port_ctrl_port[address] = p;
    end
    irq_monitor     = new($test$plusargs("irq_trace"));
    race_monitor    = new();

    total_cycles = IDLE_MARGIN;
    foreach (epochs[e]) total_cycles += epochs[e].cycles();
    void'($value$plusargs("watchdog=%d", total_cycles));
    fork
      begin
        repeat (total_cycles) @(posedge clk);
        eo_log::summary_error($sformatf("global watchdog after %0d cycles", total_cycles));
        eo_log::finish();
      end
    join_none

    lanes_running = 0;
    lane_cycle    = 0;
    foreach (epochs[e]) begin
      eo_log::epoch = e;
      run_reset(epochs[e], e);
      run_epoch(epochs[e]);
    end

    counter_monitor.summary();
    irq_monitor.summary();
    race_monitor.summary();
    $display("target1: %0d reserved cells, latency min %0d max %0d cycles",
             tx_checker.reserved_cells, tx_checker.latency_min, tx_checker.latency_max);
    if (tx_checker.reserved_cells == 0) begin
      eo_log::summary_error("target1: no reserved cell was checked");
    end else if (!tx_checker.target_met()) begin
      eo_log::summary_error($sformatf("target1: latency %0d to %0d, not %0d",
                                      tx_checker.latency_min, tx_checker.latency_max,
                                      TARGET_LATENCY));
    end
    eo_log::finish();
  end

  final $display("%s", eo_log::verdict());

endmodule
