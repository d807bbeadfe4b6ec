# ----------------------------------------------------------------------------
# maps.sby : slot map bank switchover proof and its reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_rx_header_if.sv eo_fa_config_if.sv eo_fa_map_host_if.sv eo_fa_map_row_if.sv eo_ram_sp.sv eo_fa_timer.sv eo_fa_slot_maps.sv eo_fa_timer_checker.sv eo_fa_slot_maps_checker.sv eo_fa_maps_formal.sv --top eo_fa_maps_formal
prep -top eo_fa_maps_formal

[files]
rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_rx_header_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_map_host_if.sv
rtl/adapter/eo_fa_map_row_if.sv
rtl/eo_ram_sp.sv
rtl/adapter/eo_fa_timer.sv
rtl/adapter/eo_fa_slot_maps.sv
rtl/adapter/eo_fa_timer_checker.sv
rtl/adapter/eo_fa_slot_maps_checker.sv
dv/adapter/formal/eo_fa_maps_formal.sv
