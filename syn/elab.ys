# =============================================================================
# elab.ys
# Whole-design elaboration checks
# =============================================================================

read_slang -f rtl/snd_rc.f --top snd_rc_top
hierarchy -check -top snd_rc_top
proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*

# Loops, undriven and multiply driven nets
stat
check -assert -noinit
