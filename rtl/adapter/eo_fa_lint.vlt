// ----------------------------------------------------------------------------
// eo_fa_lint.vlt : adapter Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Package constants serve every unit and both build sizes
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_pkg.sv"

// A unit linted alone drives and reads only its own signals of the shared interfaces
lint_off -rule UNDRIVEN -file "*rtl/adapter/eo_fa_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_*_if.sv"

// The timer's local_time signal and the package's local_time function are both part of the shared definitions
lint_off -rule VARHIDDEN -file "*rtl/adapter/eo_fa_timer_if.sv" -match "*local_time*"

// local_time returns the low TIME_W bits of the position on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_pkg.sv" -match "*position*"
