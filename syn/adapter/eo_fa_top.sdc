# ----------------------------------------------------------------------------
# eo_fa_top.sdc : adapter clock and pin budgets at 400 MHz
# ----------------------------------------------------------------------------

# The adapter runs on the element's clock with the element's pin budgets. A
# unit synthesized alone takes the same budgets on its interface ports.
source syn/eo_top.sdc
