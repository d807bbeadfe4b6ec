// ----------------------------------------------------------------------------
// eo_irq_monitor.sv : irq level checks at fixed cycles
// ----------------------------------------------------------------------------

class eo_irq_monitor;
  irq_check_t checks[$];
  int         due[$];
  int         checked;
  bit         trace;
  bit         last_level;

  function new(bit trace_edges);
    checked    = 0;
    trace      = trace_edges;
    last_level = 0;
  endfunction

  function void start_epoch(irq_check_t epoch_checks[$]);
    checks = epoch_checks;
    due.delete();
    foreach (checks[i]) due.push_back(checks[i].after ? -1 : checks[i].cycle);
  endfunction

  function void completed(int cycle, int operation);
    foreach (checks[i]) begin
      if (checks[i].after && checks[i].operation == operation) due[i] = cycle + checks[i].cycle;
    end
  endfunction

  function void step(int cycle, bit irq);
    if (trace && irq != last_level) $display("TRACE cycle %0d: irq %0d", cycle, irq);
    last_level = irq;
    foreach (checks[i]) begin
      if (due[i] != cycle) continue;
      checked++;
      due[i] = -2;
      if (irq != checks[i].level) begin
        eo_log::error(cycle, $sformatf("irq %0d, expected %0d (stim line %0d)", irq,
                                       checks[i].level, checks[i].line));
      end
    end
  endfunction

  function void finish_epoch(int cycle);
    foreach (checks[i]) begin
      if (due[i] != -2) begin
        eo_log::error(cycle, $sformatf("irq check of stim line %0d never reached",
                                       checks[i].line));
      end
    end
  endfunction

  function void summary();
    $display("irq: %0d level checks", checked);
  endfunction
endclass
