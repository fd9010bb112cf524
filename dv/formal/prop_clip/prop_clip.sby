# =============================================================================
# prop_clip.sby : loop filter equals its prop_clipped mutant
# =============================================================================
# NRC_CLIP_MUTANT names the mutated copy, with its module renamed to
# nrc_loop_filter_mutant, that make formal-prop-clip writes from the table.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_timing_pkg.sv nrc_loop_filter.sv nrc_loop_filter_mutant.sv nrc_prop_clip_miter.sv --top nrc_prop_clip_miter
prep -top nrc_prop_clip_miter

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_loop_filter.sv
nrc_loop_filter_mutant.sv $NRC_CLIP_MUTANT
dv/formal/prop_clip/nrc_prop_clip_miter.sv
