# =============================================================================
# compactor.sby : compactor sample conservation proof at two lanes
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL nrc_compactor.sv nrc_compactor_formal.sv --top nrc_compactor_formal
prep -top nrc_compactor_formal

[files]
rtl/common/nrc_assert.svh
rtl/interp/nrc_compactor.sv
dv/formal/compactor/nrc_compactor_formal.sv
