// ----------------------------------------------------------------------------
// eo_apb_driver.sv : in-order APB4 master with response checks
// ----------------------------------------------------------------------------

class eo_apb_driver;
  typedef enum {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  apb_op_t     operations[$];
  int          head;
  int          end_cycle;
  bus_state_e  state;
  apb_op_t     current;
  int          access_start;
  int          earliest_start;
  int          setup_start;
  bit          trace;

  // Bus outputs, held between calls
  apb_bus_t    bus;

  function new(bit trace_accesses);
    trace = trace_accesses;
    load('{}, 0);
  endfunction

  function void load(apb_op_t epoch_operations[$], int epoch_end);
    operations = epoch_operations;
    end_cycle  = epoch_end;
    head            = 0;
    state           = BUS_IDLE;
    earliest_start  = 0;
    idle_bus();
  endfunction

  function void idle_bus();
    bus = '{default: 0};
  endfunction

  function string describe(apb_op_t operation);
    return $sformatf("apb %s 0x%04h (stim line %0d)", operation.write ? "W" : "R",
                     operation.addr, operation.line);
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================
  // Outputs of the element come from registers, so the values sampled in a
  // cycle do not depend on what the driver places on the bus in that cycle.

  function void step(int cycle, bit pready, bit [31:0] prdata, bit pslverr, bit irq,
                     output apb_bus_t bus_out);

    // Bus phase for this cycle
    case (state)
      BUS_SETUP: begin
        bus.penable  = 1;
        state        = BUS_ACCESS;
        access_start = cycle;
      end
      BUS_IDLE: begin
        idle_bus();
        if (head < operations.size() && !operations[head].irq_wait &&
            operations[head].cycle < end_cycle && cycle >= operations[head].cycle &&
            cycle >= earliest_start) begin
          current = operations[head];
          head++;
          if (current.exact && cycle != current.cycle) begin
            eo_log::error(cycle, $sformatf("%s could not start in cycle %0d", describe(current),
                                           current.cycle));
          end
          setup_start = cycle;
          bus.psel   = 1;
          bus.pwrite = current.write;
          bus.paddr  = current.addr[15:0];
          bus.pwdata = current.write ? current.data : '0;
          state      = BUS_SETUP;
        end
      end
      default: ;
    endcase

    // Completion
    if (state == BUS_ACCESS) begin
      if (pready) begin
        if (trace) begin
          $display("TRACE cycle %0d: %s setup %0d, %0d cycles, prdata 0x%08h pslverr %0d", cycle,
                   describe(current), setup_start, cycle - setup_start + 1, prdata, pslverr);
        end
        check_response(cycle, prdata, pslverr);
        state = BUS_IDLE;
      end else if (cycle - access_start + 1 >= APB_ACCESS_LIMIT) begin
        eo_log::error(cycle, $sformatf("%s not complete after %0d access cycles",
                                       describe(current), APB_ACCESS_LIMIT));
        state = BUS_IDLE;
      end
    end

    // Interrupt wait
    if (state == BUS_IDLE && head < operations.size() && operations[head].irq_wait) begin
      if (irq) begin
        head++;
        earliest_start = cycle + 1;
      end else if (cycle >= operations[head].cycle) begin
        eo_log::error(cycle, $sformatf("irq not high by cycle %0d (stim line %0d)",
                                       operations[head].cycle, operations[head].line));
        head++;
      end
    end

    bus_out = bus;
  endfunction

  function void check_response(int cycle, bit [31:0] prdata, bit pslverr);
    if (pslverr != current.expect_error) begin
      eo_log::error(cycle, $sformatf("%s pslverr %0d, expected %0d", describe(current), pslverr,
                                     current.expect_error));
    end else if (!current.write && (prdata & current.mask) != current.data) begin
      eo_log::error(cycle, $sformatf("%s prdata 0x%08h mask 0x%08h, expected 0x%08h",
                                     describe(current), prdata, current.mask, current.data));
    end
  endfunction

  // ==========================================================================
  // Epoch end
  // ==========================================================================

  function void finish(int cycle);
    if (state != BUS_IDLE) begin
      eo_log::error(cycle, $sformatf("%s cut short by the end of the epoch", describe(current)));
    end
    for (int i = head; i < operations.size(); i++) begin
      if (!operations[i].irq_wait && operations[i].cycle < end_cycle) begin
        eo_log::error(cycle, $sformatf("%s never issued", describe(operations[i])));
      end
    end
    state = BUS_IDLE;
    idle_bus();
  endfunction
endclass
