# ----------------------------------------------------------------------------
# report.tcl : routing and corner slack of a finished unit
# ----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Routing
set block [ord::get_db_block]
set violations 0
set drc_report [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $drc_report] "\n"] {
  if { [string match "violation type:*" [string trim $line]] } {
    incr violations
  }
}
close $drc_report

# Cells
# Fillers and taps are left out, so the count compares with synthesis.
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [lsearch -exact $physical_only [$master getName]] < 0 } {
    incr cells
  }
}

# The flow's run target passes even when this script stops, so the lines go
# to a temporary file that is renamed only once the last one is written.
set path   $::env(WORK_HOME)/report.txt
set result [open $path.tmp w]
puts $result [format "%-12s %s" unit $::env(DESIGN_NAME)]
puts $result [format "%-12s %d" cells $cells]
puts $result [format "%-12s %d" macros $macros]
puts $result [format "%-12s %s" routed [expr {[design_is_routed -verbose] ? "yes" : "no"}]]
puts $result [format "%-12s %d" drc $violations]

# Slack per corner
# A corner without a constrained path reports infinite slack, which is no result.
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -scene $corner]
    if { abs($slack) >= 1e29 } {
      error "no $check path at corner $corner"
    }
    puts $result [format "%-12s %.1f" "$corner.$check" $slack]
  }
}
close $result
file rename -force $path.tmp $path
