# ----------------------------------------------------------------------------
# eo_top.sdc : element clock and pin budgets at 400 MHz
# ----------------------------------------------------------------------------
# ASAP7 library time unit is the picosecond.

set period 2500
create_clock -name clk -period $period [get_ports clk]

# Pin budgets
# Before placement the reset net is unbuffered and ideal, so rst_n is timed as
# an ordinary input without the delay of its buffer tree.
set inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max [expr {0.3 * $period}] $inputs
set_input_delay  -clock clk -min 0                      $inputs
set_output_delay -clock clk -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk -min 0                      [all_outputs]
