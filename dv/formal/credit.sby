# ----------------------------------------------------------------------------
# credit.sby : credit scheduler grant proof, bounded
# ----------------------------------------------------------------------------

[tasks]
grants
settled
reach

[options]
grants: mode bmc
grants: depth 110
settled: mode bmc
settled: depth 110
reach: mode cover
reach: depth 110

[engines]
grants: abc bmc3
settled: abc bmc3
reach: smtbmc yices

[script]
grants: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_credit_formal.sv --top eo_credit_formal
settled: read_slang --no-synthesis-define -DFORMAL -G SETTLE=16 eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_credit_formal.sv --top eo_credit_formal
reach: read_slang --no-synthesis-define -DFORMAL -G SETTLE=16 eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_credit_formal.sv --top eo_credit_formal
prep -top eo_credit_formal

[files]
rtl/eo_pkg.sv
rtl/eo_timer_if.sv
rtl/eo_port_ctrl_if.sv
rtl/eo_rx_hdr_if.sv
rtl/eo_cal_sched_if.sv
rtl/eo_ring_if.sv
rtl/eo_grant_tx_if.sv
rtl/eo_event_if.sv
rtl/eo_ram_1r1w.sv
rtl/eo_sched_input.sv
rtl/eo_sched_wavefront.sv
rtl/eo_sched_ring.sv
rtl/eo_credit_scheduler.sv
rtl/eo_credit_grant_checker.sv
dv/formal/eo_credit_formal.sv
