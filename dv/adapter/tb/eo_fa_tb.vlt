// ----------------------------------------------------------------------------
// eo_fa_tb.vlt : Verilator waivers of the adapter testbench
// ----------------------------------------------------------------------------

`verilator_config

// The testbench classes live in files included by the package
lint_off -rule DECLFILENAME -file "*dv/adapter/tb/*"

// Record fields and whole-int arguments are kept for messages, and checks
// read only some of their bits
lint_off -rule UNUSEDSIGNAL -file "*dv/adapter/tb/*"

// Class members are written through handles, which the lint does not follow
lint_off -rule UNDRIVEN -file "*dv/adapter/tb/*"
