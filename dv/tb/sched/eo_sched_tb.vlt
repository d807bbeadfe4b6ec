// ----------------------------------------------------------------------------
// eo_sched_tb.vlt : Verilator waivers of the credit scheduler testbench
// ----------------------------------------------------------------------------

`verilator_config

// The testbench drives and reads at the falling edge, one step per cycle
lint_off -rule BLKSEQ -file "*dv/tb/sched/eo_sched_tb.sv"

// Integer loop indices and arguments address arrays of PORTS or SLOTS
// entries, so their upper bits are never read
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/sched/eo_sched_tb.sv" -match "Bits of*"

// Cycle numbers are 64-bit and meet 32-bit counts and 16-bit header fields
// in plain arithmetic, where the implicit extension is intended
lint_off -rule WIDTHTRUNC -file "*dv/tb/sched/eo_sched_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tb/sched/eo_sched_tb.sv"

// Class members are read through object handles, which the unused-signal
// check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/sched/eo_sched_tb_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/sched/eo_sched_tb_pkg.sv"

// The event interface carries the other units' events, tied off here
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_event_if.sv"

// The unit keeps its own timer copy and reads only part of the broadcast
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_timer_if.sv"
