# ----------------------------------------------------------------------------
# pnr.sdc : unit constraints for layout at 400 MHz
# ----------------------------------------------------------------------------

set period 2500
create_clock -name clk -period $period [get_ports clk]

# Port budgets
# A unit's neighbour is given 30 % of the period on each side, as the element
# gives the logic outside it. The input minimum is about a flop's
# clock-to-output at the fast corner, and outputs need no hold margin.
#
# Every port is timed from the clock pin of one of the unit's own flops,
# because the neighbour's flops hang on the same balanced tree. Once the
# clock is propagated, the port delays then carry the tree's latency at each
# corner instead of an ideal edge that no flop of the element sees.
set reference [lindex [all_registers -clock_pins] 0]
set inputs    [all_inputs -no_clocks]

set_input_delay  -clock clk -reference_pin $reference -max [expr {0.3 * $period}] $inputs
set_input_delay  -clock clk -reference_pin $reference -min 20                     $inputs
set_output_delay -clock clk -reference_pin $reference -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min 0                      [all_outputs]
