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

# Ten worst endpoints as a list, then each of their paths in full
report_checks -path_delay max -group_path_count 10 -format end > $out/timing.txt
report_checks -path_delay max -group_path_count 10 -format full_clock_expanded >> $out/timing.txt
report_wns >> $out/timing.txt
report_tns >> $out/timing.txt
exit
