# =============================================================================
# skid.sby : skid buffer beat order and overflow rule
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_fifo.sv nrc_skid.sv nrc_skid_checker.sv nrc_skid_formal.sv --top nrc_skid_formal
prep -top nrc_skid_formal

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/seq/nrc_skid.sv
dv/formal/skid/nrc_skid_checker.sv
dv/formal/skid/nrc_skid_formal.sv
