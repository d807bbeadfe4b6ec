# ----------------------------------------------------------------------------
# csr.sby : register block bounded proof at proof size
# ----------------------------------------------------------------------------

[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -U SYNTHESIS eo_pkg.sv eo_fa_pkg.sv eo_fa_csr_pkg.sv eo_fa_timer_if.sv eo_fa_rx_header_if.sv eo_fa_map_host_if.sv eo_fa_take_if.sv eo_fa_play_write_if.sv eo_fa_config_if.sv eo_fa_dpll_host_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_counters.sv eo_fa_csr_alarms.sv eo_fa_csr_decode.sv eo_fa_csr_channels.sv eo_fa_csr.sv eo_fa_csr_checker.sv eo_fa_csr_formal.sv --top eo_fa_csr_formal
prep -top eo_fa_csr_formal

[files]
rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_csr_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_rx_header_if.sv
rtl/adapter/eo_fa_map_host_if.sv
rtl/adapter/eo_fa_take_if.sv
rtl/adapter/eo_fa_play_write_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_dpll_host_if.sv
rtl/adapter/eo_fa_event_if.sv
rtl/eo_ram_1r1w.sv
rtl/eo_counters.sv
rtl/adapter/eo_fa_csr_alarms.sv
rtl/adapter/eo_fa_csr_decode.sv
rtl/adapter/eo_fa_csr_channels.sv
rtl/adapter/eo_fa_csr.sv
rtl/adapter/eo_fa_csr_checker.sv
dv/adapter/formal/eo_fa_csr_formal.sv
