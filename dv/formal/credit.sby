# ----------------------------------------------------------------------------
# credit.sby : credit scheduler grant proofs
# ----------------------------------------------------------------------------

[tasks]
grants
counts
ring

[options]
grants: mode bmc
counts: mode bmc
ring: mode prove
ring: depth 16
grants: depth 29
grants: timeout 3600
counts: depth 40

[engines]
grants: abc bmc3
counts: abc bmc3
ring: smtbmc yices

[script]
grants: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_ring_write_checker.sv eo_credit_formal.sv --top eo_credit_formal
counts: read_slang --no-synthesis-define -DFORMAL -G COUNT_MAX=8 eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_ring_write_checker.sv eo_credit_formal.sv --top eo_credit_formal
ring: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_event_if.sv eo_ram_1r1w.sv eo_sched_input.sv eo_sched_wavefront.sv eo_sched_ring.sv eo_credit_scheduler.sv eo_credit_grant_checker.sv eo_ring_write_checker.sv eo_credit_formal.sv --top eo_credit_formal
ring: hierarchy -top eo_credit_formal
ring: proc
ring: chformal -remove -assert eo_credit_formal/u_scheduler.u_grant_checker.a_*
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
rtl/eo_ring_write_checker.sv
dv/formal/eo_credit_formal.sv
