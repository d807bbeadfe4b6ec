// ----------------------------------------------------------------------------
// eo_lint.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Package constants serve every unit and every build size, and no single
// build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/eo_pkg.sv"

// abort is an ordinary SystemVerilog name here and the C++ model mangles it
lint_off -rule SYMRSVDWORD -file "*rtl/eo_engine_host_if.sv" -match "*abort*"

// The behavioural array of the RAM wrappers stays declared when macros hold
// the data (builds with EO_ASAP7_MACROS)
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_ram_1r1w.sv" -match "*memory*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_ram_sp.sv" -match "*memory*"
