// ----------------------------------------------------------------------------
// eo_regs_map.sv : register addresses and fields from the C header
// ----------------------------------------------------------------------------

import "DPI-C" function int eo_regs_constant(input string name, output int unsigned value);
import "DPI-C" function int eo_regs_address(input string name, input int first,
                                            input string second, output int unsigned address);

// A name missing from the header is fatal, because every later address or
// field would be guessed
function automatic int unsigned header_constant(string name);
  int unsigned value;
  if (eo_regs_constant(name, value) == 0) begin
    eo_log::fatal($sformatf("%s is not defined in the register header", name));
  end
  return value;
endfunction

// Symbols are NAME, NAME.INDEX or COUNTER.PORT.COUNTER_NAME
function automatic bit header_address(string symbol, output int unsigned address,
                                      output string problem);
  string parts[$];
  string part;
  longint index;

  address = 0;
  problem = "";
  part    = "";
  for (int i = 0; i <= symbol.len(); i++) begin
    if (i == symbol.len() || symbol[i] == ".") begin
      parts.push_back(part);
      part = "";
    end else begin
      part = {part, string'(symbol[i])};
    end
  end

  index = 0;
  if (parts.size() > 1 && (!parse_number(parts[1], index) || index > 4095)) begin
    problem = {"bad index in register name ", symbol};
    return 0;
  end
  if (parts.size() > 3 || (parts.size() == 3) != (parts[0] == "COUNTER")) begin
    problem = {"bad register name ", symbol};
    return 0;
  end
  if (eo_regs_address(parts[0], int'(index), parts.size() == 3 ? parts[2] : "", address) == 0) begin
    problem = {"register header has no address for ", symbol};
    return 0;
  end
  return 1;
endfunction
