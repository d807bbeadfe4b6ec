rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_csr_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_rx_header_if.sv
rtl/adapter/eo_fa_cell_if.sv
rtl/adapter/eo_fa_map_row_if.sv
rtl/adapter/eo_fa_map_host_if.sv
rtl/adapter/eo_fa_take_if.sv
rtl/adapter/eo_fa_play_write_if.sv
rtl/adapter/eo_fa_sample_if.sv
rtl/adapter/eo_fa_nco_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_dpll_host_if.sv
rtl/adapter/eo_fa_event_if.sv
rtl/eo_ram_sp.sv
rtl/eo_ram_1r1w.sv
rtl/eo_counters.sv
rtl/adapter/eo_fa_timer.sv
rtl/adapter/eo_fa_link_rx.sv
rtl/adapter/eo_fa_slot_maps.sv
rtl/adapter/eo_fa_ingress.sv
rtl/adapter/eo_fa_segmenter.sv
rtl/adapter/eo_fa_reassembler.sv
rtl/adapter/eo_fa_dpll_nco.sv
rtl/adapter/eo_fa_dpll_pipeline.sv
rtl/adapter/eo_fa_dpll_holdover.sv
rtl/adapter/eo_fa_dpll.sv
rtl/adapter/eo_fa_playout_arbiter.sv
rtl/adapter/eo_fa_playout.sv
rtl/adapter/eo_fa_csr_alarms.sv
rtl/adapter/eo_fa_csr_decode.sv
rtl/adapter/eo_fa_csr_channels.sv
rtl/adapter/eo_fa_csr.sv
rtl/adapter/eo_fa_top.sv
rtl/adapter/eo_fa_timer_checker.sv
rtl/adapter/eo_fa_link_rx_checker.sv
rtl/adapter/eo_fa_slot_maps_checker.sv
rtl/adapter/eo_fa_reassembler_checker.sv
rtl/adapter/eo_fa_playout_checker.sv
rtl/adapter/eo_fa_dpll_checker.sv
rtl/adapter/eo_fa_ingress_checker.sv
rtl/adapter/eo_fa_segmenter_checker.sv
rtl/adapter/eo_fa_csr_checker.sv
