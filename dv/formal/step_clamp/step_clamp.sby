# =============================================================================
# step_clamp.sby : step clamps against 32-bit sums
# =============================================================================
# Task filter covers the step of a read word, with its proportional term or
# a kick, and the flywheel step. Task load covers the step of the load word.
# Every base step and integrator value is allowed.

[tasks]
filter
load

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
filter: read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_timing_pkg.sv nrc_loop_filter.sv nrc_step_clamp_filter.sv --top nrc_step_clamp_filter
filter: prep -top nrc_step_clamp_filter
load: read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_acq_pkg.sv nrc_acq_fit.sv nrc_step_clamp_load.sv --top nrc_step_clamp_load
load: prep -top nrc_step_clamp_load -flatten

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_loop_filter.sv
rtl/seq/nrc_acq_pkg.sv
rtl/seq/nrc_acq_fit.sv
dv/formal/step_clamp/nrc_step_clamp_filter.sv
dv/formal/step_clamp/nrc_step_clamp_load.sv
