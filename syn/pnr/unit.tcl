# ----------------------------------------------------------------------------
# unit.tcl : cut one unit out of the element for layout
# ----------------------------------------------------------------------------

yosys -import

set unit  $::env(UNIT)
set ports $::env(PORTS)
set out   $::env(OUT)

# Instance of each unit in eo_top
set instances [dict create \
  eo_frame_timer      u_timer \
  eo_rx_port          u_rx.g_port\[0\].u_port \
  eo_calendar_store   u_calendar \
  eo_crossbar         u_crossbar \
  eo_tx_port          u_tx.g_port\[0\].u_port \
  eo_csr              u_csr \
  eo_schedule_unit    u_schedule \
  eo_credit_scheduler u_scheduler]

# Read
foreach macro {fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64} {
  read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}
read_slang -DSYNTHESIS -DEO_ASAP7_MACROS -f rtl/eo_top.f --top eo_top -GPORTS=$ports \
  --keep-hierarchy --ignore-assertions

# Port classes for the budgets of pnr.sdc, from the whole element
design -save elaborated
hierarchy -top eo_top
yosys proc
opt_clean
write_json $out/eo_top.json
exec python3 syn/pnr/budgets.py $out/eo_top.json [dict get $instances $unit] $out/budgets.tcl \
  >@ stdout
design -load elaborated

# Each instance elaborates to a module of its own, named after its path
set module "$unit\$eo_top.[dict get $instances $unit]"
hierarchy -top $module
flatten
yosys rename -top $unit
setattr -unset init
opt_clean -purge

# Verilog has no form for a bitwise multiplexer cell
bwmuxmap
write_verilog -noattr $out/unit.v
