# =============================================================================
# slicer_table.sby : slicer equals its table_sorted mutants
# =============================================================================
# NRC_SLICER_MUTANT names the mutated copy, with its module renamed to
# nrc_slicer_mutant, that make formal-slicer-table writes from the table.
# Task threshold takes the unit of the specification, 1 to 31. The two
# slicers see the same inputs, so merging identical cells leaves one table
# and two checks, which keeps the multipliers out of the equality.

[tasks]
threshold
level

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
threshold: read_slang -DFORMAL -DSYNTHESIS -GUnitFromSpec=1 nrc_pkg.sv nrc_timing_pkg.sv nrc_slicer.sv nrc_slicer_mutant.sv nrc_slicer_table_miter.sv --top nrc_slicer_table_miter
level: read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_timing_pkg.sv nrc_slicer.sv nrc_slicer_mutant.sv nrc_slicer_table_miter.sv --top nrc_slicer_table_miter
prep -top nrc_slicer_table_miter
flatten
opt_merge -share_all
opt_clean

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_slicer.sv
nrc_slicer_mutant.sv $NRC_SLICER_MUTANT
dv/formal/slicer_table/nrc_slicer_table_miter.sv
