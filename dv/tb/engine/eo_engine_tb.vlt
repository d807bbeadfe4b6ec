// ----------------------------------------------------------------------------
// eo_engine_tb.vlt : Verilator waivers of the schedule engine testbench
// ----------------------------------------------------------------------------

`verilator_config

// The monitor updates its own records in order within one edge, and tasks
// read them only at the falling edge
lint_off -rule BLKSEQ -file "*dv/tb/engine/eo_engine_tb.sv"

// Integer loop indices and task arguments address arrays of SLOTS or PORTS
// entries, so their upper bits are never read
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/engine/eo_engine_tb.sv" -match "Bits of function*"

// Class members are read through object handles, which the unused-signal
// check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/engine/eo_engine_tb_pkg.sv"

// The vector class lives in the package of the same testbench
lint_off -rule DECLFILENAME -file "*dv/tb/engine/eo_engine_tb_pkg.sv"

// abort is a field name of the engine host interface and no C++ code calls
// the library function of that name
lint_off -rule SYMRSVDWORD -file "*rtl/eo_engine_host_if.sv" -match "*'abort'*"

// The crossbar and scheduler ports of the calendar store are left open here
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_cal_xbar_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_cal_sched_if.sv"
