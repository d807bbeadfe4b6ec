// ----------------------------------------------------------------------------
// eo_engine_tb_pkg.sv : schedule engine vector files and report helpers
// ----------------------------------------------------------------------------

package eo_engine_tb_pkg;

  // ==========================================================================
  // File sizes
  // ==========================================================================
  // Demand files keep the 32 i + j line layout and calendar lines keep 32
  // bytes at every build size. A reduced build reads only its own corner.

  localparam int FILE_PORTS   = 32;
  localparam int FILE_ENTRIES = FILE_PORTS * FILE_PORTS;
  localparam int FILE_SLOTS   = 1024;

  typedef enum int {
    STATUS_OK,
    STATUS_DEMAND_ERROR,
    STATUS_INTERNAL_ERROR
  } run_status_e;

  function automatic int hex_value(byte character);
    int code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "A" && code <= "F") return code - "A" + 10;
    if (code >= "a" && code <= "f") return code - "a" + 10;
    return -1;
  endfunction

  // ==========================================================================
  // Vector set
  // ==========================================================================

  class engine_vectors;
    string           prefix;
    string           problem;
    int unsigned     demand[FILE_ENTRIES];
    logic [5:0]      calendar[FILE_SLOTS][FILE_PORTS];
    bit              has_calendar;
    int unsigned     weights[$];
    int unsigned     perm_count;
    run_status_e     status;
    int unsigned     error_index;

    // Steps of a completed run, in cycles counted from the cycle of START.
    // Each step has its count up to the first shadow row, its count in the
    // run and its cycles.
    string           step_names[$];
    int unsigned     first_steps[$];
    int unsigned     run_steps[$];
    int unsigned     step_cycles[$];
    int unsigned     first_row;
    int unsigned     step_ends[$];

    function new(string path_prefix);
      prefix = path_prefix;
    endfunction

    // Returns 0 and sets problem when a file is missing or malformed
    function bit load(int slots);
      return load_demand() && load_summary() && load_stream() && load_calendar(slots) &&
             load_steps();
    endfunction

    function bit load_demand();
      int    descriptor;
      int    value;
      string path = {prefix, ".demand.hex"};
      descriptor = $fopen(path, "r");
      if (descriptor == 0) return refuse({"cannot open ", path});
      for (int n = 0; n < FILE_ENTRIES; n++) begin
        if ($fscanf(descriptor, "%h\n", value) != 1 || value < 0 || value > 'h3FF) begin
          $fclose(descriptor);
          return refuse($sformatf("%s: bad entry on line %0d", path, n));
        end
        demand[n] = value;
      end
      $fclose(descriptor);
      return 1;
    endfunction

    function bit load_summary();
      int    descriptor;
      int    fields;
      string word;
      string path = {prefix, ".sum.txt"};
      descriptor = $fopen(path, "r");
      if (descriptor == 0) return refuse({"cannot open ", path});
      fields = $fscanf(descriptor, "perm_count %d\n", perm_count);
      fields += $fscanf(descriptor, "status %s\n", word);
      fields += $fscanf(descriptor, "error_index %d\n", error_index);
      $fclose(descriptor);
      if (fields != 3) return refuse({path, ": expected three lines"});
      case (word)
        "ok":             status = STATUS_OK;
        "demand_error":   status = STATUS_DEMAND_ERROR;
        "internal_error": status = STATUS_INTERNAL_ERROR;
        default:          return refuse({path, ": unknown status ", word});
      endcase
      return 1;
    endfunction

    // Only the weights are kept, to name the permutation behind a row
    function bit load_stream();
      int    descriptor;
      string line;
      string path = {prefix, ".perm.hex"};
      descriptor = $fopen(path, "r");
      if (descriptor == 0) return refuse({"cannot open ", path});
      weights.delete();
      while ($fgets(line, descriptor) > 0) begin
        if (line.len() < 3) continue;
        weights.push_back((hex_value(line[0]) << 8) | (hex_value(line[1]) << 4) |
                          hex_value(line[2]));
      end
      $fclose(descriptor);
      if (weights.size() != perm_count) begin
        return refuse($sformatf("%s holds %0d permutations, the summary %0d", path,
                                weights.size(), perm_count));
      end
      return 1;
    endfunction

    // Entries keep the reserved bit over the select, as in cal_entry_t
    function bit load_calendar(int slots);
      int    descriptor;
      int    high;
      int    low;
      string line;
      string path = {prefix, ".cal.hex"};
      has_calendar = 0;
      if (status != STATUS_OK) return 1;
      descriptor = $fopen(path, "r");
      if (descriptor == 0) return refuse({"cannot open ", path});
      for (int row = 0; row < slots; row++) begin
        if ($fgets(line, descriptor) <= 0 || line.len() < 2 * FILE_PORTS) begin
          $fclose(descriptor);
          return refuse($sformatf("%s: short line %0d", path, row));
        end
        for (int k = 0; k < FILE_PORTS; k++) begin
          high = hex_value(line[2*k]);
          low  = hex_value(line[2*k+1]);
          if (high < 0 || low < 0 || (high & 'h6) != 0) begin
            $fclose(descriptor);
            return refuse($sformatf("%s: bad entry on line %0d", path, row));
          end
          calendar[row][FILE_PORTS-1-k] = 6'(((high & 'h8) << 2) | ((high & 'h1) << 4) | low);
        end
      end
      $fclose(descriptor);
      has_calendar = 1;
      return 1;
    endfunction

    function bit load_steps();
      int          descriptor;
      int          fields;
      int          wanted;
      string       line;
      string       name;
      int unsigned first;
      int unsigned total;
      int unsigned cost;
      string       path = {prefix, ".steps.txt"};
      step_names.delete();
      first_steps.delete();
      run_steps.delete();
      step_cycles.delete();
      step_ends.delete();
      first_row = 0;
      if (status != STATUS_OK) return 1;
      descriptor = $fopen(path, "r");
      if (descriptor == 0) return refuse({"cannot open ", path});

      // A scan that runs out of text returns -1, so the name of the line
      // picks the number of fields first
      while ($fgets(line, descriptor) > 0) begin
        if ($sscanf(line, "%s", name) != 1) continue;
        if (name == "first_row" || name == "end") begin
          wanted = 2;
          fields = $sscanf(line, "%s %d", name, total);
          if (name == "first_row") first_row = total;
          else step_ends.push_back(total);
        end else begin
          wanted = 4;
          fields = $sscanf(line, "%s %d %d %d", name, first, total, cost);
          step_names.push_back(name);
          first_steps.push_back(first);
          run_steps.push_back(total);
          step_cycles.push_back(cost);
        end
        if (fields != wanted) begin
          $fclose(descriptor);
          return refuse({path, ": bad line ", line});
        end
      end
      $fclose(descriptor);

      if (first_row == 0 || step_ends.size() != perm_count) begin
        return refuse($sformatf("%s gives %0d permutation ends for %0d permutations", path,
                                step_ends.size(), perm_count));
      end
      return 1;
    endfunction

    function bit refuse(string text);
      problem = text;
      return 0;
    endfunction

    function string status_name();
      case (status)
        STATUS_OK:           return "ok";
        STATUS_DEMAND_ERROR: return "demand_error";
        default:             return "internal_error";
      endcase
    endfunction

    // Permutation that owns spread index n
    function int owner(int n);
      int first = 0;
      foreach (weights[k]) begin
        if (n < first + int'(weights[k])) return k;
        first += weights[k];
      end
      return -1;
    endfunction
  endclass

endpackage
