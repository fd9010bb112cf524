# ==============================================================================
# elab.ys : whole-design elaboration checks
# ==============================================================================

read_slang -D SYNTHESIS -Irtl/common -f rtl/nrc_top.f --top nrc_top
hierarchy -check -top nrc_top
proc
flatten
opt_clean

# no latch, loop, undriven or multiply driven net
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# cell statistics go to the log that make elab keeps
stat
