# ----------------------------------------------------------------------------
# egress.sby : reassembler and playout word order proof, bounded
# ----------------------------------------------------------------------------
# Task near keeps every NCO load within 2^14 words of the played count, and
# cover uses the same environment.

[tasks]
prove
near
cover

[options]
prove: mode bmc
prove: depth 29
near: mode bmc
near: depth 29
cover: mode cover
cover: depth 26

[engines]
prove: abc bmc3
near: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_map_row_if.sv eo_fa_cell_if.sv eo_fa_play_write_if.sv eo_fa_sample_if.sv eo_fa_nco_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_fa_reassembler.sv eo_fa_playout_arbiter.sv eo_fa_playout.sv eo_fa_reassembler_checker.sv eo_fa_playout_checker.sv eo_fa_egress_formal.sv --top eo_fa_egress_formal
near: read_slang --no-synthesis-define -DFORMAL -G NEAR_LOADS=1 eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_map_row_if.sv eo_fa_cell_if.sv eo_fa_play_write_if.sv eo_fa_sample_if.sv eo_fa_nco_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_fa_reassembler.sv eo_fa_playout_arbiter.sv eo_fa_playout.sv eo_fa_reassembler_checker.sv eo_fa_playout_checker.sv eo_fa_egress_formal.sv --top eo_fa_egress_formal
cover: read_slang --no-synthesis-define -DFORMAL -G NEAR_LOADS=1 eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_map_row_if.sv eo_fa_cell_if.sv eo_fa_play_write_if.sv eo_fa_sample_if.sv eo_fa_nco_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_fa_reassembler.sv eo_fa_playout_arbiter.sv eo_fa_playout.sv eo_fa_reassembler_checker.sv eo_fa_playout_checker.sv eo_fa_egress_formal.sv --top eo_fa_egress_formal
prep -top eo_fa_egress_formal

[files]
rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_map_row_if.sv
rtl/adapter/eo_fa_cell_if.sv
rtl/adapter/eo_fa_play_write_if.sv
rtl/adapter/eo_fa_sample_if.sv
rtl/adapter/eo_fa_nco_if.sv
rtl/adapter/eo_fa_event_if.sv
rtl/eo_ram_1r1w.sv
rtl/adapter/eo_fa_reassembler.sv
rtl/adapter/eo_fa_playout_arbiter.sv
rtl/adapter/eo_fa_playout.sv
rtl/adapter/eo_fa_reassembler_checker.sv
rtl/adapter/eo_fa_playout_checker.sv
dv/adapter/formal/eo_fa_egress_formal.sv
