rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_cell_if.sv
rtl/adapter/eo_fa_map_row_if.sv
rtl/adapter/eo_fa_play_write_if.sv
rtl/adapter/eo_fa_sample_if.sv
rtl/adapter/eo_fa_nco_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_event_if.sv
rtl/eo_ram_1r1w.sv
rtl/adapter/eo_fa_reassembler.sv
rtl/adapter/eo_fa_playout_arbiter.sv
rtl/adapter/eo_fa_playout.sv
rtl/adapter/eo_fa_reassembler_checker.sv
rtl/adapter/eo_fa_playout_checker.sv
dv/adapter/unit/egress/eo_fa_egress_unit.sv
