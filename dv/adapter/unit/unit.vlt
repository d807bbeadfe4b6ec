// ----------------------------------------------------------------------------
// unit.vlt : lint waivers of the adapter unit testbenches
// ----------------------------------------------------------------------------

`verilator_config

// The cycle models work in int and longint and compare with narrower fields
// and enum values, which Verilator widens as intended
lint_off -rule WIDTHEXPAND -file "*dv/adapter/unit/link_rx/eo_fa_receive_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/adapter/unit/slot_maps/eo_fa_slot_maps_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/adapter/unit/csr/tb_eo_fa_csr.sv"
