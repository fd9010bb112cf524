# =============================================================================
# eq_adapt.sby : LMS update stage against its sign_valid_q mutant
# =============================================================================
# NRC_ADAPT_MUTANT names the mutated copy, with its module renamed to
# nrc_eq_adapt_mutant, that make formal-adapt writes from the mutant table.
# The two slicers see the same inputs, so merging identical cells leaves one
# of them, which keeps the induction step within a few seconds.

[options]
mode prove
depth 1

[engines]
smtbmc

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_timing_pkg.sv nrc_slicer.sv nrc_eq_adapt.sv nrc_eq_adapt_mutant.sv nrc_eq_adapt_miter.sv --top nrc_eq_adapt_miter
prep -top nrc_eq_adapt_miter
flatten
opt_merge -share_all
opt_clean

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_slicer.sv
rtl/eq/nrc_eq_adapt.sv
nrc_eq_adapt_mutant.sv $NRC_ADAPT_MUTANT
dv/formal/eq_adapt/nrc_eq_adapt_miter.sv
