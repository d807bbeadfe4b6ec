// ----------------------------------------------------------------------------
// eo_fa_lint.vlt : adapter lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Package constants serve every unit and both build sizes, and no single
// build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_csr_pkg.sv"

// local_time() keeps the low TIME_W bits of the position on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_pkg.sv" -match "*position*"

// The timer interface carries the value of local_time() under the same name
lint_off -rule VARHIDDEN -file "*rtl/adapter/eo_fa_timer_if.sv" -match "*local_time*"

// A unit linted alone as the top drives and reads only its own side of each
// interface
lint_off -rule UNDRIVEN -file "*rtl/adapter/eo_fa_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_*_if.sv"
