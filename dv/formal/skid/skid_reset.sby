# =============================================================================
# skid_reset.sby : skid buffer equals its delivered_q reset mutant
# =============================================================================
# NRC_SKID_MUTANT names the mutated copy, with its module renamed to
# nrc_skid_mutant, that make formal-skid writes from the mutant table.

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_fifo.sv nrc_skid.sv nrc_skid_mutant.sv nrc_skid_reset_miter.sv --top nrc_skid_reset_miter
prep -top nrc_skid_reset_miter

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/seq/nrc_skid.sv
nrc_skid_mutant.sv $NRC_SKID_MUTANT
dv/formal/skid/nrc_skid_reset_miter.sv
