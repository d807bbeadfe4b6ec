# ----------------------------------------------------------------------------
# ingress.sby : ingress buffer and segmenter invariants at proof size
# ----------------------------------------------------------------------------

[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
# The checkers are bound outside synthesis builds, which read_slang marks
read_slang -DFORMAL -U SYNTHESIS eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_take_if.sv eo_fa_event_if.sv eo_fa_map_row_if.sv eo_ram_1r1w.sv eo_fa_ingress.sv eo_fa_segmenter.sv eo_fa_ingress_checker.sv eo_fa_segmenter_checker.sv eo_fa_ingress_formal.sv --top eo_fa_ingress_formal
prep -top eo_fa_ingress_formal

[files]
rtl/eo_pkg.sv
rtl/adapter/eo_fa_pkg.sv
rtl/adapter/eo_fa_timer_if.sv
rtl/adapter/eo_fa_config_if.sv
rtl/adapter/eo_fa_take_if.sv
rtl/adapter/eo_fa_event_if.sv
rtl/adapter/eo_fa_map_row_if.sv
rtl/eo_ram_1r1w.sv
rtl/adapter/eo_fa_ingress.sv
rtl/adapter/eo_fa_segmenter.sv
rtl/adapter/eo_fa_ingress_checker.sv
rtl/adapter/eo_fa_segmenter_checker.sv
dv/adapter/unit/ingress/eo_fa_ingress_formal.sv
