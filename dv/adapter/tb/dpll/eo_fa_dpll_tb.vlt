// ----------------------------------------------------------------------------
// eo_fa_dpll_tb.vlt : Verilator waivers of the clock recovery testbench
// ----------------------------------------------------------------------------

`verilator_config

// The testbench drives and reads at the falling edge, one step per cycle
lint_off -rule BLKSEQ -file "*dv/adapter/tb/dpll/eo_fa_dpll_tb.sv"

// Record fields are read into integers and 64-bit masks wider than the
// fields they fill at either size
lint_off -rule UNUSEDSIGNAL -file "*dv/adapter/tb/dpll/eo_fa_dpll_tb.sv" -match "Bits of*"

// The unit reads only part of the timer broadcast and of the settings
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_timer_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_config_if.sv"

// The timer's local_time signal has the name of the package function that
// forms it
lint_off -rule VARHIDDEN -file "*rtl/adapter/eo_fa_timer_if.sv" -match "*local_time*"

// The testbench forms the local time with the package function, whose
// position bits above the timestamp range are dropped by design
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_pkg.sv" -match "*position*"
