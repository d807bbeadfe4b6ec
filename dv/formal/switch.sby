# ----------------------------------------------------------------------------
# switch.sby : crossbar and transmit delivery proof, k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL eo_pkg.sv eo_timer_if.sv eo_port_ctrl_if.sv eo_event_if.sv eo_cell_if.sv eo_xbar_tx_if.sv eo_cal_xbar_if.sv eo_ring_if.sv eo_grant_tx_if.sv eo_frame_timer.sv eo_crossbar.sv eo_tx_port.sv eo_tx_bank.sv eo_switch_formal.sv --top eo_switch_formal
prep -top eo_switch_formal

[files]
rtl/eo_pkg.sv
rtl/eo_timer_if.sv
rtl/eo_port_ctrl_if.sv
rtl/eo_event_if.sv
rtl/eo_cell_if.sv
rtl/eo_xbar_tx_if.sv
rtl/eo_cal_xbar_if.sv
rtl/eo_ring_if.sv
rtl/eo_grant_tx_if.sv
rtl/eo_frame_timer.sv
rtl/eo_crossbar.sv
rtl/eo_tx_port.sv
rtl/eo_tx_bank.sv
dv/formal/eo_switch_formal.sv
