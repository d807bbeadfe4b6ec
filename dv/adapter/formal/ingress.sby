# ----------------------------------------------------------------------------
# ingress.sby : ingress buffer and segmenter word delivery proofs
# ----------------------------------------------------------------------------
# The two units meet at the take interface. Task buffer assumes the takes
# that task segmenter asserts, and segmenter assumes the counts and words
# that buffer asserts.

[tasks]
buffer
segmenter
buffer_cover
segmenter_cover

[options]
buffer: mode bmc
buffer: depth 20
segmenter: mode prove
segmenter: depth 10
buffer_cover: mode cover
buffer_cover: depth 20
segmenter_cover: mode cover
segmenter_cover: depth 50

[engines]
buffer: abc bmc3
segmenter: smtbmc yices
buffer_cover: smtbmc yices
segmenter_cover: smtbmc yices

[script]
buffer: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_take_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_fa_ingress.sv eo_fa_ingress_checker.sv eo_fa_buffer_formal.sv --top eo_fa_buffer_formal
buffer_cover: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_take_if.sv eo_fa_event_if.sv eo_ram_1r1w.sv eo_fa_ingress.sv eo_fa_ingress_checker.sv eo_fa_buffer_formal.sv --top eo_fa_buffer_formal
buffer: prep -top eo_fa_buffer_formal
buffer_cover: prep -top eo_fa_buffer_formal
segmenter: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_take_if.sv eo_fa_event_if.sv eo_fa_map_row_if.sv eo_ram_1r1w.sv eo_fa_segmenter.sv eo_fa_segmenter_checker.sv eo_fa_segmenter_formal.sv --top eo_fa_segmenter_formal
segmenter_cover: read_slang --no-synthesis-define -DFORMAL eo_pkg.sv eo_fa_pkg.sv eo_fa_timer_if.sv eo_fa_config_if.sv eo_fa_take_if.sv eo_fa_event_if.sv eo_fa_map_row_if.sv eo_ram_1r1w.sv eo_fa_segmenter.sv eo_fa_segmenter_checker.sv eo_fa_segmenter_formal.sv --top eo_fa_segmenter_formal
segmenter: prep -top eo_fa_segmenter_formal
segmenter_cover: prep -top eo_fa_segmenter_formal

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
dv/adapter/formal/eo_fa_buffer_formal.sv
dv/adapter/formal/eo_fa_segmenter_formal.sv
