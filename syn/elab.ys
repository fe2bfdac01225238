# =============================================================================
# elab.ys : whole-design elaboration and structural checks
# =============================================================================

read_slang -D SYNTHESIS -f rtl/agt.f --top agt_top
hierarchy -check -top agt_top
proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets
check -assert
