# =============================================================================
# zone_hold.sby : zone-change readers against the zone_change_q reset mutant
# =============================================================================
# NRC_FRONT_MUTANT names the mutated copy, with its module renamed to
# nrc_acq_front_mutant, that make formal-zone-hold writes from the table.

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_tone_table_pkg.sv nrc_acq_pkg.sv nrc_cordic.sv nrc_fifo.sv nrc_correlator.sv nrc_acq_fit.sv nrc_acq_front.sv nrc_acq_front_mutant.sv nrc_zone_hold_miter.sv --top nrc_zone_hold_miter
prep -top nrc_zone_hold_miter

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
rtl/seq/nrc_tone_table_pkg.sv
rtl/seq/nrc_acq_pkg.sv
rtl/seq/nrc_correlator.sv
rtl/seq/nrc_acq_fit.sv
rtl/seq/nrc_acq_front.sv
nrc_acq_front_mutant.sv $NRC_FRONT_MUTANT
dv/formal/zone_hold/nrc_zone_hold_miter.sv
