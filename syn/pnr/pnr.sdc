# ----------------------------------------------------------------------------
# pnr.sdc : unit constraints for layout at 400 MHz
# ----------------------------------------------------------------------------

set period 2500
create_clock -name clk -period $period [get_ports clk]

# Budgets
# Element pins keep the element's own contract. A net between two units is
# split by its driver. A net driven straight from a flop or RAM output gives
# the driving unit 300 ps and the receiving unit the rest, and a net driven
# through logic gives each side half. Either way the two sides, the clock
# skew between units and the wire between them fit in one period. On hold, a
# driving unit keeps its outputs for the skew allowance after its edge, so
# the receiving unit is closed against a 0 ps minimum, as at the pins.
set pin_max        [expr {0.3 * $period}]
set pin_min        0
set allowance      100
set early_budget   300
set late_max       [expr {($period + $allowance) / 2.0}]
set early_in_max   [expr {$early_budget + $allowance}]
set early_out_max  [expr {$period - $early_budget}]
set hold_skew      30

# The element's reset tree, from the rst_n pin to the pin of each unit, is
# not part of any unit's layout. Its delay is budgeted here, so every use of
# rst_n in a unit, the combinational ones included, meets the period with
# the tree in front of it.
set reset_tree     250

# Port classes of this unit, from syn/pnr/budgets.py
source $::env(WORK_HOME)/budgets.tcl

# Every port is timed from the clock pin of one of the unit's own flops,
# because the neighbour's flops hang on the same balanced tree. Once the
# clock is propagated, the port delays then carry the tree's latency at each
# corner instead of an ideal edge that no flop of the element sees.
set reference [lindex [all_registers -clock_pins] 0]

proc delays {kind names max min} {
  global reference
  set ports [get_ports -quiet $names]
  if {[llength $ports] == 0} {
    return
  }
  set_${kind}_delay -clock clk -reference_pin $reference -max $max $ports
  set_${kind}_delay -clock clk -reference_pin $reference -min $min $ports
}

delays input  $pin_inputs    $pin_max                        $pin_min
delays output $pin_outputs   $pin_max                        $pin_min
delays input  $reset         [expr {$pin_max + $reset_tree}] $pin_min
delays input  $early_inputs  $early_in_max                   0
delays output $early_outputs $early_out_max                  [expr {-$hold_skew}]
delays input  $late_inputs   $late_max                       0
delays output $late_outputs  $late_max                       [expr {-$hold_skew}]
