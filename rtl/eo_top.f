rtl/eo_pkg.sv
rtl/eo_spread_pkg.sv
rtl/eo_csr_pkg.sv
rtl/eo_timer_if.sv
rtl/eo_port_ctrl_if.sv
rtl/eo_event_if.sv
rtl/eo_cell_if.sv
rtl/eo_rx_hdr_if.sv
rtl/eo_xbar_tx_if.sv
rtl/eo_cal_xbar_if.sv
rtl/eo_cal_sched_if.sv
rtl/eo_cal_write_if.sv
rtl/eo_cal_host_if.sv
rtl/eo_ring_if.sv
rtl/eo_grant_tx_if.sv
rtl/eo_engine_host_if.sv
rtl/eo_perm_if.sv
rtl/eo_ram_sp.sv
rtl/eo_ram_1r1w.sv
rtl/eo_frame_timer.sv
rtl/eo_rx_port.sv
rtl/eo_rx_bank.sv
rtl/eo_calendar_store.sv
rtl/eo_crossbar.sv
rtl/eo_tx_port.sv
rtl/eo_tx_bank.sv
rtl/eo_engine_check.sv
rtl/eo_engine_min_tree.sv
rtl/eo_engine_search.sv
rtl/eo_engine_pairs.sv
rtl/eo_engine_bitsets.sv
rtl/eo_schedule_engine.sv
rtl/eo_perm_fifo.sv
rtl/eo_slot_spreader.sv
rtl/eo_schedule_unit.sv
rtl/eo_counters.sv
rtl/eo_interrupts.sv
rtl/eo_csr_decode.sv
rtl/eo_csr.sv
rtl/eo_sched_input.sv
rtl/eo_sched_wavefront.sv
rtl/eo_sched_ring.sv
rtl/eo_credit_scheduler.sv
rtl/eo_top.sv
rtl/eo_top_checker.sv
rtl/eo_rx_port_checker.sv
rtl/eo_calendar_store_checker.sv
rtl/eo_crossbar_checker.sv
rtl/eo_tx_port_checker.sv
rtl/eo_schedule_engine_checker.sv
rtl/eo_slot_spreader_checker.sv
rtl/eo_schedule_unit_checker.sv
rtl/eo_decomposition_checker.sv
rtl/eo_csr_checker.sv
rtl/eo_credit_scheduler_checker.sv
rtl/eo_credit_grant_checker.sv
rtl/eo_sched_ring_checker.sv
rtl/eo_ring_write_checker.sv
