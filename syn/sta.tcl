# ----------------------------------------------------------------------------
# sta.tcl : worst paths of the synthesized netlist at 400 MHz
# ----------------------------------------------------------------------------

set lib_dir $::env(LIB_DIR)
set out     $::env(OUT)

foreach lib [glob $lib_dir/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE,SEQ}_RVT_SS_nldm_*.lib] {
  read_liberty $lib
}
foreach macro {fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64} {
  read_liberty $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}
read_verilog $out/eo_top_netlist.v
link_design eo_top
read_sdc syn/eo_top.sdc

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

# Slack and line of the worst path found, read at once because the next
# search frees the paths of this one
proc worst_path {paths what} {
  if {[llength $paths] == 0} {
    error "no $what path found"
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if {[get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  list [get_property $worst slack] [path_line $worst]
}

# Ten worst paths by register name
set report [open $out/timing.txt w]
puts $report "Ten worst setup paths, slack in ps"
foreach path [find_timing_paths -path_delay max -group_path_count 10 -sort_by_slack] {
  puts $report [path_line $path]
}
puts $report ""

# Reset
puts $report "Worst setup path from rst_n, slack in ps"
puts $report [lindex [worst_path [find_timing_paths -from [get_ports rst_n] -path_delay max] "rst_n"] 1]
puts $report ""

# Paths between units
# Start and end points are grouped by the unit instance above them, and each
# unit's start points are timed to the end points of every other unit.
set units {u_timer u_csr u_calendar u_rx u_tx u_crossbar u_schedule u_scheduler}
set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
set macro_clocks [get_pins -of_objects $macros -filter "direction == input && is_clock == 1"]
set macro_inputs [get_pins -of_objects $macros -filter "direction == input && is_clock == 0"]
foreach unit $units {
  dict set starts $unit {}
  dict set ends   $unit {}
}
foreach {kind pins} [list starts [concat [all_registers -clock_pins] $macro_clocks] \
                          ends   [concat [all_registers -data_pins] $macro_inputs]] {
  foreach pin $pins {
    set unit [lindex [split [get_full_name $pin] /] 0]
    if {[dict exists [set $kind] $unit]} {
      dict lappend $kind $unit $pin
    }
  }
}
set crossing {}
foreach unit $units {
  if {[llength [dict get $starts $unit]] == 0 || [llength [dict get $ends $unit]] == 0} {
    error "no flop or macro found in $unit"
  }
  set others {}
  foreach other $units {
    if {$other ne $unit} {
      lappend others {*}[dict get $ends $other]
    }
  }
  set paths [find_timing_paths -from [dict get $starts $unit] -to $others -path_delay max]
  if {[llength $paths] > 0} {
    lappend crossing [worst_path $paths "$unit to another unit"]
  }
}
if {[llength $crossing] == 0} {
  error "no path between units found"
}
puts $report "Worst setup path between units, slack in ps"
puts $report [lindex [lsort -real -index 0 $crossing] 0 1]
puts $report ""

# Hold
puts $report "Worst hold path, slack in ps"
puts $report [lindex [worst_path [find_timing_paths -path_delay min] "hold"] 1]
puts $report ""
close $report

# The same setup paths in full
report_checks -path_delay max -group_path_count 10 -format full_clock_expanded >> $out/timing.txt
report_wns >> $out/timing.txt
report_tns >> $out/timing.txt
report_wns -min >> $out/timing.txt
exit
