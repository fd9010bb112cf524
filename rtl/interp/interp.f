rtl/interp/nrc_interp_coef_pkg.sv
rtl/interp/nrc_interp.sv
rtl/interp/nrc_compactor.sv
