# =============================================================================
# elab.ys : whole-design structural checks with Yosys
# =============================================================================

read_slang -f rtl/tdbs_syn.f --top tdbs_top
hierarchy -check -top tdbs_top
proc
flatten
opt_clean

# Latches, combinational loops, undriven and multiply driven nets
check -assert -nolatches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*
