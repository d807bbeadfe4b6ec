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

# Ten worst paths by register name
set report [open $out/timing.txt w]
puts $report "Ten worst setup paths, slack in ps"
foreach path [find_timing_paths -path_delay max -group_path_count 10 -sort_by_slack] {
  puts $report [format "%9.1f  %s  ->  %s" [get_property $path slack] \
    [signal_name [get_property $path startpoint]] [signal_name [get_property $path endpoint]]]
}
puts $report ""
close $report

# The same paths in full
report_checks -path_delay max -group_path_count 10 -format full_clock_expanded >> $out/timing.txt
report_wns >> $out/timing.txt
report_tns >> $out/timing.txt
exit
