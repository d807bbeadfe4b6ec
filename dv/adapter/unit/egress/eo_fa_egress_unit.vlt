// ----------------------------------------------------------------------------
// eo_fa_egress_unit.vlt : lint waivers of the egress unit wrapper
// ----------------------------------------------------------------------------

`verilator_config

// The wrapper holds only the reassembler and the playout, so the signals
// that the other units drive and read have neither here
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_*_if.sv" -match "*not driven, nor used*"

// Package constants serve every unit and every build size
lint_off -rule UNUSEDPARAM -file "*rtl/adapter/eo_fa_pkg.sv"

// local_time() keeps the low time bits of a wider position on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_pkg.sv" -match "*position*"

// The timer interface's local_time signal shadows the package function of
// the same name, which the interface does not call
lint_off -rule VARHIDDEN -file "*rtl/adapter/eo_fa_timer_if.sv" -match "*local_time*"
