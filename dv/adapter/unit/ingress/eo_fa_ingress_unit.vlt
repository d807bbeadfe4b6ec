// ----------------------------------------------------------------------------
// eo_fa_ingress_unit.vlt : lint waivers of the ingress units linted alone
// ----------------------------------------------------------------------------

`verilator_config

// A unit linted alone drives and reads only its own signals of the shared
// interfaces
lint_off -rule UNDRIVEN -file "*rtl/adapter/eo_fa_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/eo_fa_*_if.sv"
