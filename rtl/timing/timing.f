rtl/timing/nrc_nco.sv
