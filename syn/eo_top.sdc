# ----------------------------------------------------------------------------
# eo_top.sdc : one 400 MHz clock for core, ports and APB
# ----------------------------------------------------------------------------
# ASAP7 library time unit is the picosecond.

set period 2500
create_clock -name clk -period $period [get_ports clk]

# Port budgets: 30 % of the period outside the element, minimum 0
set io_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max [expr {0.3 * $period}] $io_ports
set_input_delay  -clock clk -min 0 $io_ports
set_output_delay -clock clk -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset fans out to every control flop and is buffered only at placement, so
# it is left out of the synthesis timing here and timed in the layout flow
set_false_path -from [get_ports rst_n]
