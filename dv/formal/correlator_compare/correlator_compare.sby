# =============================================================================
# correlator_compare.sby : saturation reference equals its mutant
# =============================================================================
# NRC_EQUIV_MUTANT names the mutated correlator, with its module renamed to
# nrc_correlator_mutant, that make formal-equiv-64 writes from the table.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -Wno-unconnected-input-port nrc_pkg.sv nrc_tone_table_pkg.sv nrc_fifo.sv nrc_cordic.sv nrc_correlator.sv nrc_correlator_mutant.sv nrc_correlator_compare_check.sv --top nrc_correlator_compare_check
prep -top nrc_correlator_compare_check

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
rtl/seq/nrc_tone_table_pkg.sv
rtl/seq/nrc_correlator.sv
nrc_correlator_mutant.sv $NRC_EQUIV_MUTANT
dv/formal/correlator_compare/nrc_correlator_compare_check.sv
