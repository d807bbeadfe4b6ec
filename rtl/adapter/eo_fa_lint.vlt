// ----------------------------------------------------------------------------
// eo_fa_lint.vlt : adapter lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Package constants serve every unit and every build size, and no single
// unit uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_pkg.sv"

// local_time() works on the whole timer position and returns its low
// TIME_W bits, which the callers cut to the timestamp range
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_pkg.sv" -match "*position*"

// The timer's local_time signal carries the value of the package function
// of the same name, which the interface imports but never calls
lint_off -rule VARHIDDEN -file "*rtl/adapter/eo_fa_timer_if.sv" -match "*local_time*"

// The register block's package lists every field position of the register
// map, and a few are implied by the field beside them
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_csr_pkg.sv"
