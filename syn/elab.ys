# ----------------------------------------------------------------------------
# elab.ys : elaboration checks on the synthesis view
# ----------------------------------------------------------------------------

read_slang -DSYNTHESIS -f rtl/eo_top.f --top eo_top
hierarchy -check -top eo_top
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
