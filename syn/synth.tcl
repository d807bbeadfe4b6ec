# ----------------------------------------------------------------------------
# synth.tcl : Yosys synthesis onto ASAP7 at the slow corner
# ----------------------------------------------------------------------------
# Run as: yosys -c syn/synth.tcl, with PORTS, LIB_DIR and OUT in the
# environment. PARAMS, if set, holds further parameter overrides for slang
# (-GNAME=VALUE words). Liberty files are unpacked into OUT by the Makefile.

yosys -import

set ports   $::env(PORTS)
set lib_dir $::env(LIB_DIR)
set out     $::env(OUT)
set params  [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]

set cell_libs [glob $lib_dir/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE,SEQ}_RVT_SS_nldm_*.lib]
set macro_libs [list $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib \
                     $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib \
                     $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib]

# Read
foreach lib $macro_libs {
  read_liberty -lib $lib
}
foreach lib $cell_libs {
  read_liberty -lib $lib
}
# Slang flattens the design unless told to keep the hierarchy. Every unit
# stays a module of its own, so ABC maps one unit at a time (a flat element of
# over 200,000 flops keeps ABC busy for hours).
read_slang -DSYNTHESIS -DEO_ASAP7_MACROS -f rtl/eo_top.f --top eo_top -GPORTS=$ports \
  {*}$params --keep-hierarchy
hierarchy -check -top eo_top

# Generic synthesis
synth -top eo_top
opt_clean -purge

# Technology mapping
set seq_lib [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_*.lib] 0]
dfflibmap -liberty $seq_lib
set abc_libs ""
foreach lib $cell_libs {
  append abc_libs " -liberty $lib"
}
# The flow's speed script buffers and sizes, so high-fanout enables reach
# timing with a buffer tree instead of one overloaded gate
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
eval abc -D 2500 -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out/abc.constr \
  $abc_libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Reports
tee -o $out/stat.txt stat -top eo_top {*}[concat {*}[lmap lib [concat $cell_libs $macro_libs] {list -liberty $lib}]]
write_verilog -noattr $out/eo_top_netlist.v
