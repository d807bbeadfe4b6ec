# ----------------------------------------------------------------------------
# sta.tcl : worst paths of an adapter netlist at 400 MHz
# ----------------------------------------------------------------------------
# Run as: sta -exit syn/adapter/sta.tcl, with TOP, LIB_DIR and OUT in the
# environment.

set top     $::env(TOP)
set lib_dir $::env(LIB_DIR)
set out     $::env(OUT)

foreach lib [glob $lib_dir/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE,SEQ}_RVT_SS_nldm_*.lib] {
  read_liberty $lib
}
foreach macro {fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64} {
  read_liberty $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/adapter/eo_fa_top.sdc

# ============================================================================
# Path names
# ============================================================================

# Flop instances lose their names in mapping, so a flop is named by the
# register net on its output
proc signal_name {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  set cell [get_cells -of_objects $pin]
  set ref  [get_property $cell ref_name]
  if {[string match "DFF*" $ref]} {
    set output [get_pins -of_objects $cell -filter "direction == output"]
    return "[get_full_name [get_nets -of_objects $output]] ($ref)"
  }
  return "[get_full_name $pin] ($ref)"
}

proc path_line {path} {
  format "%9.1f  %s  ->  %s" [get_property $path slack] \
    [signal_name [get_property $path startpoint]] [signal_name [get_property $path endpoint]]
}

# Slack and line of the worst path, read at once because the next search
# frees the paths of this one
proc worst_path {paths} {
  if {[llength $paths] == 0} {
    return [list "" "     none"]
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if {[get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  list [get_property $worst slack] [path_line $worst]
}

# ============================================================================
# Path groups
# ============================================================================
# Paths are sorted into groups once, because a search with a long -from
# list runs for minutes. In a netlist with several unit instances, the paths
# inside each unit get a group named after the instance, and the paths
# between units stay in the clock's own group.

set leaves  [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set flops   [get_cells -hierarchical -filter "ref_name =~ DFF*" *]
set macros  [get_cells -hierarchical -filter "ref_name =~ fake*" *]
set holders [concat [all_registers] $macros]
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set units [lmap cell [get_cells -filter "is_hierarchical == 1" *] {get_full_name $cell}]
set groups {}
if {[llength $units] > 1} {
  foreach unit $units {
    dict set members $unit {}
  }
  foreach cell $holders {
    set unit [lindex [split [get_full_name $cell] /] 0]
    if {[dict exists $members $unit]} {
      dict lappend members $unit $cell
    }
  }
  foreach unit $units {
    set cells [dict get $members $unit]
    if {[llength $cells] > 0} {
      group_path -name $unit -from $cells -to $cells
      lappend groups $unit $unit
    }
  }
  lappend groups "between units" clk
} else {
  group_path -name reg2reg -from $holders -to $holders
  lappend groups "register to register" reg2reg
}
group_path -name in2reg -from $inputs -to $holders
group_path -name reg2out -from $holders -to $outputs
group_path -name in2out -from $inputs -to $outputs
lappend groups "input to register" in2reg "register to output" reg2out "input to output" in2out

proc group_line {label group delay} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -group_path_count 1]
  format "%-21s%s" $label [lindex [worst_path $paths] 1]
}

# ============================================================================
# Setup
# ============================================================================

set report [open $out/timing.txt w]
puts $report "Cells    [llength $leaves]"
puts $report "Flops    [llength $flops]"
puts $report "Macros   [llength $macros]"
puts $report ""

set worst {}
foreach path [find_timing_paths -path_delay max -group_path_count 10 -sort_by_slack] {
  lappend worst [list [get_property $path slack] [path_line $path] \
                      [get_property $path startpoint] [get_property $path endpoint]]
}
set worst [lrange [lsort -real -index 0 $worst] 0 9]
puts $report "Ten worst setup paths, slack in ps"
foreach path $worst {
  puts $report [lindex $path 1]
}
puts $report ""

set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
             -endpoint_path_count 1]
puts $report "Failing setup endpoints  [llength $failing]"
puts $report ""

puts $report "Worst setup path by group, slack in ps"
foreach {label group} $groups {
  puts $report [group_line $label $group max]
}
puts $report ""

# ============================================================================
# Hold
# ============================================================================
# Input and output pins have a 0 ps minimum budget, so a pin wired straight
# to a flop shows the flop's hold time as a violation that the driving flop
# of the neighbour covers.

puts $report "Worst hold path by group, slack in ps"
foreach {label group} $groups {
  puts $report [group_line $label $group min]
}
puts $report ""
close $report

# The five worst setup paths in full, with the nets that name the logic
# between
foreach path [lrange $worst 0 4] {
  report_checks -from [lindex $path 2] -to [lindex $path 3] -path_delay max \
    -fields {fanout net} -digits 1 >> $out/timing.txt
}
report_wns >> $out/timing.txt
report_tns >> $out/timing.txt
report_wns -min >> $out/timing.txt
exit
