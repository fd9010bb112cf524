+incdir+rtl/common
rtl/common/nrc_pkg.sv
rtl/common/nrc_sync.sv
rtl/common/nrc_reset_sync.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
