# =============================================================================
# nco.sby : NCO phase stays below its step
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_nco.sv nrc_nco_checker.sv nrc_nco_formal.sv --top nrc_nco_formal
prep -top nrc_nco_formal

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/timing/nrc_nco.sv
dv/formal/nco/nrc_nco_checker.sv
dv/formal/nco/nrc_nco_formal.sv
