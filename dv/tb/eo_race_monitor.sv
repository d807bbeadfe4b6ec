// ----------------------------------------------------------------------------
// eo_race_monitor.sv : abort sweep outcomes against the last shadow write
// ----------------------------------------------------------------------------

class eo_race_monitor;
  localparam int SETTLE_READS = 5;
  localparam int CYCLES_READ  = 2;

  static string SETTLE_ROLES[SETTLE_READS] = '{"status", "shadow", "cycles", "perms", "interrupts"};

  typedef struct {
    int          offset;
    int          start_done;
    int          abort_done;
    int          probe_setup;
    int          probe_done;
    int unsigned probe_value;
    int          echo_setup;
    int unsigned echo_value;
    bit          seen[SETTLE_READS];
    int unsigned values[SETTLE_READS];
    race_mark_t  marks[SETTLE_READS];
    bit          completed;
  } run_t;

  run_t        runs[int];
  int unsigned busy_bit;
  int unsigned done_bit;
  int unsigned status_fields;

  function new();
    busy_bit      = header_constant("EO_ENGINE_STATUS_BUSY_MASK");
    done_bit      = header_constant("EO_ENGINE_STATUS_DONE_MASK");
    status_fields = busy_bit | done_bit | header_constant("EO_ENGINE_STATUS_DEMAND_ERROR_MASK") |
                    header_constant("EO_ENGINE_STATUS_INTERNAL_ERROR_MASK") |
                    header_constant("EO_ENGINE_STATUS_ERROR_INDEX_MASK");
  endfunction

  static function int settle_index(string role);
    foreach (SETTLE_ROLES[r]) if (role == SETTLE_ROLES[r]) return r;
    return -1;
  endfunction

  static function bit known_role(string role);
    return role == "start" || role == "probe" || role == "abort" || role == "echo" ||
           settle_index(role) >= 0;
  endfunction

  // ==========================================================================
  // Accesses
  // ==========================================================================
  // Runs are told apart by their abort offset, so one run may not span two
  // epochs, and cycles are compared only within a run.

  function void completed(race_mark_t mark, int setup, int cycle, int unsigned prdata,
                          bit pslverr);
    run_t run;
    int   index;
    if (runs.exists(mark.offset)) begin
      run = runs[mark.offset];
    end else begin
      run.offset      = mark.offset;
      run.start_done  = -1;
      run.abort_done  = -1;
      run.probe_setup = -1;
      run.probe_done  = -1;
      run.echo_setup  = -1;
    end
    if (!pslverr) begin
      index = settle_index(mark.role);
      case (mark.role)
        "start": run.start_done = cycle;
        "abort": run.abort_done = cycle;
        "probe": begin
          run.probe_setup = setup;
          run.probe_done  = cycle;
          run.probe_value = prdata & status_fields;
        end
        "echo": begin
          run.echo_setup = setup;
          run.echo_value = prdata & status_fields;
        end
        default: if (index >= 0) begin
          run.seen[index]   = 1;
          run.values[index] = prdata;
          run.marks[index]  = mark;
        end
      endcase
    end
    runs[mark.offset] = run;
  endfunction

  // ==========================================================================
  // Checks over the sweep
  // ==========================================================================

  function bit fits(run_t run, bit completed_run);
    foreach (SETTLE_ROLES[r]) begin
      race_mark_t  mark;
      int unsigned value;
      mark  = run.marks[r];
      value = run.values[r];
      if (completed_run && (value & mark.completed_mask) != mark.completed) return 0;
      if (!completed_run && (value & mark.aborted_mask) != mark.aborted) return 0;
    end
    return 1;
  endfunction

  function string reads(run_t run);
    string text;
    text = "";
    foreach (SETTLE_ROLES[r]) begin
      text = {text, $sformatf(" %s 0x%0h", SETTLE_ROLES[r], run.values[r])};
    end
    return text;
  endfunction

  function void fail(run_t run, string text);
    eo_log::summary_error($sformatf("race: abort offset %0d: %s", run.offset, text));
  endfunction

  function bit complete(run_t run);
    if (run.start_done < 0 || run.abort_done < 0 || run.probe_done < 0 || run.echo_setup < 0) begin
      fail(run, "START, ABORT or a busy probe did not complete without an error");
      return 0;
    end
    foreach (SETTLE_ROLES[r]) begin
      if (!run.seen[r]) begin
        fail(run, {"no ", SETTLE_ROLES[r], " read after the settle"});
        return 0;
      end
    end
    return 1;
  endfunction

  function void summary();
    run_t       ordered[$];
    int         aborted_count;
    int         completed_count;
    int         cycles;
    int         first_completed;
    int         last_aborted;
    int         busy_after[$];
    int         busy_at_abort[$];
    bit         have_cycles;

    if (runs.size() == 0) return;

    // Outcome of every run from its reads after the settle
    foreach (runs[offset]) begin
      run_t       run;
      bit         as_aborted;
      bit         as_completed;
      run = runs[offset];
      if (!complete(run)) continue;
      as_aborted   = fits(run, 0);
      as_completed = fits(run, 1);
      if (as_aborted == as_completed) begin
        fail(run, {as_aborted ? "reads fit both outcomes:" : "reads fit neither outcome:",
                   reads(run)});
        continue;
      end
      run.completed = as_completed;
      ordered.push_back(run);
    end

    // Every completed run latches the same ENGINE_CYCLES
    have_cycles = 0;
    cycles      = 0;
    foreach (ordered[i]) begin
      if (!ordered[i].completed) continue;
      if (!have_cycles) begin
        cycles      = int'(ordered[i].values[CYCLES_READ]);
        have_cycles = 1;
      end else if (int'(ordered[i].values[CYCLES_READ]) != cycles) begin
        fail(ordered[i], $sformatf("ENGINE_CYCLES %0d, earlier completed runs %0d",
                                   ordered[i].values[CYCLES_READ], cycles));
      end
    end

    // One switch from aborted to completed as the offset grows
    aborted_count   = 0;
    completed_count = 0;
    first_completed = -1;
    last_aborted    = -1;
    foreach (ordered[i]) begin
      if (ordered[i].completed) begin
        completed_count++;
        if (first_completed < 0) first_completed = ordered[i].offset;
      end else begin
        aborted_count++;
        last_aborted = ordered[i].offset;
        if (first_completed >= 0) begin
          fail(ordered[i], $sformatf("aborted after the run of offset %0d completed",
                                     first_completed));
        end
      end
    end
    if (aborted_count == 0) eo_log::summary_error("race: no run of the sweep was aborted");
    if (completed_count == 0) eo_log::summary_error("race: no run of the sweep completed");

    // Outcome against the cycle of the last write, START effect + ENGINE_CYCLES
    if (have_cycles) begin
      bit first_seen;
      first_seen = 0;
      foreach (ordered[i]) begin
        run_t       run;
        int         last_write;
        int         effect;
        int unsigned probe;
        run        = ordered[i];
        last_write = run.start_done + 1 + cycles;
        effect     = run.abort_done + 1;
        if (run.completed && effect <= last_write) begin
          fail(run, $sformatf("ABORT in effect in cycle %0d, by the last shadow write in cycle %0d, yet the run completed",
                              effect, last_write));
        end else if (!run.completed && effect > last_write) begin
          fail(run, $sformatf("ABORT in effect in cycle %0d, after the last shadow write in cycle %0d, yet the abort won",
                              effect, last_write));
        end
        if (run.completed && !first_seen) begin
          first_seen = 1;
          if (effect != last_write + 1) begin
            fail(run, $sformatf("first completed run has its ABORT in effect in cycle %0d, not in %0d after the last write",
                                effect, last_write + 1));
          end
        end

        // Busy probe placed before the abort
        probe = run.probe_value;
        if (run.probe_done <= last_write && probe != busy_bit) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read by cycle %0d, before the last write",
                              probe, run.probe_done));
        end else if (run.probe_setup >= last_write + 2 && (probe & ~busy_bit) != done_bit) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read from cycle %0d, after the last write",
                              probe, run.probe_setup));
        end else if (probe != busy_bit && probe != done_bit && probe != (busy_bit | done_bit)) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read next to the last write", probe));
        end
        if (run.completed && run.probe_setup > last_write && (probe & busy_bit) != 0) begin
          busy_after.push_back(run.offset);
        end

        // Busy probe right after the abort, whose setup cycle is no earlier
        // than the cycle in which the abort takes effect
        probe = run.echo_value;
        if (run.echo_setup < effect) begin
          fail(run, $sformatf("ENGINE_STATUS read from cycle %0d, before the ABORT took effect",
                              run.echo_setup));
        end else if (!run.completed && (probe & ~busy_bit) != 0) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read after the abort won", probe));
        end else if (run.completed && run.echo_setup >= last_write + 2 &&
                     (probe & ~busy_bit) != done_bit) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read from cycle %0d, after the last write",
                              probe, run.echo_setup));
        end else if (run.completed && probe != busy_bit && probe != done_bit &&
                     probe != (busy_bit | done_bit)) begin
          fail(run, $sformatf("ENGINE_STATUS 0x%0h read next to the last write", probe));
        end
        if (run.completed && (probe & busy_bit) != 0) busy_at_abort.push_back(run.offset);
      end
      if (busy_after.size() == 0) begin
        eo_log::summary_error("race: no completed run read BUSY 1 after the last write");
      end
      if (busy_at_abort.size() == 0) begin
        eo_log::summary_error("race: no completed run read BUSY 1 once its ABORT had taken effect");
      end
    end

    $display("race: %0d runs, %0d aborted up to offset %0d, %0d completed from offset %0d, ENGINE_CYCLES %0d",
             ordered.size(), aborted_count, last_aborted, completed_count, first_completed, cycles);
    if (busy_after.size() > 0) begin
      $display("race: BUSY read 1 after the last write in %0d completed runs, offsets %0d to %0d",
               busy_after.size(), busy_after[0], busy_after[$]);
    end
    if (busy_at_abort.size() > 0) begin
      $display("race: BUSY read 1 after the ABORT took effect in %0d completed runs, offsets %0d to %0d",
               busy_at_abort.size(), busy_at_abort[0], busy_at_abort[$]);
    end
  endfunction
endclass
