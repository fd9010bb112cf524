# =============================================================================
# flywheel_min.sby : flywheel carry at the negative integrator limit
# =============================================================================
# Task miter compares the loop filter with its mutant for a base step of at
# most StepMax, and task base proves that the acquisition machine never
# drives a larger one. NRC_FLYWHEEL_MUTANT names the mutated copy, with its
# module renamed to nrc_loop_filter_mutant, that make formal-flywheel-min
# writes from the table. Task base maps the front's expiry memory to flops,
# because the SMT back end takes its read and write ports for one cell and
# reports a loop through them.

[tasks]
miter
base

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
miter: read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_timing_pkg.sv nrc_loop_filter.sv nrc_loop_filter_mutant.sv nrc_flywheel_min_miter.sv --top nrc_flywheel_min_miter
miter: prep -top nrc_flywheel_min_miter
base: read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_tone_table_pkg.sv nrc_acq_pkg.sv nrc_fifo.sv nrc_cordic.sv nrc_correlator.sv nrc_acq_fit.sv nrc_acq_front.sv nrc_acq_slot.sv nrc_acq_queue.sv nrc_acq.sv nrc_flywheel_base_check.sv --top nrc_flywheel_base_check
base: prep -top nrc_flywheel_base_check -flatten
base: memory_map

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_loop_filter.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
rtl/seq/nrc_tone_table_pkg.sv
rtl/seq/nrc_acq_pkg.sv
rtl/seq/nrc_correlator.sv
rtl/seq/nrc_acq_fit.sv
rtl/seq/nrc_acq_front.sv
rtl/seq/nrc_acq_slot.sv
rtl/seq/nrc_acq_queue.sv
rtl/seq/nrc_acq.sv
nrc_loop_filter_mutant.sv $NRC_FLYWHEEL_MUTANT
dv/formal/flywheel_min/nrc_flywheel_min_miter.sv
dv/formal/flywheel_min/nrc_flywheel_base_check.sv
