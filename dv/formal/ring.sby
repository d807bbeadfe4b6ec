# ----------------------------------------------------------------------------
# ring.sby : grant ring entry proof, unbounded
# ----------------------------------------------------------------------------

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL eo_pkg.sv eo_ring_if.sv eo_ram_1r1w.sv eo_sched_ring.sv eo_ring_formal.sv --top eo_ring_formal
prep -top eo_ring_formal

[files]
rtl/eo_pkg.sv
rtl/eo_ring_if.sv
rtl/eo_ram_1r1w.sv
rtl/eo_sched_ring.sv
dv/formal/eo_ring_formal.sv
