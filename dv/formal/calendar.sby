# ----------------------------------------------------------------------------
# calendar.sby : calendar switchover proof, k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL eo_pkg.sv eo_timer_if.sv eo_cal_host_if.sv eo_cal_write_if.sv eo_cal_xbar_if.sv eo_cal_sched_if.sv eo_ram_sp.sv eo_frame_timer.sv eo_calendar_store.sv eo_calendar_formal.sv --top eo_calendar_formal
prep -top eo_calendar_formal

[files]
rtl/eo_pkg.sv
rtl/eo_timer_if.sv
rtl/eo_cal_host_if.sv
rtl/eo_cal_write_if.sv
rtl/eo_cal_xbar_if.sv
rtl/eo_cal_sched_if.sv
rtl/eo_ram_sp.sv
rtl/eo_frame_timer.sv
rtl/eo_calendar_store.sv
dv/formal/eo_calendar_formal.sv
