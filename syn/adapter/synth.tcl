# ----------------------------------------------------------------------------
# synth.tcl : Yosys synthesis of the adapter onto ASAP7
# ----------------------------------------------------------------------------
# Run as: yosys -c syn/adapter/synth.tcl, with TOP, SOURCES (a file list),
# LIB_DIR and OUT in the environment. PARAMS, if set, holds parameter
# overrides for slang (-GNAME=VALUE words).

yosys -import

set top     $::env(TOP)
set sources $::env(SOURCES)
set lib_dir $::env(LIB_DIR)
set out     $::env(OUT)
set params  [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]

set cell_libs  [glob $lib_dir/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE,SEQ}_RVT_SS_nldm_*.lib]
set macro_libs [lmap macro {fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64} {
  string cat $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}]

# Read
foreach lib [concat $macro_libs $cell_libs] {
  read_liberty -lib $lib
}
read_slang -DSYNTHESIS -DEO_ASAP7_MACROS -f $sources --top $top {*}$params --keep-hierarchy
hierarchy -check -top $top

# Generic synthesis
synth -top $top
opt_clean -purge

# Technology mapping
dfflibmap -liberty [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_*.lib] 0]
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -D 2500 -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out/abc.constr \
  {*}[concat {*}[lmap lib $cell_libs {list -liberty $lib}]] \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Reports
tee -o $out/stat.txt stat -top $top {*}[concat {*}[lmap lib [concat $cell_libs $macro_libs] {list -liberty $lib}]]
write_verilog -noattr $out/netlist.v
