# =============================================================================
# delay_quiet.sby : delay line equals its line_quiet mutant
# =============================================================================
# NRC_DELAY_MUTANT names the mutated copy, with its module renamed to
# nrc_delay_line_mutant, that make formal-delay-quiet writes from the table.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_delay_line.sv nrc_delay_line_mutant.sv nrc_delay_quiet_miter.sv --top nrc_delay_quiet_miter
prep -top nrc_delay_quiet_miter

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/frontend/nrc_delay_line.sv
nrc_delay_line_mutant.sv $NRC_DELAY_MUTANT
dv/formal/delay_quiet/nrc_delay_quiet_miter.sv
